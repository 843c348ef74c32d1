`verilator_config
// ============================================================================
// coverage.vlt
// Line and branch points in the shipped RTL only
// ============================================================================

// Testbenches, models and the standard library carry no line or branch
// points. This keeps the coverage build small; user cover points stay.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/models/*"
coverage_off -file "*verilated_std.sv"
