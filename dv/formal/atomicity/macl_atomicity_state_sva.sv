// ============================================================================
// macl_atomicity_state_sva.sv
// Queue invariants of the atomicity proof, bound into the engine
// ============================================================================

`include "macl_assert.svh"

module macl_atomicity_state_sva
  import macl_pkg::*;
  import macl_update_pkg::*;
#(
    parameter int unsigned RulesPerModule = RULES_PER_MODULE,
    parameter int unsigned QueueDepth     = QUEUE_DEPTH,
    localparam int unsigned PtrW = (QueueDepth > 1) ? $clog2(QueueDepth) : 1,
    localparam int unsigned LevelW = $clog2(QueueDepth + 1)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input macl_entry_t  [QueueDepth-1:0]         entry_q,
    input logic         [QueueDepth-1:0]         occupied_q,
    input logic         [QueueDepth-1:0]         void_q,
    input logic         [QueueDepth-1:0]         match_shadow_q,
    input logic         [QueueDepth-1:0]         action_shadow_q,
    input logic         [      PtrW-1:0]         head_q,
    input logic         [      PtrW-1:0]         tail_q,
    input logic         [    LevelW-1:0]         level_q,
    input macl_mode_e   [ NUM_BANKS-1:0]         bank_mode_q,
    input logic                                  init_done,
    input logic         [  STRIDE_W-1:0]         word_q,
    input macl_tbl_wr_t [ NUM_BANKS-1:0]         tbl_wr_k3_o,
    input logic                                  probe_valid
);

  localparam int unsigned RowW = $clog2(RulesPerModule);

  // ==========================================================================
  // Queue ring
  // ==========================================================================
  logic [QueueDepth-1:0][PtrW-1:0] age;
  logic [QueueDepth-1:0]           is_match;
  logic [QueueDepth-1:0]           is_action;
  logic [QueueDepth-1:0]           is_mode;
  logic [QueueDepth-1:0]           younger_match;
  logic [QueueDepth-1:0]           younger_action;
  logic [QueueDepth-1:0]           younger_mode;
  logic [QueueDepth-1:0]           in_ring;

  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      age[e]       = PtrW'(e) - head_q;
      is_match[e]  = entry_q[e].op == ENTRY_WRITE_RULE || entry_q[e].op == ENTRY_DELETE_RULE;
      is_action[e] = entry_q[e].op == ENTRY_WRITE_RULE || entry_q[e].op == ENTRY_WRITE_ACTION;
      is_mode[e]   = entry_q[e].op == ENTRY_SET_MODE;
      in_ring[e]   = 32'(age[e]) < 32'(level_q);
    end
    for (int e = 0; e < QueueDepth; e++) begin
      younger_match[e]  = 1'b0;
      younger_action[e] = 1'b0;
      younger_mode[e]   = 1'b0;
      for (int f = 0; f < QueueDepth; f++) begin
        if (occupied_q[f] && age[f] > age[e]) begin
          if (is_match[f] && entry_q[f].index == entry_q[e].index) younger_match[e] = 1'b1;
          if (is_action[f] && entry_q[f].index == entry_q[e].index) younger_action[e] = 1'b1;
          if (is_mode[f] && entry_q[f].index[RowW+1] == entry_q[e].index[RowW+1]) begin
            younger_mode[e] = 1'b1;
          end
        end
      end
    end
  end

  `MACL_ASSERT(QueueLevelInRange_A, level_q <= LevelW'(QueueDepth))
  `MACL_ASSERT(QueueTail_A, tail_q == PtrW'(head_q + PtrW'(level_q)))
  `MACL_ASSERT(QueueRing_A, occupied_q == in_ring)
  `MACL_ASSERT(QueueEmptyBeforeInit_A, !init_done |-> level_q == '0)

  // ==========================================================================
  // Entries and their relations to younger ones
  // ==========================================================================
  for (genvar e = 0; e < QueueDepth; e++) begin : g_entry
    logic live;

    assign live = occupied_q[e] && !void_q[e] && !is_mode[e];

    `MACL_ASSERT(EntryIndexInRange_A,
                 occupied_q[e] |-> 32'(entry_q[e].index) < 4 * RulesPerModule)
    `MACL_ASSERT(ModeEntryIndex_A,
                 occupied_q[e] && is_mode[e] |-> entry_q[e].index[RowW:0] == '0)
    `MACL_ASSERT(V6EntryModule0_A,
                 occupied_q[e] && !is_mode[e] && entry_q[e].mode == MODE_IPV6 |->
                 !entry_q[e].index[RowW])
    `MACL_ASSERT(LiveEntryMode_A,
                 live |-> entry_q[e].mode == bank_mode_q[entry_q[e].index[RowW+1]])
    `MACL_ASSERT(MatchShadow_A,
                 occupied_q[e] |-> match_shadow_q[e] == (is_match[e] && younger_match[e]))
    `MACL_ASSERT(ActionShadow_A,
                 occupied_q[e] |-> action_shadow_q[e] == (is_action[e] && younger_action[e]))
    `MACL_ASSERT(VoidByMode_A, occupied_q[e] |-> void_q[e] == younger_mode[e])
  end

  // ==========================================================================
  // Write-back and slot use
  // ==========================================================================
  `MACL_ASSERT(WordOnlyForRule_A,
               word_q != '0 |-> init_done && occupied_q[head_q] &&
               entry_q[head_q].op == ENTRY_WRITE_RULE)
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    `MACL_ASSERT(WriteOrProbe_A, !(tbl_wr_k3_o[b].valid && probe_valid))
  end

endmodule

bind macl_update_engine macl_atomicity_state_sva #(
    .RulesPerModule(RulesPerModule),
    .QueueDepth    (QueueDepth)
) u_atomicity_state_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .entry_q        (entry_q),
    .occupied_q     (occupied_q),
    .void_q         (void_q),
    .match_shadow_q (match_shadow_q),
    .action_shadow_q(action_shadow_q),
    .head_q         (head_q),
    .tail_q         (tail_q),
    .level_q        (level_q),
    .bank_mode_q    (bank_mode_q),
    .init_done      (init_done),
    .word_q         (u_writeback.word_q),
    .tbl_wr_k3_o    (tbl_wr_k3_o),
    .probe_valid    (probe_k3_o.valid)
);
