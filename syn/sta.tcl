# static timing of a synthesized netlist at one corner
source [file join [file dirname [info script]] sta_load.tcl]
read_sdc $::env(STA_SDC)
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded > $report
report_checks -path_delay min -group_path_count 2 >> $report
set setup_wns [format %.0f [expr {[sta::worst_slack_cmd max] * 1e12}]]
set hold_wns [format %.0f [expr {[sta::worst_slack_cmd min] * 1e12}]]
set channel [open $report a]
puts $channel "setup worst slack: $setup_wns ps"
puts $channel "hold worst slack: $hold_wns ps"
puts $channel "setup total negative slack: [format %.0f [expr {[sta::total_negative_slack_cmd max] * 1e12}]] ps"
close $channel
puts "setup worst slack: $setup_wns ps"
puts "hold worst slack: $hold_wns ps"
exit
