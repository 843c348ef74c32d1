// ============================================================================
// macl_update_engine.sv
// Rule update engine: commands, override queue, slots
// ============================================================================

`include "macl_assert.svh"

module macl_update_engine
  import macl_pkg::*;
  import macl_update_pkg::*;
#(
    parameter int unsigned RulesPerModule = RULES_PER_MODULE,
    parameter int unsigned V4Strides      = V4_STRIDES,
    parameter int unsigned V6Strides      = V6_STRIDES,
    parameter int unsigned QueueDepth     = QUEUE_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    // Commands
    input  logic                       cmd_valid_i,
    input  macl_cmd_t                  cmd_i,
    output logic                       cmd_ready_o,
    output macl_err_e                  cmd_resp_o,
    output logic                       chk_commit_o,
    output macl_mode_e [NUM_BANKS-1:0] bank_mode_o,
    output logic                       init_done_o,

    // Slots
    output logic                          slot_req_o,
    input  logic                          k2_valid_i,
    input  macl_mode_e                    k2_type_i,
    input  macl_strides_t                 k2_strides_i,
    output macl_tbl_wr_t  [NUM_BANKS-1:0] tbl_wr_k3_o,
    output macl_probe_t                   probe_k3_o,
    output macl_probe_t                   probe_r1_o,
    input  logic          [NUM_BANKS-1:0] tap_valid_r2_i,
    input  logic          [NUM_BANKS-1:0] tap_bit_r2_i,

    // Override
    output macl_ovr_idx_t [QueueDepth-1:0] ovr_mask_r1_o,
    output logic          [ NUM_BANKS-1:0] flush_r1_o,
    output macl_ovr_idx_t                  ovr_cand_p4_o,
    output macl_ovr_act_t [QueueDepth-1:0] ovr_act_a1_o,

    // Action memory
    output macl_act_op_t act_op_g_o,
    input  logic         act_rvalid_a2_i,
    input  macl_action_t act_rdata_a2_i,

    // Readback and status
    input  logic                   rb_release_i,
    output macl_rb_t               rb_o,
    output logic     [QUEUE_W-1:0] queue_level_o,
    output logic                   busy_o
);

  localparam int unsigned RowW = $clog2(RulesPerModule);
  localparam int unsigned PatternW = STRIDE_W * V6Strides;
  localparam int unsigned V4KeyW = STRIDE_W * V4Strides;
  localparam int unsigned PtrW = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned LevelW = $clog2(QueueDepth + 1);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [PatternW-1:0] pattern_t;

  `MACL_ASSERT_STATIC(RulesPowerOfTwo_A, RulesPerModule == (1 << RowW) && RowW >= 1)
  `MACL_ASSERT_STATIC(RulesFitIndex_A, RowW + 2 <= RULE_IDX_W)
  `MACL_ASSERT_STATIC(StrideCounts_A, V6Strides >= 2 * V4Strides && V6Strides <= V6_STRIDES)
  `MACL_ASSERT_STATIC(QueueFitsLevel_A, LevelW <= QUEUE_W && QueueDepth >= 1)

  // --------------------------------------------------------------------------
  // Queue entries
  // --------------------------------------------------------------------------
  macl_entry_t [QueueDepth-1:0] entry_q;
  pattern_t    [QueueDepth-1:0] value_q;
  pattern_t    [QueueDepth-1:0] mask_q;
  logic        [QueueDepth-1:0] occupied_q;
  logic        [QueueDepth-1:0] void_q;
  logic        [QueueDepth-1:0] match_shadow_q;
  logic        [QueueDepth-1:0] action_shadow_q;
  logic        [QueueDepth-1:0] rb_older_q;
  logic        [QueueDepth-1:0] rb_younger_q;
  ptr_t                         head_q;
  ptr_t                         tail_q;
  logic        [    LevelW-1:0] level_q;
  macl_mode_e  [ NUM_BANKS-1:0] bank_mode_q;

  logic                         init_done;
  logic                         wb_release;
  logic                         queue_full;

  assign queue_full = (level_q == LevelW'(QueueDepth));

  // --------------------------------------------------------------------------
  // Command checks
  // --------------------------------------------------------------------------
  logic                    cmd_take;
  logic                    cmd_known;
  logic                    cmd_is_rule;
  logic                    cmd_bad_index;
  logic                    cmd_queued;
  logic                    cmd_accept;
  logic       [BANK_W-1:0] cmd_bank;
  macl_mode_e              cmd_bank_mode;
  macl_rb_t                readback;

  assign cmd_take      = cmd_valid_i && cmd_ready_o;
  assign cmd_bank      = cmd_i.index[RowW+1];
  assign cmd_bank_mode = bank_mode_q[cmd_bank];

  always_comb begin
    cmd_known   = 1'b0;
    cmd_is_rule = 1'b0;
    cmd_queued  = 1'b0;
    unique case (cmd_i.opcode)
      OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION: begin
        cmd_known   = 1'b1;
        cmd_is_rule = 1'b1;
        cmd_queued  = 1'b1;
      end
      OP_SET_BANK_MODE: begin
        cmd_known  = 1'b1;
        cmd_queued = 1'b1;
      end
      OP_COMMIT_CHECKERS: cmd_known = 1'b1;
      OP_READ_RULE: begin
        cmd_known   = 1'b1;
        cmd_is_rule = 1'b1;
      end
      default: ;
    endcase

    cmd_bad_index = cmd_is_rule &&
        (32'(cmd_i.index) >= 4 * RulesPerModule ||
         (cmd_i.index[RowW] && cmd_bank_mode == MODE_IPV6));

    if (!cmd_known) begin
      cmd_resp_o = ERR_BAD_OPCODE;
    end else if (cmd_bad_index) begin
      cmd_resp_o = ERR_BAD_INDEX;
    end else if (cmd_queued && queue_full) begin
      cmd_resp_o = ERR_QUEUE_FULL;
    end else if (cmd_i.opcode == OP_READ_RULE && readback.state != RB_IDLE) begin
      cmd_resp_o = ERR_READBACK_BUSY;
    end else begin
      cmd_resp_o = ERR_NONE;
    end
  end

  assign cmd_accept   = cmd_take && (cmd_resp_o == ERR_NONE);
  assign cmd_ready_o  = init_done;
  assign chk_commit_o = cmd_accept && cmd_i.opcode == OP_COMMIT_CHECKERS;

  // --------------------------------------------------------------------------
  // New entry
  // --------------------------------------------------------------------------
  macl_entry_t new_entry;
  macl_tern_t  new_tern;
  pattern_t    pattern_keep;
  logic        new_push;

  assign new_push     = cmd_accept && cmd_queued;
  assign pattern_keep = (cmd_bank_mode == MODE_IPV6) ? '1 : pattern_t'({V4KeyW{1'b1}});
  assign new_tern     = macl_compile_rule(cmd_i.rule, cmd_bank_mode);

  always_comb begin
    new_entry        = '0;
    new_entry.index  = cmd_i.index;
    new_entry.mode   = cmd_bank_mode;
    new_entry.action = cmd_i.rule.action;
    unique case (cmd_i.opcode)
      OP_WRITE_RULE:   new_entry.op = ENTRY_WRITE_RULE;
      OP_DELETE_RULE:  new_entry.op = ENTRY_DELETE_RULE;
      OP_WRITE_ACTION: new_entry.op = ENTRY_WRITE_ACTION;
      default: begin
        new_entry.op    = ENTRY_SET_MODE;
        new_entry.index = macl_index_t'(cmd_i.bank) << (RowW + 1);
        new_entry.mode  = cmd_i.mode;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Commit relations
  // --------------------------------------------------------------------------
  // An older entry loses matching or action to a younger one of its index,
  // and a mode change voids every older entry of its bank. Settling this
  // here leaves only the pattern compares for the K3 snapshot.
  logic        [QueueDepth-1:0] same_index;
  logic        [QueueDepth-1:0] same_bank;
  logic        [QueueDepth-1:0] rb_conflict;
  logic                         new_rb_conflict;
  macl_index_t                  rb_index;
  logic        [QueueDepth-1:0] is_match_op;
  logic        [QueueDepth-1:0] is_action_op;
  logic                         new_match_op;
  logic                         new_action_op;
  logic                         rb_start;

  assign new_match_op  = new_entry.op == ENTRY_WRITE_RULE || new_entry.op == ENTRY_DELETE_RULE;
  assign new_action_op = new_entry.op == ENTRY_WRITE_RULE || new_entry.op == ENTRY_WRITE_ACTION;
  assign rb_start      = cmd_accept && cmd_i.opcode == OP_READ_RULE;

  for (genvar e = 0; e < QueueDepth; e++) begin : g_relation
    assign is_match_op[e] = entry_q[e].op == ENTRY_WRITE_RULE || entry_q[e].op == ENTRY_DELETE_RULE;
    assign is_action_op[e] = entry_q[e].op == ENTRY_WRITE_RULE ||
                             entry_q[e].op == ENTRY_WRITE_ACTION;
    assign same_index[e] = entry_q[e].op != ENTRY_SET_MODE && entry_q[e].index == cmd_i.index;
    assign same_bank[e] = entry_q[e].index[RowW+1] == new_entry.index[RowW+1];
    assign rb_conflict[e]  = entry_q[e].index[RowW+1] == rb_index[RowW+1] &&
        (entry_q[e].op == ENTRY_SET_MODE || entry_q[e].index[RowW-1:0] == rb_index[RowW-1:0]);
  end

  // Readback conflict: same bank and row, or a mode change of the bank. The
  // doorbell of a Read rule compares against its own index.
  assign rb_index = rb_start ? cmd_i.index : readback.index;
  assign new_rb_conflict = new_entry.index[RowW+1] == rb_index[RowW+1] &&
      (new_entry.op == ENTRY_SET_MODE || new_entry.index[RowW-1:0] == rb_index[RowW-1:0]);

  // --------------------------------------------------------------------------
  // Queue registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q      <= '0;
      void_q          <= '0;
      match_shadow_q  <= '0;
      action_shadow_q <= '0;
      rb_older_q      <= '0;
      rb_younger_q    <= '0;
      head_q          <= '0;
      tail_q          <= '0;
      level_q         <= '0;
      bank_mode_q     <= {NUM_BANKS{MODE_IPV4}};
    end else begin
      // release of the head
      if (wb_release) begin
        occupied_q[head_q] <= 1'b0;
        head_q             <= (head_q == ptr_t'(QueueDepth - 1)) ? '0 : head_q + 1'b1;
      end

      // readback doorbell
      if (rb_start) begin
        for (int unsigned e = 0; e < QueueDepth; e++) begin
          rb_older_q[e]   <= rb_conflict[e];
          rb_younger_q[e] <= 1'b0;
        end
      end

      // queued commit
      if (new_push) begin
        for (int unsigned e = 0; e < QueueDepth; e++) begin
          if (new_match_op && is_match_op[e] && same_index[e]) match_shadow_q[e] <= 1'b1;
          if (new_action_op && is_action_op[e] && same_index[e]) action_shadow_q[e] <= 1'b1;
          if (new_entry.op == ENTRY_SET_MODE && same_bank[e]) void_q[e] <= 1'b1;
        end
        if (new_entry.op == ENTRY_SET_MODE) begin
          bank_mode_q[cmd_i.bank] <= cmd_i.mode;
        end

        occupied_q[tail_q]      <= 1'b1;
        void_q[tail_q]          <= 1'b0;
        match_shadow_q[tail_q]  <= 1'b0;
        action_shadow_q[tail_q] <= 1'b0;
        rb_older_q[tail_q]      <= 1'b0;
        rb_younger_q[tail_q]    <= readback.state == RB_BUSY && new_rb_conflict;
        tail_q                  <= (tail_q == ptr_t'(QueueDepth - 1)) ? '0 : tail_q + 1'b1;
      end

      level_q <= level_q + LevelW'(new_push) - LevelW'(wb_release);
    end
  end

  // entry payload
  always_ff @(posedge clk_i) begin
    if (new_push) begin
      entry_q[tail_q] <= new_entry;
      value_q[tail_q] <= new_tern.value[PatternW-1:0] & pattern_keep;
      mask_q[tail_q]  <= new_tern.mask[PatternW-1:0] & pattern_keep;
    end
  end

  // --------------------------------------------------------------------------
  // Override
  // --------------------------------------------------------------------------
  logic [QueueDepth-1:0] live;
  logic [ NUM_BANKS-1:0] flush;

  always_comb begin
    flush = '0;
    for (int unsigned e = 0; e < QueueDepth; e++) begin
      live[e] = occupied_q[e] && !void_q[e] && entry_q[e].op != ENTRY_SET_MODE;
      if (occupied_q[e] && entry_q[e].op == ENTRY_SET_MODE) begin
        flush[entry_q[e].index[RowW+1]] = 1'b1;
      end
    end
  end

  macl_override #(
      .RulesPerModule(RulesPerModule),
      .V6Strides     (V6Strides),
      .QueueDepth    (QueueDepth)
  ) u_override (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .k2_valid_i   (k2_valid_i),
      .k2_type_i    (k2_type_i),
      .k2_strides_i (k2_strides_i),
      .bank_mode_i  (bank_mode_q),
      .entry_i      (entry_q),
      .value_i      (value_q),
      .mask_i       (mask_q),
      .live_i       (live),
      .match_last_i (~match_shadow_q),
      .action_last_i(~action_shadow_q),
      .flush_i      (flush),
      .ovr_mask_r1_o(ovr_mask_r1_o),
      .flush_r1_o   (flush_r1_o),
      .ovr_cand_p4_o(ovr_cand_p4_o),
      .ovr_act_a1_o (ovr_act_a1_o)
  );

  // --------------------------------------------------------------------------
  // Slot arbitration
  // --------------------------------------------------------------------------
  // A slot is a cycle with no lookup entering K3. Initialization comes first,
  // then the readback when it holds its turn, then write-back.
  logic         slot;
  logic         wb_req;
  logic         wb_go;
  logic         rb_req;
  logic         rb_go;
  logic         head_valid;
  logic         rb_blocked;
  logic         rb_supersede;
  macl_act_op_t wb_act_op;
  macl_act_op_t rb_act_op;
  macl_act_op_t act_op_k3_q;

  assign slot         = !k2_valid_i;
  assign head_valid   = occupied_q[head_q];
  assign rb_go        = slot && init_done && rb_req;
  assign wb_go        = slot && wb_req && !rb_go;
  assign rb_blocked   = |(occupied_q & rb_older_q);
  assign rb_supersede = head_valid && rb_younger_q[head_q];

  macl_writeback #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides)
  ) u_writeback (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .go_i        (wb_go),
      .head_valid_i(head_valid),
      .head_i      (entry_q[head_q]),
      .head_value_i(value_q[head_q]),
      .head_mask_i (mask_q[head_q]),
      .req_o       (wb_req),
      .release_o   (wb_release),
      .init_done_o (init_done),
      .tbl_wr_k3_o (tbl_wr_k3_o),
      .act_op_o    (wb_act_op)
  );

  macl_readback #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides)
  ) u_readback (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (rb_start),
      .start_index_i  (cmd_i.index),
      .start_mode_i   (cmd_bank_mode),
      .release_i      (rb_release_i),
      .blocked_i      (rb_blocked),
      .supersede_i    (rb_supersede),
      .wb_pending_i   (head_valid),
      .wb_release_i   (wb_release),
      .go_i           (rb_go),
      .req_o          (rb_req),
      .probe_k3_o     (probe_k3_o),
      .probe_r1_o     (probe_r1_o),
      .act_op_o       (rb_act_op),
      .tap_valid_r2_i (tap_valid_r2_i),
      .tap_bit_r2_i   (tap_bit_r2_i),
      .act_rvalid_a2_i(act_rvalid_a2_i),
      .act_rdata_a2_i (act_rdata_a2_i),
      .rb_o           (readback)
  );

  // --------------------------------------------------------------------------
  // Action access to G
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_op_k3_q <= '0;
    end else begin
      act_op_k3_q <= wb_act_op | rb_act_op;
    end
  end

  macl_delay #(
      .Width($bits(macl_act_op_t)),
      .Depth(STAGE_G - STAGE_K3)
  ) u_act_op_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (act_op_k3_q),
      .q_o   (act_op_g_o)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign bank_mode_o   = bank_mode_q;
  assign init_done_o   = init_done;
  assign slot_req_o    = wb_req || rb_req;
  assign rb_o          = readback;
  assign queue_level_o = QUEUE_W'(level_q);
  assign busy_o        = (level_q != '0) || (readback.state == RB_BUSY);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] tbl_wr_valid;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_wr_valid
    assign tbl_wr_valid[b] = tbl_wr_k3_o[b].valid;
  end

  `MACL_ASSERT_HANDSHAKE(CmdHeld_A, cmd_valid_i, cmd_ready_o, cmd_i)
  `MACL_ASSERT(QueueNoOverflow_A, new_push |-> level_q < LevelW'(QueueDepth))
  `MACL_ASSERT(QueueNoUnderflow_A, wb_release |-> level_q != '0 && head_valid)
  `MACL_ASSERT(QueueLevelMatches_A, $countones(occupied_q) == int'(level_q))
  `MACL_ASSERT(OneTableOpPerSlot_A, !(|tbl_wr_valid && probe_k3_o.valid))
  `MACL_ASSERT(OneActionAccessPerSlot_A, !(wb_act_op.write && rb_act_op.read))
  `MACL_ASSERT(TableOpOnlyInSlot_A, k2_valid_i |=> !(|tbl_wr_valid) && !probe_k3_o.valid)
  `MACL_ASSERT(ActionOnlyInSlot_A, k2_valid_i |=> !act_op_k3_q.write && !act_op_k3_q.read)
  `MACL_ASSERT(ReleaseInSlot_A, wb_release |-> wb_go)
  `MACL_ASSERT(ReadbackOneOutstanding_A, rb_start |-> readback.state == RB_IDLE)
  `MACL_ASSERT(SlotReqLowWhenIdle_A,
               init_done && level_q == '0 && readback.state != RB_BUSY |-> !slot_req_o)
  `MACL_ASSERT(NoCommandBeforeInit_A, !init_done |-> !cmd_accept)
  `MACL_ASSERT(NoKeyBeforeInit_A, !init_done |-> !k2_valid_i)
  `MACL_ASSERT_KNOWN(CmdReadyKnown_A, cmd_ready_o)
  `MACL_ASSERT_KNOWN(SlotReqKnown_A, slot_req_o)

  // Entries that still apply carry the current mode of their bank
  for (genvar e = 0; e < QueueDepth; e++) begin : g_entry_check
    `MACL_ASSERT(LiveEntryModeCurrent_A,
                 live[e] |-> entry_q[e].mode == bank_mode_q[entry_q[e].index[RowW+1]])
  end

endmodule
