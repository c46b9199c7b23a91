# port paths of one synthesized unit that miss their budget
source [file join [file dirname [info script]] sta_load.tcl]
read_sdc $::env(STA_SDC)
source [file join [file dirname [info script]] reset_checks.tcl]

# ports with a split of their own
set split_names {}
dict for {path units} $port_splits {
  if {[dict exists $units $top]} {
    foreach {direction share names} [dict get $units $top] {
      foreach name $names {
        foreach port [get_ports $name] {
          dict set split_names [get_full_name $port] $path
        }
      }
    }
  }
}

proc split_ports {ports split} {
  set chosen {}
  foreach port $ports {
    if {[split_port [get_full_name $port]] == $split} {
      lappend chosen $port
    }
  }
  return $chosen
}

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set outputs [all_outputs]

# bits of a bus and of a register group are one line
proc group_name {pin} {
  set cell [$pin instance]
  if {$cell ne "NULL" && [$cell is_leaf]} {
    set name [get_full_name $cell]
  } else {
    set name [get_full_name $pin]
  }
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub {\$.*$} $name {} name
  return $name
}

proc split_port {name} {
  global split_names
  regsub {\[[0-9]+\]$} $name {} bus
  return [expr {[dict exists $split_names $name] || [dict exists $split_names $bus]}]
}

proc plain_port {pin} {
  return [expr {[$pin is_top_level_port] && ![split_port [get_full_name $pin]]}]
}

# worst path to each endpoint, from the given start set or to the given end set
proc failing_paths {kind args} {
  global misses
  set ends [find_timing_paths {*}$args -path_delay max -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0]
  foreach end $ends {
    set slack [expr {[$end slack] * 1e12}]
    if {$slack >= 0} {
      continue
    }
    set path [[$end path] start_path]
    set path_kind $kind
    if {[plain_port [$path pin]] || [plain_port [$end pin]]} {
      set path_kind unlisted
    }
    set key [list $path_kind [group_name [$path pin]] [group_name [$end pin]]]
    set endpoint [get_full_name [$end pin]]
    if {[dict exists $misses $key]} {
      lassign [dict get $misses $key] worst endpoints
      set slack [expr {min($worst, $slack)}]
      dict set endpoints $endpoint 1
    } else {
      set endpoints [dict create $endpoint 1]
    }
    dict set misses $key [list $slack $endpoints]
  }
}

set misses {}
set plain_inputs [split_ports $inputs 0]
set plain_outputs [split_ports $outputs 0]
set listed_inputs [split_ports $inputs 1]
set listed_outputs [split_ports $outputs 1]
if {[llength $plain_inputs] > 0} {
  failing_paths unlisted -from $plain_inputs
}
if {[llength $plain_outputs] > 0} {
  failing_paths unlisted -to $plain_outputs
}
if {[llength $listed_inputs] > 0} {
  failing_paths listed -from $listed_inputs
}
if {[llength $listed_outputs] > 0} {
  failing_paths listed -to $listed_outputs
}

# worst slack on each side of a split, met or not, to size the shares
set splits {}
dict for {path units} $port_splits {
  if {[dict exists $units $top]} {
    foreach {direction share names} [dict get $units $top] {
      set ports {}
      foreach name $names {
        lappend ports {*}[get_ports $name]
      }
      set side [expr {$direction eq "input" ? "-from" : "-to"}]
      set end [lindex [find_timing_paths $side $ports -path_delay max -group_path_count 1 \
        -endpoint_path_count 1] 0]
      if {$end eq ""} {
        error "no timed path on the $direction side of $path"
      }
      set start [[$end path] start_path]
      lappend splits [format "%s split %.0f %s:%s %s %s" $top [expr {[$end slack] * 1e12}] \
        $path $direction [group_name [$start pin]] [group_name [$end pin]]]
    }
  }
}

# one line a start and end group, worst slack first
set lines {}
dict for {key value} $misses {
  lassign $key kind start finish
  lassign $value worst endpoints
  lappend lines [list $worst $kind $start $finish [dict size $endpoints]]
}
set channel [open $report w]
puts $channel "# unit kind slack_ps start end endpoints"
foreach line [lsort -real -index 0 $lines] {
  lassign $line worst kind start finish count
  puts $channel [format "%s %s %.0f %s %s %d" $top $kind $worst $start $finish $count]
}
foreach line $splits {
  puts $channel $line
}

# release of rst_ni, met or not; removal and hold are not among the misses
set release [release_slacks]
foreach check {recovery removal release_setup release_hold} {
  puts $channel [format "%s reset %s %s %d %d" $top [slack_ps [dict get $release $check]] $check \
    [dict get $release reset_pins] [dict get $release async_pins]]
}
puts $channel "# end of $top"
close $channel
exit
