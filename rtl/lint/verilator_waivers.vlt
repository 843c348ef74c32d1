// ============================================================================
// rtl/lint/verilator_waivers.vlt
// Lint waivers, each with its reason
// ============================================================================
`verilator_config

// Assertion macros disable on the asynchronous reset net, which Verilator
// reports as a synchronous use of an asynchronous net.
lint_off -rule SYNCASYNCNET

// Package constants also serve reduced builds and the register header.
lint_off -rule UNUSEDPARAM -file "*/macl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/macl_sig_pkg.sv"

// The level range check of a FIFO whose depth is one less than a power of two
// compares against the largest value of its level counter.
lint_off -rule CMPCONST -file "*/macl_fifo.sv" -match "*Comparison is constant*"

// The delay line checks its output against its input Depth cycles back. The
// signature matcher's beat context waits 12 cycles, and the cost of that look
// back falls on simulation only.
lint_off -rule TICKCOUNT -file "*/macl_delay.sv"
