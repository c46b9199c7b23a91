# static timing of a synthesized netlist at one corner
source [file join [file dirname [info script]] sta_load.tcl]
read_sdc $::env(STA_SDC)
source [file join [file dirname [info script]] reset_checks.tcl]

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded > $report
report_checks -path_delay min -group_path_count 2 >> $report
report_checks -path_group asynchronous -path_delay min_max -group_path_count 2 >> $report
report_checks -rise_from [get_ports rst_ni] -path_delay min_max -group_path_count 2 \
  -endpoint_path_count 1 >> $report

set slacks [release_slacks]
set lines [list \
  "setup worst slack: [slack_ps [dict get $slacks setup]] ps" \
  "hold worst slack: [slack_ps [dict get $slacks hold]] ps" \
  "recovery worst slack: [slack_ps [dict get $slacks recovery]] ps" \
  "removal worst slack: [slack_ps [dict get $slacks removal]] ps" \
  "reset release setup worst slack: [slack_ps [dict get $slacks release_setup]] ps" \
  "reset release hold worst slack: [slack_ps [dict get $slacks release_hold]] ps" \
  "reset pins timed: [dict get $slacks reset_pins] of [dict get $slacks async_pins]"]
set channel [open $report a]
foreach line $lines {
  puts $channel $line
}
puts $channel "setup total negative slack: [format %.0f [expr {[sta::total_negative_slack_cmd max] * 1e12}]] ps"
close $channel
foreach line $lines {
  puts $line
}

# a release that misses is a failure, not a figure to read
set missed [release_misses $slacks]
if {[llength $missed] > 0} {
  puts "reset release missed: [join $missed {, }]"
  exit 1
}
exit
