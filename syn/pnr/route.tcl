# Hold is repaired once more on the extracted wires of the detailed route, at
# both corners, because the repairs before it see estimated wires, and the
# tracker once routed with 19 ends into the tag queue's tiles below zero at
# BC (-4.6 ps). An end that misses hold may give up setup slack, because a
# hold miss fails at any clock. The nets that the repair changes lose their
# wires and are routed again.
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)

# the timer sees the extracted wires only once they pass through a file
set routed_spef $::env(RESULTS_DIR)/5_2_route_extracted.spef
write_spef $routed_spef
read_spef $routed_spef
file delete $routed_spef

global_route -start_incremental
repair_timing -hold -hold_margin $::env(ROUTE_HOLD_MARGIN) -allow_setup_violations -verbose
detailed_placement
global_route -end_incremental
detailed_route {*}$::all_args

# The detailed route of the tracker once left a few dozen violations at the
# pin edges of the register files and stopped because the count no longer
# fell. Routing the faulty nets again from scratch, with another seed, cleared
# them, so the wires of every net in the violation report are removed and the
# router is called again, for up to three rounds. It keeps every other wire.
proc faulty_nets {report} {
  if {![file exists $report]} {
    error "no violation report $report"
  }
  set names {}
  set channel [open $report]
  while {[gets $channel line] >= 0} {
    foreach {match name} [regexp -all -inline {net:(\S+)} $line] {
      if {$name ni {VDD VSS}} {
        lappend names $name
      }
    }
  }
  close $channel
  return [lsort -unique $names]
}

set violation_report $::env(REPORTS_DIR)/5_route_drc.rpt
set block [ord::get_db_block]
for {set round 1} {$round <= 3} {incr round} {
  set names [faulty_nets $violation_report]
  if {![llength $names]} {
    break
  }
  puts "route again, round $round, [llength $names] nets"
  file copy -force $violation_report [file rootname $violation_report]_before_round$round.rpt
  foreach name $names {
    set net [$block findNet $name]
    if {$net eq "NULL"} {
      error "no net $name of the violation report"
    }
    set wire [$net getWire]
    if {$wire ne "NULL"} {
      odb::dbWire_destroy $wire
    }
  }
  detailed_route {*}$::all_args -or_seed $round
}
