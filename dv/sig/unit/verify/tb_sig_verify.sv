// ============================================================================
// tb_sig_verify.sv
// Unit testbench of the verify unit, shipped and formal sizes
// ============================================================================

`define TB_SIG_LOOKUP_HARNESS tb_sig_verify_harness

module tb_sig_verify;

  `include "tb_sig_lookup_top.svh"

endmodule
