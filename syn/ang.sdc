# one clock for both axi ports and the register port
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk_i]

# port delays refer to a virtual copy of the clock. the layout gives it the
# insertion delay of the tree, so that a port path sees neighbours clocked
# like the registers inside the block instead of an ideal edge.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk clk_ports}]

# synthesis answers with a design object, the router with its name
set design [current_design]
if {![string match ang_* $design]} {
  set design [get_name $design]
}
if {![string match ang_* $design]} {
  error "no design name from current_design: $design"
}

# share of the period used outside the design on a port path. ang_mcache is
# laid out alone only on the way to ang_tree, whose layout times its ports flat,
# so it keeps the share of the block.
set pin_share 0.30
set unit_share 0.50
set inner_units {ang_mcache}

# unit ports that are pins of the block
set block_pins {
  ang_front {
    s_aw_valid_i s_aw_ready_o s_aw_i s_w_valid_i s_w_ready_o s_w_i
    s_b_valid_o s_b_ready_i s_b_o s_ar_valid_i s_ar_ready_o s_ar_i
    s_r_valid_o s_r_ready_i s_r_o s_r_poison_o
  }
  ang_mem {
    m_aw_valid_o m_aw_ready_i m_aw_o m_w_valid_o m_w_ready_i m_w_o
    m_b_valid_i m_b_ready_o m_b_i m_ar_valid_o m_ar_ready_i m_ar_o
    m_r_valid_i m_r_ready_o m_r_i
  }
  ang_regs {
    psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i
    prdata_o pready_o pslverr_o irq_o
  }
}

# paths across units that no register breaks, as unit, ports and the share
# of the period used outside the unit on that side. the shares of one path
# add up to a period. read data starts at the ports of the read beat.
set port_splits {
  read_beat {
    ang_mem {
      output 0.80 {data_rd_rsp_valid_o data_rd_rsp_o reenc_rd_rsp_valid_o reenc_rd_rsp_o}
    }
    ang_tracker {
      input 0.20 {data_rd_rsp_valid_i data_rd_rsp_i reenc_rd_rsp_valid_i reenc_rd_rsp_i}
      output 0.25 {lane_issue_valid_o lane_issue_o}
    }
    ang_aes {
      input 0.75 {lane_issue_valid_i lane_issue_i}
    }
  }
  read_data {
    ang_tracker {
      output 0.70 {lane_payload_o}
    }
    ang_aes {
      input 0.30 {lane_payload_i}
    }
  }
  last_round {
    ang_aes {
      output 0.38 {lane_result_valid_o lane_result_o}
    }
    ang_tracker {
      input 0.62 {lane_result_valid_i lane_result_i}
      output 0.18 {prot_r_valid_o prot_r_o}
    }
    ang_front {
      input 0.82 {prot_r_valid_i prot_r_i}
    }
  }
  line_intake {
    ang_front {
      output 0.60 {rd_line_valid_o rd_line_o}
      input 0.68 {wr_beat_ready_i}
    }
    ang_tracker {
      input 0.40 {
        rd_line_valid_i rd_line_i walk_req_valid_i walk_req_i cmd_req_valid_i cmd_req_i
        sweep_req_valid_i sweep_req_i
      }
      output 0.32 {wr_beat_ready_o sweep_req_ready_o walk_req_ready_o cmd_req_ready_o}
    }
    ang_reenc {
      output 0.60 {sweep_req_valid_o sweep_req_o}
      input 0.68 {sweep_req_ready_i}
    }
    ang_policy {
      output 0.60 {walk_req_valid_o walk_req_o}
      input 0.68 {walk_req_ready_i}
    }
    ang_regs {
      output 0.60 {cmd_req_valid_o cmd_req_o}
      input 0.68 {cmd_req_ready_i}
    }
  }
  write_response {
    ang_mem {
      output 0.85 {
        data_wr_rsp_valid_o data_wr_rsp_o reenc_wr_rsp_valid_o reenc_wr_rsp_o meta_wr_rsp_valid_o
        meta_wr_rsp_o
      }
      input 0.30 {data_wr_rsp_ready_i reenc_wr_rsp_ready_i}
    }
    ang_tracker {
      input 0.15 {
        data_wr_rsp_valid_i data_wr_rsp_i reenc_wr_rsp_valid_i reenc_wr_rsp_i meta_wr_rsp_valid_i
        meta_wr_rsp_i
      }
      output 0.70 {data_wr_rsp_ready_o reenc_wr_rsp_ready_o meta_wr_rsp_ready_o}
    }
  }
  pad_request {
    ang_tracker {
      output 0.60 {pad_req_valid_o pad_req_o}
      input 0.67 {pad_req_ready_i}
    }
    ang_tree {
      output 0.60 {pad_req_valid_o pad_req_o}
      input 0.67 {pad_req_ready_i}
    }
    ang_aes {
      input 0.40 {pad_req_valid_i pad_req_i}
      output 0.33 {pad_req_ready_o}
    }
  }
  memory_request {
    ang_front {
      output 0.55 {byp_ar_valid_o byp_aw_valid_o byp_w_valid_o}
      input 0.60 {byp_ar_ready_i byp_aw_ready_i byp_w_ready_i}
    }
    ang_tracker {
      output 0.55 {
        data_rd_req_valid_o data_wr_req_valid_o reenc_rd_req_valid_o reenc_wr_req_valid_o
        meta_rd_req_valid_o meta_wr_req_valid_o
      }
      input 0.60 {
        data_rd_req_ready_i data_wr_req_ready_i reenc_rd_req_ready_i reenc_wr_req_ready_i
        meta_rd_req_ready_i meta_wr_req_ready_i
      }
    }
    ang_tree {
      output 0.55 {meta_rd_req_valid_o meta_wr_req_valid_o}
      input 0.60 {meta_rd_req_ready_i meta_wr_req_ready_i}
    }
    ang_mem {
      input 0.45 {
        byp_ar_valid_i byp_aw_valid_i byp_w_valid_i data_rd_req_valid_i data_wr_req_valid_i
        meta_rd_req_valid_i meta_wr_req_valid_i reenc_rd_req_valid_i reenc_wr_req_valid_i
      }
      output 0.40 {
        byp_ar_ready_o byp_aw_ready_o byp_w_ready_o data_rd_req_ready_o data_wr_req_ready_o
        meta_rd_req_ready_o meta_wr_req_ready_o reenc_rd_req_ready_o reenc_wr_req_ready_o
      }
    }
  }
  configuration {
    ang_regs {
      output 0.82 {cfg_o init_hold_valid_o init_hold_page_o}
    }
    ang_tracker {
      input 0.18 {cfg_i init_hold_valid_i init_hold_page_i}
    }
    ang_front {
      input 0.18 {cfg_i}
    }
    ang_policy {
      input 0.18 {cfg_i}
    }
    ang_mem {
      input 0.18 {cfg_i}
    }
    ang_tree {
      input 0.18 {cfg_i}
    }
    ang_reenc {
      input 0.18 {cfg_i}
    }
  }
  integrity_key {
    ang_regs {
      output 0.80 {integrity_key_valid_o integrity_key_o}
    }
    ang_aes {
      input 0.20 {integrity_key_valid_i integrity_key_i}
    }
  }
  policy_request {
    ang_tracker {
      output 0.40 {pol_req_valid_o pol_req_o}
    }
    ang_policy {
      input 0.60 {req_valid_i req_i}
    }
  }
}

# ports named here must exist, so that a renamed port does not fall back to
# the share of an ordinary one
proc design_ports {names direction} {
  set ports {}
  foreach name $names {
    set found [get_ports -quiet $name]
    if {[llength $found] == 0} {
      error "no port $name"
    }
    foreach port $found {
      if {$direction eq "any" || [get_property $port direction] eq $direction} {
        lappend ports $port
      } else {
        error "port $name is no $direction"
      }
    }
  }
  return $ports
}

proc ports_of_direction {ports direction} {
  set chosen {}
  foreach port $ports {
    if {[get_property $port direction] eq $direction} {
      lappend chosen $port
    }
  }
  return $chosen
}

proc port_delays {ports direction share} {
  global clock_period
  if {$direction eq "input"} {
    set_input_delay -max [expr {$clock_period * $share}] -clock clk_ports $ports
  } else {
    set_output_delay -max [expr {$clock_period * $share}] -clock clk_ports $ports
  }
}

# every port other than the clock
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set share $unit_share
if {$design eq "ang_top" || $design in $inner_units} {
  set share $pin_share
}
port_delays $non_clock_inputs input $share
port_delays [all_outputs] output $share
set_input_delay -min [expr {$clock_period * 0.05}] -clock clk_ports $non_clock_inputs
set_output_delay -min [expr {$clock_period * 0.05}] -clock clk_ports [all_outputs]

# pins of the block inside their unit
if {[dict exists $block_pins $design]} {
  set pins [design_ports [dict get $block_pins $design] any]
  port_delays [ports_of_direction $pins input] input $pin_share
  port_delays [ports_of_direction $pins output] output $pin_share
}

# rst_ni reaches every unit straight from the pin of the block
port_delays [get_ports rst_ni] input $pin_share

# listed paths
dict for {path units} $port_splits {
  if {[dict exists $units $design]} {
    foreach {direction split names} [dict get $units $design] {
      port_delays [design_ports $names $direction] $direction $split
    }
  }
}

# rst_ni is asserted asynchronously but released on a clock edge by the
# synchronizer outside the block. only the assertion is false, so the release
# keeps the port delays above and is timed as recovery and removal at every
# reset pin and as setup and hold where the reset gates a ready.
set_false_path -fall_from [get_ports rst_ni]

set_load 2.0 [all_outputs]
