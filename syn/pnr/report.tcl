set results $::env(PNR_RESULTS)
set report $::env(PNR_REPORT)

define_corners WC BC
foreach liberty $::env(PNR_WC_LIBS) {
  read_liberty -corner WC $liberty
}
foreach liberty $::env(PNR_BC_LIBS) {
  read_liberty -corner BC $liberty
}

read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

source [file join [file dirname [info script]] .. reset_checks.tcl]

# worst slack per corner and kind of check, in ps
set channel [open $report w]
foreach corner {WC BC} {
  set slacks [release_slacks -corner $corner]
  foreach check {setup hold recovery removal release_setup release_hold} {
    puts $channel "$corner $check [slack_ps [dict get $slacks $check]]"
  }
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
foreach corner {WC BC} {
  report_checks -corner $corner -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1
  report_checks -corner $corner -path_delay min -group_path_count 3 -digits 1
  report_checks -corner $corner -path_group asynchronous -path_delay min_max -group_path_count 3 \
    -fields {fanout cap slew} -digits 1
  report_checks -corner $corner -rise_from [get_ports rst_ni] -path_delay min_max -group_path_count 3 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1
}
