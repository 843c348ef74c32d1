# ============================================================================
# constraint.sdc
# Core clock and port delays of Motala-ACL
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# Times are in ps, the unit of the ASAP7 standard-cell libraries. The flow
# reads the ABC target period from the clk_period line, so keep its name.
set clk_period      1876
set clk_uncertainty 40

create_clock -name core_clock -period $clk_period [get_ports clk_i]

# Port delays are budgets at the registers, so they refer to a virtual clock
# that arrives with the insertion delay of the block's clock tree. The
# integrating design balances its tree to that delay at clk_i. Before clock
# tree synthesis the same delay is the ideal latency of core_clock, so the
# port budgets do not change between stages.
set clk_insertion   400

create_clock -name io_clock -period $clk_period
set_clock_latency -source $clk_insertion [get_clocks io_clock]
set_clock_latency $clk_insertion [get_clocks core_clock]
set_clock_uncertainty $clk_uncertainty [all_clocks]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
set input_max       [expr {$clk_period * 0.30}]
set input_min       [expr {$clk_period * 0.05}]
set output_max      [expr {$clk_period * 0.30}]
set output_min      [expr {$clk_period * 0.05}]

set clock_ports     [get_ports clk_i]
set input_ports     [delete_from_list [all_inputs] $clock_ports]
set output_ports    [all_outputs]

set_input_delay  -max $input_max  -clock io_clock $input_ports
set_input_delay  -min $input_min  -clock io_clock $input_ports
set_output_delay -max $output_max -clock io_clock $output_ports
set_output_delay -min $output_min -clock io_clock $output_ports
