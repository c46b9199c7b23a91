# worst slack of each kind of check, and of the paths on which the release of
# rst_ni is logic
proc slack_ps {slack} {
  if {$slack eq ""} {
    return none
  }
  return [format %.1f [expr {$slack * 1e12}]]
}

proc worse {current slack} {
  if {$current eq "" || $slack < $current} {
    return $slack
  }
  return $current
}

proc release_slacks {args} {
  set slacks [dict create setup {} hold {} recovery {} removal {} release_setup {} release_hold {}]
  foreach {delay plain async release} {max setup recovery release_setup min hold removal release_hold} {
    foreach end [find_timing_paths {*}$args -path_delay $delay -group_path_count 1 -endpoint_path_count 1] {
      set role [$end check_role]
      set kind [expr {$role in {recovery removal} ? $async : $plain}]
      dict set slacks $kind [worse [dict get $slacks $kind] [$end slack]]
    }
    foreach end [find_timing_paths {*}$args -rise_from [get_ports rst_ni] -path_delay $delay \
        -group_path_count 100000 -endpoint_path_count 1] {
      if {[$end check_role] ni {recovery removal}} {
        dict set slacks $release [worse [dict get $slacks $release] [$end slack]]
      }
    }
  }

  # every reset pin that rst_ni reaches must be timed; the others are tied off
  set async_pins {}
  foreach pin [all_registers -async_pins] {
    dict set async_pins [get_full_name $pin] 1
  }
  set reached 0
  foreach pin [get_fanout -from [get_ports rst_ni] -endpoints_only -flat] {
    if {[dict exists $async_pins [get_full_name $pin]]} {
      incr reached
    }
  }
  set timed 0
  foreach end [find_timing_paths {*}$args -path_group asynchronous -path_delay max \
      -group_path_count 1000000 -endpoint_path_count 1] {
    incr timed
  }
  dict set slacks reset_pins $timed
  dict set slacks async_pins $reached
  return $slacks
}

proc release_misses {slacks} {
  set missed {}
  foreach kind {recovery removal release_setup release_hold} {
    set slack [dict get $slacks $kind]
    if {$kind in {recovery removal} && $slack eq ""} {
      lappend missed "no $kind check"
    } elseif {$slack ne "" && $slack < 0} {
      lappend missed "$kind [slack_ps $slack] ps"
    }
  }
  if {[dict get $slacks reset_pins] != [dict get $slacks async_pins]} {
    lappend missed "[dict get $slacks reset_pins] of [dict get $slacks async_pins] reset pins timed"
  }
  return $missed
}
