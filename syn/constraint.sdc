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

# Port delays are budgets at the registers. Until the clock tree is built
# they refer to an ideal virtual clock, afterwards to the clock at one
# register of the design (syn/cts_io.tcl), so the budgets do not change
# between stages.
create_clock -name io_clock -period $clk_period
set_clock_uncertainty $clk_uncertainty [all_clocks]

source [file join [file dirname $::env(SDC_FILE)] port_budgets.tcl]
macl_port_delays -clock io_clock

