// ============================================================================
// macl_sig_gf_inverse.sv
// First half of the S-box: tower-field inverse
// ============================================================================

`include "macl_assert.svh"

module macl_sig_gf_inverse
  import macl_sig_gf_pkg::*;
(
    input  logic [7:0] data_i,
    output logic [7:0] data_o
);

  // The output stays in the tower basis; from_tower finishes the S-box
  `MACL_ASSERT_STATIC(HalvesMakeSbox_A, from_tower(tower_inverse(8'h53)) == 8'hed)

  assign data_o = tower_inverse(data_i);

endmodule
