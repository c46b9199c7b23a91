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
  if {![regexp {^(.*?)[./]gen_macro[./]} [lindex $entry 0] -> memory]} {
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

# Stacks from left to right, each a list of memories. The line park, tweak
# and write buffer feed the lane issue mux, so their pin edges face the same
# channel.
set plan {
  {u_crypto.gen_sweep_store.u_sweep_store.u_sweep_data}
  {u_crypto.gen_tag_queue.u_tag_data}
  {u_crypto.u_commit_data}
  {u_ops.u_lanes.u_tweak u_ops.u_lanes.u_park}
  {u_ops.u_lanes.u_buffer}
  {u_rob.u_data}
  {u_ops.gen_ctr.u_ctr.u_keystream u_ops.gen_ctr.u_ctr.u_pad}
}

set room [expr {[$core dy] - 2 * $edge_room}]
set stacks {}
foreach memories_of_stack $plan {
  set stack {}
  foreach memory $memories_of_stack {
    if {![dict exists $memories $memory]} {
      error "no macros of memory $memory"
    }
    lappend stack {*}[dict get $memories $memory]
    dict unset memories $memory
  }
  if {[stack_height $stack $stack_gap] > $room} {
    error "macro stack of $memories_of_stack is taller than the core"
  }
  lappend stacks $stack
}
if {[dict size $memories]} {
  error "no stack for memories [dict keys $memories]"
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
    # The pairs block M2 to M4, so each stack is split into a lower and an
    # upper half that leave a corridor across the middle of the core. Whole
    # stacks left M6 alone to carry the nets between channels, and the
    # global route ended with congestion along the pair beside the hub.
    set half [expr {([llength $stack] + 1) / 2}]
    set lower [lrange $stack 0 $half-1]
    set upper [lrange $stack $half end]
    set y_lower [expr {[$core yMin] + $edge_room}]
    set y_upper [expr {[$core yMax] - $edge_room - [stack_height $upper $stack_gap]}]
    foreach part [list $lower $upper] y [list $y_lower $y_upper] {
      foreach inst $part {
        set inst_width [[$inst getMaster] getWidth]
        set inst_x [expr {$orient eq {R0} ? $x : $x + $width - $inst_width}]
        lappend slots [list $inst $inst_x $y $orient]
        incr y [expr {[[$inst getMaster] getHeight] + $stack_gap}]
      }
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
