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

# worst slack per corner, in ps
set channel [open $report w]
foreach corner {WC BC} {
  foreach {check limit} {setup max hold min} {
    set slack [worst_slack -$limit -corner $corner]
    puts $channel "$corner $check [format %.1f $slack]"
  }
}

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
}
