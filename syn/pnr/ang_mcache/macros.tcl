# line rams in two outer columns, mshr register files in two inner stacks,
# every pin edge facing a channel between an outer column and an inner stack
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# room for rows, taps included, between the core edge and each column
set edge_room [expr {round(18.0 * $units)}]
set stack_gap [expr {round(2.0 * $units)}]

proc track_step {grid} {
  return [list [lindex $grid 0] [expr {[lindex $grid 1] - [lindex $grid 0]}]]
}
lassign [track_step [[$block findTrackGrid [$tech findLayer M5]] getGridX]] m5_origin m5_step
lassign [track_step [[$block findTrackGrid [$tech findLayer M4]] getGridY]] m4_origin m4_step

proc by_name {a b} {
  return [string compare [$a getName] [$b getName]]
}

set rams {}
set regfiles {}
foreach inst [lsort -command by_name [$block getInsts]] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  switch -glob -- [[$inst getMaster] getName] {
    fakeram7_* { lappend rams $inst }
    fakeregfile_* { lappend regfiles $inst }
    default { error "no slot for macro [$inst getName]" }
  }
}
if {[llength $rams] % 2 || [llength $regfiles] % 2} {
  error "expected even counts of line rams and register files"
}

# a column of macros, centred vertically, pins on the side named by orient
proc column_slots {insts x orient bottom top gap} {
  set height 0
  foreach inst $insts {
    incr height [expr {[[$inst getMaster] getHeight] + $gap}]
  }
  set y [expr {($bottom + $top - $height + $gap) / 2}]
  set slots {}
  foreach inst $insts {
    lappend slots [list $inst $x $y $orient]
    incr y [expr {[[$inst getMaster] getHeight] + $gap}]
  }
  return $slots
}

set ram_half [expr {[llength $rams] / 2}]
set regfile_half [expr {[llength $regfiles] / 2}]
set center_x [expr {([$core xMin] + [$core xMax]) / 2}]
set bottom [$core yMin]
set top [$core yMax]
set slots {}

# outer columns, pins facing in
if {[llength $rams]} {
  set ram_width [[[lindex $rams 0] getMaster] getWidth]
  lappend slots {*}[column_slots [lrange $rams 0 $ram_half-1] \
    [expr {[$core xMin] + $edge_room}] MY $bottom $top $stack_gap]
  lappend slots {*}[column_slots [lrange $rams $ram_half end] \
    [expr {[$core xMax] - $edge_room - $ram_width}] R0 $bottom $top $stack_gap]
}

# inner stacks back to back, pins facing out
if {[llength $regfiles]} {
  set regfile_width [[[lindex $regfiles 0] getMaster] getWidth]
  lappend slots {*}[column_slots [lrange $regfiles 0 $regfile_half-1] \
    [expr {$center_x - $stack_gap / 2 - $regfile_width}] R0 $bottom $top $stack_gap]
  lappend slots {*}[column_slots [lrange $regfiles $regfile_half end] \
    [expr {$center_x + $stack_gap / 2}] MY $bottom $top $stack_gap]
}

foreach slot $slots {
  lassign $slot inst x y orient
  $inst setOrient $orient
  $inst setLocation $x $y

  # Put the first read-data pin on an M4 track and halfway between two M5
  # tracks, as for the page cache of ang_policy, so that the router never
  # lands a via on a pin next to the power bars of the macro.
  set pin_name [expr {[string match fakeram7_* [[$inst getMaster] getName]] ? {rd_out[0]} : {rdata_out[0]}}]
  set pin [[$inst findITerm $pin_name] getBBox]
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
