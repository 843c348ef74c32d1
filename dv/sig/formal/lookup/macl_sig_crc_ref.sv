// ============================================================================
// macl_sig_crc_ref.sv
// Reference CRC-32 of a fixed-length key, affine form
// ============================================================================

module macl_sig_crc_ref
  import macl_sig_lookup_ref_pkg::*;
#(
    parameter int unsigned        KeyBytes = 4,
    parameter logic        [31:0] Poly     = CRC_A_POLY
) (
    input  logic [KeyBytes-1:0][7:0] data_i,
    output logic [        31:0]      crc_o
);

  localparam int unsigned KeyBits = 8 * KeyBytes;

  // The CRC is affine over GF(2). Column p is the bitwise CRC of the message
  // with only bit p set, less the CRC of the all-zero message, so a solver
  // meets XOR trees rather than the long bitwise recurrence, which it cannot
  // match against the unit's trees in useful time.
  function automatic logic [31:0][KeyBits-1:0] crc_columns();
    logic [31:0][KeyBits-1:0] columns;
    logic [31:0]              column;
    key_t                     unit;
    for (int unsigned p = 0; p < KeyBits; p++) begin
      unit           = '0;
      unit[p/8][p%8] = 1'b1;
      column         = ref_crc(unit, KeyBytes, Poly) ^ ref_crc('0, KeyBytes, Poly);
      for (int unsigned b = 0; b < 32; b++) begin
        columns[b][p] = column[b];
      end
    end
    return columns;
  endfunction

  localparam logic [31:0][KeyBits-1:0] Columns = crc_columns();
  localparam logic [31:0] ZeroCrc = ref_crc('0, KeyBytes, Poly);

  for (genvar b = 0; b < 32; b++) begin : g_bit
    assign crc_o[b] = ^(Columns[b] & data_i) ^ ZeroCrc[b];
  end

endmodule
