`verilator_config
// ============================================================================
// coverage_top.vlt
// Column-decode functions uncounted in the top-level benches
// ============================================================================

// The column-decode functions of the update package hold most of the
// counters of a top-level build and more than double its compile time. The
// engine benches reach every line of that file, so the top-level benches
// leave it out.
coverage_off -file "*rtl/update/macl_update_pkg.sv"
