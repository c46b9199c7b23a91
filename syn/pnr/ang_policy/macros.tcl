# line rams of the four page-cache ways, two columns of two, pins facing in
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

set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
  [lmap inst [$block getInsts] {expr {[[$inst getMaster] isBlock] ? $inst : [continue]}}]]
if {[llength $macros] != 4} {
  error "expected four line macros, found [llength $macros]"
}

set width [[[lindex $macros 0] getMaster] getWidth]
set height [[[lindex $macros 0] getMaster] getHeight]
set bottom [expr {([$core yMin] + [$core yMax] - 2 * $height - $stack_gap) / 2}]
set left [expr {[$core xMin] + $edge_room}]
set right [expr {[$core xMax] - $edge_room - $width}]

set slots [list \
  [list $left $bottom MY] \
  [list $left [expr {$bottom + $height + $stack_gap}] MY] \
  [list $right $bottom R0] \
  [list $right [expr {$bottom + $height + $stack_gap}] R0]]

foreach inst $macros slot $slots {
  lassign $slot x y orient
  $inst setOrient $orient
  $inst setLocation $x $y

  # The pins are 24 nm wide on M4 at the macro edge, and the power bars of
  # the macro start 24 nm behind them. Shift the macro so that no M5 track
  # crosses a pin, because a via landed there comes too close to the bars.
  # The router then reaches every pin on its M4 track from outside.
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
