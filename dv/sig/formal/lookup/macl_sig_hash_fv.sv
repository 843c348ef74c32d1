// ============================================================================
// macl_sig_hash_fv.sv
// Proof harness for the signature hash unit
// ============================================================================

module macl_sig_hash_fv
  import macl_sig_pkg::*;
  import macl_sig_lookup_ref_pkg::*;
#(
    parameter  int unsigned BeatBytes   = 2,
    // Lane and class whose hashes are checked, -1 for all
    parameter  int          OnlyLane    = -1,
    parameter  int          OnlyClass   = -1,
    parameter  bit          CheckInduct = 1'b1,
    // First S-box layer and MixColumns of the unit checked alone
    parameter  bit          ColumnOnly  = 1'b0,
    localparam int unsigned WindowBytes = HIST_BYTES + BeatBytes
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_CLASSES-1:0][     SEED_W-1:0] seed_i,
    input logic [  BeatBytes-1:0][NUM_CLASSES-1:0] key_valid_i,
    input logic [WindowBytes-1:0][            7:0] window_i
);

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] lane_class_t;

  function automatic bit checked(int lane, int cls);
    return (OnlyLane < 0 || OnlyLane == lane) && (OnlyClass < 0 || OnlyClass == cls);
  endfunction

  typedef struct packed {
    lane_class_t                        valid;
    logic [WindowBytes-1:0][7:0]        window;
    logic [NUM_CLASSES-1:0][SEED_W-1:0] seed;
  } stage_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  lane_class_t                                     key_valid;
  macl_sig_hash_t [BeatBytes-1:0][NUM_CLASSES-1:0] hash;

  macl_sig_hash #(
      .BeatBytes(BeatBytes)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .seed_i     (seed_i),
      .key_valid_i(key_valid_i),
      .window_i   (window_i),
      .key_valid_o(key_valid),
      .hash_o     (hash)
  );

  // Reset in the first cycle, free afterwards. Only the proof relies on an
  // initial value.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // ==========================================================================
  // Reference pipeline
  // ==========================================================================
  stage_t [HASH_STAGES-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < HASH_STAGES; s++) begin
        stage_q[s].valid <= '0;
      end
    end else begin
      stage_q[0].valid <= key_valid_i;
      for (int unsigned s = 1; s < HASH_STAGES; s++) begin
        stage_q[s].valid <= stage_q[s-1].valid;
      end
    end
  end

  // The window is taken with any key valid, as only the window of a valid
  // key reaches an output.
  always_ff @(posedge clk_i) begin
    if (key_valid_i != '0) begin
      stage_q[0].window <= window_i;
    end
    stage_q[0].seed <= seed_i;
    for (int unsigned s = 1; s < HASH_STAGES; s++) begin
      stage_q[s].window <= stage_q[s-1].window;
      stage_q[s].seed   <= stage_q[s-1].seed;
    end
  end

  // ==========================================================================
  // Seeded CRCs of H2
  // ==========================================================================
  // The unit's own seeded CRCs and the reference's, taken in every cycle. In
  // a cycle with a key valid at H2 they are the words that the unit's H2
  // registers took.
  macl_sig_hash_t [BeatBytes-1:0][NUM_CLASSES-1:0] held_q;
  macl_sig_hash_t [BeatBytes-1:0][NUM_CLASSES-1:0] seeded_d;
  macl_sig_hash_t [BeatBytes-1:0][NUM_CLASSES-1:0] seeded_q;
  logic                                            column_used;

  for (genvar j = 0; j < BeatBytes; j++) begin : g_held_lane
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      always_ff @(posedge clk_i) begin
        held_q[j][c].ha <= u_dut.g_h2_lane[j].g_class[c].mixed_a;
        held_q[j][c].hb <= u_dut.g_h2_lane[j].g_class[c].mixed_b;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    seeded_q <= seeded_d;
  end

  assign column_used = (stage_q[1].valid != '0);

  // --------------------------------------------------------------------------
  // MixColumns input of H3
  // --------------------------------------------------------------------------
  // The column proof checks that H3 forms MixColumns of the first S-box layer
  // of the held words, with the S-box module as that layer, which
  // hash_parts.sby proves against the reference table. The other proofs cut
  // the column and the second S-box layer, and tie them to the reference of
  // their own inputs.
  for (genvar j = 0; j < BeatBytes; j++) begin : g_cut_lane
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      logic [HASH_W-1:0] column_a;
      logic [HASH_W-1:0] column_b;
      logic [HASH_W-1:0] sub_a;
      logic [HASH_W-1:0] sub_b;

      if (ColumnOnly) begin : g_module
        for (genvar i = 0; i < HASH_W / 8; i++) begin : g_byte
          macl_sig_sbox u_sbox_a (
              .data_i(held_q[j][c].ha[8*i+:8]),
              .data_o(sub_a[8*i+:8])
          );

          macl_sig_sbox u_sbox_b (
              .data_i(held_q[j][c].hb[8*i+:8]),
              .data_o(sub_b[8*i+:8])
          );
        end
      end else begin : g_table
        assign sub_a = ref_sub_word(held_q[j][c].ha);
        assign sub_b = ref_sub_word(held_q[j][c].hb);
      end

      assign column_a = ref_mix_columns(sub_a);
      assign column_b = ref_mix_columns(sub_b);

      if (ColumnOnly && checked(j, c)) begin : g_column
        always_comb begin
          if (column_used) begin
            assert (u_dut.g_h3_lane[j].g_class[c].column_a == column_a);
            assert (u_dut.g_h3_lane[j].g_class[c].column_b == column_b);
          end
        end
      end else if (checked(j, c)) begin : g_assume
        always_comb begin
          if (column_used) begin
            assume (u_dut.g_h3_lane[j].g_class[c].column_a == column_a);
            assume (u_dut.g_h3_lane[j].g_class[c].column_b == column_b);
          end
        end

        for (genvar i = 0; i < HASH_W / 8; i++) begin : g_byte
          always_comb begin
            assume (u_dut.g_h3_lane[j].g_class[c].g_byte[i].u_sbox_a.data_o
                    == SBOX[u_dut.g_h3_lane[j].g_class[c].g_byte[i].u_sbox_a.data_i]);
            assume (u_dut.g_h3_lane[j].g_class[c].g_byte[i].u_sbox_b.data_o
                    == SBOX[u_dut.g_h3_lane[j].g_class[c].g_byte[i].u_sbox_b.data_i]);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  macl_sig_hash_t [BeatBytes-1:0][NUM_CLASSES-1:0] expected;

  for (genvar j = 0; j < BeatBytes; j++) begin : g_lane
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      localparam int unsigned KeyBytes = class_key_len(c);

      logic [KeyBytes-1:0][7:0] key;
      logic [  HASH_W-1:0]      crc_a;
      logic [  HASH_W-1:0]      crc_b;

      // key bytes in stream order, the last one in the lane's own byte
      assign key = stage_q[HASH_STAGES-1].window[HIST_BYTES+j+1-KeyBytes+:KeyBytes];

      macl_sig_crc_ref #(
          .KeyBytes(KeyBytes),
          .Poly    (CRC_A_POLY)
      ) u_crc_a (
          .data_i(key),
          .crc_o (crc_a)
      );

      macl_sig_crc_ref #(
          .KeyBytes(KeyBytes),
          .Poly    (CRC_B_POLY)
      ) u_crc_b (
          .data_i(key),
          .crc_o (crc_b)
      );

      assign expected[j][c].ha = ref_mix(crc_a ^ stage_q[HASH_STAGES-1].seed[c][31:0]);
      assign expected[j][c].hb = ref_mix(crc_b ^ stage_q[HASH_STAGES-1].seed[c][63:32]);

      if (checked(j, c) && !ColumnOnly) begin : g_check
        always_comb begin
          if (rst_ni && key_valid[j][c]) begin
            assert (hash[j][c] == expected[j][c]);
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && !ColumnOnly) begin
      assert (key_valid == stage_q[HASH_STAGES-1].valid);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // The unit's H1 and H3 registers load only with a key valid, and the
  // reference keeps its own copies that load alike. Both start from the same
  // unknown value, and the unit's must then follow the reference, as must the
  // held words. As equalities they hand the solver equal words instead of
  // equal-when-loaded ones, so each step is checked one stage at a time. An
  // equality is asserted in the first cycle too, where it is assumed, so that
  // the induction step takes it without a condition on that cycle.
  localparam int unsigned FirstByte = HIST_BYTES + 1 - class_key_len(NUM_CLASSES - 1);

  logic           [WindowBytes-1:FirstByte][            7:0] window_used;
  macl_sig_hash_t [          BeatBytes-1:0][NUM_CLASSES-1:0] out_q;

  assign window_used = stage_q[0].window[WindowBytes-1:FirstByte];

  // H2: seeded CRCs of the reference
  for (genvar j = 0; j < BeatBytes; j++) begin : g_seeded_lane
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      localparam int unsigned KeyBytes = class_key_len(c);

      logic [KeyBytes-1:0][7:0] key;
      logic [  HASH_W-1:0]      crc_a;
      logic [  HASH_W-1:0]      crc_b;

      assign key = stage_q[0].window[HIST_BYTES+j+1-KeyBytes+:KeyBytes];

      macl_sig_crc_ref #(
          .KeyBytes(KeyBytes),
          .Poly    (CRC_A_POLY)
      ) u_crc_a (
          .data_i(key),
          .crc_o (crc_a)
      );

      macl_sig_crc_ref #(
          .KeyBytes(KeyBytes),
          .Poly    (CRC_B_POLY)
      ) u_crc_b (
          .data_i(key),
          .crc_o (crc_b)
      );

      assign seeded_d[j][c].ha = crc_a ^ stage_q[0].seed[c][31:0];
      assign seeded_d[j][c].hb = crc_b ^ stage_q[0].seed[c][63:32];
    end
  end

  // H3: reference hash
  always_ff @(posedge clk_i) begin
    if (column_used) begin
      for (int unsigned j = 0; j < BeatBytes; j++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          out_q[j][c].ha <= ref_mix(seeded_q[j][c].ha);
          out_q[j][c].hb <= ref_mix(seeded_q[j][c].hb);
        end
      end
    end
  end

  if (CheckInduct && !ColumnOnly) begin : g_induct
    always_comb begin
      if (first_q) begin
        assume (u_dut.h1_window_q == window_used);
        assume (u_dut.h1_seed_q == stage_q[0].seed);
      end
      assert (u_dut.h1_window_q == window_used);
      assert (u_dut.h1_seed_q == stage_q[0].seed);
      if (rst_ni) begin
        assert (u_dut.h1_valid_q == stage_q[0].valid);
        assert (u_dut.h2_valid_q == stage_q[1].valid);
      end
    end

    for (genvar j = 0; j < BeatBytes; j++) begin : g_lane
      for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
        if (checked(j, c)) begin : g_stage
          logic equal;

          assign equal = (held_q[j][c] == seeded_q[j][c]) && (hash[j][c] == out_q[j][c]);

          always_comb begin
            if (first_q) assume (equal);
            assert (equal);
          end
        end
      end
    end
  end

endmodule
