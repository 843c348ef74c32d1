// ============================================================================
// macl_atomicity_slice_fv.sv
// Per-rule atomicity proof harness with a watched rule
// ============================================================================

module macl_atomicity_slice_fv
  import macl_pkg::*;
  import macl_update_pkg::*;
#(
    parameter int unsigned RulesPerModule  = 2,
    parameter int unsigned V4Strides       = 3,
    parameter int unsigned V6Strides       = 6,
    parameter int unsigned BubbleSpacing   = 4,
    parameter int unsigned QueueDepth      = 4,
    parameter bit          CheckMatch      = 1'b1,
    parameter bit          CheckAction     = 1'b1,
    parameter bit          CheckMatchPipe  = 1'b1,
    parameter bit          CheckActionPipe = 1'b1,
    parameter bit          CheckResolve    = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // free stimulus
    input logic                  key_valid_i,
    input logic [          23:0] key_src_i,
    input logic                  key_type_i,
    input logic                  res_ready_i,
    input logic                  wr_start_i,
    input logic [           1:0] wr_target_i,
    input logic [AXI_DATA_W-1:0] wr_data_i,
    input logic [           2:0] db_opcode_i,
    input logic [           3:0] db_index_i,
    input logic                  db_bank_i,
    input logic                  db_mode_i,
    input logic [           2:0] watch_i
);

  localparam int unsigned NumRules = NUM_BANKS * MODULES_PER_BANK * RulesPerModule;
  localparam int unsigned RuleW = $clog2(NumRules);
  localparam int unsigned RowBits = $clog2(RulesPerModule);
  localparam int unsigned NumTables = V6Strides + MODULES_PER_BANK;
  localparam int unsigned PatternW = STRIDE_W * V6Strides;
  localparam int unsigned V4PatternW = STRIDE_W * V4Strides;
  localparam int unsigned Words = STRIDE_VALUES;
  localparam int unsigned ActDelay = STAGE_G - STAGE_K3;
  localparam int unsigned PipeDepth = STAGE_A2 + 1;

  // Actions are only moved, never decoded, so two bits tell old from new.
  localparam int unsigned ActionBits = 2;

  typedef logic [PatternW-1:0] pattern_t;

  // Rule as committed, in the terms of the interface specification
  typedef struct packed {
    logic         valid;
    macl_mode_e   mode;
    pattern_t     value;
    pattern_t     mask;
    macl_action_t action;
  } rule_state_t;

  typedef struct packed {
    rule_state_t                rule;
    macl_mode_e [NUM_BANKS-1:0] bank_mode;
  } slice_state_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] src_value;
    logic [AXI_DATA_W-1:0] src_mask;
    macl_action_t          action;
  } staging_t;

  // Lookup in flight, indexed by edges since its acceptance
  typedef struct packed {
    logic                        valid;
    macl_mode_e                  ktype;
    logic [23:0]                 src;
    slice_state_t                prior;
    slice_state_t                seen;
    logic                        expect_hit;
    macl_action_t                expect_action;
    logic                        written_back;
    logic                        table_hit;
    macl_action_t                table_action;
    logic                        snap_hit;
    macl_action_t                snap_action;
    logic                        delete_raced;
    logic                        action_raced;
    logic [NumRules-1:0]         cand;
    logic [NumRules-1:0]         carried;
    macl_action_t                ram_word;
    macl_action_t [NumRules-1:0] ram;
  } lookup_t;

  // ==========================================================================
  // Spec functions
  // ==========================================================================
  // Stride vector of a formal-size key, source address bits only
  function automatic pattern_t strides_of(input logic [23:0] src, input macl_mode_e ktype);
    return (ktype == MODE_IPV6) ? pattern_t'(src) : pattern_t'(src[V4PatternW-1:0]);
  endfunction

  function automatic logic pattern_hit(input pattern_t strides, input pattern_t value,
                                       input pattern_t mask);
    return ((strides ^ value) & mask) == '0;
  endfunction

  // Table bit of one stride at one word
  function automatic logic column_bit(input logic [STRIDE_W-1:0] word,
                                      input logic [STRIDE_W-1:0] value,
                                      input logic [STRIDE_W-1:0] mask);
    return ((word ^ value) & mask) == '0;
  endfunction

  function automatic logic bad_index(input logic [11:0] index,
                                     input macl_mode_e [NUM_BANKS-1:0] bank_mode);
    return index >= 12'(NumRules) || (index[RowBits] && bank_mode[index[RowBits+1]] == MODE_IPV6);
  endfunction

  // Effect of one accepted doorbell on the watched rule and the bank modes
  function automatic slice_state_t apply_command(input slice_state_t state, input staging_t staging,
                                                 input logic [AXI_DATA_W-1:0] doorbell,
                                                 input logic [RuleW-1:0] watch);
    slice_state_t        next;
    macl_opcode_e        opcode;
    logic         [11:0] index;
    logic                bank;
    macl_mode_e          mode;
    macl_mode_e          rule_mode;
    logic                names_watch;
    pattern_t            keep;

    next        = state;
    opcode      = macl_opcode_e'(doorbell[27:24]);
    index       = doorbell[11:0];
    bank        = doorbell[16];
    mode        = macl_mode_e'(doorbell[20]);
    names_watch = index == 12'(watch);
    rule_mode   = state.bank_mode[watch[RuleW-1]];
    keep        = (rule_mode == MODE_IPV6) ? '1 : pattern_t'({V4PatternW{1'b1}});

    unique case (opcode)
      OP_WRITE_RULE: begin
        if (names_watch) begin
          next.rule.valid  = 1'b1;
          next.rule.mode   = rule_mode;
          next.rule.mask   = pattern_t'(staging.src_mask) & keep;
          next.rule.value  = pattern_t'(staging.src_value) & next.rule.mask;
          next.rule.action = staging.action;
        end
      end
      OP_DELETE_RULE: begin
        if (names_watch) next.rule.valid = 1'b0;
      end
      OP_WRITE_ACTION: begin
        if (names_watch) next.rule.action = staging.action;
      end
      OP_SET_BANK_MODE: begin
        next.bank_mode[bank] = mode;
        if (bank == watch[RuleW-1]) next.rule.valid = 1'b0;
      end
      default: ;
    endcase
    return next;
  endfunction

  // ==========================================================================
  // Reset and watched rule
  // ==========================================================================
  // One reset in the first cycle, then none
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // The watched rule is free and held for the whole trace
  logic [RuleW-1:0] watch_q;
  logic [RuleW-1:0] watch_prev_q;
  logic             watch_bank;
  logic             watch_module;
  logic             watch_row;

  always_ff @(posedge clk_i) begin
    watch_prev_q <= watch_i;
  end

  always_comb begin
    if (started_q) assume (watch_i == watch_prev_q);
  end

  assign watch_q      = watch_i;

  assign watch_bank   = watch_q[RuleW-1];
  assign watch_module = watch_q[RowBits];
  assign watch_row    = watch_q[0];

  // ==========================================================================
  // Command generator
  // ==========================================================================
  // One AXI write at a time, AW and W offered together and held until taken.
  // Only the staging words that reach the formal-size pattern are written.
  localparam logic [AXI_ADDR_W-1:0] AddrSrcValue0 = 12'h100;
  localparam logic [AXI_ADDR_W-1:0] AddrSrcMask0 = 12'h110;
  localparam logic [AXI_ADDR_W-1:0] AddrAction = 12'h150;
  localparam logic [AXI_ADDR_W-1:0] AddrDoorbell = 12'h024;

  logic                          awvalid_q;
  logic                          wvalid_q;
  logic                          busy_q;
  logic         [AXI_ADDR_W-1:0] awaddr_q;
  logic         [AXI_DATA_W-1:0] wdata_q;
  logic                          awready;
  logic                          wready;
  logic                          bvalid;
  logic         [           1:0] bresp;
  logic         [AXI_ADDR_W-1:0] start_addr;
  logic         [AXI_DATA_W-1:0] start_data;
  macl_opcode_e                  opcode;

  // Write rule, Delete rule, Write action, Commit checkers, Set bank mode
  always_comb begin
    unique case (db_opcode_i)
      3'd0:    opcode = OP_WRITE_RULE;
      3'd1:    opcode = OP_DELETE_RULE;
      3'd2:    opcode = OP_WRITE_ACTION;
      3'd3:    opcode = OP_COMMIT_CHECKERS;
      default: opcode = OP_SET_BANK_MODE;
    endcase
  end

  always_comb begin
    unique case (wr_target_i)
      2'd0: begin
        start_addr = AddrSrcValue0;
        start_data = wr_data_i;
      end
      2'd1: begin
        start_addr = AddrSrcMask0;
        start_data = wr_data_i;
      end
      2'd2: begin
        start_addr = AddrAction;
        start_data = AXI_DATA_W'(wr_data_i[ActionBits-1:0]);
      end
      default: begin
        start_addr = AddrDoorbell;
        start_data = {4'd0, opcode, 3'd0, db_mode_i, 3'd0, db_bank_i, 4'd0, 8'd0, db_index_i};
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
      wvalid_q  <= 1'b0;
      busy_q    <= 1'b0;
      awaddr_q  <= '0;
      wdata_q   <= '0;
    end else begin
      if ((!busy_q || bvalid) && wr_start_i) begin
        awvalid_q <= 1'b1;
        wvalid_q  <= 1'b1;
        busy_q    <= 1'b1;
        awaddr_q  <= start_addr;
        wdata_q   <= start_data;
      end
      if (awvalid_q && awready) begin
        awvalid_q <= 1'b0;
      end
      if (wvalid_q && wready) begin
        wvalid_q <= 1'b0;
      end
      if (bvalid && !wr_start_i) begin
        busy_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  logic             key_ready;
  logic [KEY_W-1:0] key_data;
  logic             res_valid;

  assign key_data = KEY_W'(key_src_i);

  macl_top #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides),
      .BubbleSpacing (BubbleSpacing),
      .QueueDepth    (QueueDepth)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .key_valid_i    (key_valid_i),
      .key_ready_o    (key_ready),
      .key_data_i     (key_data),
      .key_type_i     (key_type_i),
      .key_inner_i    (1'b0),
      .key_tag_i      ('0),
      .res_valid_o    (res_valid),
      .res_ready_i    (res_ready_i),
      .res_tag_o      (),
      .res_type_o     (),
      .res_inner_o    (),
      .res_hit_o      (),
      .res_index_o    (),
      .res_action_o   (),
      .s_axi_awvalid_i(awvalid_q),
      .s_axi_awready_o(awready),
      .s_axi_awaddr_i (awaddr_q),
      .s_axi_awprot_i ('0),
      .s_axi_wvalid_i (wvalid_q),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (wdata_q),
      .s_axi_wstrb_i  (4'hF),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (1'b1),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(),
      .s_axi_araddr_i ('0),
      .s_axi_arprot_i ('0),
      .s_axi_rvalid_o (),
      .s_axi_rready_i (1'b1),
      .s_axi_rdata_o  (),
      .s_axi_rresp_o  (),
      .irq_o          ()
  );

  // ==========================================================================
  // Observed design state
  // ==========================================================================
  logic rst_n;
  logic init_done;
  logic commit;
  logic cmd_take;
  macl_entry_t [QueueDepth-1:0] entry;
  logic [QueueDepth-1:0][PatternW-1:0] entry_value;
  logic [QueueDepth-1:0][PatternW-1:0] entry_mask;
  logic [QueueDepth-1:0] occupied;
  logic [QueueDepth-1:0] void_entry;
  logic [QueueDepth-1:0] match_shadow;
  logic [QueueDepth-1:0] action_shadow;
  logic [1:0] head;
  logic [1:0] tail;
  logic [2:0] level;
  macl_mode_e [NUM_BANKS-1:0] bank_mode;
  macl_init_e init_state;
  logic [STRIDE_W-1:0] wb_word;
  macl_tbl_wr_t [NUM_BANKS-1:0] tbl_wr;
  macl_act_op_t act_op_k3;
  macl_act_op_t [ActDelay-1:0] act_op_delay;
  macl_action_t [NumRules-1:0] action_ram;
  macl_ovr_idx_t [QueueDepth-1:0] cand_k3;
  macl_ovr_idx_t [QueueDepth-1:0] mask_k3;
  macl_ovr_act_t [QueueDepth-1:0] act_k3;
  logic [NUM_BANKS-1:0] flush_k3;
  macl_ctx_t ctx_k3;
  macl_ovr_act_t [QueueDepth-1:0] ovr_act_a1;
  logic [NUM_BANKS-1:0][MODULES_PER_BANK-1:0][RulesPerModule-1:0] module_bits;
  logic [AXI_DATA_W-1:0] stage_src_value;
  logic [AXI_DATA_W-1:0] stage_src_mask;
  macl_action_t stage_action;
  logic push;
  macl_result_t pushed;

  // Tables with their two pending write stages
  logic [NUM_BANKS-1:0][NumTables-1:0][TABLE_WORDS-1:0][RulesPerModule-1:0] table_mem;
  logic [NUM_BANKS-1:0][NumTables-1:0] table_wen;
  logic [NUM_BANKS-1:0][NumTables-1:0][WORD_W-1:0] table_addr;
  logic [NUM_BANKS-1:0][NumTables-1:0] table_wbit;
  logic [NUM_BANKS-1:0][RulesPerModule-1:0] table_wmask;

  assign rst_n           = u_dut.rst_n;
  assign init_done       = u_dut.init_done;
  assign commit          = u_dut.u_update_engine.cmd_accept;
  assign cmd_take        = u_dut.u_update_engine.cmd_take;
  assign entry           = u_dut.u_update_engine.entry_q;
  assign entry_value     = u_dut.u_update_engine.value_q;
  assign entry_mask      = u_dut.u_update_engine.mask_q;
  assign occupied        = u_dut.u_update_engine.occupied_q;
  assign void_entry      = u_dut.u_update_engine.void_q;
  assign match_shadow    = u_dut.u_update_engine.match_shadow_q;
  assign action_shadow   = u_dut.u_update_engine.action_shadow_q;
  assign head            = u_dut.u_update_engine.head_q;
  assign tail            = u_dut.u_update_engine.tail_q;
  assign level           = u_dut.u_update_engine.level_q;
  assign bank_mode       = u_dut.u_update_engine.bank_mode_q;
  assign init_state      = u_dut.u_update_engine.u_writeback.init_q;
  assign wb_word         = u_dut.u_update_engine.u_writeback.word_q;
  assign tbl_wr          = u_dut.tbl_wr_k3;
  assign act_op_k3       = u_dut.u_update_engine.act_op_k3_q;
  assign act_op_delay    = u_dut.u_update_engine.u_act_op_delay.stage_q;
  assign cand_k3         = u_dut.u_update_engine.u_override.cand_k3_q;
  assign mask_k3         = u_dut.u_update_engine.u_override.mask_k3_q;
  assign act_k3          = u_dut.u_update_engine.u_override.act_k3_q;
  assign flush_k3        = u_dut.u_update_engine.u_override.flush_k3_q;
  assign ctx_k3          = u_dut.u_frontend.ctx_q;
  assign ovr_act_a1      = u_dut.ovr_act_a1;
  assign stage_src_value = u_dut.u_csr.stage_q[0];
  assign stage_src_mask  = u_dut.u_csr.stage_q[4];
  assign stage_action    = u_dut.u_csr.stage_q[20];
  assign push            = u_dut.u_resolver.ctx_a2_q.valid;
  assign pushed          = u_dut.u_resolver.result_a2;

  always_comb begin
    for (int rule = 0; rule < NumRules; rule++) begin
      action_ram[rule] = u_dut.u_resolver.u_action_ram.mem_q[rule];
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_tap
    assign module_bits[bank] = u_dut.g_bank[bank].u_match_reduce.module_bits;
    assign table_wmask[bank] = u_dut.g_bank[bank].u_stride_bank.wmask_q;
    for (genvar t = 0; t < NumTables; t++) begin : g_table_tap
      assign table_wen[bank][t]  = u_dut.g_bank[bank].u_stride_bank.wen_q[t];
      assign table_addr[bank][t] = u_dut.g_bank[bank].u_stride_bank.addr_q[t];
      assign table_wbit[bank][t] = u_dut.g_bank[bank].u_stride_bank.g_table[t].wbit_q[0];
      for (genvar w = 0; w < TABLE_WORDS; w++) begin : g_word_tap
        assign table_mem[bank][t][w] = u_dut.g_bank[bank].u_stride_bank.g_table[t].u_ram.mem_q[w];
      end
    end
  end

  // Entries by age and by relation to the watched rule
  logic [QueueDepth-1:0][1:0] age;
  logic [QueueDepth-1:0]      names_watch;
  logic [QueueDepth-1:0]      match_op;
  logic [QueueDepth-1:0]      action_op;
  logic [QueueDepth-1:0]      mode_op;
  logic [QueueDepth-1:0]      watch_match;
  logic [QueueDepth-1:0]      watch_action_op;
  logic [QueueDepth-1:0]      watch_mode_op;
  logic                       any_watch_match;
  logic                       any_watch_mode;
  logic                       any_watch_action;

  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      age[e]             = 2'(e) - head;
      match_op[e]        = entry[e].op == ENTRY_WRITE_RULE || entry[e].op == ENTRY_DELETE_RULE;
      action_op[e]       = entry[e].op == ENTRY_WRITE_RULE || entry[e].op == ENTRY_WRITE_ACTION;
      mode_op[e]         = entry[e].op == ENTRY_SET_MODE;
      names_watch[e]     = !mode_op[e] && entry[e].index == 12'(watch_q);
      watch_match[e]     = occupied[e] && names_watch[e] && match_op[e];
      watch_action_op[e] = occupied[e] && names_watch[e] && action_op[e];
      watch_mode_op[e]   = occupied[e] && mode_op[e] && entry[e].index[RowBits+1] == watch_bank;
    end
    any_watch_match  = |watch_match;
    any_watch_mode   = |watch_mode_op;
    any_watch_action = |watch_action_op;
  end

  logic         written_back_q;
  logic         delete_raced_q;
  logic         commit_watch_q;
  logic         wb_release;
  logic         wb_go;

  // ==========================================================================
  // Port model
  // ==========================================================================
  // Staging words take effect at the W handshake, a doorbell at its OKAY
  // response, as Sections 8.2 and 9.1 allow.
  logic         w_fire;
  logic         b_fire;
  logic         db_write;
  staging_t     staging_q;
  slice_state_t model_q;
  slice_state_t model_next;
  logic         db_open_q;
  logic         db_taken_q;
  logic         db_commit_q;

  assign w_fire     = wvalid_q && wready;
  assign b_fire     = bvalid;
  assign db_write   = awaddr_q == AddrDoorbell;
  assign model_next = apply_command(model_q, staging_q, wdata_q, watch_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      staging_q   <= '0;
      model_q     <= '0;
      db_open_q   <= 1'b0;
      db_taken_q  <= 1'b0;
      db_commit_q <= 1'b0;
    end else begin
      if (w_fire) begin
        unique case (awaddr_q)
          AddrSrcValue0: staging_q.src_value <= wdata_q;
          AddrSrcMask0:  staging_q.src_mask <= wdata_q;
          AddrAction:    staging_q.action <= wdata_q;
          default: ;
        endcase
      end

      if (w_fire && db_write) begin
        db_open_q <= 1'b1;
      end else if (b_fire) begin
        db_open_q <= 1'b0;
      end

      if (cmd_take) begin
        db_taken_q  <= 1'b1;
        db_commit_q <= commit;
      end else if (b_fire) begin
        db_taken_q  <= 1'b0;
        db_commit_q <= 1'b0;
      end

      if (b_fire && db_open_q && bresp == 2'b00) begin
        model_q <= model_next;
      end
    end
  end

  // ==========================================================================
  // Design shadow
  // ==========================================================================
  // The watched rule as committed by the engine, updated on the edge that
  // takes the doorbell, from the port-level doorbell word and staging.
  slice_state_t shadow_q;
  slice_state_t shadow_next;

  assign shadow_next = apply_command(shadow_q, staging_q, wdata_q, watch_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (commit) begin
      shadow_q <= shadow_next;
    end
  end

  // ==========================================================================
  // Pending slot operations
  // ==========================================================================
  // Lookup valid bits at the stages of the action access delay line
  logic [ActDelay-1:0] slot_ctx_valid;

  always_comb begin
    for (int stage = 0; stage < STAGE_R1 - STAGE_K3; stage++) begin
      slot_ctx_valid[stage] = u_dut.u_frontend.u_ctx_delay_r1.stage_q[stage][$bits(macl_ctx_t)-1];
    end
    for (int stage = 0; stage < STAGE_P4 - STAGE_R1; stage++) begin
      slot_ctx_valid[STAGE_R1-STAGE_K3+stage] = u_dut.u_frontend.u_ctx_delay_p4.stage_q[stage][$bits(
          macl_ctx_t)-1];
    end
    slot_ctx_valid[ActDelay-1] = u_dut.u_resolver.ctx_g_q.valid;
  end

  // Effective column of the watched rule, pending writes applied
  logic         [NumTables-1:0][Words-1:0] column;
  logic                                    column_valid;
  macl_action_t                            action_word;

  always_comb begin
    for (int t = 0; t < NumTables; t++) begin
      for (int w = 0; w < Words; w++) begin
        column[t][w] = table_mem[watch_bank][t][w][watch_row];
        if (table_wen[watch_bank][t] && table_wmask[watch_bank][watch_row] &&
            table_addr[watch_bank][t] == WORD_W'(w)) begin
          column[t][w] = table_wbit[watch_bank][t];
        end
        if (tbl_wr[watch_bank].valid && tbl_wr[watch_bank].table_en[t] &&
            (tbl_wr[watch_bank].all_columns || tbl_wr[watch_bank].column[0] == watch_row) &&
            ((t < V6Strides) ? tbl_wr[watch_bank].stride_word : tbl_wr[watch_bank].valid_word) ==
            WORD_W'(w)) begin
          column[t][w] = tbl_wr[watch_bank].table_bit[t];
        end
      end
    end
    column_valid = column[V6Strides+watch_module][0];

    action_word  = action_ram[watch_q];
    for (int stage = ActDelay - 1; stage >= 0; stage--) begin
      if (act_op_delay[stage].write && act_op_delay[stage].index[RuleW-1:0] == watch_q) begin
        action_word = act_op_delay[stage].data;
      end
    end
    if (act_op_k3.write && act_op_k3.index[RuleW-1:0] == watch_q) begin
      action_word = act_op_k3.data;
    end
  end

  // ==========================================================================
  // Lookups in flight
  // ==========================================================================
  logic                         accept;
  lookup_t      [PipeDepth-1:0] look_q;
  lookup_t                      look_k2;
  logic                         table_hit_k2;
  logic                         snap_hit;
  macl_action_t                 snap_action;
  logic         [ NumRules-1:0] cand_now;
  logic         [ NumRules-1:0] carried_now;
  pattern_t                     strides_k2;

  assign accept = key_valid_i && key_ready;

  // Candidates of the K3 snapshot and carried bits at R2, per rule index
  always_comb begin
    cand_now = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      for (int rule = 0; rule < NumRules; rule++) begin
        if (cand_k3[e].valid && cand_k3[e].index == 12'(rule)) cand_now[rule] = 1'b1;
      end
    end
    for (int rule = 0; rule < NumRules; rule++) begin
      carried_now[rule] = module_bits[rule/(2*RulesPerModule)][(rule/RulesPerModule)%2][rule%RulesPerModule];
    end
  end

  // The K2 cycle sees the shadow that the K3 snapshot of the design samples.
  assign strides_k2 = strides_of(look_q[STAGE_K2].src, look_q[STAGE_K2].ktype);

  always_comb begin
    look_k2 = look_q[STAGE_K2];
    look_k2.seen = shadow_q;
    look_k2.expect_hit = shadow_q.rule.valid && shadow_q.rule.mode == look_k2.ktype &&
        pattern_hit(strides_k2, shadow_q.rule.value, shadow_q.rule.mask);
    look_k2.expect_action = shadow_q.rule.action;
    look_k2.written_back = written_back_q && !any_watch_match && !any_watch_action;
    look_k2.table_hit = table_hit_k2;
    look_k2.table_action = action_word;
  end

  // Table bit that the key reads in T1 for the watched rule, from the
  // effective column and the bank mode of the K2 cycle
  always_comb begin
    int t;
    table_hit_k2 = column_valid && !(bank_mode[watch_bank] == MODE_IPV6 && watch_module);
    for (int s = 0; s < V6Strides; s++) begin
      if (bank_mode[watch_bank] == MODE_IPV6 || s < V4Strides) begin
        t = (bank_mode[watch_bank] == MODE_IPV6) ? s : int'(watch_module) * V4Strides + s;
        if (!column[t][strides_k2[s*STRIDE_W+:STRIDE_W]]) table_hit_k2 = 1'b0;
      end
    end
  end

  // Outcome that the K3 snapshot predicts for the watched rule
  always_comb begin
    logic         masked;
    logic         act_any;
    macl_action_t act_word;
    masked   = 1'b0;
    act_any  = 1'b0;
    act_word = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      if (mask_k3[e].valid && mask_k3[e].index == 12'(watch_q)) masked = 1'b1;
      if (act_k3[e].valid && act_k3[e].index == 12'(watch_q)) begin
        act_any  = 1'b1;
        act_word = act_word | act_k3[e].action;
      end
    end
    snap_hit    = cand_now[watch_q] ||
                  (ctx_k3.search[watch_bank] && !flush_k3[watch_bank] && !masked &&
                   look_q[STAGE_K3].table_hit);
    snap_action = act_any ? act_word : look_q[STAGE_K3].table_action;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      look_q <= '0;
    end else begin
      look_q[0]       <= '0;
      look_q[0].valid <= accept;
      look_q[0].ktype <= macl_mode_e'(key_type_i);
      look_q[0].src   <= key_src_i;
      look_q[0].prior <= model_q;
      for (int stage = 1; stage < PipeDepth; stage++) begin
        look_q[stage] <= look_q[stage-1];
      end
      // the model of edge n is taken one cycle after the key's edge n
      look_q[1].prior <= model_q;
      look_q[STAGE_K3] <= look_k2;
      look_q[STAGE_K3+1].delete_raced <= look_q[STAGE_K3].prior.rule.valid && !model_q.rule.valid;
      look_q[STAGE_K3+1].action_raced <= !look_q[STAGE_K3].prior.rule.valid && !model_q.rule.valid &&
          look_q[STAGE_K3].prior.rule.action != model_q.rule.action;
      look_q[STAGE_K3+1].cand <= cand_now;
      look_q[STAGE_K3+1].snap_hit <= snap_hit;
      look_q[STAGE_K3+1].snap_action <= snap_action;
      look_q[STAGE_R2+1].carried <= carried_now | look_q[STAGE_R2].cand;
      look_q[STAGE_G+1].ram_word <= action_ram[watch_q];
      for (int rule = 0; rule < NumRules; rule++) begin
        look_q[STAGE_G+1].ram[rule] <= action_ram[rule];
      end
    end
  end

  // ==========================================================================
  // Per-rule outcome
  // ==========================================================================
  // The match bit of the watched rule is its table bit after the row mask
  // or its override candidate. Its action is the override action of its
  // index, or else the action memory word read in G.
  logic         watch_carried;
  logic         ovr_any;
  macl_action_t ovr_word;
  macl_action_t watch_action;

  assign watch_carried = carried_now[watch_q] || look_q[STAGE_R2].cand[watch_q];

  always_comb begin
    ovr_any  = 1'b0;
    ovr_word = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      if (ovr_act_a1[e].valid && ovr_act_a1[e].index == 12'(watch_q)) begin
        ovr_any  = 1'b1;
        ovr_word = ovr_word | ovr_act_a1[e].action;
      end
    end
  end

  assign watch_action = ovr_any ? ovr_word : look_q[STAGE_A1].ram_word;

  // Each property is split at the K3 snapshot. The snapshot is compared
  // with the shadow in K3, and the pipeline from the snapshot to R2 and A1
  // is compared with the snapshot, so each half needs a short induction.
  if (CheckMatch) begin : g_check_match
    always_ff @(posedge clk_i) begin
      if (rst_n && look_q[STAGE_K3].valid) begin
        rule_match : assert (snap_hit == look_q[STAGE_K3].expect_hit);
      end
    end
  end

  // The action is checked for every key of the rule's mode, hit or not.
  if (CheckAction) begin : g_check_action
    always_ff @(posedge clk_i) begin
      if (rst_n && look_q[STAGE_K3].valid && look_q[STAGE_K3].seen.rule.valid &&
          look_q[STAGE_K3].seen.rule.mode == look_q[STAGE_K3].ktype) begin
        rule_action : assert (snap_action == look_q[STAGE_K3].expect_action);
      end
    end
  end

  if (CheckMatchPipe) begin : g_check_match_pipe
    always_ff @(posedge clk_i) begin
      if (rst_n && look_q[STAGE_R2].valid) begin
        match_pipeline : assert (watch_carried == look_q[STAGE_R2].snap_hit);
      end
    end
  end

  if (CheckActionPipe) begin : g_check_action_pipe
    always_ff @(posedge clk_i) begin
      if (rst_n && look_q[STAGE_A1].valid) begin
        action_pipeline : assert (watch_action == look_q[STAGE_A1].snap_action);
      end
    end
  end

  // ==========================================================================
  // Commit window
  // ==========================================================================
  // The engine takes a doorbell after its W handshake and answers it before
  // its B, so the shadow seen by a key is the model of its acceptance edge or
  // the model after the one write in its window.
  if (CheckMatch || CheckAction) begin : g_check_window
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        take_after_w : assert (!cmd_take || (db_open_q && !db_taken_q));
        if (b_fire && db_open_q) begin
          b_after_take : assert (db_taken_q);
          okay_iff_commit : assert ((bresp == 2'b00) == db_commit_q);
          if (wdata_q[27:24] inside {OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION} && bad_index(
                  wdata_q[11:0], model_q.bank_mode
              )) begin
            bad_index_refused : assert (bresp == 2'b10);
          end
        end
        if (b_fire && !db_open_q) begin
          staging_okay : assert (bresp == 2'b00);
        end
        if (look_q[STAGE_K3].valid) begin
          seen_in_window :
          assert (look_q[STAGE_K3].seen == look_q[STAGE_K3].prior ||
                                   look_q[STAGE_K3].seen == model_q);
        end
      end
    end
  end

  // ==========================================================================
  // Resolver
  // ==========================================================================
  // The pushed result is the lowest carried index with its action, or a miss
  // with the DEFAULT_ACTION register. The shadow invariants show that it
  // keeps its reset value, because the stimulus never writes it.
  logic                     any_carried;
  logic         [RuleW-1:0] lowest;
  macl_action_t             lowest_action;
  logic                     lowest_ovr;
  macl_action_t             lowest_ovr_word;

  always_comb begin
    any_carried = |look_q[STAGE_A2].carried;
    lowest      = '0;
    for (int rule = NumRules - 1; rule >= 0; rule--) begin
      if (look_q[STAGE_A2].carried[rule]) lowest = RuleW'(rule);
    end
  end

  // Override actions of A1, one cycle before the push
  logic                     lowest_ovr_q;
  macl_action_t             lowest_ovr_word_q;
  logic         [RuleW-1:0] lowest_a1;

  always_comb begin
    lowest_a1 = '0;
    for (int rule = NumRules - 1; rule >= 0; rule--) begin
      if (look_q[STAGE_A1].carried[rule]) lowest_a1 = RuleW'(rule);
    end
    lowest_ovr      = 1'b0;
    lowest_ovr_word = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      if (ovr_act_a1[e].valid && ovr_act_a1[e].index == 12'(lowest_a1)) begin
        lowest_ovr      = 1'b1;
        lowest_ovr_word = lowest_ovr_word | ovr_act_a1[e].action;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lowest_ovr_q      <= lowest_ovr;
    lowest_ovr_word_q <= lowest_ovr_word;
  end

  assign lowest_action = lowest_ovr_q ? lowest_ovr_word_q : look_q[STAGE_A2].ram[lowest];

  if (CheckResolve) begin : g_check_resolve
    always_ff @(posedge clk_i) begin
      if (rst_n && look_q[STAGE_A2].valid) begin
        resolve_push : assert (push);
        resolve_hit : assert (pushed.hit == any_carried);
        resolve_index : assert (pushed.index == (any_carried ? 12'(lowest) : 12'd0));
        resolve_action :
        assert (pushed.action == (any_carried ? lowest_action : u_dut.default_action));
      end
      if (rst_n && !look_q[STAGE_A2].valid) begin
        resolve_no_push : assert (!push);
      end
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // Column of a pattern compiled for a mode, over every used table and word
  function automatic logic column_holds(
      input logic [NumTables-1:0][Words-1:0] col, input macl_mode_e mode, input logic module_sel,
      input pattern_t value, input pattern_t mask, input int unsigned words);
    logic ok;
    logic used;
    int   s;
    ok = 1'b1;
    for (int t = 0; t < V6Strides; t++) begin
      // stride s of the rule sits in table t of its mode and module
      s    = (mode == MODE_IPV6) ? t : t % V4Strides;
      used = mode == MODE_IPV6 || (t / V4Strides) == int'(module_sel);
      for (int w = 0; w < Words; w++) begin
        if (used && w < words && col[t][w] != column_bit(
                STRIDE_W'(w), value[s*STRIDE_W+:STRIDE_W], mask[s*STRIDE_W+:STRIDE_W]
            )) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  logic shadow_matches_model;

  assign shadow_matches_model = db_commit_q ? shadow_q == model_next : shadow_q == model_q;

  if (CheckMatch || CheckAction) begin : g_inv_shadow
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        // staging and modes
        inv_staging :
        assert (stage_src_value == staging_q.src_value &&
                              stage_src_mask == staging_q.src_mask &&
                              stage_action == staging_q.action);
        inv_shadow_model : assert (shadow_matches_model);
        inv_bank_mode : assert (bank_mode == shadow_q.bank_mode);
        inv_init :
        assert (init_state != 2'd3 && (init_done || (level == '0 && !shadow_q.rule.valid)));
        inv_word_idle :
        assert (wb_word == '0 || (occupied[head] && entry[head].op == ENTRY_WRITE_RULE));
        if (shadow_q.rule.valid) begin
          inv_rule_mode :
          assert (shadow_q.rule.mode == bank_mode[watch_bank] &&
                                  !(shadow_q.rule.mode == MODE_IPV6 && watch_module) &&
                                  (shadow_q.rule.mode == MODE_IPV6 ||
                                   shadow_q.rule.mask[PatternW-1:V4PatternW] == '0));
        end

        // queue shape
        inv_level :
        assert (32'(level) == $countones(
            occupied
        ) && level <= 3'(QueueDepth) && tail == head + 2'(level));
        inv_readback_idle :
        assert (u_dut.readback.state != RB_BUSY && !u_dut.probe_k3.valid && !u_dut.probe_r1.valid);

        inv_default_action : assert (u_dut.default_action == '0);

        // command generator
        inv_driver :
        assert (!busy_q ||
                             awaddr_q inside {AddrSrcValue0, AddrSrcMask0, AddrAction, AddrDoorbell} &&
                             (awaddr_q != AddrAction || wdata_q[AXI_DATA_W-1:ActionBits] == '0) &&
                             (awaddr_q != AddrDoorbell ||
                              (wdata_q[27:24] inside {OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION,
                                                      OP_COMMIT_CHECKERS, OP_SET_BANK_MODE} &&
                               wdata_q[31:28] == '0 && wdata_q[23:21] == '0 &&
                               wdata_q[19:17] == '0 && wdata_q[15:4] == '0)));


        // write channel against the command generator
        inv_aw_with_w :
        assert (awvalid_q == wvalid_q && awready == wready &&
                                !u_dut.u_csr.aw_held_q && !u_dut.u_csr.w_held_q);
        inv_w_open :
        assert (!wvalid_q || (busy_q && !bvalid && !db_open_q && !u_dut.u_csr.db_pending_q));
        inv_w_done : assert (!busy_q || wvalid_q || bvalid || u_dut.u_csr.db_pending_q);
        inv_b_busy : assert (!bvalid || busy_q);
        inv_db_open : assert (!db_open_q || (busy_q && db_write && !wvalid_q));
        inv_db_pending :
        assert (!u_dut.u_csr.db_pending_q ||
                                 (db_open_q && !db_taken_q &&
                                  u_dut.u_csr.cmd_opcode_q == wdata_q[27:24] &&
                                  u_dut.u_csr.cmd_index_q == wdata_q[11:0] &&
                                  u_dut.u_csr.cmd_bank_q == wdata_q[16] &&
                                  u_dut.u_csr.cmd_mode_q == wdata_q[20]));
        inv_db_taken :
        assert (db_taken_q == (db_open_q && bvalid) &&
                               (db_open_q == (u_dut.u_csr.db_pending_q || db_taken_q)) &&
                               (db_commit_q -> db_taken_q));
        inv_b_resp : assert (!bvalid || bresp == ((db_open_q && !db_commit_q) ? 2'b10 : 2'b00));
      end
    end
  end

  // Slot operations and keys ahead of K3, for every proof
  if (CheckMatch || CheckAction || CheckMatchPipe || CheckActionPipe || CheckResolve) begin : g_inv_slot
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        // slot operations ride in cycles without a lookup at the same stage
        inv_slot_k3 :
        assert (!ctx_k3.valid ||
                              (!act_op_k3.write && !tbl_wr[0].valid && !tbl_wr[1].valid &&
                               !u_dut.probe_k3.valid));
        inv_probe_alone : assert (!u_dut.probe_k3.valid || (!tbl_wr[0].valid && !tbl_wr[1].valid));
        for (int stage = 0; stage < ActDelay; stage++) begin
          if (act_op_delay[stage].write) begin
            assert (!slot_ctx_valid[stage]);
          end
        end
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (table_wen[bank] != '0) begin
            assert (!slot_ctx_valid[0]);
          end
        end

        // no key passes intake before initialization ends
        inv_init_keys :
        assert (init_done || (!look_q[0].valid && !look_q[1].valid &&
                                              !look_q[2].valid && !u_dut.u_frontend.ctx_q.valid));

        // keys ahead of K3 against the front-end registers
        inv_key_k0 :
        assert (look_q[0].valid == u_dut.u_frontend.k0_valid_q &&
                             (!look_q[0].valid ||
                              (look_q[0].ktype == u_dut.u_frontend.k0_type_q &&
                               look_q[0].src == u_dut.u_frontend.k0_src_q[23:0])));
        inv_key_k1 :
        assert (look_q[1].valid == u_dut.u_frontend.k1_valid_q &&
                             (!look_q[1].valid ||
                              (look_q[1].ktype == u_dut.u_frontend.k1_type_q &&
                               look_q[1].src == u_dut.u_frontend.k1_src_q[23:0])));
        inv_key_k2 :
        assert (look_q[2].valid == u_dut.u_frontend.k2_valid_q &&
                             (!look_q[2].valid ||
                              (look_q[2].ktype == u_dut.u_frontend.k2_type_q &&
                               look_q[2].src == u_dut.u_frontend.k2_src_q[23:0])));
      end
    end
  end

  // Rule indices of queued entries, which the resolver check also needs
  for (genvar e = 0; e < QueueDepth; e++) begin : g_inv_index
    always_ff @(posedge clk_i) begin
      if (rst_n && occupied[e] && !mode_op[e]) begin
        inv_entry_index : assert (entry[e].index < 12'(NumRules));
      end
    end
  end

  // Tables of the watched rule
  if (CheckMatch) begin : g_inv_match
    always_ff @(posedge clk_i) begin
      if (rst_n && init_done && watch_match[head] && entry[head].op == ENTRY_WRITE_RULE) begin
        inv_head_columns :
        assert (column_holds(
            column,
            entry[head].mode,
            watch_module,
            entry_value[head],
            entry_mask[head],
            int'(wb_word)
        ));
        if (wb_word != '0) begin
          inv_head_valid : assert (!column_valid);
        end
      end
      if (rst_n && init_done && !any_watch_match && !any_watch_mode) begin
        inv_table_valid : assert (column_valid == shadow_q.rule.valid);
        if (shadow_q.rule.valid) begin
          inv_table_columns :
          assert (column_holds(
              column,
              shadow_q.rule.mode,
              watch_module,
              shadow_q.rule.value,
              shadow_q.rule.mask,
              Words
          ));
        end
      end
    end
  end

  // Action word of the watched rule
  if (CheckAction) begin : g_inv_action
    always_ff @(posedge clk_i) begin
      if (rst_n && init_done && watch_match[head] && entry[head].op == ENTRY_WRITE_RULE &&
          wb_word != '0) begin
        inv_head_action : assert (action_word == entry[head].action);
      end
      if (rst_n && init_done && !any_watch_action && shadow_q.rule.valid) begin
        inv_table_action : assert (action_word == shadow_q.rule.action);
      end
    end
  end

  // Shadow bits against younger entries, for every entry pair
  if (CheckMatch || CheckAction) begin : g_inv_queue
    for (genvar e = 0; e < QueueDepth; e++) begin : g_pair_e
      logic younger_match;
      logic younger_action;
      logic younger_mode;
      logic younger_watch;

      always_comb begin
        younger_match  = 1'b0;
        younger_action = 1'b0;
        younger_mode   = 1'b0;
        younger_watch  = 1'b0;
        for (int j = 0; j < QueueDepth; j++) begin
          if (watch_match[j] && age[j] > age[e]) younger_watch = 1'b1;
          if (occupied[j] && age[j] > age[e]) begin
            if (match_op[j] && entry[j].index == entry[e].index) younger_match = 1'b1;
            if (action_op[j] && entry[j].index == entry[e].index) younger_action = 1'b1;
            if (mode_op[j] && entry[j].index[RowBits+1] == entry[e].index[RowBits+1]) begin
              younger_mode = 1'b1;
            end
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (rst_n) begin
          inv_occupied : assert (occupied[e] == (3'(age[e]) < level));
        end
        if (rst_n && occupied[e]) begin
          if (mode_op[e]) begin
            inv_mode_entry :
            assert (entry[e].index[RowBits:0] == '0 && entry[e].index[11:RowBits+2] == '0);
          end else begin
            inv_rule_entry :
            assert (entry[e].index < 12'(NumRules) &&
                !(entry[e].mode == MODE_IPV6 && entry[e].index[RowBits]) &&
                (entry[e].mode == MODE_IPV6 || entry_value[e][PatternW-1:V4PatternW] == '0 &&
                                               entry_mask[e][PatternW-1:V4PatternW] == '0));
            if (!void_entry[e]) begin
              inv_live_mode : assert (entry[e].mode == bank_mode[entry[e].index[RowBits+1]]);
            end
          end
        end

        // youngest entries of the watched rule agree with the shadow
        if (rst_n && watch_match[e] && !match_shadow[e] && !void_entry[e]) begin
          if (entry[e].op == ENTRY_WRITE_RULE) begin
            inv_youngest_write :
            assert (shadow_q.rule.valid &&
                                         entry[e].mode == shadow_q.rule.mode &&
                                         entry_value[e] == shadow_q.rule.value &&
                                         entry_mask[e] == shadow_q.rule.mask);
          end else begin
            inv_youngest_delete : assert (!shadow_q.rule.valid);
          end
        end
        if (rst_n && watch_action_op[e] && !action_shadow[e] && !void_entry[e]) begin
          inv_youngest_action : assert (entry[e].action == shadow_q.rule.action);
        end

        if (rst_n && occupied[e]) begin
          inv_void : assert (void_entry[e] == younger_mode);
          if (match_op[e]) begin
            inv_match_shadow : assert (match_shadow[e] == younger_match);
          end
          if (action_op[e]) begin
            inv_action_shadow : assert (action_shadow[e] == younger_action);
          end
          // a Set bank mode with nothing of the watched rule after it
          if (mode_op[e] && entry[e].index[RowBits+1] == watch_bank) begin
            if (!younger_watch) begin
              inv_mode_invalid : assert (!shadow_q.rule.valid);
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  // Sequences on the watched rule: a Write rule written back with nothing
  // of the rule queued after it, and lookups whose window holds a Delete rule
  // and then a Write action on the deleted rule.
  assign wb_release = u_dut.u_update_engine.wb_release;
  assign wb_go      = u_dut.u_update_engine.wb_go;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      written_back_q <= 1'b0;
      delete_raced_q <= 1'b0;
      commit_watch_q <= 1'b0;
    end else begin
      if (look_q[STAGE_R2].valid && look_q[STAGE_R2].delete_raced) begin
        delete_raced_q <= 1'b1;
      end
      if (wb_release && watch_match[head] && entry[head].op == ENTRY_WRITE_RULE) begin
        written_back_q <= 1'b1;
      end
      commit_watch_q <= 1'b0;
      if (commit && shadow_next != shadow_q) begin
        written_back_q <= 1'b0;
        commit_watch_q <= wdata_q[27:24] == OP_WRITE_RULE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      watch_hit_checked : cover (look_q[STAGE_A1].valid && look_q[STAGE_A1].expect_hit);
      written_back_hit :
      cover (look_q[STAGE_A1].valid && look_q[STAGE_A1].written_back &&
                                look_q[STAGE_A1].expect_hit && !ovr_any &&
                                watch_action == look_q[STAGE_A1].expect_action &&
                                look_q[STAGE_A1].expect_action != '0);
      delete_then_action_racing :
      cover (look_q[STAGE_R2].valid && look_q[STAGE_R2].action_raced && delete_raced_q);
      // The first write-back slot is a bubble that passed intake before the
      // commit, between a key that misses the override and one that sees it.
      early_bubble :
      cover (commit_watch_q && wb_go && level == 3'd1 && look_q[1].valid && look_q[STAGE_K3].valid);
    end
  end

endmodule
