// ============================================================================
// macl_atomicity_state_fv.sv
// Committed rule set against queue, tables and lookups
// ============================================================================

// The state invariants are assertions in the state proof and assumptions in
// the lookup proof, which relies on the state proof.
`define MACL_STATE_INV(expr) if (AssumeState) assume (expr); else assert (expr);

module macl_atomicity_state_fv
  import macl_pkg::*;
  import macl_update_pkg::*;
  import macl_fv_pkg::*;
#(
    parameter int unsigned RulesPerModule = 2,
    parameter int unsigned V4Strides      = 3,
    parameter int unsigned V6Strides      = 6,
    parameter int unsigned BubbleSpacing  = 4,
    parameter int unsigned QueueDepth     = 4,
    parameter bit          AssumeState    = 1'b0,
    parameter bit          CheckLookup    = 1'b0
) (
    input logic           clk_i,
    input logic           rst_ni,
    input macl_fv_drive_t drive_i,
    input logic           pick_i
);

  localparam int unsigned RowW = $clog2(RulesPerModule);
  localparam int unsigned IndexW = RowW + 2;
  localparam int unsigned NumRules = NUM_BANKS * MODULES_PER_BANK * RulesPerModule;
  localparam int unsigned NumTables = V6Strides + MODULES_PER_BANK;
  localparam int unsigned PatternW = STRIDE_W * V6Strides;
  localparam int unsigned V4Bits = STRIDE_W * V4Strides;
  localparam int unsigned Stages = LATENCY - 1;
  localparam int unsigned AgeW = $clog2(LATENCY + 1);
  localparam int unsigned PtrW = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned LevelW = $clog2(QueueDepth + 1);
  localparam int unsigned ActDelay = STAGE_G - STAGE_K3;
  localparam int unsigned R1Delay = STAGE_R1 - STAGE_K3;
  localparam int unsigned P4Delay = STAGE_P4 - STAGE_R1;
  localparam int unsigned CtxValid = $bits(macl_ctx_t) - 1;

  typedef logic [PatternW-1:0] pattern_t;

  // ==========================================================================
  // Block under proof
  // ==========================================================================
  macl_fv_observe_t observe;

  macl_top_fv #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides),
      .BubbleSpacing (BubbleSpacing),
      .QueueDepth    (QueueDepth)
  ) u_fv (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .drive_i  (drive_i),
      .observe_o(observe)
  );

  logic      rst_n;
  logic      init_done;
  logic      cmd_valid;
  macl_cmd_t cmd;
  logic      new_push;

  assign rst_n     = u_fv.u_dut.rst_n;
  assign init_done = u_fv.u_dut.u_update_engine.u_writeback.init_q == INIT_DONE;
  assign cmd_valid = u_fv.u_dut.cmd_valid;
  assign cmd       = u_fv.u_dut.cmd;
  assign new_push  = u_fv.u_dut.u_update_engine.new_push;

  // ==========================================================================
  // Rule encoding, from the interface specification
  // ==========================================================================
  // Only source address bits reach the pattern at this size: 11:0 for IPv4,
  // 23:0 for IPv6.
  localparam pattern_t V4Keep = pattern_t'({V4Bits{1'b1}});

  // ==========================================================================
  // Committed rule set
  // ==========================================================================
  // A command commits when the engine takes its doorbell.
  macl_mode_e [NUM_BANKS-1:0] mode_q;
  logic       [   IndexW-1:0] cmd_index;
  logic                       cmd_bank;
  logic                       cmd_queued;
  logic                       cmd_is_rule;
  logic                       cmd_in_range;
  logic                       cmd_due;
  pattern_t                   cmd_keep;

  assign cmd_index = cmd.index[IndexW-1:0];
  assign cmd_keep  = (mode_q[cmd_index[RowW+1]] == MODE_IPV6) ? '1 : V4Keep;
  assign cmd_bank = cmd_index[RowW+1];
  assign cmd_queued = cmd.opcode inside {OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION,
                                         OP_SET_BANK_MODE};
  assign cmd_is_rule = cmd.opcode inside {OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION};
  assign cmd_in_range = 32'(cmd.index) < NumRules &&
      !(mode_q[cmd_bank] == MODE_IPV6 && cmd_index[RowW]);

  // Doorbells the specification requires to be taken into the queue
  assign cmd_due = cmd_valid && init_done && cmd_queued && (!cmd_is_rule || cmd_in_range) &&
      u_fv.u_dut.u_update_engine.level_q != LevelW'(QueueDepth);

  logic         [ NumRules-1:0] valid_q;
  macl_mode_e   [ NumRules-1:0] rule_mode_q;
  pattern_t     [ NumRules-1:0] value_q;
  pattern_t     [ NumRules-1:0] mask_q;
  macl_action_t [ NumRules-1:0] action_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      mode_q      <= {NUM_BANKS{MODE_IPV4}};
      valid_q     <= '0;
      rule_mode_q <= {NumRules{MODE_IPV4}};
    end else if (new_push) begin
      unique case (cmd.opcode)
        OP_WRITE_RULE: begin
          valid_q[cmd_index]     <= 1'b1;
          rule_mode_q[cmd_index] <= mode_q[cmd_bank];
        end
        OP_DELETE_RULE: valid_q[cmd_index] <= 1'b0;
        OP_WRITE_ACTION: ;
        default: begin
          mode_q[cmd.bank] <= cmd.mode;
          for (int r = 0; r < NumRules; r++) begin
            if ((r >> (RowW + 1)) == int'(cmd.bank)) valid_q[r] <= 1'b0;
          end
        end
      endcase
    end
  end

  // rule payload
  always_ff @(posedge clk_i) begin
    if (new_push && cmd.opcode == OP_WRITE_RULE) begin
      mask_q[cmd_index]  <= PatternW'(cmd.rule.src_mask) & cmd_keep;
      value_q[cmd_index] <= PatternW'(cmd.rule.src_value & cmd.rule.src_mask) & cmd_keep;
    end
    if (new_push && cmd.opcode inside {OP_WRITE_RULE, OP_WRITE_ACTION}) begin
      action_q[cmd_index] <= cmd.rule.action;
    end
  end

  // ==========================================================================
  // Queue of the update engine
  // ==========================================================================
  macl_entry_t [QueueDepth-1:0]           entry;
  pattern_t    [QueueDepth-1:0]           entry_value;
  pattern_t    [QueueDepth-1:0]           entry_mask;
  logic        [QueueDepth-1:0]           occupied;
  logic        [QueueDepth-1:0]           void_bit;
  logic        [QueueDepth-1:0]           match_shadow;
  logic        [QueueDepth-1:0]           action_shadow;
  logic        [      PtrW-1:0]           head;
  logic        [      PtrW-1:0]           tail;
  logic        [    LevelW-1:0]           level;
  logic        [           3:0]           word;
  logic        [QueueDepth-1:0][PtrW-1:0] age_in_queue;
  logic        [QueueDepth-1:0]           is_match;
  logic        [QueueDepth-1:0]           is_action;
  logic        [QueueDepth-1:0]           is_mode;
  logic        [QueueDepth-1:0]           live;

  assign entry         = u_fv.u_dut.u_update_engine.entry_q;
  assign entry_value   = u_fv.u_dut.u_update_engine.value_q;
  assign entry_mask    = u_fv.u_dut.u_update_engine.mask_q;
  assign occupied      = u_fv.u_dut.u_update_engine.occupied_q;
  assign void_bit      = u_fv.u_dut.u_update_engine.void_q;
  assign match_shadow  = u_fv.u_dut.u_update_engine.match_shadow_q;
  assign action_shadow = u_fv.u_dut.u_update_engine.action_shadow_q;
  assign head          = u_fv.u_dut.u_update_engine.head_q;
  assign tail          = u_fv.u_dut.u_update_engine.tail_q;
  assign level         = u_fv.u_dut.u_update_engine.level_q;
  assign word          = u_fv.u_dut.u_update_engine.u_writeback.word_q;

  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      age_in_queue[e] = PtrW'(e) - head;
      is_match[e]     = entry[e].op == ENTRY_WRITE_RULE || entry[e].op == ENTRY_DELETE_RULE;
      is_action[e]    = entry[e].op == ENTRY_WRITE_RULE || entry[e].op == ENTRY_WRITE_ACTION;
      is_mode[e]      = entry[e].op == ENTRY_SET_MODE;
      live[e]         = occupied[e] && !void_bit[e] && !is_mode[e];
    end
  end

  // Youngest live entries of every rule, and mode changes still queued
  logic [ NumRules-1:0]           has_match;
  logic [ NumRules-1:0][PtrW-1:0] last_match;
  logic [ NumRules-1:0]           has_action;
  logic [ NumRules-1:0][PtrW-1:0] last_action;
  logic [NUM_BANKS-1:0]           mode_queued;

  always_comb begin
    has_match   = '0;
    last_match  = '0;
    has_action  = '0;
    last_action = '0;
    mode_queued = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      for (int r = 0; r < NumRules; r++) begin
        if (live[e] && is_match[e] && !match_shadow[e] && entry[e].index == RULE_IDX_W'(r)) begin
          has_match[r]  = 1'b1;
          last_match[r] = PtrW'(e);
        end
        if (live[e] && is_action[e] && !action_shadow[e] && entry[e].index == RULE_IDX_W'(r)) begin
          has_action[r]  = 1'b1;
          last_action[r] = PtrW'(e);
        end
      end
      if (occupied[e] && is_mode[e]) mode_queued[entry[e].index[RowW+1]] = 1'b1;
    end
  end

  // ==========================================================================
  // Tables after the writes in flight
  // ==========================================================================
  // A slot's table write lands two edges after K3. With the writes in flight
  // applied, a table holds what a lookup now in K2 will read.
  typedef logic [TABLE_WORDS-1:0][RulesPerModule-1:0] table_t;

  table_t [NUM_BANKS-1:0][NumTables-1:0] tables;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar t = 0; t < NumTables; t++) begin : g_table
      always_comb begin
        macl_tbl_wr_t wr;
        logic [RulesPerModule-1:0] columns;
        logic [WORD_W-1:0] address;
        for (int w = 0; w < TABLE_WORDS; w++) begin
          tables[b][t][w] = u_fv.u_dut.g_bank[b].u_stride_bank.g_table[t].u_ram.mem_q[w];
        end

        // T0 write
        if (u_fv.u_dut.g_bank[b].u_stride_bank.wen_q[t]) begin
          address = u_fv.u_dut.g_bank[b].u_stride_bank.addr_q[t];
          columns = u_fv.u_dut.g_bank[b].u_stride_bank.wmask_q;
          for (int c = 0; c < RulesPerModule; c++) begin
            if (columns[c]) begin
              tables[b][t][address][c] = u_fv.u_dut.g_bank[b].u_stride_bank.g_table[t].wbit_q[0];
            end
          end
        end

        // K3 write
        wr = u_fv.u_dut.tbl_wr_k3[b];
        if (wr.valid && wr.table_en[t]) begin
          address = (t < V6Strides) ? wr.stride_word : wr.valid_word;
          for (int c = 0; c < RulesPerModule; c++) begin
            if (wr.all_columns || wr.column[RowW-1:0] == RowW'(c)) begin
              tables[b][t][address][c] = wr.table_bit[t];
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Action memory after the writes in flight
  // ==========================================================================
  macl_action_t [NumRules-1:0] actions;
  macl_act_op_t [ActDelay:0]   act_ops;
  logic         [ActDelay:0]   lookup_beside;

  // Action accesses in flight from K3 to G, each beside the lookup context
  // of its own stage
  always_comb begin
    act_ops[0]       = u_fv.u_dut.u_update_engine.act_op_k3_q;
    lookup_beside[0] = u_fv.u_dut.u_frontend.ctx_q.valid;
    for (int s = 0; s < ActDelay; s++) begin
      act_ops[s+1] = u_fv.u_dut.u_update_engine.u_act_op_delay.stage_q[s];
    end
    for (int s = 0; s < R1Delay; s++) begin
      lookup_beside[s+1] = u_fv.u_dut.u_frontend.u_ctx_delay_r1.stage_q[s][CtxValid];
    end
    for (int s = 0; s < P4Delay; s++) begin
      lookup_beside[R1Delay+s+1] = u_fv.u_dut.u_frontend.u_ctx_delay_p4.stage_q[s][CtxValid];
    end
    lookup_beside[ActDelay] = u_fv.u_dut.u_resolver.ctx_g_q.valid;
  end

  always_comb begin
    for (int r = 0; r < NumRules; r++) begin
      actions[r] = u_fv.u_dut.u_resolver.u_action_ram.mem_q[r];
    end
    for (int s = ActDelay; s >= 0; s--) begin
      if (act_ops[s].write) actions[act_ops[s].index[IndexW-1:0]] = act_ops[s].data;
    end
  end

  // ==========================================================================
  // State invariants
  // ==========================================================================
  always_comb begin
    if (rst_ni && rst_n) begin
      // doorbells taken as the specification requires
      if (cmd_valid && cmd_queued) `MACL_STATE_INV(new_push == cmd_due)
      `MACL_STATE_INV(u_fv.u_dut.u_update_engine.bank_mode_q == mode_q)

      // initialization
      `MACL_STATE_INV(u_fv.u_dut.u_update_engine.u_writeback.init_q != 2'd3)
      if (!init_done) begin
        `MACL_STATE_INV(level == '0 && head == tail)
        for (int r = 0; r < NumRules; r++) `MACL_STATE_INV(!valid_q[r])
      end

      // queue ring
      `MACL_STATE_INV(level <= LevelW'(QueueDepth))
      `MACL_STATE_INV(tail == PtrW'(head + PtrW'(level)))
      for (int e = 0; e < QueueDepth; e++) begin
        `MACL_STATE_INV(occupied[e] == (32'(age_in_queue[e]) < 32'(level)))
      end

      // queue entries and their relations to younger ones
      for (int e = 0; e < QueueDepth; e++) begin
        if (occupied[e]) begin
          logic younger_match;
          logic younger_action;
          logic younger_mode;

          `MACL_STATE_INV(entry[e].index[RULE_IDX_W-1:IndexW] == '0)
          if (is_mode[e]) begin
            `MACL_STATE_INV(entry[e].index[RowW:0] == '0)
          end else begin
            `MACL_STATE_INV(!(entry[e].mode == MODE_IPV6 && entry[e].index[RowW]))
          end
          if (live[e]) `MACL_STATE_INV(entry[e].mode == mode_q[entry[e].index[RowW+1]])
          if (entry[e].op == ENTRY_WRITE_RULE) begin
            `MACL_STATE_INV(entry[e].mode == MODE_IPV6 || (entry_mask[e] & ~V4Keep) == '0)
            `MACL_STATE_INV((entry_value[e] & ~entry_mask[e]) == '0)
          end

          younger_match  = 1'b0;
          younger_action = 1'b0;
          younger_mode   = 1'b0;
          for (int f = 0; f < QueueDepth; f++) begin
            if (occupied[f] && age_in_queue[f] > age_in_queue[e]) begin
              if (is_match[f] && entry[f].index == entry[e].index) younger_match = 1'b1;
              if (is_action[f] && entry[f].index == entry[e].index) younger_action = 1'b1;
              if (is_mode[f] && entry[f].index[RowW+1] == entry[e].index[RowW+1]) begin
                younger_mode = 1'b1;
              end
            end
          end
          `MACL_STATE_INV(match_shadow[e] == (is_match[e] && younger_match))
          `MACL_STATE_INV(action_shadow[e] == (is_action[e] && younger_action))
          `MACL_STATE_INV(void_bit[e] == younger_mode)
        end
      end

      // write-back position
      if (word != '0) begin
        `MACL_STATE_INV(init_done && occupied[head] && entry[head].op == ENTRY_WRITE_RULE)
      end

      // a slot writes tables or probes them, never both
      for (int b = 0; b < NUM_BANKS; b++) begin
        `MACL_STATE_INV(!(u_fv.u_dut.tbl_wr_k3[b].valid && u_fv.u_dut.probe_k3.valid))
      end

      // action accesses ride in slots
      for (int s = 0; s <= ActDelay; s++) begin
        if (act_ops[s].write || act_ops[s].read) `MACL_STATE_INV(!lookup_beside[s])
        if (act_ops[s].write) begin
          `MACL_STATE_INV(!act_ops[s].read)
          `MACL_STATE_INV(act_ops[s].index[RULE_IDX_W-1:IndexW] == '0)
        end
      end
    end
  end

  // Every rule against the queue, the tables and the action memory
  for (genvar r = 0; r < NumRules; r++) begin : g_rule
    localparam int unsigned Bank = r >> (RowW + 1);
    localparam int unsigned ModuleId = (r >> RowW) & 1;
    localparam int unsigned Column = r % RulesPerModule;

    logic in_progress;
    logic act_written;
    logic settled;

    // Stride columns of the rule, one bit per table and word
    logic [V6Strides-1:0][STRIDE_VALUES-1:0] column;
    logic [V6Strides-1:0][STRIDE_VALUES-1:0] expected;
    logic [V6Strides-1:0][STRIDE_VALUES-1:0] checked;

    assign settled = init_done && !has_match[r] && !mode_queued[Bank] && valid_q[r];

    always_comb begin
      for (int t = 0; t < V6Strides; t++) begin
        for (int w = 0; w < STRIDE_VALUES; w++) begin
          column[t][w]   = tables[Bank][t][w][Column];
          expected[t][w] = 1'b0;
          checked[t][w]  = 1'b0;
          if (rule_mode_q[r] == MODE_IPV6) begin
            if (ModuleId == 0) begin
              expected[t][w] = ((STRIDE_W'(w) ^ value_q[r][t*STRIDE_W+:STRIDE_W]) &
                                mask_q[r][t*STRIDE_W+:STRIDE_W]) == '0;
              checked[t][w]  = settled || (in_progress && w < int'(word));
            end
          end else if (t >= V4Strides * ModuleId && t < V4Strides * (ModuleId + 1)) begin
            expected[t][w] = ((STRIDE_W'(w) ^ value_q[r][(t-V4Strides*ModuleId)*STRIDE_W+:STRIDE_W]) &
                              mask_q[r][(t-V4Strides*ModuleId)*STRIDE_W+:STRIDE_W]) == '0;
            checked[t][w]  = settled || (in_progress && w < int'(word));
          end
        end
      end
    end

    assign act_written = occupied[head] && live[head] && entry[head].op == ENTRY_WRITE_RULE &&
        !action_shadow[head] && entry[head].index == RULE_IDX_W'(r) && word != '0;
    assign in_progress = occupied[head] && live[head] && entry[head].op == ENTRY_WRITE_RULE &&
        !match_shadow[head] && entry[head].index == RULE_IDX_W'(r) && word != '0;

    always_comb begin
      if (rst_ni && rst_n) begin
        if (valid_q[r]) begin
          `MACL_STATE_INV((value_q[r] & ~mask_q[r]) == '0)
          `MACL_STATE_INV(rule_mode_q[r] == MODE_IPV6 || (mask_q[r] & ~V4Keep) == '0)
          `MACL_STATE_INV(rule_mode_q[r] == mode_q[Bank])
          `MACL_STATE_INV(!(rule_mode_q[r] == MODE_IPV6 && ModuleId == 1))
        end

        // youngest queued command of the rule
        if (has_match[r]) begin
          `MACL_STATE_INV(valid_q[r] == (entry[last_match[r]].op == ENTRY_WRITE_RULE))
          if (valid_q[r]) begin
            `MACL_STATE_INV(entry[last_match[r]].mode == rule_mode_q[r])
            `MACL_STATE_INV(entry_mask[last_match[r]] == mask_q[r])
            `MACL_STATE_INV(entry_value[last_match[r]] == value_q[r])
          end
        end else if (mode_queued[Bank]) begin
          `MACL_STATE_INV(!valid_q[r])
        end
        if (has_action[r]) begin
          `MACL_STATE_INV(entry[last_action[r]].action == action_q[r])
        end

        // settled rule, and the words a write-back has passed
        if (init_done && !has_match[r] && !mode_queued[Bank]) begin
          `MACL_STATE_INV(tables[Bank][V6Strides+ModuleId][0][Column] == valid_q[r])
        end
        `MACL_STATE_INV(((column ^ expected) & checked) == '0)

        // action of a valid rule, and of a rule whose write-back has passed
        // its action write
        if (init_done && !has_action[r] && valid_q[r]) begin
          `MACL_STATE_INV(actions[r] == action_q[r])
        end
        if (act_written) begin
          `MACL_STATE_INV(actions[r] == action_q[r])
        end
      end
    end
  end

  // Key in flight and its expected outcome
  typedef struct packed {
    logic                   valid;
    macl_mode_e             ktype;
    logic [PatternW-1:0]    strides;
  } flight_t;

  typedef struct packed {
    logic                   hit;
    logic [IndexW-1:0]      index;
    macl_action_t           action;
  } expect_t;


  // ==========================================================================
  // Lookup property
  // ==========================================================================
  if (CheckLookup) begin : g_lookup
    logic                       accept;
    logic                       push;
    macl_result_t               pushed;
    flight_t                      offered;
    flight_t        [Stages-1:0]  sent_q;
    logic         [  AgeW-1:0]  age_q;
    expect_t                   expect_q;

    assign accept = drive_i.key_valid && observe.key_ready;
    assign push   = u_fv.u_dut.u_resolver.u_result_fifo.push_i;
    assign pushed = u_fv.u_dut.u_resolver.u_result_fifo.data_i;

    // Stride vector of the key (interface specification, Section 5)
    always_comb begin
      offered.valid   = accept;
      offered.ktype   = macl_mode_e'(drive_i.key_type);
      offered.strides = PatternW'(macl_key_t'(drive_i.key_data).src) &
          ((offered.ktype == MODE_IPV6) ? '1 : V4Keep);
    end

    // sent_q[i] holds the key at stage i (the edge of its handshake is
    // stage 0). The tracked key is picked in K2, where the override and the
    // tables are sampled, and age_q is its stage plus one.
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        sent_q <= '0;
        age_q  <= '0;
      end else begin
        sent_q <= {sent_q[Stages-2:0], offered};
        if (age_q == '0 && sent_q[STAGE_K2].valid && pick_i) begin
          age_q <= AgeW'(STAGE_K2 + 2);
        end else if (age_q == AgeW'(Stages)) begin
          age_q <= '0;
        end else if (age_q != '0) begin
          age_q <= age_q + 1'b1;
        end
      end
    end

    // Lowest committed rule that matches the key in K2
    expect_t expect_k2;

    always_comb begin
      expect_k2 = '0;
      for (int r = NumRules - 1; r >= 0; r--) begin
        if (valid_q[r] && rule_mode_q[r] == sent_q[STAGE_K2].ktype &&
            ((sent_q[STAGE_K2].strides ^ value_q[r]) & mask_q[r]) == '0) begin
          expect_k2.hit    = 1'b1;
          expect_k2.index  = IndexW'(r);
          expect_k2.action = action_q[r];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (age_q == '0 && sent_q[STAGE_K2].valid && pick_i) begin
        expect_q <= expect_k2;
      end
    end

    always_comb begin
      if (rst_ni && rst_n) begin
        assert (push == sent_q[Stages-1].valid);
        assert (u_fv.u_dut.k2_valid == sent_q[STAGE_K2].valid);
        assert (age_q == '0 || (age_q > AgeW'(STAGE_K2 + 1) && age_q <= AgeW'(Stages)));
        if (age_q != '0) assert (sent_q[age_q-1'b1].valid);
        if (age_q == AgeW'(Stages)) begin
          assert (push && pushed.hit == expect_q.hit);
          if (expect_q.hit) begin
            assert (pushed.index == RULE_IDX_W'(expect_q.index));
            assert (pushed.action == expect_q.action);
          end else begin
            assert (pushed.index == '0);
            assert (pushed.action == u_fv.u_dut.default_action);
          end
        end
      end
    end

    // ------------------------------------------------------------------------
    // Cover points
    // ------------------------------------------------------------------------
    logic                         pick;
    logic                         release_head;
    logic         [NumRules-1:0]  key_columns;
    macl_action_t [NumRules-1:0]  prior_action_q;
    logic                         written_q;
    logic         [  IndexW-1:0]  written_index_q;
    logic                         written_new_q;
    macl_action_t                 written_action_q;
    logic                         delete_race;
    logic         [  IndexW-1:0]  delete_index;
    logic                         written_pick_q;
    logic         [  IndexW-1:0]  written_pick_index_q;
    macl_action_t                 written_pick_action_q;
    logic                         delete_pick_q;
    logic         [  IndexW-1:0]  delete_index_q;
    logic                         bubble_behind_q;
    logic                         engaged_q;
    logic         [  IndexW-1:0]  engaged_index_q;

    assign pick         = age_q == '0 && sent_q[STAGE_K2].valid && pick_i;
    assign release_head = u_fv.u_dut.u_update_engine.wb_release;

    // Rules whose table columns match the key now in K2
    always_comb begin
      for (int r = 0; r < NumRules; r++) begin
        key_columns[r] = tables[r>>(RowW+1)][V6Strides+((r>>RowW)&1)][0][r%RulesPerModule] &&
            sent_q[STAGE_K2].ktype == mode_q[r>>(RowW+1)];
        for (int t = 0; t < V6Strides; t++) begin
          if (mode_q[r>>(RowW+1)] == MODE_IPV6) begin
            key_columns[r] &= tables[r>>(RowW+1)][t][
                sent_q[STAGE_K2].strides[t*STRIDE_W+:STRIDE_W]][r%RulesPerModule];
          end else if (t >= V4Strides * ((r >> RowW) & 1) &&
                       t < V4Strides * (((r >> RowW) & 1) + 1)) begin
            key_columns[r] &= tables[r>>(RowW+1)][t][sent_q[STAGE_K2].strides[
                (t-V4Strides*((r>>RowW)&1))*STRIDE_W+:STRIDE_W]][r%RulesPerModule];
          end
        end
      end
    end

    // Delete rule then Write action queued for a rule the tables still hold
    always_comb begin
      delete_race  = 1'b0;
      delete_index = '0;
      for (int r = 0; r < NumRules; r++) begin
        if (has_match[r] && entry[last_match[r]].op == ENTRY_DELETE_RULE && has_action[r] &&
            entry[last_action[r]].op == ENTRY_WRITE_ACTION && key_columns[r]) begin
          delete_race  = 1'b1;
          delete_index = IndexW'(r);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (new_push && cmd.opcode == OP_WRITE_RULE) begin
        prior_action_q[cmd_index] <= actions[cmd_index];
      end
    end

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        written_q        <= 1'b0;
        written_index_q  <= '0;
        written_new_q    <= 1'b0;
        written_action_q <= '0;
        written_pick_q        <= 1'b0;
        written_pick_index_q  <= '0;
        written_pick_action_q <= '0;
        delete_pick_q         <= 1'b0;
        delete_index_q        <= '0;
        bubble_behind_q       <= 1'b0;
        engaged_q             <= 1'b0;
        engaged_index_q       <= '0;
      end else begin
        // complete write-back of the youngest Write rule of an index
        if (release_head && entry[head].op == ENTRY_WRITE_RULE && live[head] &&
            !match_shadow[head] && !action_shadow[head]) begin
          written_q        <= 1'b1;
          written_index_q  <= entry[head].index[IndexW-1:0];
          written_new_q    <= entry[head].action != prior_action_q[entry[head].index[IndexW-1:0]];
          written_action_q <= entry[head].action;
        end

        if (pick) begin
          written_pick_q        <= written_q && written_new_q && expect_k2.hit &&
              expect_k2.index == written_index_q && expect_k2.action == written_action_q;
          written_pick_index_q  <= written_index_q;
          written_pick_action_q <= written_action_q;
          delete_pick_q         <= delete_race;
          delete_index_q        <= delete_index;
          bubble_behind_q       <= 1'b0;
          engaged_q             <= 1'b0;
        end

        // an action command engaged behind a bubble that follows the key
        if (age_q != '0 && !u_fv.u_dut.k2_valid) begin
          bubble_behind_q <= 1'b1;
        end
        if (age_q != '0 && bubble_behind_q && age_q < AgeW'(STAGE_A1) && new_push &&
            cmd.opcode inside {OP_WRITE_RULE, OP_WRITE_ACTION}) begin
          engaged_q       <= 1'b1;
          engaged_index_q <= cmd_index;
        end
      end
    end

    // The lookup proof ties the result to the outcome expected in K2, so
    // these points are taken at the pick, 13 edges before the result.
    always_ff @(posedge clk_i) begin
      if (rst_ni && rst_n && pick) begin
        write_then_hit : cover (written_q && written_new_q && expect_k2.hit &&
                                expect_k2.index == written_index_q &&
                                expect_k2.action == written_action_q);
        delete_then_action : cover (delete_race &&
                                    !(expect_k2.hit && expect_k2.index == delete_index));
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && rst_n && age_q == AgeW'(Stages)) begin
        bubble_before_engage : cover (engaged_q && pushed.hit &&
                                      pushed.index == RULE_IDX_W'(engaged_index_q));
        write_then_hit_result : cover (written_pick_q && pushed.hit &&
                                       pushed.index == RULE_IDX_W'(written_pick_index_q) &&
                                       pushed.action == written_pick_action_q);
        delete_then_action_result : cover (delete_pick_q && !(pushed.hit &&
                                           pushed.index == RULE_IDX_W'(delete_index_q)));
      end
    end
  end

endmodule

`undef MACL_STATE_INV
