# The read data and the last round cross the unit on budgets of 235 and
# 471 ps, so their ports sit on the top edge next to the macro row of the
# write buffer, line park and tweak store. Bit b of a line goes above the
# channel of column b / 64 of the buffer and the park, and a tweak bit above
# the tweak tiles, so that each bit's select lies between its tiles and its
# pins. Within that span bit b of the last round sits next to bit b of the
# read data, because the last select of the read data takes the lane result
# alone and can then lie between its two pins.
#
# The line intake crosses the unit on 659 ps, from any of its four sources
# through the intake arbiter to the readies of the others. Its ports sit on
# the upper half of the left edge, with the readies, the valids and every
# field that the arbiter reads in one short band at the bottom of it, so
# that the arbiter lies beside all of them. The data and strobes of the
# internal requests only pass the claim select and take the rest of the half.
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set line_width 512
set tile_width 64

# port, its width, and the offset of the line data in it
set line_ports {
  data_rd_rsp_i 521 1
  reenc_rd_rsp_i 521 1
  lane_payload_o 649 137
  lane_result_i 521 9
  prot_r_o 537 13
}
set tweak_ports {lane_payload_o 9 128}
set pair_ports {lane_result_i prot_r_o}
set edge_ports {
  data_rd_rsp_valid_i reenc_rd_rsp_valid_i lane_issue_valid_o lane_issue_o lane_result_valid_i
  prot_r_valid_o
}

# intake ports, and the data and strobe bits of an internal request
set intake_ports {
  rd_line_valid_i rd_line_ready_o rd_line_i wr_line_valid_i wr_line_ready_o wr_line_i
  wr_beat_valid_i wr_beat_ready_o walk_req_valid_i walk_req_ready_o cmd_req_valid_i
  cmd_req_ready_o sweep_req_valid_i sweep_req_ready_o init_hold_valid_i init_hold_page_i
}
set request_ports {walk_req_i 635 cmd_req_i 635 sweep_req_i 635}
set request_data {13 588}
set control_band 40.0

proc port_width {block name} {
  set width 0
  foreach bterm [$block getBTerms] {
    if {[regexp "^$name\\\[(\\d+)\\\]$" [$bterm getName] -> bit]} {
      set width [expr {max($width, $bit + 1)}]
    }
  }
  return $width
}

# x span of the tiles of each column
set spans [dict create]
foreach inst [$block getInsts] {
  set name [string map {\\ {}} [$inst getName]]
  if {[regexp {^u_ops\.u_lanes\.u_(buffer|park|tweak)\.gen_macro\.gen_row\[0\]\.gen_column\[(\d+)\]} \
         $name -> memory column]} {
    set key [expr {$memory eq {tweak} ? {tweak} : $column}]
    set box [$inst getBBox]
    if {[dict exists $spans $key]} {
      lassign [dict get $spans $key] low high
      dict set spans $key [list [expr {min($low, [$box xMin])}] [expr {max($high, [$box xMax])}]]
    } else {
      dict set spans $key [list [$box xMin] [$box xMax]]
    }
  }
}
for {set column 0} {$column < $line_width / $tile_width} {incr column} {
  if {![dict exists $spans $column]} {
    error "no buffer or park tile of column $column"
  }
}
if {![dict exists $spans tweak]} {
  error "no tweak tiles"
}

proc region {spans units key} {
  lassign [dict get $spans $key] low high
  return [format "top:%.3f-%.3f" [expr {double($low) / $units}] [expr {double($high) / $units}]]
}

set line_names [dict create]
foreach {name width offset} $line_ports {
  dict set line_names $name 1
  if {[port_width $block $name] != $width} {
    error "port $name has [port_width $block $name] bits, not $width"
  }
}

for {set column 0} {$column < $line_width / $tile_width} {incr column} {
  set names {}
  foreach {name width offset} $line_ports {
    for {set bit 0} {$bit < $tile_width} {incr bit} {
      lappend names "$name\[[expr {$offset + $column * $tile_width + $bit}]\]"
    }
  }
  set_io_pin_constraint -pin_names $names -region [region $spans $units $column]
}

# pairs of the last round and the read data, each inside its column
set offsets [dict create]
foreach {name width offset} $line_ports {
  dict set offsets $name $offset
}
lassign $pair_ports first second
for {set bit 0} {$bit < $line_width} {incr bit} {
  set names [list "$first\[[expr {[dict get $offsets $first] + $bit}]\]" \
               "$second\[[expr {[dict get $offsets $second] + $bit}]\]"]
  set_io_pin_constraint -group -order -pin_names $names
}

lassign $tweak_ports tweak_port tweak_offset tweak_width
set names {}
for {set bit 0} {$bit < $tweak_width} {incr bit} {
  lappend names "$tweak_port\[[expr {$tweak_offset + $bit}]\]"
}
set_io_pin_constraint -pin_names $names -region [region $spans $units tweak]

# the remaining bits of these ports anywhere on the top edge
set placed [dict create]
foreach {name width offset} $line_ports {
  for {set bit 0} {$bit < $line_width} {incr bit} {
    dict set placed "$name\[[expr {$offset + $bit}]\]" 1
  }
}
for {set bit 0} {$bit < $tweak_width} {incr bit} {
  dict set placed "$tweak_port\[[expr {$tweak_offset + $bit}]\]" 1
}
set names {}
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  regsub {\[\d+\]$} $name {} base
  if {[dict exists $placed $name]} {
    continue
  }
  if {$base in [dict keys $line_names] || $base in $edge_ports} {
    lappend names $name
  }
}
set_io_pin_constraint -pin_names $names -region top:*

# line intake
set die [$block getDieArea]
set middle [expr {double([$die yMin] + [$die yMax]) / 2 / $units}]
set top [expr {double([$die yMax]) / $units}]
lassign $request_data data_low data_high
set control {}
set data {}
foreach {name width} $request_ports {
  if {[port_width $block $name] != $width} {
    error "port $name has [port_width $block $name] bits, not $width"
  }
  for {set bit 0} {$bit < $width} {incr bit} {
    if {$bit >= $data_low && $bit <= $data_high} {
      lappend data "$name\[$bit\]"
    } else {
      lappend control "$name\[$bit\]"
    }
  }
}
set found [dict create]
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  regsub {\[\d+\]$} $name {} base
  if {$base in $intake_ports} {
    lappend control $name
    dict set found $base 1
  }
}
foreach port $intake_ports {
  if {![dict exists $found $port]} {
    error "no port $port"
  }
}
set_io_pin_constraint -pin_names $control \
  -region [format "left:%.3f-%.3f" $middle [expr {$middle + $control_band}]]
set_io_pin_constraint -pin_names $data \
  -region [format "left:%.3f-%.3f" [expr {$middle + $control_band}] $top]
