// ============================================================================
// macl_sig_crc.sv
// Fixed-length reflected CRC-32 as XOR trees
// ============================================================================

`include "macl_assert.svh"

module macl_sig_crc #(
    parameter int unsigned        KeyBytes = 4,
    parameter logic        [31:0] Poly     = 32'hEDB88320
) (
    input  logic [KeyBytes-1:0][7:0] data_i,
    output logic [        31:0]      crc_o
);

  localparam int unsigned KeyBits = 8 * KeyBytes;

  `MACL_ASSERT_STATIC(KeyBytesAtLeastOne_A, KeyBytes >= 1)
  `MACL_ASSERT_STATIC(ReflectedPoly_A, Poly[31])

  // --------------------------------------------------------------------------
  // Elaboration-time matrices
  // --------------------------------------------------------------------------
  function automatic logic [31:0] shift_bit(logic [31:0] crc, logic data);
    logic feedback;
    feedback = crc[0] ^ data;
    crc = crc >> 1;
    return feedback ? (crc ^ Poly) : crc;
  endfunction

  // Message bit p enters at step p, so its column is the polynomial moved on
  // by the KeyBits - 1 - p zero bits behind it.
  function automatic logic [31:0][KeyBits-1:0] crc_matrix();
    logic [31:0][KeyBits-1:0] matrix;
    logic [31:0]              column;
    column = Poly;
    for (int p = KeyBits - 1; p >= 0; p--) begin
      for (int b = 0; b < 32; b++) begin
        matrix[b][p] = column[b];
      end
      column = shift_bit(column, 1'b0);
    end
    return matrix;
  endfunction

  // Start value 0xFFFFFFFF over an all-zero message, then the final inversion
  function automatic logic [31:0] crc_offset();
    logic [31:0] crc;
    crc = '1;
    for (int p = 0; p < KeyBits; p++) begin
      crc = shift_bit(crc, 1'b0);
    end
    return ~crc;
  endfunction

  localparam logic [31:0][KeyBits-1:0] Matrix = crc_matrix();
  localparam logic [31:0] Offset = crc_offset();

  // --------------------------------------------------------------------------
  // XOR trees
  // --------------------------------------------------------------------------
  for (genvar b = 0; b < 32; b++) begin : g_bit
    assign crc_o[b] = ^(Matrix[b] & data_i) ^ Offset[b];
  end

endmodule
