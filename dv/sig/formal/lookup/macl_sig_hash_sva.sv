// ============================================================================
// macl_sig_hash_sva.sv
// Hash unit checker against the reference functions
// ============================================================================

`include "macl_assert.svh"

module macl_sig_hash_sva
  import macl_sig_pkg::*;
  import macl_sig_lookup_ref_pkg::*;
#(
    parameter  int unsigned BeatBytes   = macl_sig_pkg::BEAT_BYTES,
    localparam int unsigned WindowBytes = HIST_BYTES + BeatBytes
) (
    input logic clk_i,
    input logic rst_ni,

    input logic           [NUM_CLASSES-1:0][     SEED_W-1:0] seed_i,
    input logic           [  BeatBytes-1:0][NUM_CLASSES-1:0] key_valid_i,
    input logic           [WindowBytes-1:0][            7:0] window_i,
    input logic           [  BeatBytes-1:0][NUM_CLASSES-1:0] key_valid_o,
    input macl_sig_hash_t [  BeatBytes-1:0][NUM_CLASSES-1:0] hash_o
);

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] lane_class_t;

  // ==========================================================================
  // Reference against the specification's vectors and index example
  // ==========================================================================
  function automatic key_t text_key(string text);
    key_t key;
    key = '0;
    for (int i = 0; i < text.len(); i++) begin
      key[i] = text[i];
    end
    return key;
  endfunction

  initial begin
    macl_sig_hash_t hash;

    assert (ref_crc(
        text_key("123456789"), 9, CRC_A_POLY
    ) == 32'hCBF43926 && ref_crc(
        text_key("123456789"), 9, CRC_B_POLY
    ) == 32'hE3069283)
    else $error("%m: reference CRC check values");

    hash = ref_hash(text_key("abcd"), 4, 64'h0);
    assert (hash == {32'hEE8EEC97, 32'h1AF44D14})
    else $error("%m: reference hash of abcd");
    hash = ref_hash(text_key("abcd"), 4, 64'h0123456789ABCDEF);
    assert (hash == {32'h90297431, 32'h6FEC58B9})
    else $error("%m: reference hash of abcd, seeded");
    hash = ref_hash(text_key("GET /cgi"), 8, 64'h0);
    assert (hash == {32'hDA5DC2C3, 32'h2AA11787})
    else $error("%m: reference hash of GET /cgi");
    hash = ref_hash(text_key("0123456789abcdef"), 16, 64'hFEDCBA9876543210);
    assert (hash == {32'h1FFCAEC7, 32'hA82F207F})
    else $error("%m: reference hash of 16 bytes");

    // index example of abcd, 256 buckets, pilot 0x0102, count 1,000
    hash = ref_hash(text_key("abcd"), 4, 64'h0);
    assert (ref_bucket(hash.ha, 256) == 238 && ref_index(hash, 16'h0102, SIZE_W'(1000)) == 530)
    else $error("%m: reference index of abcd");
  end

  // ==========================================================================
  // Reference pipeline
  // ==========================================================================
  typedef struct packed {
    logic [WindowBytes-1:0][7:0]        window;
    logic [NUM_CLASSES-1:0][SEED_W-1:0] seed;
  } stage_t;

  lane_class_t [HASH_STAGES-1:0] valid_q;
  stage_t      [HASH_STAGES-1:0] stage_q;

  macl_sig_ref_pipe #(
      .Stages(HASH_STAGES),
      .data_t(lane_class_t),
      .Reset (1'b1)
  ) u_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(key_valid_i),
      .data_o(valid_q)
  );

  macl_sig_ref_pipe #(
      .Stages(HASH_STAGES),
      .data_t(stage_t)
  ) u_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({window_i, seed_i}),
      .data_o(stage_q)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  `MACL_ASSERT(KeyValidDelayed_A, key_valid_o == valid_q[HASH_STAGES-1])

  for (genvar j = 0; j < BeatBytes; j++) begin : g_lane
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      localparam int unsigned KeyBytes = class_key_len(c);

      key_t           key;
      macl_sig_hash_t expected;

      always_comb begin
        key = '0;
        for (int unsigned i = 0; i < KeyBytes; i++) begin
          key[i] = stage_q[HASH_STAGES-1].window[HIST_BYTES+j+1-KeyBytes+i];
        end
      end

      assign expected = ref_hash(key, KeyBytes, stage_q[HASH_STAGES-1].seed[c]);

      `MACL_ASSERT(HashOfWindow_A, key_valid_o[j][c] |-> hash_o[j][c] == expected)
    end
  end

endmodule
