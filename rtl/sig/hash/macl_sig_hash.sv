// ============================================================================
// macl_sig_hash.sv
// Seeded CRC pair and S-box mixing per lane
// ============================================================================

`include "macl_assert.svh"

module macl_sig_hash
  import macl_sig_pkg::*;
  import macl_sig_gf_pkg::*;
#(
    parameter  int unsigned BeatBytes   = macl_sig_pkg::BEAT_BYTES,
    localparam int unsigned WindowBytes = HIST_BYTES + BeatBytes
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_CLASSES-1:0][SEED_W-1:0] seed_i,

    // Keys at I1
    input logic [  BeatBytes-1:0][NUM_CLASSES-1:0] key_valid_i,
    input logic [WindowBytes-1:0][            7:0] window_i,

    // Hashes at H3
    output logic           [BeatBytes-1:0][NUM_CLASSES-1:0] key_valid_o,
    output macl_sig_hash_t [BeatBytes-1:0][NUM_CLASSES-1:0] hash_o
);

  localparam int unsigned MaxKeyBytes = class_key_len(NUM_CLASSES - 1);
  localparam int unsigned FirstByte = HIST_BYTES + 1 - MaxKeyBytes;
  localparam int unsigned UsedBytes = WindowBytes - FirstByte;
  localparam logic [31:0] PolyA = 32'hEDB88320;
  localparam logic [31:0] PolyB = 32'h82F63B78;

  `MACL_ASSERT_STATIC(BeatBytesPowerOfTwo_A, BeatBytes >= 2 && (BeatBytes & (BeatBytes - 1)) == 0)
  `MACL_ASSERT_STATIC(KeysFitHistory_A, MaxKeyBytes <= HIST_BYTES + 1)

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] lane_class_t;

  // Doubling in GF(2^8) modulo 0x11B
  function automatic logic [7:0] xtime(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // AES MixColumns of one column, byte 0 in bits 7:0
  function automatic logic [31:0] mix_column(logic [31:0] column);
    logic [3:0][7:0] s;
    logic [3:0][7:0] t;
    s    = column;
    t[0] = xtime(s[0]) ^ xtime(s[1]) ^ s[1] ^ s[2] ^ s[3];
    t[1] = s[0] ^ xtime(s[1]) ^ xtime(s[2]) ^ s[2] ^ s[3];
    t[2] = s[0] ^ s[1] ^ xtime(s[2]) ^ xtime(s[3]) ^ s[3];
    t[3] = xtime(s[0]) ^ s[0] ^ s[1] ^ s[2] ^ xtime(s[3]);
    return t;
  endfunction

  // Output map of the first S-box layer, byte by byte
  function automatic logic [31:0] from_tower_word(logic [31:0] word);
    logic [31:0] result;
    for (int i = 0; i < 4; i++) begin
      result[8*i+:8] = from_tower(word[8*i+:8]);
    end
    return result;
  endfunction

  // ==========================================================================
  // H1: window bytes, valid bits and seeds registered
  // ==========================================================================
  // Window bytes below the longest key of lane 0 never enter a hash.
  lane_class_t                               h1_valid_q;
  logic        [  UsedBytes-1:0][       7:0] h1_window_q;
  logic        [NUM_CLASSES-1:0][SEED_W-1:0] h1_seed_q;
  logic                                      unused_window;

  assign unused_window = ^window_i[FirstByte-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h1_valid_q <= '0;
    end else begin
      h1_valid_q <= key_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_valid_i != '0) begin
      h1_window_q <= window_i[WindowBytes-1:FirstByte];
    end
  end

  // Seeds change only while the matcher is stopped
  always_ff @(posedge clk_i) begin
    h1_seed_q <= seed_i;
  end

  // ==========================================================================
  // H2: CRC pair, seed and first field inverse
  // ==========================================================================
  // The first S-box layer is cut after its inverse. Its output map is linear
  // and goes into H3 with MixColumns, which keeps the CRC stage short.
  lane_class_t                                              h2_valid_q;
  logic        [BeatBytes-1:0][NUM_CLASSES-1:0][HASH_W-1:0] h2_inverse_a_d;
  logic        [BeatBytes-1:0][NUM_CLASSES-1:0][HASH_W-1:0] h2_inverse_b_d;
  logic        [BeatBytes-1:0][NUM_CLASSES-1:0][HASH_W-1:0] h2_inverse_a_q;
  logic        [BeatBytes-1:0][NUM_CLASSES-1:0][HASH_W-1:0] h2_inverse_b_q;

  for (genvar j = 0; j < BeatBytes; j++) begin : g_h2_lane
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      localparam int unsigned KeyBytes = class_key_len(c);
      localparam int unsigned KeyFirst = j + MaxKeyBytes - KeyBytes;

      logic [HASH_W-1:0] crc_a;
      logic [HASH_W-1:0] crc_b;
      logic [HASH_W-1:0] mixed_a;
      logic [HASH_W-1:0] mixed_b;

      macl_sig_crc #(
          .KeyBytes(KeyBytes),
          .Poly    (PolyA)
      ) u_crc_a (
          .data_i(h1_window_q[KeyFirst+:KeyBytes]),
          .crc_o (crc_a)
      );

      macl_sig_crc #(
          .KeyBytes(KeyBytes),
          .Poly    (PolyB)
      ) u_crc_b (
          .data_i(h1_window_q[KeyFirst+:KeyBytes]),
          .crc_o (crc_b)
      );

      assign mixed_a = crc_a ^ h1_seed_q[c][HASH_W-1:0];
      assign mixed_b = crc_b ^ h1_seed_q[c][SEED_W-1:HASH_W];

      for (genvar i = 0; i < HASH_W / 8; i++) begin : g_byte
        macl_sig_gf_inverse u_inverse_a (
            .data_i(mixed_a[8*i+:8]),
            .data_o(h2_inverse_a_d[j][c][8*i+:8])
        );

        macl_sig_gf_inverse u_inverse_b (
            .data_i(mixed_b[8*i+:8]),
            .data_o(h2_inverse_b_d[j][c][8*i+:8])
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h2_valid_q <= '0;
    end else begin
      h2_valid_q <= h1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h1_valid_q != '0) begin
      h2_inverse_a_q <= h2_inverse_a_d;
      h2_inverse_b_q <= h2_inverse_b_d;
    end
  end

  // ==========================================================================
  // H3: first output map, MixColumns and second S-box layer
  // ==========================================================================
  lane_class_t    h3_valid_q;
  macl_sig_hash_t [BeatBytes-1:0][NUM_CLASSES-1:0] h3_hash_d;
  macl_sig_hash_t [BeatBytes-1:0][NUM_CLASSES-1:0] h3_hash_q;

  for (genvar j = 0; j < BeatBytes; j++) begin : g_h3_lane
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      logic [HASH_W-1:0] column_a;
      logic [HASH_W-1:0] column_b;

      assign column_a = mix_column(from_tower_word(h2_inverse_a_q[j][c]));
      assign column_b = mix_column(from_tower_word(h2_inverse_b_q[j][c]));

      for (genvar i = 0; i < HASH_W / 8; i++) begin : g_byte
        macl_sig_sbox u_sbox_a (
            .data_i(column_a[8*i+:8]),
            .data_o(h3_hash_d[j][c].ha[8*i+:8])
        );

        macl_sig_sbox u_sbox_b (
            .data_i(column_b[8*i+:8]),
            .data_o(h3_hash_d[j][c].hb[8*i+:8])
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h3_valid_q <= '0;
    end else begin
      h3_valid_q <= h2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h2_valid_q != '0) begin
      h3_hash_q <= h3_hash_d;
    end
  end

  assign key_valid_o = h3_valid_q;
  assign hash_o      = h3_hash_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `MACL_ASSERT_KNOWN(KeyValidKnown_A, key_valid_o)
  `MACL_ASSERT(KeyValidDelay_A, 1'b1 |-> ##HASH_STAGES(key_valid_o == $past
                                (key_valid_i, HASH_STAGES)))

  for (genvar j = 0; j < BeatBytes; j++) begin : g_check_lane
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      `MACL_ASSERT(HashKnown_A, key_valid_o[j][c] |-> !$isunknown(hash_o[j][c]))
      `MACL_ASSERT(KeyKnown_A,
                   key_valid_i[j][c] |-> !$isunknown(
                       window_i[HIST_BYTES+j-class_key_len(c)+1+:class_key_len(c)]
                   ))
    end
  end

  `MACL_COVER(AllKeysValid_C, key_valid_i == '1)

endmodule
