# register file tiles stacked by memory, stacks set back to back in pairs
# across the core, every pin edge facing a channel of standard cells
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# room for rows, taps included, between the core edge and any macro
set edge_room [expr {round(18.0 * $units)}]
set stack_gap [expr {round(2.0 * $units)}]

proc track_step {grid} {
  return [list [lindex $grid 0] [expr {[lindex $grid 1] - [lindex $grid 0]}]]
}
lassign [track_step [[$block findTrackGrid [$tech findLayer M5]] getGridX]] m5_origin m5_step
lassign [track_step [[$block findTrackGrid [$tech findLayer M4]] getGridY]] m4_origin m4_step

# tiles of each memory
set memories [dict create]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [string map {\\ {}} [$inst getName]] $inst]
  }
}
foreach entry [lsort -dictionary -index 0 $macros] {
  set inst [lindex $entry 1]
  if {![string match fakeregfile_* [[$inst getMaster] getName]]} {
    error "no slot for macro [$inst getName]"
  }
  if {![regexp {^(.*?)[./]gen_macro[./]} [$inst getName] -> memory]} {
    error "no memory for macro [$inst getName]"
  }
  dict lappend memories $memory $inst
}

proc stack_height {insts gap} {
  set height [expr {-$gap}]
  foreach inst $insts {
    incr height [expr {[[$inst getMaster] getHeight] + $gap}]
  }
  return $height
}

proc stack_width {insts} {
  set width 0
  foreach inst $insts {
    set width [expr {max($width, [[$inst getMaster] getWidth])}]
  }
  return $width
}

# memories in name order, several to a stack while they fit
set room [expr {[$core dy] - 2 * $edge_room}]
set stacks {}
set stack {}
dict for {memory insts} $memories {
  if {[stack_height $insts $stack_gap] > $room} {
    error "memory $memory is taller than the core"
  }
  set joined [concat $stack $insts]
  if {[llength $stack] && [stack_height $joined $stack_gap] > $room} {
    lappend stacks $stack
    set joined $insts
  }
  set stack $joined
}
if {[llength $stack]} {
  lappend stacks $stack
}

# pairs of stacks, pins facing out, and a last stack alone facing left
set groups {}
for {set index 0} {$index < [llength $stacks]} {incr index 2} {
  lappend groups [lrange $stacks $index $index+1]
}

proc group_width {group gap} {
  set width [expr {-$gap}]
  foreach stack $group {
    incr width [expr {[stack_width $stack] + $gap}]
  }
  return $width
}

# An outer channel is fed by one pin edge and an inner one by two, so the
# outer channels get half the width of the inner ones.
set free [$core dx]
foreach group $groups {
  incr free [expr {-[group_width $group $stack_gap]}]
}
set channel [expr {$free / [llength $groups]}]
if {$channel / 2 < $edge_room} {
  error "no room for the channels of [llength $stacks] macro stacks"
}

set slots {}
set x [expr {[$core xMin] + $channel / 2}]
foreach group $groups {
  set orient R0
  foreach stack $group {
    set width [stack_width $stack]
    set y [expr {([$core yMin] + [$core yMax] - [stack_height $stack $stack_gap]) / 2}]
    foreach inst $stack {
      set inst_width [[$inst getMaster] getWidth]
      set inst_x [expr {$orient eq {R0} ? $x : $x + $width - $inst_width}]
      lappend slots [list $inst $inst_x $y $orient]
      incr y [expr {[[$inst getMaster] getHeight] + $stack_gap}]
    }
    incr x [expr {$width + $stack_gap}]
    set orient MY
  }
  incr x [expr {$channel - $stack_gap}]
}

foreach slot $slots {
  lassign $slot inst x y orient
  $inst setOrient $orient
  $inst setLocation $x $y

  # Put the first read-data pin on an M4 track and halfway between two M5
  # tracks, as for the page cache of ang_policy, so that the router never
  # lands a via on a pin next to the power bars of the macro.
  set pin [[$inst findITerm {rdata_out[0]}] getBBox]
  set pin_center_x [expr {([$pin xMin] + [$pin xMax]) / 2}]
  set pin_center_y [expr {([$pin yMin] + [$pin yMax]) / 2}]
  set target_x [expr {$m5_origin + $m5_step / 2}]
  set shift_x [expr {($target_x - $pin_center_x) % $m5_step}]
  set shift_y [expr {($m4_origin - $pin_center_y) % $m4_step}]
  if {$shift_x > $m5_step / 2} {
    set shift_x [expr {$shift_x - $m5_step}]
  }
  if {$shift_y > $m4_step / 2} {
    set shift_y [expr {$shift_y - $m4_step}]
  }
  place_macro -macro_name [$inst getName] \
    -location [list [expr {double($x + $shift_x) / $units}] [expr {double($y + $shift_y) / $units}]] \
    -orientation $orient -exact
}
