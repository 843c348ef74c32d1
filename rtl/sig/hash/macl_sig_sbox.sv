// ============================================================================
// macl_sig_sbox.sv
// AES S-box through a composite-field inverse
// ============================================================================

`include "macl_assert.svh"

module macl_sig_sbox
  import macl_sig_gf_pkg::*;
(
    input  logic [7:0] data_i,
    output logic [7:0] data_o
);

  // FIPS 197 values at elaboration
  localparam logic [3:0][7:0] Corners = {
    substitute(8'h00), substitute(8'h01), substitute(8'h53), substitute(8'hff)
  };

  `MACL_ASSERT_STATIC(SboxCorners_A, Corners == {8'h63, 8'h7c, 8'hed, 8'h16})

  assign data_o = substitute(data_i);

endmodule
