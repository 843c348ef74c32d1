# ============================================================================
# port_budgets_sig.tcl
# Port delay budgets of the signature matcher's units
# ============================================================================

# Read by port_budgets.tcl for the matcher's top and units. It replaces the
# classifier's block port lists and inter-unit budgets with the matcher's.
set block_inputs    {pay_valid_i pay_data_i* pay_keep_i* pay_last_i pay_tag_i*
                     evt_ready_i s_axi_*_i* s_axi_*valid_i s_axi_*ready_i}
set block_outputs   {pay_ready_o evt_valid_o evt_o* s_axi_*_o* irq_o}

# Inter-unit nets that are not plain register outputs. The credit return
# and the event statistics follow evt_ready_i through the events unit, and
# the register block adds the statistics into its 32-bit counters. The idle
# flags of the front end and the events unit leave through a few gates of
# the record FIFO flags and the credit count, and the stopped state is one
# gate of the top level after them.
array unset net_budget
array set net_budget {
  credit_ret_o  0.60  credit_ret_i  0.60
  stat_o        0.42  stat_i        0.42
  idle_o        0.40
  stopped_i     0.45
}
