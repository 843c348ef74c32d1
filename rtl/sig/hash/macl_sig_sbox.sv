// ============================================================================
// macl_sig_sbox.sv
// AES S-box as a constant table
// ============================================================================

`include "macl_assert.svh"

module macl_sig_sbox (
    input  logic [7:0] data_i,
    output logic [7:0] data_o
);

  // --------------------------------------------------------------------------
  // Table built at elaboration
  // --------------------------------------------------------------------------
  // Inverse in GF(2^8) modulo 0x11B through powers of the generator 3, then
  // the affine map. Zero maps to zero before the affine map.
  function automatic logic [255:0][7:0] sbox_table();
    logic [255:0][7:0] power;
    logic [255:0][7:0] log;
    logic [255:0][7:0] sbox;
    logic [  7:0]      x;
    logic [  7:0]      inverse;
    power = '0;
    log   = '0;
    x     = 8'h01;
    for (int i = 0; i < 255; i++) begin
      power[i] = x;
      log[x]   = 8'(i);
      x        = x ^ {x[6:0], 1'b0} ^ (x[7] ? 8'h1b : 8'h00);
    end
    for (int i = 0; i < 256; i++) begin
      inverse = (i == 0) ? 8'h00 : power[(255-int'(log[i]))%255];
      sbox[i] = inverse ^ {inverse[6:0], inverse[7]} ^ {inverse[5:0], inverse[7:6]}
              ^ {inverse[4:0], inverse[7:5]} ^ {inverse[3:0], inverse[7:4]} ^ 8'h63;
    end
    return sbox;
  endfunction

  localparam logic [255:0][7:0] Table = sbox_table();

  `MACL_ASSERT_STATIC(TableCorners_A,
                      Table[8'h00] == 8'h63 && Table[8'h01] == 8'h7c && Table[8'h53] == 8'hed)

  assign data_o = Table[data_i];

endmodule
