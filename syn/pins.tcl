# endpoints that an input pin of the synthesized block reaches outside the
# unit that owns the pin. output pins are listed too, but pass.
source [file join [file dirname [info script]] sta_load.tcl]

set owners {
  s_axi_ u_front
  m_axi_ u_mem
  apb_ u_regs
}

# the unit of a cell is its first instance name, under a generate block
proc unit_of {name} {
  set parts [split $name .]
  if {[string match gen_* [lindex $parts 0]] && [llength $parts] > 2} {
    return [lindex $parts 1]
  }
  if {[llength $parts] < 2} {
    return top
  }
  return [lindex $parts 0]
}

proc group_name {name} {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub {\$.*$} $name {} name
  return $name
}

set strays {}
set stray_units {}
set checked 0
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "clk_i" || $name eq "rst_ni"} {
    continue
  }
  set owner ""
  foreach {prefix unit} $owners {
    if {[string match $prefix* $name]} {
      set owner $unit
    }
  }
  if {$owner eq ""} {
    error "input $name has no owning unit"
  }
  incr checked
  foreach pin [get_fanout -from [get_ports $name] -endpoints_only -flat] {
    if {[$pin is_top_level_port]} {
      set unit pin
      set endpoint [get_full_name $pin]
    } else {
      set endpoint [get_full_name [$pin instance]]
      set unit [unit_of $endpoint]
    }
    if {$unit ne $owner} {
      set key [list [group_name $name] $unit [group_name $endpoint]]
      dict set strays $key $endpoint 1
      if {$unit ne "pin"} {
        dict set stray_units $key 1
      }
    }
  }
}

set channel [open $report w]
puts $channel "# pin unit endpoint endpoints"
dict for {key endpoints} $strays {
  lassign $key pin unit endpoint
  puts $channel [format "%s %s %s %d" $pin $unit $endpoint [dict size $endpoints]]
}
puts $channel "# $checked input bits, [dict size $stray_units] endpoint groups outside the owning unit"
close $channel
exit
