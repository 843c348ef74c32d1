# ============================================================================
# constraint.sdc
# Clock and port budgets of the top and its units
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# Times are in ps, the unit of the ASAP7 standard-cell libraries. The flow
# reads the ABC target period from the clk_period line, so keep its name.
set clk_period      1876
set clk_uncertainty 40

create_clock -name core_clock -period $clk_period [get_ports clk_i]

# Port delays are budgets at the registers. They refer to a virtual clock
# that stays ideal. After clock tree synthesis the flow gives it the source
# latency of the design's register clock (syn/cts_io.tcl), so the budgets do
# not change between stages.
create_clock -name io_clock -period $clk_period
set_clock_uncertainty $clk_uncertainty [all_clocks]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# A budget is the time after the launching clock edge by which a net is
# valid at the unit boundary, as a fraction of the period. An input port
# takes it as its input delay, and an output port leaves the rest of the
# period to its receiver. Nets not listed are driven from registers.
set budget_default  0.25
set budget_min      20

# Block ports: the integrating design has 30 % of the period on each side.
# Unit ports that carry block ports under a struct name are listed too.
set block_inputs    {key_valid_i key_data_i* key_i* key_type_i* key_inner_i key_tag_i*
                     res_ready_i s_axi_*_i* s_axi_*valid_i s_axi_*ready_i}
set block_outputs   {key_ready_o res_valid_o res_o* res_tag_o* res_type_o* res_inner_o
                     res_hit_o* res_index_o* res_action_o* s_axi_*_o* irq_o}
set budget_in_block  0.30
set budget_out_block 0.70
set block_min        [expr {$clk_period * 0.05}]

# Inter-unit nets that are not plain register outputs, keyed by the port
# names on both sides.
array set net_budget {
  sport_k1_o      0.20  sport_i         0.20
  dport_k1_o      0.20  dport_i         0.20
  src_hit_o       0.75  src_hit_k1_i    0.75
  dst_hit_o       0.75  dst_hit_k1_i    0.75
  cmd_o*          0.20  cmd_i*          0.20
  cmd_valid_o     0.20  cmd_valid_i     0.20
  cmd_resp_o*     0.70  cmd_resp_i*     0.70
  chk_commit_o    0.70  commit_i        0.70
  slot_req_o      0.40  slot_req_i      0.40
  forced_bubble_o 0.70
  bounds_wr_o*    0.70  shadow_wr_i*    0.70
  rb_release_o    0.70  rb_release_i    0.70
}

set clock_ports  [get_ports clk_i]
set design       [current_design]

proc port_budget {name direction} {
  global net_budget budget_default block_inputs block_outputs design
  global budget_in_block budget_out_block
  if {$design eq "macl_top"} {
    return [expr {$direction eq "input" ? $budget_in_block : $budget_out_block}]
  }
  foreach pattern [array names net_budget] {
    if {[string match $pattern $name]} {
      return $net_budget($pattern)
    }
  }
  # A block port that is also an inter-unit net keeps the tighter budget
  if {$name eq "res_valid_o" || $name eq "res_valid_i"} {
    return $budget_default
  }
  set patterns [expr {$direction eq "input" ? $block_inputs : $block_outputs}]
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return [expr {$direction eq "input" ? $budget_in_block : $budget_out_block}]
    }
  }
  return $budget_default
}

proc is_block_port {name direction} {
  global block_inputs block_outputs design
  if {$design eq "macl_top"} {
    return 1
  }
  set patterns [expr {$direction eq "input" ? $block_inputs : $block_outputs}]
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

foreach port [get_ports -quiet [delete_from_list [all_inputs] $clock_ports]] {
  set name   [get_name $port]
  set budget [port_budget $name input]
  set min    [expr {[is_block_port $name input] ? $block_min : $budget_min}]
  set_input_delay -max [expr {$clk_period * $budget}] -clock io_clock $port
  set_input_delay -min $min -clock io_clock $port
}

foreach port [get_ports -quiet [all_outputs]] {
  set name   [get_name $port]
  set budget [port_budget $name output]
  set min    [expr {[is_block_port $name output] ? $block_min : -$budget_min}]
  set_output_delay -max [expr {$clk_period * (1.0 - $budget)}] -clock io_clock $port
  set_output_delay -min $min -clock io_clock $port
}
