# register file tiles in rows across the core, in pairs whose pin edges face
# a shared channel, rows spread evenly from the bottom to the top core edge
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# room for rows, taps included, between the core edge and any macro
set edge_room [expr {round(18.0 * $units)}]
set pair_gap [expr {round(3.0 * $units)}]
set channel [expr {round(22.0 * $units)}]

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

# Rows from bottom to top, each a list of memories. The memories of a braced
# group alternate tile by tile, so that column c of the write buffer and of
# the line park face one channel. Both feed the lane payload and the read
# data, whose ports lie on the top edge above that channel (pins.tcl).
set plan {
  {u_crypto.gen_sweep_store.u_sweep_store.u_sweep_data u_crypto.gen_tag_queue.u_tag_data}
  {u_crypto.u_commit_data u_rob.u_data}
  {u_ops.gen_ctr.u_ctr.u_keystream u_ops.gen_ctr.u_ctr.u_pad}
  {{u_ops.u_lanes.u_buffer u_ops.u_lanes.u_park} u_ops.u_lanes.u_tweak}
}

# Tiles go in pairs, the first mirrored (MY) and the second not (R0), so both
# pin edges face the channel between them. A pair meets the next back to back.
proc row_width {insts channel gap} {
  set width 0
  set index 0
  foreach inst $insts {
    incr width [[$inst getMaster] getWidth]
    if {$index % 2 == 0} {
      if {$index + 1 < [llength $insts]} {
        incr width $channel
      }
    } elseif {$index + 1 < [llength $insts]} {
      incr width $gap
    }
    incr index
  }
  return $width
}

proc row_height {insts} {
  set height 0
  foreach inst $insts {
    set height [expr {max($height, [[$inst getMaster] getHeight])}]
  }
  return $height
}

set room [expr {[$core dx] - 2 * $edge_room}]
set rows {}
set heights 0
foreach memories_of_row $plan {
  set row {}
  foreach group $memories_of_row {
    set columns {}
    foreach memory $group {
      if {![dict exists $memories $memory]} {
        error "no macros of memory $memory"
      }
      lappend columns [dict get $memories $memory]
      dict unset memories $memory
    }
    set count [llength [lindex $columns 0]]
    foreach tiles $columns {
      if {[llength $tiles] != $count} {
        error "memories $group differ in their tile count"
      }
    }
    for {set column 0} {$column < $count} {incr column} {
      foreach tiles $columns {
        lappend row [lindex $tiles $column]
      }
    }
  }
  if {[row_width $row $channel $pair_gap] > $room} {
    error "macro row of $memories_of_row is wider than the core"
  }
  lappend rows $row
  incr heights [row_height $row]
}
if {[dict size $memories]} {
  error "no row for memories [dict keys $memories]"
}

# The macros block M1 to M4 only, so a row is crossed on M5 and M7 over the
# tiles and on M3 through the channels. A column across the core would have
# left M6 alone to carry the nets from one side to the other.
set spacing [expr {([$core dy] - 2 * $edge_room - $heights) / ([llength $rows] - 1)}]
if {$spacing < $edge_room} {
  error "no room between [llength $rows] macro rows"
}

# The M5 straps of the platform's grid come in pairs 0.192 um apart, 5.4 um
# apart, the first centred 0.3 um from the core edge. A pair closer than
# 0.6 um to a pin edge takes the pins' way up to M5, and where a pair crosses
# the rails, its via stacks down to M2 fence off M4, so the pins' wires must
# leave M4 before the first such pair. A pin edge is therefore moved by whole
# M5 tracks, about 1 um at most, until the nearest pair on its channel side
# lies 0.6 to 1.5 um out, inside the halo where no rail runs, or 3.6 um out
# or more, and the nearest pair over the macro 0.6 um or more inside. A
# channel keeps at least 19.9 um and a back-to-back pair 0.9 um.
set strap_pitch [expr {round(5.4 * $units)}]
set strap_first [expr {[$core xMin] + round(0.24 * $units)}]
set strap_span [expr {round(0.312 * $units)}]
set strap_windows [list \
  [expr {round(0.6 * $units)}] [expr {round(1.5 * $units)}] \
  [expr {round(3.6 * $units)}] [expr {$strap_pitch - $strap_span - round(0.6 * $units)}]]

# distance from a pin edge to the nearest strap pair on its channel side
proc strap_distance {edge orient} {
  global strap_pitch strap_first strap_span
  if {$orient eq {R0}} {
    return [expr {($edge - $strap_first - $strap_span) % $strap_pitch}]
  }
  return [expr {($strap_first - $edge) % $strap_pitch}]
}

proc strap_shift {x width orient} {
  global strap_pitch strap_windows m5_step
  set edge [expr {$orient eq {R0} ? $x : $x + $width}]
  for {set step 0} {$step * $m5_step < $strap_pitch} {incr step} {
    foreach shift [list [expr {$step * $m5_step}] [expr {-$step * $m5_step}]] {
      set distance [strap_distance [expr {$edge + $shift}] $orient]
      foreach {low high} $strap_windows {
        if {$distance >= $low && $distance <= $high} {
          return $shift
        }
      }
    }
  }
  error "no strap window for a pin edge at $edge"
}

set slots {}
set y [expr {[$core yMin] + $edge_room}]
foreach row $rows {
  set x [expr {[$core xMin] + ([$core dx] - [row_width $row $channel $pair_gap]) / 2}]
  set index 0
  foreach inst $row {
    set orient [expr {$index % 2 == 0 ? {MY} : {R0}}]
    lappend slots [list $inst $x $y $orient]
    incr x [[$inst getMaster] getWidth]
    incr x [expr {$index % 2 == 0 ? $channel : $pair_gap}]
    incr index
  }
  incr y [expr {[row_height $row] + $spacing}]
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
  incr shift_x [strap_shift [expr {$x + $shift_x}] [[$inst getMaster] getWidth] $orient]
  place_macro -macro_name [$inst getName] \
    -location [list [expr {double($x + $shift_x) / $units}] [expr {double($y + $shift_y) / $units}]] \
    -orientation $orient -exact
}

# Every pin is an M4 stub on the tile edge. In fakeregfile_128x64 the M4
# power bars start 48 nm behind that edge and the M4 obstruction 100 nm
# behind it, and the alignment above leaves an M5 track 36 nm inside the
# edge. A via from that track touches the pin, but its M4 pad reaches the
# bars, and the router used it for pins whose wires went up over the tile.
# V4 is therefore blocked over that strip of every tile, from one cut
# spacing behind the edge to the obstruction, which leaves the pins their
# access from outside the tile.
set via_layer [$tech findLayer V4]
set strip_start [expr {round(0.034 * $units)}]
set strip_end [expr {round(0.1 * $units)}]
foreach slot $slots {
  set inst [lindex $slot 0]
  set box [$inst getBBox]
  if {[$inst getOrient] eq {R0}} {
    set low [expr {[$box xMin] + $strip_start}]
    set high [expr {[$box xMin] + $strip_end}]
  } else {
    set low [expr {[$box xMax] - $strip_end}]
    set high [expr {[$box xMax] - $strip_start}]
  }
  odb::dbObstruction_create $block $via_layer $low [$box yMin] $high [$box yMax]
}
