set results $::env(PNR_RESULTS)
set report $::env(PNR_REPORT)
set corners {WC BC}
set libraries [dict create WC $::env(PNR_WC_LIBS) BC $::env(PNR_BC_LIBS)]

# the macro libraries serve both corners and are read once
set read {}
foreach corner $corners {
  foreach liberty [dict get $libraries $corner] {
    if {$liberty ni $read} {
      read_liberty $liberty
      lappend read $liberty
    }
  }
}

read_db $results/6_final.odb
if {[info exists ::env(PNR_REPORT_HOOK)]} {
  source $::env(PNR_REPORT_HOOK)
}
read_spef -name routed $results/6_final.spef

# each corner is a mode of its own, so that the port clock of each can take
# the insertion delay of that corner's tree
foreach corner $corners {
  read_sdc -mode $corner $results/6_final.sdc
}
foreach corner $corners {
  define_scene $corner -mode $corner -liberty [dict get $libraries $corner] -spef routed
}

source [file join [file dirname [info script]] .. reset_checks.tcl]

# earliest and latest rising arrival of clk at the registers of the current mode
proc tree_latency {} {
  with_output_to_variable text {
    report_clock_latency -clock clk -digits 3
  }
  set edge ""
  foreach line [split $text \n] {
    if {[regexp {^\s*(rise|fall) -> } $line -> edge]} {
      continue
    }
    if {$edge eq "rise" && [regexp {^\s*([-\d.]+)\s+([-\d.]+) latency$} $line -> early late]} {
      return [list $early $late]
    }
  }
  error "no rising latency of clk in the report:\n$text"
}

# a chip is at one corner at a time, so a neighbour's registers see the same
# corner's tree. a port path is launched at the latest and captured at the
# earliest arrival of that tree.
set latencies {}
foreach corner $corners {
  set_mode $corner
  set_propagated_clock [get_clocks clk]
  lassign [tree_latency] early late
  set_clock_latency -source -early $early [get_clocks clk_ports]
  set_clock_latency -source -late $late [get_clocks clk_ports]
  dict set latencies $corner [list $early $late]
}

# the latency must be the one set above on a path to an output
set period [get_property [get_clocks clk_ports] period]
foreach corner $corners {
  set early [lindex [dict get $latencies $corner] 0]
  set ends [find_timing_paths -scenes $corner -path_delay max -to [all_outputs] -group_path_count 1]
  if {[llength $ends] == 0} {
    error "no output path at $corner"
  }
  set offset [expr {[[lindex $ends 0] target_clk_arrival] * 1e12 - $period - $early}]
  if {abs($offset) > 0.01} {
    error "port clock at $corner captures [format %.1f $offset] ps off the tree's earliest arrival"
  }
}

# worst slack per corner and kind of check, in ps
set channel [open $report w]
foreach corner $corners {
  set slacks [release_slacks -scenes $corner]
  foreach check {setup hold recovery removal release_setup release_hold} {
    puts $channel "$corner $check [slack_ps [dict get $slacks $check]]"
  }
  lassign [dict get $latencies $corner] early late
  puts $channel "$corner latency [format %.1f $early] [format %.1f $late]"
}
puts $channel "reset_pins [dict get $slacks reset_pins] [dict get $slacks async_pins]"

# signal nets with more than one pin and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "unrouted $unrouted"
close $channel

# worst paths per corner
foreach corner $corners {
  report_checks -scenes $corner -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1
  report_checks -scenes $corner -path_delay min -group_path_count 3 -digits 1
  report_checks -scenes $corner -path_group asynchronous -path_delay min_max -group_path_count 3 \
    -fields {fanout cap slew} -digits 1
  report_checks -scenes $corner -rise_from [get_ports rst_ni] -path_delay min_max -group_path_count 3 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1
}
