# The detailed route left a few dozen violations between wires at the pin
# edges of the register files and their power bars, and stopped because the
# count no longer fell. Routing the faulty nets again from scratch, with
# another seed, clears them, so their wires are removed and the router is
# called again. It keeps every other wire as it is.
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
