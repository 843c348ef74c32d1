// ============================================================================
// macl_match_reduce.sv
// Match-vector AND, module vectors and priority encoders
// ============================================================================

`include "macl_assert.svh"

module macl_match_reduce
  import macl_pkg::*;
#(
    parameter  int unsigned RulesPerModule = macl_pkg::RULES_PER_MODULE,
    parameter  int unsigned V4Strides      = macl_pkg::V4_STRIDES,
    parameter  int unsigned V6Strides      = macl_pkg::V6_STRIDES,
    parameter  int unsigned QueueDepth     = macl_pkg::QUEUE_DEPTH,
    parameter  int unsigned BankId         = 0,
    localparam int unsigned NumTables      = V6Strides + MODULES_PER_BANK
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic          [       NumTables-1:0][RulesPerModule-1:0] rdata_t1_i,
    input  logic                                                     search_r1_i,
    input  macl_mode_e                                               mode_r1_i,
    input  macl_ovr_idx_t [      QueueDepth-1:0]                     ovr_mask_r1_i,
    input  logic                                                     flush_r1_i,
    input  macl_probe_t                                              probe_r1_i,
    output logic                                                     tap_valid_r2_o,
    output logic                                                     tap_bit_r2_o,
    output logic          [MODULES_PER_BANK-1:0]                     hit_p4_o,
    output logic          [MODULES_PER_BANK-1:0][         ROW_W-1:0] row_p4_o
);

  localparam int unsigned RowBits = $clog2(RulesPerModule);
  localparam int unsigned SliceW = (RulesPerModule < SLICE_RULES) ? RulesPerModule : SLICE_RULES;
  localparam int unsigned NumSlices = RulesPerModule / SliceW;
  localparam int unsigned ValidTable0 = V6Strides;
  localparam int unsigned ValidTable1 = V6Strides + 1;
  localparam int unsigned BankIndexW = RULE_IDX_W - RowBits - 1;

  `MACL_ASSERT_STATIC(
      RulesPowerOfTwo_A,
      RulesPerModule >= 2 && RulesPerModule <= RULES_PER_MODULE && (1 << RowBits) == RulesPerModule)
  `MACL_ASSERT_STATIC(StrideCounts_A,
                      V4Strides >= 1 && V6Strides >= 2 * V4Strides && V6Strides <= V6_STRIDES)
  `MACL_ASSERT_STATIC(BankIdInRange_A, BankId < NUM_BANKS)
  `MACL_ASSERT_STATIC(EncoderStages_A, STAGE_P4 - STAGE_R2 == 4)

  // --------------------------------------------------------------------------
  // R1 group AND
  // --------------------------------------------------------------------------
  // Group 0 holds strides 0 to V4-1 and the module 0 valid table, group 1
  // strides V4 to 2V4-1, group 2 the IPv6 strides above 2V4 (empty in a
  // reduced build with V6Strides = 2 x V4Strides).
  logic [RulesPerModule-1:0] group0;
  logic [RulesPerModule-1:0] group1;
  logic [RulesPerModule-1:0] group2;
  logic [RulesPerModule-1:0] valid1;

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    localparam int unsigned Low = slice * SliceW;

    logic [SliceW-1:0] group0_d;
    logic [SliceW-1:0] group1_d;
    logic [SliceW-1:0] group2_d;
    logic [SliceW-1:0] group0_q;
    logic [SliceW-1:0] group1_q;
    logic [SliceW-1:0] group2_q;
    logic [SliceW-1:0] valid1_q;

    always_comb begin
      group0_d = rdata_t1_i[ValidTable0][Low+:SliceW];
      for (int t = 0; t < V4Strides; t++) begin
        group0_d &= rdata_t1_i[t][Low+:SliceW];
      end

      group1_d = '1;
      for (int t = V4Strides; t < 2 * V4Strides; t++) begin
        group1_d &= rdata_t1_i[t][Low+:SliceW];
      end

      group2_d = '1;
      for (int t = 2 * V4Strides; t < V6Strides; t++) begin
        group2_d &= rdata_t1_i[t][Low+:SliceW];
      end
    end

    always_ff @(posedge clk_i) begin
      group0_q <= group0_d;
      group1_q <= group1_d;
      group2_q <= group2_d;
      valid1_q <= rdata_t1_i[ValidTable1][Low+:SliceW];
    end

    assign group0[Low+:SliceW] = group0_q;
    assign group1[Low+:SliceW] = group1_q;
    assign group2[Low+:SliceW] = group2_q;
    assign valid1[Low+:SliceW] = valid1_q;
  end

  // --------------------------------------------------------------------------
  // R2 override row masks
  // --------------------------------------------------------------------------
  logic [MODULES_PER_BANK-1:0][RulesPerModule-1:0] row_clear;

  always_comb begin
    row_clear = '0;
    for (int q = 0; q < QueueDepth; q++) begin
      if (ovr_mask_r1_i[q].valid &&
          ovr_mask_r1_i[q].index[RULE_IDX_W-1:RowBits+1] == BankIndexW'(BankId)) begin
        row_clear[ovr_mask_r1_i[q].index[RowBits]][ovr_mask_r1_i[q].index[RowBits-1:0]] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // R2 module vectors
  // --------------------------------------------------------------------------
  // The search enable is registered with reset and gates the vectors at the
  // encoder inputs. A reset then drops the lookup held in R2 without a reset
  // on the wide vector registers.
  logic                                            search_q;
  logic [MODULES_PER_BANK-1:0][RulesPerModule-1:0] module_vec_d;
  logic [MODULES_PER_BANK-1:0][RulesPerModule-1:0] module_vec_q;
  logic [MODULES_PER_BANK-1:0][RulesPerModule-1:0] module_bits;

  always_comb begin
    if (mode_r1_i == MODE_IPV4) begin
      module_vec_d[0] = group0;
      module_vec_d[1] = group1 & valid1;
    end else begin
      module_vec_d[0] = group0 & group1 & group2;
      module_vec_d[1] = '0;
    end

    for (int m = 0; m < MODULES_PER_BANK; m++) begin
      module_vec_d[m] &= ~row_clear[m];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_q <= 1'b0;
    end else begin
      search_q <= search_r1_i && !flush_r1_i;
    end
  end

  always_ff @(posedge clk_i) begin
    module_vec_q <= module_vec_d;
  end

  assign module_bits = search_q ? module_vec_q : '0;

  // --------------------------------------------------------------------------
  // R2 readback tap
  // --------------------------------------------------------------------------
  // The tap uses the probe's own mode and ignores search, flush and masks.
  logic               probe_hit;
  logic [RowBits-1:0] probe_row;
  logic               tap_bit_d;
  logic               tap_valid_q;
  logic               tap_bit_q;

  assign probe_hit = probe_r1_i.valid && (probe_r1_i.bank == BANK_W'(BankId));
  assign probe_row = probe_r1_i.row[RowBits-1:0];

  always_comb begin
    if (probe_r1_i.module_sel) begin
      tap_bit_d = (probe_r1_i.mode == MODE_IPV4) && group1[probe_row] && valid1[probe_row];
    end else if (probe_r1_i.mode == MODE_IPV4) begin
      tap_bit_d = group0[probe_row];
    end else begin
      tap_bit_d = group0[probe_row] && group1[probe_row] && group2[probe_row];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_q <= 1'b0;
      tap_bit_q   <= 1'b0;
    end else begin
      tap_valid_q <= probe_hit;
      tap_bit_q   <= probe_hit && tap_bit_d;
    end
  end

  assign tap_valid_r2_o = tap_valid_q;
  assign tap_bit_r2_o   = tap_bit_q;

  // --------------------------------------------------------------------------
  // P1 to P4 priority encoders
  // --------------------------------------------------------------------------
  for (genvar m = 0; m < MODULES_PER_BANK; m++) begin : g_module
    logic [RowBits-1:0] row;

    macl_prio_enc #(
        .Width (RulesPerModule),
        .Stages(STAGE_P4 - STAGE_R2)
    ) u_prio_enc (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .bits_i (module_bits[m]),
        .hit_o  (hit_p4_o[m]),
        .index_o(row)
    );

    assign row_p4_o[m] = ROW_W'(row);
  end

  // --------------------------------------------------------------------------
  // Unused fields
  // --------------------------------------------------------------------------
  logic unused_probe;

  assign unused_probe = ^{probe_r1_i.tbl, probe_r1_i.word};

  if (RowBits < ROW_W) begin : g_narrow_row
    logic unused_row;

    assign unused_row = ^probe_r1_i.row[ROW_W-1:RowBits];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT_KNOWN(HitKnown_A, hit_p4_o)
  `MACL_ASSERT_KNOWN(TapValidKnown_A, tap_valid_r2_o)
  `MACL_ASSERT(NoHitWithoutSearch_A, !search_q |-> ##(STAGE_P4-STAGE_R2) hit_p4_o == '0)
  `MACL_COVER(BothModulesHit_C, hit_p4_o == '1)
  `MACL_COVER(TapBitSet_C, tap_valid_r2_o && tap_bit_r2_o)

  for (genvar q = 0; q < QueueDepth; q++) begin : g_mask_check
    `MACL_ASSERT(MaskIndexInRange_A,
                 ovr_mask_r1_i[q].valid |->
                 {1'b0, ovr_mask_r1_i[q].index[RULE_IDX_W-1:RowBits+1]} <
                   (BankIndexW + 1)'(NUM_BANKS))
  end

endmodule
