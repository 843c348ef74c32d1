// ============================================================================
// macl_override.sv
// Override snapshot at K3 and its delay to R1, P4, A1
// ============================================================================

`include "macl_assert.svh"

module macl_override
  import macl_pkg::*;
  import macl_update_pkg::*;
#(
    parameter int unsigned RulesPerModule = RULES_PER_MODULE,
    parameter int unsigned V6Strides      = V6_STRIDES,
    parameter int unsigned QueueDepth     = QUEUE_DEPTH
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            k2_valid_i,
    input  macl_mode_e                                      k2_type_i,
    input  macl_strides_t                                   k2_strides_i,
    input  macl_mode_e    [ NUM_BANKS-1:0]                  bank_mode_i,
    input  macl_entry_t   [QueueDepth-1:0]                  entry_i,
    input  logic          [QueueDepth-1:0][4*V6Strides-1:0] value_i,
    input  logic          [QueueDepth-1:0][4*V6Strides-1:0] mask_i,
    input  logic          [QueueDepth-1:0]                  live_i,
    input  logic          [QueueDepth-1:0]                  match_last_i,
    input  logic          [QueueDepth-1:0]                  action_last_i,
    input  logic          [ NUM_BANKS-1:0]                  flush_i,
    output macl_ovr_idx_t [QueueDepth-1:0]                  ovr_mask_r1_o,
    output logic          [ NUM_BANKS-1:0]                  flush_r1_o,
    output macl_ovr_idx_t                                   ovr_cand_p4_o,
    output macl_ovr_act_t [QueueDepth-1:0]                  ovr_act_a1_o
);

  localparam int unsigned RowW = $clog2(RulesPerModule);

  // --------------------------------------------------------------------------
  // Snapshot at K3
  // --------------------------------------------------------------------------
  // Youngest-per-index relations were settled at commit, so only the type
  // check and the ternary compare remain in this stage.
  logic          [QueueDepth-1:0] applies;
  logic          [QueueDepth-1:0] pattern_hit;
  macl_ovr_idx_t [QueueDepth-1:0] mask_d;
  macl_ovr_idx_t [QueueDepth-1:0] cand_d;
  macl_ovr_act_t [QueueDepth-1:0] act_d;

  for (genvar e = 0; e < QueueDepth; e++) begin : g_entry
    assign applies[e] = k2_valid_i && live_i[e] && (entry_i[e].mode == k2_type_i);
    assign pattern_hit[e] = ((k2_strides_i ^ V6_KEY_W'(value_i[e])) & V6_KEY_W'(mask_i[e])) == '0;

    assign mask_d[e].valid = applies[e] &&
        (entry_i[e].op == ENTRY_WRITE_RULE || entry_i[e].op == ENTRY_DELETE_RULE);
    assign mask_d[e].index = entry_i[e].index;

    assign cand_d[e].valid = applies[e] && match_last_i[e] && pattern_hit[e] &&
        (entry_i[e].op == ENTRY_WRITE_RULE);
    assign cand_d[e].index = entry_i[e].index;

    assign act_d[e].valid = applies[e] && action_last_i[e] &&
        (entry_i[e].op == ENTRY_WRITE_RULE || entry_i[e].op == ENTRY_WRITE_ACTION);
    assign act_d[e].index = entry_i[e].index;
    assign act_d[e].action = entry_i[e].action;
  end

  macl_ovr_idx_t [QueueDepth-1:0] mask_k3_q;
  macl_ovr_idx_t [QueueDepth-1:0] cand_k3_q;
  macl_ovr_act_t [QueueDepth-1:0] act_k3_q;
  logic          [ NUM_BANKS-1:0] flush_k3_q;
  macl_mode_e                     type_k3_q;
  macl_mode_e    [ NUM_BANKS-1:0] bank_mode_k3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_k3_q      <= '0;
      cand_k3_q      <= '0;
      act_k3_q       <= '0;
      flush_k3_q     <= '0;
      type_k3_q      <= MODE_IPV4;
      bank_mode_k3_q <= {NUM_BANKS{MODE_IPV4}};
    end else begin
      mask_k3_q      <= mask_d;
      cand_k3_q      <= cand_d;
      act_k3_q       <= act_d;
      flush_k3_q     <= flush_i;
      type_k3_q      <= k2_type_i;
      bank_mode_k3_q <= bank_mode_i;
    end
  end

  // --------------------------------------------------------------------------
  // Lowest candidate at T0
  // --------------------------------------------------------------------------
  // Candidates name distinct indices. Ties still fall to the lower entry
  // so the selection stays one-hot.
  logic          [QueueDepth-1:0] cand_wins;
  macl_ovr_idx_t                  cand_t0_d;
  macl_ovr_idx_t                  cand_t0_q;

  always_comb begin
    cand_wins = '0;
    for (int unsigned e = 0; e < QueueDepth; e++) begin
      cand_wins[e] = cand_k3_q[e].valid;
      for (int unsigned j = 0; j < QueueDepth; j++) begin
        if (j != e && cand_k3_q[j].valid) begin
          if (cand_k3_q[j].index < cand_k3_q[e].index ||
              (cand_k3_q[j].index == cand_k3_q[e].index && j < e)) begin
            cand_wins[e] = 1'b0;
          end
        end
      end
    end

    cand_t0_d = '0;
    for (int unsigned e = 0; e < QueueDepth; e++) begin
      if (cand_wins[e]) begin
        cand_t0_d.valid = 1'b1;
        cand_t0_d.index = cand_t0_d.index | cand_k3_q[e].index;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_t0_q <= '0;
    end else begin
      cand_t0_q <= cand_t0_d;
    end
  end

  // --------------------------------------------------------------------------
  // Delay to the consuming stages
  // --------------------------------------------------------------------------
  macl_delay #(
      .Width($bits(mask_k3_q) + NUM_BANKS),
      .Depth(STAGE_R1 - STAGE_K3)
  ) u_mask_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({mask_k3_q, flush_k3_q}),
      .q_o   ({ovr_mask_r1_o, flush_r1_o})
  );

  macl_delay #(
      .Width($bits(macl_ovr_idx_t)),
      .Depth(STAGE_P4 - STAGE_T0)
  ) u_cand_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (cand_t0_q),
      .q_o   (ovr_cand_p4_o)
  );

  macl_delay #(
      .Width($bits(act_k3_q)),
      .Depth(STAGE_A1 - STAGE_K3)
  ) u_act_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (act_k3_q),
      .q_o   (ovr_act_a1_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  for (genvar e = 0; e < QueueDepth; e++) begin : g_check
    `MACL_ASSERT(MaskTypeMatchesMode_A,
                 mask_k3_q[e].valid |-> type_k3_q == bank_mode_k3_q[mask_k3_q[e].index[RowW+1]])
    `MACL_ASSERT(CandTypeMatchesMode_A,
                 cand_k3_q[e].valid |-> type_k3_q == bank_mode_k3_q[cand_k3_q[e].index[RowW+1]])
    `MACL_ASSERT(ActTypeMatchesMode_A,
                 act_k3_q[e].valid |-> type_k3_q == bank_mode_k3_q[act_k3_q[e].index[RowW+1]])
    `MACL_ASSERT(CandIsMasked_A, cand_k3_q[e].valid |-> mask_k3_q[e].valid)
  end

  for (genvar e = 0; e < QueueDepth; e++) begin : g_unique
    for (genvar j = e + 1; j < QueueDepth; j++) begin : g_pair
      `MACL_ASSERT(
          OneActionPerIndex_A,
          act_k3_q[e].valid && act_k3_q[j].valid |-> act_k3_q[e].index != act_k3_q[j].index)
      `MACL_ASSERT(
          OneCandPerIndex_A,
          cand_k3_q[e].valid && cand_k3_q[j].valid |-> cand_k3_q[e].index != cand_k3_q[j].index)
    end
  end

  `MACL_ASSERT(CandOneHot_A, $onehot0(cand_wins))

endmodule
