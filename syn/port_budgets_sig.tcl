# ============================================================================
# port_budgets_sig.tcl
# Port delay budgets of the signature matcher's units
# ============================================================================

# Read by port_budgets.tcl for the matcher's top and units. It replaces the
# classifier's block port lists and inter-unit budgets with the matcher's.
set block_inputs    {pay_valid_i pay_data_i* pay_keep_i* pay_last_i pay_tag_i*
                     evt_ready_i s_axi_*_i* s_axi_*valid_i s_axi_*ready_i}
set block_outputs   {pay_ready_o evt_valid_o evt_o* s_axi_*_o* irq_o}

array unset net_budget
array set net_budget {}
