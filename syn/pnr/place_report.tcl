# worst slack of the port paths of a globally placed unit at one corner, with
# wires estimated from the placement and clocks still ideal
foreach liberty $::env(PNR_LIBS) {
  read_liberty $liberty
}
read_db $::env(PNR_RESULTS)/3_3_place_gp.odb
read_sdc $::env(PNR_RESULTS)/2_floorplan.sdc
source $::env(PNR_RC)
estimate_parasitics -placement

# one line for each port, by its name without the bit index
set directions [dict create]
foreach port [all_inputs] {
  regsub {\[\d+\]$} [get_full_name $port] {} name
  dict set directions $name input
}
foreach port [all_outputs] {
  regsub {\[\d+\]$} [get_full_name $port] {} name
  dict set directions $name output
}

set lines {}
dict for {name direction} $directions {
  set ports [get_ports -regexp "${name}(\\\[\[0-9\]+\\\])?"]
  if {$direction eq "input"} {
    set paths [find_timing_paths -from $ports -path_delay max]
  } else {
    set paths [find_timing_paths -to $ports -path_delay max]
  }
  if {[llength $paths] == 0} {
    continue
  }
  set path [lindex $paths 0]
  lappend lines [list [expr {[$path slack] * 1e12}] $name $direction \
    [get_full_name [$path startpoint]] [get_full_name [$path endpoint]]]
}

set channel [open $::env(PNR_REPORT) w]
puts $channel [format "setup %.1f" [expr {[sta::worst_slack_cmd max] * 1e12}]]
puts $channel [format "total %.0f" [expr {[sta::total_negative_slack_cmd max] * 1e12}]]
foreach line [lsort -real -index 0 $lines] {
  lassign $line slack name direction start end
  puts $channel [format "%-24s %-6s %8.1f  %s -> %s" $name $direction $slack $start $end]
}
close $channel
exit
