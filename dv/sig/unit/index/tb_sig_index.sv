// ============================================================================
// tb_sig_index.sv
// Unit testbench of the index, shipped and formal sizes
// ============================================================================

`define TB_SIG_LOOKUP_HARNESS tb_sig_index_harness

module tb_sig_index;

  `include "tb_sig_lookup_top.svh"

endmodule
