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
set_clock_uncertainty $clk_uncertainty [get_clocks core_clock]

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

set_input_delay  -max $input_max  -clock core_clock $input_ports
set_input_delay  -min $input_min  -clock core_clock $input_ports
set_output_delay -max $output_max -clock core_clock $output_ports
set_output_delay -min $output_min -clock core_clock $output_ports
