// ============================================================================
// macl_atomicity_slice_sva.sv
// Per-rule atomicity invariants bound into macl_top
// ============================================================================

`include "macl_assert.svh"

module macl_atomicity_slice_sva
  import macl_pkg::*;
  import macl_update_pkg::*;
#(
    parameter  int unsigned RulesPerModule = RULES_PER_MODULE,
    parameter  int unsigned V4Strides      = V4_STRIDES,
    parameter  int unsigned V6Strides      = V6_STRIDES,
    parameter  int unsigned QueueDepth     = QUEUE_DEPTH,
    parameter  int unsigned WatchIndex     = 0,
    localparam int unsigned NumTables      = V6Strides + MODULES_PER_BANK
) (
    input logic clk_i,
    input logic rst_ni,

    // Doorbell write and engine command
    input logic                       awvalid_i,
    input logic                       awready_i,
    input logic      [AXI_ADDR_W-1:0] awaddr_i,
    input logic                       wvalid_i,
    input logic                       wready_i,
    input logic                       bvalid_i,
    input logic                       bready_i,
    input logic      [           1:0] bresp_i,
    input logic                       cmd_take_i,
    input logic                       cmd_accept_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input macl_cmd_t                  cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Queue and write-back
    input macl_entry_t  [          QueueDepth-1:0]                  entry_i,
    input logic         [          QueueDepth-1:0][4*V6Strides-1:0] value_i,
    input logic         [          QueueDepth-1:0][4*V6Strides-1:0] mask_i,
    input logic         [          QueueDepth-1:0]                  occupied_i,
    input logic         [          QueueDepth-1:0]                  void_i,
    input logic         [          QueueDepth-1:0]                  match_shadow_i,
    input logic         [          QueueDepth-1:0]                  action_shadow_i,
    input logic         [  $clog2(QueueDepth)-1:0]                  head_i,
    input logic         [$clog2(QueueDepth+1)-1:0]                  level_i,
    input macl_mode_e   [           NUM_BANKS-1:0]                  bank_mode_i,
    input logic                                                     init_done_i,
    input logic         [            STRIDE_W-1:0]                  wb_word_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input macl_act_op_t                                             act_op_k3_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lookup
    input logic                           k2_valid_i,
    input macl_mode_e                     k2_type_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input macl_strides_t                  k2_strides_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input macl_ovr_idx_t [QueueDepth-1:0] cand_k3_i,
    input macl_ovr_act_t [QueueDepth-1:0] ovr_act_a1_i,
    input logic                           push_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input macl_result_t                   pushed_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned RowBits = $clog2(RulesPerModule);
  localparam int unsigned NumRules = NUM_BANKS * MODULES_PER_BANK * RulesPerModule;
  localparam int unsigned PatternW = STRIDE_W * V6Strides;
  localparam int unsigned V4PatternW = STRIDE_W * V4Strides;
  localparam int unsigned WatchBank = WatchIndex / (MODULES_PER_BANK * RulesPerModule);
  localparam int unsigned WatchModule = (WatchIndex / RulesPerModule) % MODULES_PER_BANK;
  localparam int unsigned WatchRow = WatchIndex % RulesPerModule;
  localparam int unsigned SliceRules = (RulesPerModule < SLICE_RULES) ? RulesPerModule : SLICE_RULES;
  localparam int unsigned WatchSlice = WatchRow / SliceRules;
  localparam int unsigned ActDelay = STAGE_G - STAGE_K3;
  localparam int unsigned Words = STRIDE_VALUES;
  localparam logic [11:0] AddrDoorbell = 12'h024;

  `MACL_ASSERT_STATIC(WatchInRange_A, WatchIndex < NumRules)

  typedef logic [PatternW-1:0] pattern_t;

  // ==========================================================================
  // Rule compile
  // ==========================================================================
  // Stride-vector layout of the interface specification, cut to the build
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void compile(input macl_rule_t rule, input macl_mode_e mode,
                                  output pattern_t value, output pattern_t mask);
    logic [NUM_CHECKERS-1:0] sport_hits;
    logic [NUM_CHECKERS-1:0] dport_hits;
    logic [      PORT_W-1:0] sport_mask;
    logic [      PORT_W-1:0] dport_mask;
    logic [    V6_KEY_W-1:0] full_value;
    logic [    V6_KEY_W-1:0] full_mask;

    sport_hits = rule.sport_use_checker ? NUM_CHECKERS'(1) << rule.sport_checker : '0;
    dport_hits = rule.dport_use_checker ? NUM_CHECKERS'(1) << rule.dport_checker : '0;
    sport_mask = rule.sport_use_checker ? '0 : rule.sport_mask;
    dport_mask = rule.dport_use_checker ? '0 : rule.dport_mask;
    if (mode == MODE_IPV6) begin
      full_mask = {
        dport_hits,
        sport_hits,
        rule.proto_mask,
        dport_mask,
        sport_mask,
        rule.dst_mask,
        rule.src_mask
      };
      full_value = {
        dport_hits,
        sport_hits,
        rule.proto_value,
        rule.dport_value,
        rule.sport_value,
        rule.dst_value,
        rule.src_value
      };
      mask = pattern_t'(full_mask);
    end else begin
      full_mask = V6_KEY_W'({
        dport_hits,
        sport_hits,
        rule.proto_mask,
        dport_mask,
        sport_mask,
        rule.dst_mask[31:0],
        rule.src_mask[31:0]
      });
      full_value = V6_KEY_W'({
        dport_hits,
        sport_hits,
        rule.proto_value,
        rule.dport_value,
        rule.sport_value,
        rule.dst_value[31:0],
        rule.src_value[31:0]
      });
      mask = pattern_t'(full_mask) & pattern_t'({V4PatternW{1'b1}});
    end
    value = pattern_t'(full_value) & mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic column_bit(input logic [STRIDE_W-1:0] word,
                                      input logic [STRIDE_W-1:0] value,
                                      input logic [STRIDE_W-1:0] mask);
    return ((word ^ value) & mask) == '0;
  endfunction

  // ==========================================================================
  // Shadow of the watched rule
  // ==========================================================================
  // Tables and actions preloaded by a bench are unknown until a command
  // decides them, so each half of the shadow carries a known bit. Benches
  // preload after Set bank mode, so that command makes both halves unknown.
  logic         match_known_q;
  logic         action_known_q;
  logic         valid_q;
  macl_mode_e   mode_q;
  pattern_t     value_q;
  pattern_t     mask_q;
  macl_action_t action_q;
  pattern_t     new_value;
  pattern_t     new_mask;
  logic         names_watch;

  always_comb begin
    compile(cmd_i.rule, bank_mode_i[WatchBank], new_value, new_mask);
  end

  assign names_watch = cmd_i.index == macl_index_t'(WatchIndex);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_known_q  <= 1'b0;
      action_known_q <= 1'b0;
      valid_q        <= 1'b0;
      mode_q         <= MODE_IPV4;
      value_q        <= '0;
      mask_q         <= '0;
      action_q       <= '0;
    end else if (cmd_accept_i) begin
      unique case (cmd_i.opcode)
        OP_WRITE_RULE: begin
          if (names_watch) begin
            match_known_q  <= 1'b1;
            action_known_q <= 1'b1;
            valid_q        <= 1'b1;
            mode_q         <= bank_mode_i[WatchBank];
            value_q        <= new_value;
            mask_q         <= new_mask;
            action_q       <= cmd_i.rule.action;
          end
        end
        OP_DELETE_RULE: begin
          if (names_watch) begin
            match_known_q <= 1'b1;
            valid_q       <= 1'b0;
          end
        end
        OP_WRITE_ACTION: begin
          if (names_watch) begin
            action_known_q <= 1'b1;
            action_q       <= cmd_i.rule.action;
          end
        end
        OP_SET_BANK_MODE: begin
          if (cmd_i.bank == BANK_W'(WatchBank)) begin
            match_known_q  <= 1'b0;
            action_known_q <= 1'b0;
            valid_q        <= 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Doorbell window
  // ==========================================================================
  logic aw_doorbell_q;
  logic w_done_q;
  logic taken_q;
  logic accepted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_doorbell_q <= 1'b0;
      w_done_q      <= 1'b0;
      taken_q       <= 1'b0;
      accepted_q    <= 1'b0;
    end else begin
      if (awvalid_i && awready_i) aw_doorbell_q <= awaddr_i == AddrDoorbell;
      if (wvalid_i && wready_i) w_done_q <= 1'b1;
      if (cmd_take_i) begin
        taken_q    <= 1'b1;
        accepted_q <= cmd_accept_i;
      end
      if (bvalid_i && bready_i) begin
        aw_doorbell_q <= 1'b0;
        w_done_q      <= 1'b0;
        taken_q       <= 1'b0;
        accepted_q    <= 1'b0;
      end
    end
  end

  `MACL_ASSERT(SliceTakeInWindow_A, cmd_take_i |-> aw_doorbell_q && w_done_q && !taken_q)
  `MACL_ASSERT(SliceTakeBeforeB_A, bvalid_i && aw_doorbell_q |-> taken_q)
  `MACL_ASSERT(SliceOkayIffAccepted_A,
               bvalid_i && aw_doorbell_q |-> (bresp_i == 2'b00) == accepted_q)

  // ==========================================================================
  // Queue relations
  // ==========================================================================
  logic [QueueDepth-1:0][$clog2(QueueDepth)-1:0] age;
  logic [QueueDepth-1:0]                         match_op;
  logic [QueueDepth-1:0]                         action_op;
  logic [QueueDepth-1:0]                         mode_op;
  logic [QueueDepth-1:0]                         watch_match;
  logic [QueueDepth-1:0]                         watch_action;
  logic [QueueDepth-1:0]                         watch_mode;
  logic [QueueDepth-1:0]                         younger_match;
  logic [QueueDepth-1:0]                         younger_action;
  logic [QueueDepth-1:0]                         younger_mode;
  logic [QueueDepth-1:0]                         younger_watch;
  logic                                          head_write;

  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      age[e] = $clog2(QueueDepth)'(e) - head_i;
      match_op[e] = entry_i[e].op == ENTRY_WRITE_RULE || entry_i[e].op == ENTRY_DELETE_RULE;
      action_op[e] = entry_i[e].op == ENTRY_WRITE_RULE || entry_i[e].op == ENTRY_WRITE_ACTION;
      mode_op[e] = entry_i[e].op == ENTRY_SET_MODE;
      watch_match[e]  = occupied_i[e] && match_op[e] &&
                        entry_i[e].index == macl_index_t'(WatchIndex);
      watch_action[e] = occupied_i[e] && action_op[e] &&
                        entry_i[e].index == macl_index_t'(WatchIndex);
      watch_mode[e]   = occupied_i[e] && mode_op[e] &&
                        entry_i[e].index[RowBits+1] == BANK_W'(WatchBank);
    end
    for (int e = 0; e < QueueDepth; e++) begin
      younger_match[e]  = 1'b0;
      younger_action[e] = 1'b0;
      younger_mode[e]   = 1'b0;
      younger_watch[e]  = 1'b0;
      for (int j = 0; j < QueueDepth; j++) begin
        if (occupied_i[j] && age[j] > age[e]) begin
          if (match_op[j] && entry_i[j].index == entry_i[e].index) younger_match[e] = 1'b1;
          if (action_op[j] && entry_i[j].index == entry_i[e].index) younger_action[e] = 1'b1;
          if (mode_op[j] && entry_i[j].index[RowBits+1] == entry_i[e].index[RowBits+1]) begin
            younger_mode[e] = 1'b1;
          end
          if (watch_match[j]) younger_watch[e] = 1'b1;
        end
      end
    end
    head_write = watch_match[head_i] && entry_i[head_i].op == ENTRY_WRITE_RULE;
  end

  for (genvar e = 0; e < QueueDepth; e++) begin : g_entry
    `MACL_ASSERT(SliceOccupied_A, occupied_i[e] == (32'(age[e]) < 32'(level_i)))
    `MACL_ASSERT(SliceVoid_A, occupied_i[e] |-> void_i[e] == younger_mode[e])
    `MACL_ASSERT(SliceMatchShadow_A,
                 occupied_i[e] && match_op[e] |-> match_shadow_i[e] == younger_match[e])
    `MACL_ASSERT(SliceActionShadow_A,
                 occupied_i[e] && action_op[e] |-> action_shadow_i[e] == younger_action[e])
    `MACL_ASSERT(SliceLiveMode_A,
                 occupied_i[e] && !mode_op[e] && !void_i[e] |->
                 entry_i[e].mode == bank_mode_i[entry_i[e].index[RowBits+1]])
    `MACL_ASSERT(SliceYoungestWrite_A,
                 match_known_q && watch_match[e] && !match_shadow_i[e] && !void_i[e] &&
                 entry_i[e].op == ENTRY_WRITE_RULE |->
                 valid_q && entry_i[e].mode == mode_q && pattern_t'(value_i[e]) == value_q &&
                 pattern_t'(mask_i[e]) == mask_q)
    `MACL_ASSERT(SliceYoungestDelete_A,
                 match_known_q && watch_match[e] && !match_shadow_i[e] && !void_i[e] &&
                 entry_i[e].op == ENTRY_DELETE_RULE |-> !valid_q)
    `MACL_ASSERT(SliceYoungestAction_A,
                 action_known_q && watch_action[e] && !action_shadow_i[e] && !void_i[e] |->
                 entry_i[e].action == action_q)
    `MACL_ASSERT(SliceModeInvalid_A,
                 match_known_q && watch_mode[e] && !younger_watch[e] |-> !valid_q)
  end

  `MACL_ASSERT(SliceRuleMode_A, match_known_q && valid_q |-> mode_q == bank_mode_i[WatchBank])

  for (genvar e = 0; e < QueueDepth; e++) begin : g_index
    `MACL_ASSERT(SliceEntryIndex_A,
                 occupied_i[e] && !mode_op[e] |-> 32'(entry_i[e].index) < NumRules)
  end

  // ==========================================================================
  // Tables and action memory of the watched rule
  // ==========================================================================
  // The columns are read through the simulation backdoor of Section 13 of
  // the interface specification, with the two pending write stages applied.
  // Table arrays are far too wide for ports, so they are referenced upward
  // from the bound instance.
  logic         [       NumTables-1:0][         Words-1:0] column;
  logic         [       NumTables-1:0][         Words-1:0] stored;
  logic         [       NumTables-1:0]                     wen;
  logic         [       NumTables-1:0][        WORD_W-1:0] waddr;
  logic         [       NumTables-1:0]                     wbit;
  logic                                                    wmask;
  macl_action_t                                            ram_word;
  macl_tbl_wr_t                                            tbl_wr;
  logic         [MODULES_PER_BANK-1:0][RulesPerModule-1:0] module_bits;
  macl_act_op_t [        ActDelay-1:0]                     act_op_delay;
  macl_action_t                                            action_word;
  logic                                                    column_valid;

  for (genvar t = 0; t < NumTables; t++) begin : g_table
    for (genvar w = 0; w < Words; w++) begin : g_word
      assign stored[t][w] = g_bank[WatchBank].u_stride_bank.g_table[t].u_ram.mem_q[w][WatchRow];
    end
    assign wen[t]   = g_bank[WatchBank].u_stride_bank.wen_q[t];
    assign waddr[t] = g_bank[WatchBank].u_stride_bank.addr_q[t];
    assign wbit[t]  = g_bank[WatchBank].u_stride_bank.g_table[t].wbit_q[WatchSlice];
  end

  assign wmask        = g_bank[WatchBank].u_stride_bank.wmask_q[WatchRow];
  assign tbl_wr       = u_update_engine.tbl_wr_k3_o[WatchBank];
  assign module_bits  = g_bank[WatchBank].u_match_reduce.module_bits;
  assign ram_word     = u_resolver.u_action_ram.mem_q[WatchIndex];
  assign act_op_delay = u_update_engine.u_act_op_delay.stage_q;

  always_comb begin
    for (int t = 0; t < NumTables; t++) begin
      for (int w = 0; w < Words; w++) begin
        column[t][w] = stored[t][w];
        if (wen[t] && wmask && waddr[t] == WORD_W'(w)) column[t][w] = wbit[t];
        if (tbl_wr.valid && tbl_wr.table_en[t] &&
            (tbl_wr.all_columns || tbl_wr.column == ROW_W'(WatchRow)) &&
            ((t < V6Strides) ? tbl_wr.stride_word : tbl_wr.valid_word) == WORD_W'(w)) begin
          column[t][w] = tbl_wr.table_bit[t];
        end
      end
    end
    column_valid = column[V6Strides+WatchModule][0];

    action_word  = ram_word;
    for (int stage = ActDelay - 1; stage >= 0; stage--) begin
      if (act_op_delay[stage].write && act_op_delay[stage].index == macl_index_t'(WatchIndex)) begin
        action_word = act_op_delay[stage].data;
      end
    end
    if (act_op_k3_i.write && act_op_k3_i.index == macl_index_t'(WatchIndex)) begin
      action_word = act_op_k3_i.data;
    end
  end

  function automatic logic column_holds(input logic [NumTables-1:0][Words-1:0] col,
                                        input macl_mode_e mode, input pattern_t value,
                                        input pattern_t mask, input int unsigned words);
    logic ok;
    int   t;
    ok = 1'b1;
    for (int s = 0; s < V6Strides; s++) begin
      if (mode == MODE_IPV6 || s < V4Strides) begin
        t = (mode == MODE_IPV6) ? s : WatchModule * V4Strides + s;
        for (int w = 0; w < Words; w++) begin
          if (w < words && col[t][w] != column_bit(
                  STRIDE_W'(w), value[s*STRIDE_W+:STRIDE_W], mask[s*STRIDE_W+:STRIDE_W]
              )) begin
            ok = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  logic settled_match;
  logic settled_action;

  assign settled_match  = init_done_i && match_known_q && (watch_match == '0) && (watch_mode == '0);
  assign settled_action = init_done_i && action_known_q && (watch_action == '0) && valid_q;

  `MACL_ASSERT(SliceHeadColumns_A, init_done_i && head_write |-> column_holds(
                                   column, entry_i[head_i].mode, pattern_t'(value_i[head_i]),
                                   pattern_t'(mask_i[head_i]), int'(wb_word_i)))
  `MACL_ASSERT(SliceHeadValid_A, init_done_i && head_write && wb_word_i != '0 |-> !column_valid)
  `MACL_ASSERT(
      SliceHeadAction_A,
      init_done_i && head_write && wb_word_i != '0 |-> action_word == entry_i[head_i].action)
  `MACL_ASSERT(SliceTableValid_A, settled_match |-> column_valid == valid_q)
  `MACL_ASSERT(SliceTableColumns_A, settled_match && valid_q |-> column_holds(
                                    column, mode_q, value_q, mask_q, Words))
  `MACL_ASSERT(SliceTableAction_A, settled_action |-> action_word == action_q)

  // ==========================================================================
  // Slot operations
  // ==========================================================================
  // Table writes, probes and action writes share the stage of a lookup only
  // in cycles without one. The action delay line is compared stage by stage
  // with the context delay lines.
  logic [ActDelay-1:0] slot_ctx_valid;

  for (genvar stage = 0; stage < STAGE_R1 - STAGE_K3; stage++) begin : g_ctx_r1
    assign slot_ctx_valid[stage] = u_frontend.u_ctx_delay_r1.stage_q[stage][$bits(macl_ctx_t)-1];
  end
  for (genvar stage = 0; stage < STAGE_P4 - STAGE_R1; stage++) begin : g_ctx_p4
    assign slot_ctx_valid[STAGE_R1-STAGE_K3+stage] = u_frontend.u_ctx_delay_p4.stage_q[stage][$bits(
        macl_ctx_t
    )-1];
  end
  assign slot_ctx_valid[ActDelay-1] = u_resolver.ctx_g_q.valid;

  `MACL_ASSERT(
      SliceSlotK3_A,
      u_frontend.ctx_q.valid |->
          !act_op_k3_i.write && !u_update_engine.probe_k3_o.valid &&
          !u_update_engine.tbl_wr_k3_o[0].valid && !u_update_engine.tbl_wr_k3_o[1].valid)
  `MACL_ASSERT(
      SliceProbeAlone_A,
      u_update_engine.probe_k3_o.valid |->
          !u_update_engine.tbl_wr_k3_o[0].valid && !u_update_engine.tbl_wr_k3_o[1].valid)
  for (genvar stage = 0; stage < ActDelay; stage++) begin : g_act_slot
    `MACL_ASSERT(SliceActSlot_A, act_op_delay[stage].write |-> !slot_ctx_valid[stage])
  end
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_wen_slot
    `MACL_ASSERT(SliceWriteSlot_A, g_bank[bank].u_stride_bank.wen_q != '0 |-> !slot_ctx_valid[0])
  end

  // ==========================================================================
  // Lookups
  // ==========================================================================
  // The shadow is sampled in the K2 cycle, when the design takes its
  // override snapshot, and checked at R2 (match) and A1 (action).
  typedef struct packed {
    logic         valid;
    logic         known;
    logic         action_known;
    logic         hit;
    logic         applies;
    macl_action_t action;
    logic         cand;
  } look_t;

  look_t        [STAGE_A1:STAGE_K3] look_q;
  look_t                            look_k2;
  logic                             cand_now;
  logic                             carried;
  logic                             ovr_any;
  macl_action_t                     ovr_word;
  macl_action_t                     ram_g_q;

  always_comb begin
    look_k2 = '0;
    look_k2.valid = k2_valid_i;
    look_k2.known = match_known_q;
    look_k2.action_known = action_known_q && match_known_q;
    look_k2.applies = valid_q && mode_q == k2_type_i;
    look_k2.hit = look_k2.applies && (((pattern_t'(k2_strides_i) ^ value_q) & mask_q) == '0);
    look_k2.action = action_q;

    cand_now = 1'b0;
    for (int e = 0; e < QueueDepth; e++) begin
      if (cand_k3_i[e].valid && cand_k3_i[e].index == macl_index_t'(WatchIndex)) cand_now = 1'b1;
    end

    ovr_any  = 1'b0;
    ovr_word = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      if (ovr_act_a1_i[e].valid && ovr_act_a1_i[e].index == macl_index_t'(WatchIndex)) begin
        ovr_any  = 1'b1;
        ovr_word = ovr_word | ovr_act_a1_i[e].action;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q  <= '0;
      ram_g_q <= '0;
    end else begin
      look_q[STAGE_K3] <= look_k2;
      for (int stage = STAGE_K3 + 1; stage <= STAGE_A1; stage++) begin
        look_q[stage] <= look_q[stage-1];
      end
      look_q[STAGE_K3+1].cand <= cand_now;
      ram_g_q <= ram_word;
    end
  end

  assign carried = module_bits[WatchModule][WatchRow] || look_q[STAGE_R2].cand;

  `MACL_ASSERT(SliceRuleMatch_A,
               look_q[STAGE_R2].valid && look_q[STAGE_R2].known |-> carried == look_q[STAGE_R2].hit)
  `MACL_COVER(SliceMatchChecked_C, look_q[STAGE_R2].valid && look_q[STAGE_R2].known)
  `MACL_COVER(SliceHitChecked_C,
              look_q[STAGE_R2].valid && look_q[STAGE_R2].known && look_q[STAGE_R2].hit)
  `MACL_COVER(SliceActionChecked_C,
              look_q[STAGE_A1].valid && look_q[STAGE_A1].action_known && look_q[STAGE_A1].applies)
  `MACL_COVER(SliceColumnsChecked_C, settled_match && valid_q)

  `MACL_ASSERT(
      SliceRuleAction_A,
      look_q[STAGE_A1].valid && look_q[STAGE_A1].action_known && look_q[STAGE_A1].applies |->
          (ovr_any ? ovr_word : ram_g_q) == look_q[STAGE_A1].action)

  // ==========================================================================
  // Resolver, for the watched index as the lowest carried rule
  // ==========================================================================
  // Every rule below the watched one must be tracked too, so only index 0
  // checks a hit here. The full resolver proof is the formal one.
  if (WatchIndex == 0) begin : g_resolver
    logic         [STAGE_A2:STAGE_R2+1] carried_q;
    logic                               ovr_any_q;
    macl_action_t                       ovr_word_q;
    macl_action_t                       ram_a2_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        carried_q  <= '0;
        ovr_any_q  <= 1'b0;
        ovr_word_q <= '0;
        ram_a2_q   <= '0;
      end else begin
        carried_q[STAGE_R2+1] <= carried;
        for (int stage = STAGE_R2 + 2; stage <= STAGE_A2; stage++) begin
          carried_q[stage] <= carried_q[stage-1];
        end
        ovr_any_q  <= ovr_any;
        ovr_word_q <= ovr_word;
        ram_a2_q   <= ram_g_q;
      end
    end

    `MACL_ASSERT(SliceResolveIndex_A,
                 push_i && carried_q[STAGE_A2] |-> pushed_i.hit && pushed_i.index == '0)
    `MACL_ASSERT(
        SliceResolveAction_A,
        push_i && carried_q[STAGE_A2] |-> pushed_i.action == (ovr_any_q ? ovr_word_q : ram_a2_q))
    `MACL_ASSERT(SliceResolveMiss_A, push_i && !pushed_i.hit |-> pushed_i.index == '0)
  end

endmodule

// The checker reads the flip-flop arrays of the RAM wrappers, which the
// macro models replace, so it is bound only where the wrappers keep them.
`ifndef MACL_MACRO_MODELS
bind macl_top macl_atomicity_slice_sva #(
    .RulesPerModule(RulesPerModule),
    .V4Strides     (V4Strides),
    .V6Strides     (V6Strides),
    .QueueDepth    (QueueDepth)
) u_atomicity_slice_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .awvalid_i      (s_axi_awvalid_i),
    .awready_i      (s_axi_awready_o),
    .awaddr_i       (s_axi_awaddr_i),
    .wvalid_i       (s_axi_wvalid_i),
    .wready_i       (s_axi_wready_o),
    .bvalid_i       (s_axi_bvalid_o),
    .bready_i       (s_axi_bready_i),
    .bresp_i        (s_axi_bresp_o),
    .cmd_take_i     (u_update_engine.cmd_take),
    .cmd_accept_i   (u_update_engine.cmd_accept),
    .cmd_i          (cmd),
    .entry_i        (u_update_engine.entry_q),
    .value_i        (u_update_engine.value_q),
    .mask_i         (u_update_engine.mask_q),
    .occupied_i     (u_update_engine.occupied_q),
    .void_i         (u_update_engine.void_q),
    .match_shadow_i (u_update_engine.match_shadow_q),
    .action_shadow_i(u_update_engine.action_shadow_q),
    .head_i         (u_update_engine.head_q),
    .level_i        (u_update_engine.level_q),
    .bank_mode_i    (bank_mode),
    .init_done_i    (init_done),
    .wb_word_i      (u_update_engine.u_writeback.word_q),
    .act_op_k3_i    (u_update_engine.act_op_k3_q),
    .k2_valid_i     (k2_valid),
    .k2_type_i      (k2_type),
    .k2_strides_i   (k2_strides),
    .cand_k3_i      (u_update_engine.u_override.cand_k3_q),
    .ovr_act_a1_i   (ovr_act_a1),
    .push_i         (u_resolver.u_result_fifo.push_i),
    .pushed_i       (u_resolver.result_a2)
);
`endif
