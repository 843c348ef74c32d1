// ============================================================================
// macl_sig_hash_parts_fv.sv
// Proof harness for the CRC trees and the S-box
// ============================================================================

module macl_sig_hash_parts_fv
  import macl_sig_pkg::*;
  import macl_sig_lookup_ref_pkg::*;
(
    input logic clk_i,

    input key_t       key_i,
    input logic [7:0] sbox_i
);

  localparam logic [31:0] Poly[2] = '{CRC_A_POLY, CRC_B_POLY};

  // ==========================================================================
  // CRC of every key length, both polynomials
  // ==========================================================================
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    localparam int unsigned KeyBytes = class_key_len(c);

    for (genvar p = 0; p < 2; p++) begin : g_poly
      logic [31:0] crc;
      logic [31:0] expected;

      macl_sig_crc #(
          .KeyBytes(KeyBytes),
          .Poly    (Poly[p])
      ) u_crc (
          .data_i(key_i[KeyBytes-1:0]),
          .crc_o (crc)
      );

      macl_sig_crc_ref #(
          .KeyBytes(KeyBytes),
          .Poly    (Poly[p])
      ) u_crc_ref (
          .data_i(key_i[KeyBytes-1:0]),
          .crc_o (expected)
      );

      always_comb begin
        assert (crc == expected);
      end
    end
  end

  // ==========================================================================
  // S-box
  // ==========================================================================
  logic [7:0] sbox;

  macl_sig_sbox u_sbox (
      .data_i(sbox_i),
      .data_o(sbox)
  );

  always_comb begin
    assert (sbox == SBOX[sbox_i]);
  end

  logic unused_clk;

  assign unused_clk = clk_i;

endmodule
