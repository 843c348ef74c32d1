# ============================================================================
# port_budgets.tcl
# Port delay budgets of the top and its units
# ============================================================================

# ----------------------------------------------------------------------------
# Budgets
# ----------------------------------------------------------------------------
# A budget is the time after the launching clock edge by which a net is
# valid at the unit boundary, as a fraction of the period. An input port
# takes it as its input delay, and an output port leaves the rest of the
# period to its receiver. Nets not listed are driven from registers.
set budget_default  0.25
set budget_min      20

# Between units the receiver assumes 50 ps more than the driver's budget,
# which leaves that much of every period for the wires and clock skew of the
# top level.
set budget_wire     50

# Block ports: the integrating design has 30 % of the period on each side.
# Unit ports that carry block ports under a struct name are listed too.
set block_inputs    {key_valid_i key_data_i* key_i* key_type_i* key_inner_i key_tag_i*
                     res_ready_i s_axi_*_i* s_axi_*valid_i s_axi_*ready_i}
set block_outputs   {key_ready_o res_valid_o res_o* res_tag_o* res_type_o* res_inner_o
                     res_hit_o* res_index_o* res_action_o* s_axi_*_o* irq_o}
set budget_in_block  0.30
set budget_out_block 0.70
set budget_min_block 0.05

# Inter-unit nets that are not plain register outputs, keyed by the port
# names on both sides. Bus and struct ports match by the name without the
# bit index.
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
  rdata_t1_o      0.35  rdata_t1_i      0.35
  rb_release_o    0.70  rb_release_i    0.70
}

# The signature matcher's units have block ports and inter-unit nets of
# their own
if {![catch {current_design} design] && [string match macl_sig_* $design]} {
  source [file join [file dirname [info script]] port_budgets_sig.tcl]
}

proc is_block_port {name direction} {
  global block_inputs block_outputs
  set design [current_design]
  regsub {\[.*$} $name {} name
  if {$design in {macl_top macl_sig_top}} {
    return 1
  }
  # A block port that is also an inter-unit net keeps the inter-unit budget
  if {$name in {res_valid_o res_valid_i}} {
    return 0
  }
  set patterns [expr {$direction eq "input" ? $block_inputs : $block_outputs}]
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

proc port_budget {name direction} {
  global net_budget budget_default budget_in_block budget_out_block
  regsub {\[.*$} $name {} name
  if {[is_block_port $name $direction]} {
    return [expr {$direction eq "input" ? $budget_in_block : $budget_out_block}]
  }
  foreach pattern [array names net_budget] {
    if {[string match $pattern $name]} {
      return $net_budget($pattern)
    }
  }
  return $budget_default
}

# Every data port gets a maximum and a minimum delay. The arguments name the
# clock the delays refer to.
proc macl_port_delays {args} {
  global budget_min budget_min_block budget_wire
  set period    [get_property [get_clocks core_clock] period]
  set block_min [expr {$period * $budget_min_block}]
  set inputs    [delete_from_list [all_inputs] [get_ports clk_i]]

  foreach port [get_ports -quiet $inputs] {
    set name   [get_name $port]
    set budget [port_budget $name input]
    set block  [is_block_port $name input]
    set wire   [expr {$block ? 0 : $budget_wire}]
    set min    [expr {$block ? $block_min : $budget_min}]
    set_input_delay -max [expr {$period * $budget + $wire}] {*}$args $port
    set_input_delay -min $min {*}$args $port
  }

  foreach port [get_ports -quiet [all_outputs]] {
    set name   [get_name $port]
    set budget [port_budget $name output]
    set min    [expr {[is_block_port $name output] ? $block_min : -$budget_min}]
    set_output_delay -max [expr {$period * (1.0 - $budget)}] {*}$args $port
    set_output_delay -min $min {*}$args $port
  }
}
