// ============================================================================
// macl_resolver.sv
// Global lowest hit, action fetch and result buffer
// ============================================================================

`include "macl_assert.svh"

module macl_resolver
  import macl_pkg::*;
#(
  parameter int unsigned RulesPerModule = macl_pkg::RULES_PER_MODULE,
  parameter int unsigned QueueDepth     = macl_pkg::QUEUE_DEPTH
) (
  input  logic                                                            clk_i,
  input  logic                                                            rst_ni,
  input  macl_ctx_t                                                       ctx_p4_i,
  input  logic          [ NUM_BANKS-1:0][MODULES_PER_BANK-1:0]            hit_p4_i,
  input  logic          [ NUM_BANKS-1:0][MODULES_PER_BANK-1:0][ROW_W-1:0] row_p4_i,
  input  macl_ovr_idx_t                                                   ovr_cand_p4_i,
  input  macl_act_op_t                                                    act_op_g_i,
  input  macl_ovr_act_t [QueueDepth-1:0]                                  ovr_act_a1_i,
  input  macl_action_t                                                    default_action_i,
  output logic                                                            act_rvalid_a2_o,
  output macl_action_t                                                    act_rdata_a2_o,
  output logic                                                            res_valid_o,
  input  logic                                                            res_ready_i,
  output macl_result_t                                                    res_o
);

  localparam int unsigned NumModules = NUM_BANKS * MODULES_PER_BANK;
  localparam int unsigned RowBits = $clog2(RulesPerModule);
  localparam int unsigned NumRules = NumModules * RulesPerModule;
  localparam int unsigned ActionAddrW = $clog2(NumRules);
  localparam int unsigned LevelW = $clog2(RESULT_DEPTH + 1);
  localparam logic [RULE_IDX_W:0] IndexLimit = (RULE_IDX_W + 1)'(NumRules);
  localparam logic [ROW_W:0] RowLimit = (ROW_W + 1)'(RulesPerModule);

  `MACL_ASSERT_STATIC(RulesPowerOfTwo_A, RulesPerModule == (1 << RowBits))
  `MACL_ASSERT_STATIC(RulesFitIndex_A, ActionAddrW <= RULE_IDX_W)

  // --------------------------------------------------------------------------
  // P4: lowest module hit against the override candidate
  // --------------------------------------------------------------------------
  logic        [NumModules-1:0] mod_hit_p4;
  macl_index_t [NumModules-1:0] mod_index_p4;
  logic                         table_hit_p4;
  macl_index_t                  table_index_p4;
  logic                         cand_p4;
  logic                         hit_p4;
  macl_index_t                  index_p4;

  // Module order b0m0, b0m1, b1m0, b1m1 is also index order
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    for (genvar module_id = 0; module_id < MODULES_PER_BANK; module_id++) begin : g_module
      localparam int unsigned Module = bank * MODULES_PER_BANK + module_id;
      assign mod_hit_p4[Module] = hit_p4_i[bank][module_id] && ctx_p4_i.search[bank];
      assign mod_index_p4[Module] = (macl_index_t'(Module) << RowBits)
          | macl_index_t'(row_p4_i[bank][module_id][RowBits-1:0]);
    end
  end

  always_comb begin
    table_hit_p4   = 1'b0;
    table_index_p4 = '0;
    for (int m = NumModules - 1; m >= 0; m--) begin
      if (mod_hit_p4[m]) begin
        table_hit_p4   = 1'b1;
        table_index_p4 = mod_index_p4[m];
      end
    end
  end

  assign cand_p4 = ovr_cand_p4_i.valid && (!table_hit_p4 || ovr_cand_p4_i.index < table_index_p4);
  assign hit_p4  = ctx_p4_i.valid && (table_hit_p4 || ovr_cand_p4_i.valid);

  always_comb begin
    if (!hit_p4) begin
      index_p4 = '0;
    end else if (cand_p4) begin
      index_p4 = ovr_cand_p4_i.index;
    end else begin
      index_p4 = table_index_p4;
    end
  end

  // --------------------------------------------------------------------------
  // G registers
  // --------------------------------------------------------------------------
  macl_ctx_t   ctx_g_q;
  logic        hit_g_q;
  macl_index_t index_g_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_g_q   <= '0;
      hit_g_q   <= 1'b0;
      index_g_q <= '0;
    end else begin
      ctx_g_q   <= ctx_p4_i;
      hit_g_q   <= hit_p4;
      index_g_q <= index_p4;
    end
  end

  // --------------------------------------------------------------------------
  // Action memory, sampled on edge A1
  // --------------------------------------------------------------------------
  logic                           lookup_g;
  logic                           act_write_g;
  logic                           act_read_g;
  logic                           ram_en;
  logic         [ActionAddrW-1:0] ram_addr;
  macl_action_t                   ram_rdata;

  assign lookup_g    = ctx_g_q.valid && hit_g_q;
  assign act_write_g = !ctx_g_q.valid && act_op_g_i.write;
  assign act_read_g  = !ctx_g_q.valid && act_op_g_i.read;
  assign ram_en      = lookup_g || act_write_g || act_read_g;
  assign ram_addr    = lookup_g ? index_g_q[ActionAddrW-1:0] : act_op_g_i.index[ActionAddrW-1:0];

  macl_ram_1rw #(
      .Width(ACTION_W),
      .Depth(NumRules)
  ) u_action_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (act_write_g),
      .addr_i (ram_addr),
      .wdata_i(act_op_g_i.data),
      .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // A1 registers and override action
  // --------------------------------------------------------------------------
  macl_ctx_t                     ctx_a1_q;
  logic                          hit_a1_q;
  macl_index_t                   index_a1_q;
  logic                          read_a1_q;
  logic         [QueueDepth-1:0] ovr_match_a1;
  macl_action_t                  ovr_action_a1;
  macl_action_t                  word_a1;
  logic                          word_load_a1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_a1_q   <= '0;
      hit_a1_q   <= 1'b0;
      index_a1_q <= '0;
      read_a1_q  <= 1'b0;
    end else begin
      ctx_a1_q   <= ctx_g_q;
      hit_a1_q   <= hit_g_q;
      index_a1_q <= index_g_q;
      read_a1_q  <= act_read_g;
    end
  end

  // At most one entry carries a given index, so the entries are OR-ed
  always_comb begin
    ovr_action_a1 = '0;
    for (int q = 0; q < QueueDepth; q++) begin
      ovr_match_a1[q] = ovr_act_a1_i[q].valid && (ovr_act_a1_i[q].index == index_a1_q);
      ovr_action_a1   = ovr_action_a1 | ({ACTION_W{ovr_match_a1[q]}} & ovr_act_a1_i[q].action);
    end
  end

  assign word_a1      = (hit_a1_q && |ovr_match_a1) ? ovr_action_a1 : ram_rdata;
  assign word_load_a1 = (ctx_a1_q.valid && hit_a1_q) || read_a1_q;

  // --------------------------------------------------------------------------
  // A2 registers
  // --------------------------------------------------------------------------
  // The search and mode bits of the context are not needed past P4 and are
  // trimmed in synthesis.
  /* verilator lint_off UNUSEDSIGNAL */
  macl_ctx_t    ctx_a2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         hit_a2_q;
  macl_index_t  index_a2_q;
  logic         read_a2_q;
  macl_action_t word_a2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_a2_q   <= '0;
      hit_a2_q   <= 1'b0;
      index_a2_q <= '0;
      read_a2_q  <= 1'b0;
    end else begin
      ctx_a2_q   <= ctx_a1_q;
      hit_a2_q   <= hit_a1_q;
      index_a2_q <= index_a1_q;
      read_a2_q  <= read_a1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_load_a1) begin
      word_a2_q <= word_a1;
    end
  end

  assign act_rvalid_a2_o = read_a2_q;
  assign act_rdata_a2_o  = word_a2_q;

  // --------------------------------------------------------------------------
  // Result buffer, written on edge O
  // --------------------------------------------------------------------------
  macl_result_t              result_a2;
  logic                      res_full;
  logic                      res_empty;
  logic         [LevelW-1:0] res_level;

  always_comb begin
    result_a2        = '0;
    result_a2.tag    = ctx_a2_q.tag;
    result_a2.ktype  = ctx_a2_q.ktype;
    result_a2.inner  = ctx_a2_q.inner;
    result_a2.hit    = hit_a2_q;
    result_a2.index  = index_a2_q;
    result_a2.action = hit_a2_q ? word_a2_q : default_action_i;
  end

  macl_fifo #(
      .Width($bits(macl_result_t)),
      .Depth(RESULT_DEPTH)
  ) u_result_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ctx_a2_q.valid),
      .data_i (result_a2),
      .full_o (res_full),
      .pop_i  (res_valid_o && res_ready_i),
      .data_o (res_o),
      .empty_o(res_empty),
      .level_o(res_level)
  );

  assign res_valid_o = !res_empty;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT_KNOWN(ResValidKnown_A, res_valid_o)
  `MACL_ASSERT_KNOWN(ActReadValidKnown_A, act_rvalid_a2_o)
  `MACL_ASSERT_HANDSHAKE(Result_A, res_valid_o, res_ready_i, res_o)

  // Credits keep the buffer from overflowing
  `MACL_ASSERT(ResultNoOverflow_A, ctx_a2_q.valid |-> !res_full)
  `MACL_ASSERT(ResultLevel_A, res_level <= LevelW'(RESULT_DEPTH))

  // Action accesses ride in slots only
  `MACL_ASSERT(ActOpInSlot_A, (act_op_g_i.write || act_op_g_i.read) |-> !ctx_g_q.valid)
  `MACL_ASSERT(ActOpOneKind_A, !(act_op_g_i.write && act_op_g_i.read))
  `MACL_ASSERT(ActOpInRange_A,
               (act_op_g_i.write || act_op_g_i.read) |-> {1'b0, act_op_g_i.index} < IndexLimit)

  // Override inputs
  `MACL_ASSERT(CandInRange_A,
               ctx_p4_i.valid && ovr_cand_p4_i.valid |-> {1'b0, ovr_cand_p4_i.index} < IndexLimit)
  `MACL_ASSERT(OvrActUnique_A, ctx_a1_q.valid && hit_a1_q |-> $onehot0(ovr_match_a1))

  // Hit flags ride with a lookup
  `MACL_ASSERT(HitNeedsLookupG_A, hit_g_q |-> ctx_g_q.valid)
  `MACL_ASSERT(HitNeedsLookupA1_A, hit_a1_q |-> ctx_a1_q.valid)
  `MACL_ASSERT(HitNeedsLookupA2_A, hit_a2_q |-> ctx_a2_q.valid)

  // Action read data only answers a read of a slot
  `MACL_ASSERT(ReadAnswersRequest_A, read_a2_q |-> $past(act_op_g_i.read, 2))

  // Module results
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_module_check
    `MACL_ASSERT(V6Module1Quiet_A,
                 ctx_p4_i.valid && ctx_p4_i.mode[bank] == MODE_IPV6 |-> !hit_p4_i[bank][1])
    for (genvar module_id = 0; module_id < MODULES_PER_BANK; module_id++) begin : g_row
      `MACL_ASSERT(RowInRange_A,
                   hit_p4_i[bank][module_id] |-> {1'b0, row_p4_i[bank][module_id]} < RowLimit)
    end
  end

endmodule
