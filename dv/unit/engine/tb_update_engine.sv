// ============================================================================
// tb_update_engine.sv
// Unit testbench of the rule update engine
// ============================================================================

`include "macl_assert.svh"

module tb_update_engine
  import macl_pkg::*;
  import macl_engine_ref_pkg::*;
#(
    parameter int unsigned RulesPerModule = 2,
    parameter int unsigned V4Strides      = 3,
    parameter int unsigned V6Strides      = 6,
    parameter int unsigned QueueDepth     = 4
);
  localparam int unsigned NumTables = V6Strides + MODULES_PER_BANK;
  localparam int unsigned NumIndices = NUM_BANKS * MODULES_PER_BANK * RulesPerModule;
  localparam int unsigned ValidTable = V6Strides;
  localparam int unsigned Ring = 32;

  typedef logic [RulesPerModule-1:0] column_t;
  typedef logic [MAX_TABLES-1:0] table_set_t;

  // --------------------------------------------------------------------------
  // Clock, reset and engine ports
  // --------------------------------------------------------------------------
  logic                           clk_i;
  logic                           rst_ni;

  logic                           cmd_valid;
  macl_cmd_t                      cmd;
  logic                           cmd_ready;
  macl_err_e                      cmd_resp;
  logic                           chk_commit;
  macl_mode_e    [ NUM_BANKS-1:0] bank_mode;
  logic                           init_done;
  logic                           slot_req;
  logic                           k2_valid;
  macl_mode_e                     k2_type;
  macl_strides_t                  k2_strides;
  macl_tbl_wr_t  [ NUM_BANKS-1:0] tbl_wr_k3;
  macl_probe_t                    probe_k3;
  macl_probe_t                    probe_r1;
  logic          [ NUM_BANKS-1:0] tap_valid_r2;
  logic          [ NUM_BANKS-1:0] tap_bit_r2;
  macl_ovr_idx_t [QueueDepth-1:0] ovr_mask_r1;
  logic          [ NUM_BANKS-1:0] flush_r1;
  macl_ovr_idx_t                  ovr_cand_p4;
  macl_ovr_act_t [QueueDepth-1:0] ovr_act_a1;
  macl_act_op_t                   act_op_g;
  logic                           act_rvalid_a2;
  macl_action_t                   act_rdata_a2;
  logic                           rb_release;
  macl_rb_t                       readback;
  logic          [   QUEUE_W-1:0] queue_level;
  logic                           engine_busy;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  macl_update_engine #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides),
      .QueueDepth    (QueueDepth)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .cmd_ready_o    (cmd_ready),
      .cmd_resp_o     (cmd_resp),
      .chk_commit_o   (chk_commit),
      .bank_mode_o    (bank_mode),
      .init_done_o    (init_done),
      .slot_req_o     (slot_req),
      .k2_valid_i     (k2_valid),
      .k2_type_i      (k2_type),
      .k2_strides_i   (k2_strides),
      .tbl_wr_k3_o    (tbl_wr_k3),
      .probe_k3_o     (probe_k3),
      .probe_r1_o     (probe_r1),
      .tap_valid_r2_i (tap_valid_r2),
      .tap_bit_r2_i   (tap_bit_r2),
      .ovr_mask_r1_o  (ovr_mask_r1),
      .flush_r1_o     (flush_r1),
      .ovr_cand_p4_o  (ovr_cand_p4),
      .ovr_act_a1_o   (ovr_act_a1),
      .act_op_g_o     (act_op_g),
      .act_rvalid_a2_i(act_rvalid_a2),
      .act_rdata_a2_i (act_rdata_a2),
      .rb_release_i   (rb_release),
      .rb_o           (readback),
      .queue_level_o  (queue_level),
      .busy_o         (engine_busy)
  );

  // --------------------------------------------------------------------------
  // Interface properties
  // --------------------------------------------------------------------------
  `MACL_ASSERT(ReadyOnlyAfterInit_A, cmd_ready |-> init_done)
  `MACL_ASSERT(OpOnlyInSlot_A,
               (tbl_wr_k3[0].valid || tbl_wr_k3[1].valid || probe_k3.valid) |-> $past(!k2_valid))
  `MACL_ASSERT(OneTableOp_A, probe_k3.valid |-> !(tbl_wr_k3[0].valid || tbl_wr_k3[1].valid))
  `MACL_ASSERT(OneActionAccess_A, !(act_op_g.write && act_op_g.read))
  `MACL_ASSERT(LevelBound_A, queue_level <= QUEUE_W'(QueueDepth))
  `MACL_ASSERT(InitDoneStays_A, init_done |=> init_done)

  // --------------------------------------------------------------------------
  // Bench state
  // --------------------------------------------------------------------------
  string       test_name;
  int unsigned seed;
  int unsigned max_errors;
  bit          trace_on;
  int unsigned errors;
  string       first_error;
  longint      edge_no;
  longint      cycle_limit;
  longint      reset_release_edge;
  int unsigned reset_edges;

  // stream and command knobs
  typedef enum int {
    PH_IDLE,
    PH_RANDOM,
    PH_SATURATE
  } phase_e;
  phase_e         k2_phase;
  int unsigned    k2_density;
  bit             phase_auto;
  int unsigned    phase_left;
  int unsigned    since_bubble;
  bit             init_hist            [         2];
  bit             random_cmds;
  int unsigned    cmd_gap_max;
  bit             auto_release;
  bit             stray_release;
  bit             release_request;
  int unsigned    release_delay;
  bit             present_in_reset;

  // table and action memory models
  column_t        tmem                 [ NUM_BANKS] [    NumTables] [TABLE_WORDS];
  macl_action_t   amem                 [NumIndices];

  // pipeline positions by K2 edge
  engine_position ring                 [      Ring];

  // reference rule set after every committed command
  bit             ref_valid            [NumIndices];
  bit             ref_known            [NumIndices];
  macl_tern_t     ref_tern             [NumIndices];
  macl_mode_e     ref_rule_mode        [NumIndices];
  bit             ref_act_known        [NumIndices];
  macl_action_t   ref_act              [NumIndices];
  macl_mode_e     ref_mode             [ NUM_BANKS];
  engine_entry    queue                [         $];
  int unsigned    seq_count;

  // rule set at the last prefix seen by a lookup, and the commands after it
  commit_rec_t    commit_log           [         $];
  int unsigned    base_seq;
  bit             base_valid           [NumIndices];
  macl_tern_t     base_tern            [NumIndices];
  bit             base_act_known       [NumIndices];
  macl_action_t   base_act             [NumIndices];
  macl_mode_e     base_mode            [ NUM_BANKS];
  bit             view_ref_match       [NumIndices];
  bit             view_ref_known       [NumIndices];
  macl_action_t   view_ref_act         [NumIndices];
  macl_mode_e     view_ref_mode        [ NUM_BANKS];

  // initialization
  int unsigned    init_step;
  bit             init_seen;

  // readback reference
  macl_rb_state_e rb_ref;
  int unsigned    rb_id;
  int unsigned    rb_index;
  int unsigned    rb_bank;
  int unsigned    rb_module;
  int unsigned    rb_row;
  macl_mode_e     rb_mode;
  longint         rb_commit_edge;
  longint         rb_end_edge;
  longint         rb_young_head;
  longint         rb_first_young_wb;
  longint         rb_last_data_edge;
  bit             rb_exp_valid;
  bit             rb_exp_known;
  macl_rule_t     rb_exp_rule;
  bit             rb_probed            [ NumTables] [STRIDE_VALUES];
  int unsigned    rb_probes;
  int unsigned    rb_probes_needed;
  int unsigned    rb_act_reads;
  macl_rb_t       rb_hold;

  // probe and write-back sharing
  int unsigned    probes_since_release;
  bit             probe_owed;

  // outputs of the previous cycle
  bit             pending_prev;
  bit             loose_prev;
  int unsigned    cmd_wait;
  longint         last_progress_edge;
  bit             pend_read;
  macl_action_t   pend_data;
  int unsigned    pend_rb_id;

  // command driver
  typedef struct {
    int unsigned gap;
    macl_cmd_t   cmd;
    int          expected;
    string       what;
  } plan_item_t;
  plan_item_t  plan       [$];
  bit          drv_busy;
  int unsigned drv_gap;
  int          drv_expect;
  string       drv_what;

  // key pool for lookups that hit
  macl_tern_t  pool_tern  [$];
  macl_mode_e  pool_mode  [$];

  // statistics
  int unsigned n_lookups;
  int unsigned n_hits;
  int unsigned n_commits  [8];
  int unsigned n_refused  [8];
  int unsigned n_releases;
  int unsigned n_probes;
  int unsigned n_rb_done;
  int unsigned n_rb_super;
  int unsigned n_resets;
  int unsigned n_cand;
  int unsigned n_shared;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic void fail(string msg);
    errors++;
    $display("[edge %0d] ERROR: %s", edge_no, msg);
    if (errors == 1) first_error = msg;
    if (errors >= max_errors) begin
      $display("TEST FAILED: %s", first_error);
      $fatal(1, "%s", first_error);
    end
  endfunction

  function automatic void trace(string msg);
    if (trace_on) $display("[edge %0d] %s", edge_no, msg);
  endfunction

  function automatic int unsigned idx_bank(int unsigned index);
    return index / (MODULES_PER_BANK * RulesPerModule);
  endfunction

  function automatic int unsigned idx_module(int unsigned index);
    return (index / RulesPerModule) % MODULES_PER_BANK;
  endfunction

  function automatic int unsigned idx_row(int unsigned index);
    return index % RulesPerModule;
  endfunction

  function automatic int unsigned make_index(int unsigned bank, int unsigned module_sel,
                                             int unsigned row);
    return (bank * MODULES_PER_BANK + module_sel) * RulesPerModule + row;
  endfunction

  function automatic int unsigned strides_of(macl_mode_e mode);
    return mode_strides(mode, V4Strides, V6Strides);
  endfunction

  // first table of a module and its valid table
  function automatic int unsigned first_table(macl_mode_e mode, int unsigned module_sel);
    return (mode == MODE_IPV6) ? 0 : module_sel * V4Strides;
  endfunction

  function automatic int unsigned valid_table(macl_mode_e mode, int unsigned module_sel);
    return (mode == MODE_IPV6) ? ValidTable : ValidTable + module_sel;
  endfunction

  function automatic bit readback_busy_at(longint k3_edge);
    return rb_commit_edge >= 0 && rb_commit_edge < k3_edge &&
           (rb_end_edge < 0 || k3_edge <= rb_end_edge);
  endfunction

  function automatic bit old_conflict_queued();
    foreach (queue[q]) begin
      if (queue[q].old_conflict) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit conflicts_readback(engine_entry entry);
    return entry.bank == rb_bank && (entry.op == OP_SET_BANK_MODE || entry.row == rb_row);
  endfunction

  function automatic string rule_text(macl_rule_t rule);
    /*verilator no_inline_task*/
    return $sformatf(
        {
          "src %h/%h dst %h/%h sport %h/%h use %0d chk %0d dport %h/%h use %0d ",
          "chk %0d proto %h/%h action %h"
        },
        rule.src_value,
        rule.src_mask,
        rule.dst_value,
        rule.dst_mask,
        rule.sport_value,
        rule.sport_mask,
        rule.sport_use_checker,
        rule.sport_checker,
        rule.dport_value,
        rule.dport_mask,
        rule.dport_use_checker,
        rule.dport_checker,
        rule.proto_value,
        rule.proto_mask,
        rule.action
    );
  endfunction

  // --------------------------------------------------------------------------
  // Expected table writes
  // --------------------------------------------------------------------------
  function automatic string check_write(
      string what, macl_tbl_wr_t got, bit exp_valid, table_set_t en, table_set_t bits,
      int unsigned stride_word, int unsigned valid_word, bit all_columns, int unsigned column);
    /*verilator no_inline_task*/
    bit has_stride;
    bit has_valid;
    if (got.valid != exp_valid) begin
      return $sformatf("%s: valid %0d, expected %0d", what, got.valid, exp_valid);
    end
    if (!exp_valid) return "";
    if (got.table_en != en) begin
      return $sformatf("%s: table_en %h, expected %h", what, got.table_en, en);
    end
    if ((got.table_bit & en) != (bits & en)) begin
      return $sformatf("%s: table_bit %h, expected %h under %h", what, got.table_bit & en,
                       bits & en, en);
    end
    has_stride = 1'b0;
    has_valid  = 1'b0;
    for (int t = 0; t < NumTables; t++) begin
      if (en[t] && t < ValidTable) has_stride = 1'b1;
      if (en[t] && t >= ValidTable) has_valid = 1'b1;
    end
    if (has_stride && got.stride_word != WORD_W'(stride_word)) begin
      return $sformatf("%s: stride_word %0d, expected %0d", what, got.stride_word, stride_word);
    end
    if (has_valid && got.valid_word != WORD_W'(valid_word)) begin
      return $sformatf("%s: valid_word %0d, expected %0d", what, got.valid_word, valid_word);
    end
    if (got.all_columns != all_columns) begin
      return $sformatf("%s: all_columns %0d, expected %0d", what, got.all_columns, all_columns);
    end
    if (!all_columns && got.column != ROW_W'(column)) begin
      return $sformatf("%s: column %0d, expected %0d", what, got.column, column);
    end
    return "";
  endfunction

  function automatic void check_banks(
      string what, int unsigned bank, table_set_t en, table_set_t bits, int unsigned stride_word,
      int unsigned valid_word, bit all_columns, int unsigned column);
    string msg;
    for (int b = 0; b < NUM_BANKS; b++) begin
      msg = check_write(
          $sformatf(
              "%s bank %0d", what, b
          ),
          tbl_wr_k3[b],
          b == bank,
          en,
          bits,
          stride_word,
          valid_word,
          all_columns,
          column
      );
      if (msg != "") fail(msg);
    end
  endfunction

  function automatic void check_init_write(int unsigned step);
    table_set_t en;
    table_set_t bits;
    string      msg;
    en   = '0;
    bits = '0;
    for (int t = 0; t < NumTables; t++) begin
      if (step == 0 || t >= ValidTable) en[t] = 1'b1;
      if (step == 0) bits[t] = 1'b1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      msg = check_write(
          $sformatf(
              "init slot %0d bank %0d", step + 1, b
          ),
          tbl_wr_k3[b],
          1'b1,
          en,
          bits,
          PROBE_WORD,
          (step == 0) ? PROBE_WORD : 0,
          1'b1,
          0
      );
      if (msg != "") fail(msg);
    end
  endfunction

  function automatic void check_writeback(engine_entry entry);
    table_set_t  en;
    table_set_t  bits;
    int unsigned base;
    int unsigned vtab;
    string       what;
    en   = '0;
    bits = '0;
    base = first_table(entry.mode, entry.module_sel);
    vtab = valid_table(entry.mode, entry.module_sel);
    case (entry.op)
      OP_WRITE_RULE: begin
        for (int s = 0; s < strides_of(entry.mode); s++) begin
          en[base+s]   = 1'b1;
          bits[base+s] = column_bit(entry.tern, s, entry.step);
        end
        if (entry.step == 0 || entry.step == STRIDE_VALUES - 1) begin
          en[vtab]   = 1'b1;
          bits[vtab] = (entry.step != 0);
        end
        what = $sformatf("Write rule %0d (seq %0d) slot %0d", entry.index, entry.seq, entry.step);
        check_banks(what, entry.bank, en, bits, entry.step, 0, 1'b0, entry.row);
      end
      OP_DELETE_RULE: begin
        en[vtab] = 1'b1;
        what = $sformatf("Delete rule %0d (seq %0d)", entry.index, entry.seq);
        check_banks(what, entry.bank, en, bits, 0, 0, 1'b0, entry.row);
      end
      OP_SET_BANK_MODE: begin
        en[ValidTable]   = 1'b1;
        en[ValidTable+1] = 1'b1;
        what             = $sformatf("Set bank mode %0d (seq %0d)", entry.bank, entry.seq);
        check_banks(what, entry.bank, en, bits, 0, 0, 1'b1, 0);
      end
      default: begin
        fail($sformatf("table write for Write action %0d (seq %0d)", entry.index, entry.seq));
      end
    endcase
  endfunction

  function automatic void apply_write(int unsigned bank, macl_tbl_wr_t wr);
    int unsigned word;
    for (int t = 0; t < MAX_TABLES; t++) begin
      if (!wr.table_en[t]) continue;
      if (t >= NumTables) begin
        fail($sformatf("write to table %0d of bank %0d, which does not exist", t, bank));
        continue;
      end
      word = (t >= ValidTable) ? wr.valid_word : wr.stride_word;
      if (word >= TABLE_WORDS) begin
        fail($sformatf("write to word %0d of table %0d", word, t));
        continue;
      end
      if (wr.all_columns) begin
        tmem[bank][t][word] = {RulesPerModule{wr.table_bit[t]}};
      end else if (wr.column >= RulesPerModule) begin
        fail($sformatf("write to column %0d", wr.column));
      end else begin
        tmem[bank][t][word][wr.column] = wr.table_bit[t];
      end
    end
  endfunction

  // Columns of one rule in the table model against the compiler
  function automatic void check_columns(string what, int unsigned index, macl_tern_t tern,
                                        macl_mode_e mode, bit valid);
    int unsigned bank;
    int unsigned row;
    int unsigned base;
    bank = idx_bank(index);
    row  = idx_row(index);
    base = first_table(mode, idx_module(index));
    for (int s = 0; s < strides_of(mode); s++) begin
      for (int w = 0; w < STRIDE_VALUES; w++) begin
        if (tmem[bank][base+s][w][row] != column_bit(tern, s, w)) begin
          fail($sformatf(
               "%s: rule %0d table %0d word %0d holds %0d, compiler gives %0d",
               what,
               index,
               base + s,
               w,
               tmem[bank][base+s][w][row],
               column_bit(
                   tern, s, w
               )
               ));
          return;
        end
      end
    end
    if (tmem[bank][valid_table(mode, idx_module(index))][0][row] != valid) begin
      fail($sformatf(
           "%s: rule %0d valid bit %0d, expected %0d",
           what,
           index,
           tmem[bank][valid_table(
               mode, idx_module(index)
           )][0][row],
           valid
           ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reference commands
  // --------------------------------------------------------------------------
  function automatic macl_err_e expected_resp(macl_cmd_t c);
    bit rule_cmd;
    bit queue_cmd;
    rule_cmd  = c.opcode inside {OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION, OP_READ_RULE};
    queue_cmd = c.opcode inside {OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION, OP_SET_BANK_MODE};
    if (!(c.opcode inside {OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION, OP_COMMIT_CHECKERS,
                           OP_SET_BANK_MODE, OP_READ_RULE})) begin
      return ERR_BAD_OPCODE;
    end
    if (rule_cmd) begin
      if (c.index >= NumIndices) return ERR_BAD_INDEX;
      if (ref_mode[idx_bank(c.index)] == MODE_IPV6 && idx_module(c.index) == 1) begin
        return ERR_BAD_INDEX;
      end
    end
    if (queue_cmd && queue.size() >= QueueDepth) return ERR_QUEUE_FULL;
    if (c.opcode == OP_READ_RULE && rb_ref != RB_IDLE) return ERR_READBACK_BUSY;
    return ERR_NONE;
  endfunction

  function automatic void log_commit(macl_cmd_t c, macl_tern_t tern);
    commit_rec_t rec;
    seq_count++;
    rec.seq      = seq_count;
    rec.edge_no  = edge_no;
    rec.op       = c.opcode;
    rec.index    = c.index;
    rec.bank     = c.bank;
    rec.new_mode = c.mode;
    rec.tern     = tern;
    rec.action   = c.rule.action;
    commit_log.push_back(rec);
  endfunction

  function automatic void start_readback(macl_cmd_t c);
    rb_id++;
    rb_ref            = RB_BUSY;
    rb_index          = c.index;
    rb_bank           = idx_bank(c.index);
    rb_module         = idx_module(c.index);
    rb_row            = idx_row(c.index);
    rb_mode           = ref_mode[rb_bank];
    rb_commit_edge    = edge_no;
    rb_end_edge       = -1;
    rb_young_head     = -1;
    rb_first_young_wb = -1;
    rb_last_data_edge = -1;
    rb_exp_valid      = ref_valid[c.index];
    rb_exp_known      = ref_known[c.index];
    rb_exp_rule       = canonical_rule(ref_tern[c.index], ref_rule_mode[c.index], ref_act[c.index]);
    rb_probes         = 0;
    rb_probes_needed  = strides_of(rb_mode) * STRIDE_VALUES + 1;
    rb_act_reads      = 0;
    probe_owed        = 1'b0;
    foreach (rb_probed[t, w]) rb_probed[t][w] = 1'b0;
    foreach (queue[q]) begin
      queue[q].old_conflict   = conflicts_readback(queue[q]);
      queue[q].young_conflict = 1'b0;
    end
  endfunction

  function automatic void commit(macl_cmd_t c);
    engine_entry entry;
    macl_tern_t  tern;
    int unsigned bank;
    tern = '0;
    bank = idx_bank(c.index);
    if (c.opcode inside {OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION, OP_SET_BANK_MODE}) begin
      entry             = new();
      entry.op          = c.opcode;
      entry.index       = c.index;
      entry.bank        = (c.opcode == OP_SET_BANK_MODE) ? c.bank : bank;
      entry.module_sel  = idx_module(c.index);
      entry.row         = idx_row(c.index);
      entry.mode        = ref_mode[entry.bank];
      entry.new_mode    = c.mode;
      entry.action      = c.rule.action;
      entry.commit_edge = edge_no;
      entry.seq         = seq_count + 1;
    end
    case (c.opcode)
      OP_WRITE_RULE: begin
        tern                   = compile_rule(c.rule, ref_mode[bank], V4Strides, V6Strides);
        entry.tern             = tern;
        ref_valid[c.index]     = 1'b1;
        ref_known[c.index]     = 1'b1;
        ref_tern[c.index]      = tern;
        ref_rule_mode[c.index] = ref_mode[bank];
        ref_act_known[c.index] = 1'b1;
        ref_act[c.index]       = c.rule.action;
        pool_tern.push_back(tern);
        pool_mode.push_back(ref_mode[bank]);
        if (pool_tern.size() > 24) begin
          void'(pool_tern.pop_front());
          void'(pool_mode.pop_front());
        end
      end
      OP_DELETE_RULE: begin
        ref_valid[c.index] = 1'b0;
      end
      OP_WRITE_ACTION: begin
        ref_act_known[c.index] = 1'b1;
        ref_act[c.index]       = c.rule.action;
      end
      OP_SET_BANK_MODE: begin
        foreach (queue[q]) begin
          if (queue[q].bank == c.bank) queue[q].void_flag = 1'b1;
        end
        ref_mode[c.bank] = c.mode;
        for (int i = 0; i < NumIndices; i++) begin
          if (idx_bank(i) == c.bank) begin
            ref_valid[i] = 1'b0;
            ref_known[i] = 1'b0;
          end
        end
      end
      default: ;
    endcase
    log_commit(c, tern);
    if (c.opcode == OP_READ_RULE) start_readback(c);
    if (entry != null) begin
      if (rb_ref == RB_BUSY) entry.young_conflict = conflicts_readback(entry);
      queue.push_back(entry);
      if (queue.size() == 1 && entry.young_conflict && rb_young_head < 0) begin
        rb_young_head = edge_no;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Prefix search
  // --------------------------------------------------------------------------
  function automatic bit view_pattern(int unsigned index, macl_tern_t tern, macl_mode_e ktype,
                                      macl_strides_t strides);
    if (view_ref_mode[idx_bank(index)] != ktype) return 1'b0;
    if (ktype == MODE_IPV6 && idx_module(index) != 0) return 1'b0;
    return tern_match(tern, strides);
  endfunction

  function automatic void view_apply(commit_rec_t c, macl_mode_e ktype, macl_strides_t strides);
    case (c.op)
      OP_WRITE_RULE: begin
        view_ref_match[c.index] = view_pattern(c.index, c.tern, ktype, strides);
        view_ref_known[c.index] = 1'b1;
        view_ref_act[c.index]   = c.action;
      end
      OP_DELETE_RULE: view_ref_match[c.index] = 1'b0;
      OP_WRITE_ACTION: begin
        view_ref_known[c.index] = 1'b1;
        view_ref_act[c.index]   = c.action;
      end
      OP_SET_BANK_MODE: begin
        view_ref_mode[c.bank] = c.new_mode;
        for (int i = 0; i < NumIndices; i++) begin
          if (idx_bank(i) == c.bank) view_ref_match[i] = 1'b0;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void base_apply(commit_rec_t c);
    case (c.op)
      OP_WRITE_RULE: begin
        base_valid[c.index]     = 1'b1;
        base_tern[c.index]      = c.tern;
        base_act_known[c.index] = 1'b1;
        base_act[c.index]       = c.action;
      end
      OP_DELETE_RULE: base_valid[c.index] = 1'b0;
      OP_WRITE_ACTION: begin
        base_act_known[c.index] = 1'b1;
        base_act[c.index]       = c.action;
      end
      OP_SET_BANK_MODE: begin
        base_mode[c.bank] = c.new_mode;
        for (int i = 0; i < NumIndices; i++) begin
          if (idx_bank(i) == c.bank) base_valid[i] = 1'b0;
        end
      end
      default:        ;
    endcase
    base_seq = c.seq;
  endfunction

  function automatic int view_mismatch(engine_position rec);
    for (int i = 0; i < NumIndices; i++) begin
      if (!rec.view_known[i]) continue;
      if (rec.view_match[i] != view_ref_match[i]) return i;
      if (rec.view_match[i] && view_ref_known[i] && rec.view_act[i] != view_ref_act[i]) return i;
    end
    return -1;
  endfunction

  // The tables this lookup read plus its override snapshot must equal the
  // rule set after some prefix of the commands, never older than the last
  function automatic void check_prefix(engine_position rec);
    int unsigned lower;
    int unsigned upper;
    int unsigned prefix;
    int          found;
    int          bad;
    int unsigned log_pos;

    lower = (rec.seq_lower > base_seq) ? rec.seq_lower : base_seq;
    upper = rec.seq_before;
    for (int b = 0; b < NUM_BANKS; b++) view_ref_mode[b] = base_mode[b];
    for (int i = 0; i < NumIndices; i++) begin
      view_ref_match[i] = base_valid[i] && view_pattern(i, base_tern[i], rec.ktype, rec.strides);
      view_ref_known[i] = base_act_known[i];
      view_ref_act[i]   = base_act[i];
    end

    found   = -1;
    bad     = -1;
    prefix  = base_seq;
    log_pos = 0;
    forever begin
      if (prefix >= lower) begin
        bad = view_mismatch(rec);
        if (bad < 0) begin
          found = prefix;
          break;
        end
      end
      if (prefix >= upper || log_pos >= commit_log.size()) break;
      view_apply(commit_log[log_pos], rec.ktype, rec.strides);
      prefix = commit_log[log_pos].seq;
      log_pos++;
    end

    if (found < 0) begin
      if (bad < 0) bad = 0;
      fail($sformatf(
           {
             "lookup at K3 edge %0d (type %0d) matches no prefix in %0d..%0d: index %0d",
             " sees match %0d action %h, rule set after %0d has match %0d action %h",
             " (mask %0d cand %0d/%0d flush %0d%0d)"
           },
           rec.k3_edge,
           rec.ktype,
           lower,
           upper,
           bad,
           rec.view_match[bad],
           rec.view_act[bad],
           prefix,
           view_ref_match[bad],
           view_ref_act[bad],
           rec.dut_mask[bad],
           rec.dut_cand_valid,
           rec.dut_cand,
           rec.dut_flush[0],
           rec.dut_flush[1]
           ));
      return;
    end
    while (commit_log.size() > 0 && commit_log[0].seq <= found) begin
      base_apply(commit_log.pop_front());
    end
  endfunction

  // --------------------------------------------------------------------------
  // Expected override snapshot at K3
  // --------------------------------------------------------------------------
  function automatic void expect_snapshot(engine_position rec);
    engine_entry decider[int unsigned];
    for (int i = 0; i < NumIndices; i++) begin
      rec.exp_mask[i]      = 1'b0;
      rec.exp_act_valid[i] = 1'b0;
      rec.exp_act[i]       = '0;
    end
    for (int b = 0; b < NUM_BANKS; b++) rec.exp_flush[b] = 1'b0;
    foreach (queue[q]) begin
      if (queue[q].op == OP_SET_BANK_MODE) begin
        rec.exp_flush[queue[q].bank] = 1'b1;
        continue;
      end
      if (queue[q].void_flag || queue[q].mode != rec.ktype) continue;
      if (queue[q].op inside {OP_WRITE_RULE, OP_DELETE_RULE}) begin
        rec.exp_mask[queue[q].index] = 1'b1;
        decider[queue[q].index] = queue[q];
      end
      if (queue[q].op inside {OP_WRITE_RULE, OP_WRITE_ACTION}) begin
        rec.exp_act_valid[queue[q].index] = 1'b1;
        rec.exp_act[queue[q].index]       = queue[q].action;
      end
    end
    rec.exp_cand_valid = 1'b0;
    rec.exp_cand       = 0;
    for (int i = 0; i < NumIndices; i++) begin
      if (!decider.exists(i)) continue;
      if (decider[i].op == OP_WRITE_RULE && tern_match(decider[i].tern, rec.strides)) begin
        rec.exp_cand_valid = 1'b1;
        rec.exp_cand       = i;
        break;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reset of the bench state
  // --------------------------------------------------------------------------
  function automatic void env_reset();
    queue.delete();
    commit_log.delete();
    seq_count = 0;
    base_seq  = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      ref_mode[b]  = MODE_IPV4;
      base_mode[b] = MODE_IPV4;
    end
    for (int i = 0; i < NumIndices; i++) begin
      ref_valid[i]      = 1'b0;
      ref_known[i]      = 1'b0;
      ref_act_known[i]  = 1'b0;
      base_valid[i]     = 1'b0;
      base_act_known[i] = 1'b0;
    end
    rb_ref = RB_IDLE;
    rb_id++;
    rb_commit_edge       = -1;
    rb_end_edge          = -1;
    rb_young_head        = -1;
    rb_first_young_wb    = -1;
    init_step            = 0;
    init_seen            = 1'b0;
    probes_since_release = 0;
    probe_owed           = 1'b0;
    pending_prev         = 1'b0;
    loose_prev           = 1'b0;
    cmd_wait             = 0;
    pend_read            = 1'b0;
    release_request      = 1'b0;
    pool_tern.delete();
    pool_mode.delete();
    foreach (ring[p]) begin
      if (ring[p] != null) ring[p].kill();
    end
    init_hist[0] = 1'b0;
    init_hist[1] = 1'b0;
    if (!present_in_reset) begin
      drv_busy = 1'b0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // K3: slot operations, release and queue level
  // --------------------------------------------------------------------------
  task automatic stage_k3(longint position);
    engine_position rec;
    engine_entry    entry;
    longint         k3_edge;
    bit             have_wr;
    bit             have_probe;
    int             released;
    bit             last;

    rec = ring[position%Ring];
    if (rec == null) return;
    k3_edge    = position + 1;
    have_wr    = tbl_wr_k3[0].valid || tbl_wr_k3[1].valid;
    have_probe = probe_k3.valid;
    rec.wr[0]  = tbl_wr_k3[0];
    rec.wr[1]  = tbl_wr_k3[1];
    rec.probe  = probe_k3;
    rec.k3_edge = (rec.lookup) ? rec.k3_edge : k3_edge;

    if (rec.lookup && (have_wr || have_probe)) begin
      fail($sformatf("table operation attached to the lookup at K3 edge %0d", k3_edge));
    end
    if (have_wr && have_probe) fail("table write and probe in one slot");

    if (queue_level > queue.size()) begin
      fail($sformatf("queue_level %0d above the %0d committed entries", queue_level, queue.size()));
      released = 0;
    end else begin
      released = queue.size() - queue_level;
    end
    if (released > 1) begin
      fail($sformatf("queue_level fell by %0d in one cycle", released));
      released = 1;
    end

    // initialization slots
    if (init_step < 2) begin
      if (have_probe) fail("probe during initialization");
      if (released != 0) fail("release during initialization");
      if (have_wr) begin
        check_init_write(init_step);
        init_step++;
      end
      return;
    end

    // write-back slot
    entry = null;
    last  = 1'b0;
    if (have_wr) begin
      if (queue.size() == 0) begin
        fail("table write with an empty queue");
      end else begin
        entry = queue[0];
        if (entry.commit_edge >= k3_edge) begin
          fail($sformatf(
               "entry seq %0d written back at K3 edge %0d, committed at edge %0d",
               entry.seq,
               k3_edge,
               entry.commit_edge
               ));
        end
        check_writeback(entry);
        if (entry.op == OP_WRITE_RULE) begin
          entry.step++;
          last = (entry.step == STRIDE_VALUES);
        end else begin
          last = 1'b1;
        end
        rec.wb_entry = entry;
        rec.wb_last  = last;
        if (last && released == 0) begin
          fail($sformatf("entry seq %0d not released on its last slot", entry.seq));
        end
        if (!last && released != 0) begin
          fail($sformatf("entry seq %0d released after %0d of 16 slots", entry.seq, entry.step));
        end
      end
    end else if (released != 0) begin
      entry = queue[0];
      if (entry.op != OP_WRITE_ACTION) begin
        fail($sformatf(
             "entry seq %0d (opcode %0d) released without its table write", entry.seq, entry.op));
      end
      if (entry.commit_edge >= k3_edge) begin
        fail($sformatf(
             "entry seq %0d released at K3 edge %0d, committed at edge %0d",
             entry.seq,
             k3_edge,
             entry.commit_edge
             ));
      end
      rec.wb_entry = entry;
      rec.wb_last  = 1'b1;
      last         = 1'b1;
    end
    if (rec.lookup && released != 0) fail("release at a lookup position");
    if (entry != null) begin
      last_progress_edge = k3_edge;
      if (entry.young_conflict && rb_ref == RB_BUSY && rb_first_young_wb < 0) begin
        rb_first_young_wb = k3_edge;
      end
    end

    // readback legality, seen before this slot releases its entry
    rec.rb_read_ok = readback_busy_at(k3_edge) && !old_conflict_queued() &&
        (rb_first_young_wb < 0 || k3_edge < rb_first_young_wb);
    rec.rb_id = rb_id;
    rec.rb_index = rb_index;
    if (have_probe) check_probe(rec, k3_edge);

    // release
    if (released != 0 && queue.size() > 0) begin
      entry = queue.pop_front();
      trace($sformatf(
            "release seq %0d (opcode %0d) at K3 edge %0d, rb %0d probes %0d/%0d",
            entry.seq,
            entry.op,
            k3_edge,
            rb_ref,
            rb_probes,
            rb_probes_needed
            ));
      n_releases++;
      if (entry.op == OP_WRITE_RULE) rec.column_check = entry;
      if (probe_owed && rb_ref == RB_BUSY && probes_since_release == 0 &&
          rb_probes < rb_probes_needed) begin
        fail($sformatf(
             "entry seq %0d written back while the readback waited, no probe slot since the last release",
             entry.seq
             ));
      end
      probes_since_release = 0;
      probe_owed = readback_busy_at(k3_edge) && !old_conflict_queued() && queue.size() > 0 &&
          rb_probes < rb_probes_needed && (rb_first_young_wb < 0) && !queue[0].young_conflict;
      if (rb_ref == RB_BUSY && queue.size() > 0 && queue[0].young_conflict && rb_young_head < 0) begin
        rb_young_head = k3_edge;
      end
    end

    // probe slots while write-back has work
    if (have_probe) begin
      bit waiting;
      waiting = 1'b0;
      foreach (queue[q]) begin
        if (queue[q].commit_edge < k3_edge) waiting = 1'b1;
      end
      if (waiting) begin
        probes_since_release++;
        n_shared++;
        if (probes_since_release > 1) begin
          fail("second probe slot between two entries while write-back has work");
        end
      end
    end
  endtask

  function automatic void check_probe(engine_position rec, longint k3_edge);
    macl_probe_t probe;
    int unsigned base;
    int unsigned vtab;
    probe = rec.probe;
    n_probes++;
    if (!readback_busy_at(k3_edge)) begin
      fail($sformatf("probe at K3 edge %0d with no readback in progress", k3_edge));
      return;
    end
    if (old_conflict_queued()) begin
      fail("probe while an older entry of the same bank and row is queued");
    end
    if (rb_first_young_wb >= 0 && k3_edge >= rb_first_young_wb) begin
      fail("probe after a younger conflicting entry started its write-back");
    end
    if (probe.bank != BANK_W'(rb_bank) || probe.mode != rb_mode ||
        probe.module_sel != rb_module[0] || probe.row != ROW_W'(rb_row)) begin
      fail($sformatf(
           "probe bank %0d mode %0d module %0d row %0d, readback of %0d has %0d %0d %0d %0d",
           probe.bank,
           probe.mode,
           probe.module_sel,
           probe.row,
           rb_index,
           rb_bank,
           rb_mode,
           rb_module,
           rb_row
           ));
      return;
    end
    base = first_table(rb_mode, rb_module);
    vtab = valid_table(rb_mode, rb_module);
    if (probe.tbl == TABLE_W'(vtab)) begin
      if (probe.word != '0) fail($sformatf("probe of valid table word %0d", probe.word));
    end else if (probe.tbl < base || probe.tbl >= base + strides_of(
            rb_mode
        ) || probe.word >= STRIDE_VALUES) begin
      fail($sformatf("probe of table %0d word %0d outside the rule", probe.tbl, probe.word));
      return;
    end
    if (rb_probed[probe.tbl][probe.word]) begin
      fail($sformatf("table %0d word %0d probed twice", probe.tbl, probe.word));
    end
    rb_probed[probe.tbl][probe.word] = 1'b1;
    rb_probes++;
    trace($sformatf("probe table %0d word %0d at K3 edge %0d", probe.tbl, probe.word, k3_edge));
  endfunction

  // --------------------------------------------------------------------------
  // Readback state
  // --------------------------------------------------------------------------
  function automatic void check_readback();
    longint end_edge;
    end_edge = edge_no - 1;
    case (rb_ref)
      RB_IDLE: begin
        if (readback.state != RB_IDLE) begin
          fail($sformatf("readback state %0d, expected IDLE", readback.state));
        end
      end
      RB_BUSY: begin
        if (readback.state == RB_BUSY) begin
          if (readback.index != macl_index_t'(rb_index) || readback.mode != rb_mode) begin
            fail($sformatf(
                 "readback index %0d mode %0d, expected %0d %0d",
                 readback.index,
                 readback.mode,
                 rb_index,
                 rb_mode
                 ));
          end
          if (rb_young_head >= 0 && end_edge > rb_young_head + 2) begin
            fail($sformatf(
                 "readback still BUSY %0d cycles after a younger conflicting entry reached the head",
                 end_edge - rb_young_head
                 ));
            rb_young_head = end_edge;
          end
        end else if (readback.state inside {RB_DONE, RB_SUPERSEDED}) begin
          rb_end_edge = end_edge;
          rb_ref      = readback.state;
          trace($sformatf("readback of %0d ends %0d", rb_index, readback.state));
          rb_hold = readback;
          if (readback.state == RB_SUPERSEDED) begin
            n_rb_super++;
            if (rb_young_head < 0 || rb_young_head > end_edge - 1) begin
              fail($sformatf(
                   "readback of %0d SUPERSEDED with no younger conflicting entry at the head",
                   rb_index
                   ));
            end
          end else begin
            n_rb_done++;
            check_done();
          end
        end else begin
          fail("readback returned to IDLE from BUSY");
          rb_ref = RB_IDLE;
        end
      end
      default: begin
        if (readback.state != rb_ref) begin
          fail($sformatf("readback state %0d, expected %0d", readback.state, rb_ref));
        end else if (rb_ref == RB_DONE && readback != rb_hold) begin
          fail("readback registers changed before release");
        end
      end
    endcase
  endfunction

  function automatic void check_done();
    if (rb_young_head >= 0 && rb_end_edge > rb_young_head + 2) begin
      fail("readback DONE although a younger conflicting entry reached the head while BUSY");
    end
    if (rb_probes != rb_probes_needed) begin
      fail($sformatf("readback DONE after %0d probes, %0d needed", rb_probes, rb_probes_needed));
    end
    if (rb_act_reads != 1) begin
      fail($sformatf("readback DONE after %0d action reads", rb_act_reads));
    end
    if (rb_end_edge <= rb_last_data_edge) begin
      fail("readback DONE before its last tap or action data arrived");
    end
    if (readback.index != macl_index_t'(rb_index) || readback.mode != rb_mode) begin
      fail($sformatf(
           "readback DONE with index %0d mode %0d, expected %0d %0d",
           readback.index,
           readback.mode,
           rb_index,
           rb_mode
           ));
    end
    if (readback.rule_valid != rb_exp_valid) begin
      fail($sformatf(
           "readback of %0d rule_valid %0d, expected %0d",
           rb_index,
           readback.rule_valid,
           rb_exp_valid
           ));
    end
    if (rb_exp_known && readback.rule != rb_exp_rule) begin
      fail($sformatf(
           "readback of %0d decoded\n  got      %s\n  expected %s",
           rb_index,
           rule_text(
               readback.rule
           ),
           rule_text(
               rb_exp_rule
           )
           ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Per-cycle outputs
  // --------------------------------------------------------------------------
  function automatic void check_outputs();
    bit pending;
    bit loose;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_mode[b] != ref_mode[b]) begin
        fail($sformatf("bank_mode[%0d] %0d, expected %0d", b, bank_mode[b], ref_mode[b]));
      end
    end
    if (queue_level != QUEUE_W'(queue.size())) begin
      fail($sformatf("queue_level %0d, expected %0d", queue_level, queue.size()));
    end
    if (engine_busy != (queue.size() > 0 || rb_ref == RB_BUSY)) begin
      fail($sformatf(
           "busy_o %0d with %0d entries and readback state %0d", engine_busy, queue.size(), rb_ref
           ));
    end
    if (init_done && init_step < 2) fail("init_done before both initialization slots");
    if (init_seen && !init_done) fail("init_done fell");
    if (init_done) init_seen = 1'b1;
    if (!init_seen && edge_no - reset_release_edge > 40) begin
      fail("initialization did not finish within 40 cycles of reset");
      init_seen = 1'b1;
    end
    if (cmd_ready && !init_done) fail("cmd_ready before init_done");
    if (cmd_valid && !cmd_ready && init_seen) begin
      cmd_wait++;
      if (cmd_wait > 8) begin
        fail("command waited more than 8 cycles for cmd_ready");
        cmd_wait = 0;
      end
    end else begin
      cmd_wait = 0;
    end
    if (chk_commit && !(cmd_valid && cmd_ready && cmd.opcode == OP_COMMIT_CHECKERS)) begin
      fail("chk_commit without a Commit checkers handshake");
    end
    pending = queue.size() > 0 ||
              (rb_ref == RB_BUSY && (rb_probes < rb_probes_needed || rb_act_reads == 0));
    loose = queue.size() > 0 || rb_ref == RB_BUSY;
    if (init_seen) begin
      if (pending && pending_prev && !slot_req) fail("slot_req low while work is pending");
      if (!loose && !loose_prev && slot_req) fail("slot_req high with no work");
    end
    pending_prev = pending;
    loose_prev   = loose;
    if (queue.size() == 0) last_progress_edge = edge_no;
    if (edge_no - last_progress_edge > 6000) begin
      fail("write-back made no progress for 6000 cycles");
      last_progress_edge = edge_no;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Doorbell
  // --------------------------------------------------------------------------
  function automatic void handle_command();
    macl_err_e exp;
    if (!(cmd_valid && cmd_ready)) return;
    exp = expected_resp(cmd);
    if (cmd_resp != exp) begin
      fail($sformatf(
           "opcode %0d index %0d bank %0d: response %0d, expected %0d",
           cmd.opcode,
           cmd.index,
           cmd.bank,
           cmd_resp,
           exp
           ));
    end
    if (chk_commit != (exp == ERR_NONE && cmd.opcode == OP_COMMIT_CHECKERS)) begin
      fail($sformatf(
           "chk_commit %0d on a handshake of opcode %0d with response %0d",
           chk_commit,
           cmd.opcode,
           exp
           ));
    end
    if (drv_expect >= 0 && int'(cmd_resp) != drv_expect) begin
      fail($sformatf("%s: response %0d, the test expects %0d", drv_what, cmd_resp, drv_expect));
    end
    trace($sformatf(
          "doorbell opcode %0d index %0d bank %0d mode %0d: response %0d, seq %0d",
          cmd.opcode,
          cmd.index,
          cmd.bank,
          cmd.mode,
          cmd_resp,
          seq_count + 1
          ));
    if (exp == ERR_NONE) begin
      n_commits[cmd.opcode[2:0]]++;
      commit(cmd);
    end else begin
      n_refused[exp]++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // T1: tables sample reads and writes
  // --------------------------------------------------------------------------
  task automatic stage_t1(longint position);
    engine_position rec;
    column_t        vec;
    int unsigned    bank;
    rec = ring[position%Ring];
    if (rec == null) return;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (rec.wr[b].valid) apply_write(b, rec.wr[b]);
    end
    if (rec.column_check != null) begin
      check_columns($sformatf("after write-back of seq %0d", rec.column_check.seq),
                    rec.column_check.index, rec.column_check.tern, rec.column_check.mode, 1'b1);
    end
    if (rec.lookup) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int m = 0; m < MODULES_PER_BANK; m++) begin
          rec.match_vec[b][m] = '0;
          if (rec.ctx_mode[b] == MODE_IPV6 && m != 0) continue;
          vec = tmem[b][valid_table(rec.ctx_mode[b], m)][0];
          for (int s = 0; s < strides_of(rec.ctx_mode[b]); s++) begin
            vec &= tmem[b][first_table(rec.ctx_mode[b], m)+s][rec.strides[s*STRIDE_W+:STRIDE_W]];
          end
          rec.match_vec[b][m] = column_vec_t'(vec);
        end
      end
    end
    if (rec.probe.valid) begin
      bank = rec.probe.bank;
      rec.probe_rdata = new[NumTables];
      for (int t = 0; t < NumTables; t++) begin
        rec.probe_rdata[t] = column_vec_t'(tmem[bank][t][(t == rec.probe.tbl) ?
                                                          rec.probe.word : PROBE_WORD]);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // R1: masks, flush and probe, tap driven at R2
  // --------------------------------------------------------------------------
  task automatic stage_r1(longint position);
    engine_position                 rec;
    logic           [NUM_BANKS-1:0] tap_valid;
    logic           [NUM_BANKS-1:0] tap_bit;
    logic                           bit_value;
    int unsigned                    base;

    tap_valid = '0;
    tap_bit = NUM_BANKS'($urandom());
    rec = ring[position%Ring];
    if (rec != null) begin
      if (probe_r1.valid != rec.probe.valid || (probe_r1.valid && probe_r1 != rec.probe)) begin
        fail("probe_r1 differs from the probe_k3 of its slot");
      end
      if (probe_r1.valid && rec.probe_rdata.size() == NumTables) begin
        bit_value = 1'b0;
        if (probe_r1.row < RulesPerModule &&
            !(probe_r1.mode == MODE_IPV6 && probe_r1.module_sel != 0)) begin
          base = first_table(probe_r1.mode, probe_r1.module_sel);
          bit_value =
              rec.probe_rdata[valid_table(probe_r1.mode, probe_r1.module_sel)][probe_r1.row];
          for (int s = 0; s < strides_of(probe_r1.mode); s++) begin
            bit_value &= rec.probe_rdata[base+s][probe_r1.row];
          end
        end
        tap_valid[probe_r1.bank] = 1'b1;
        tap_bit[probe_r1.bank]   = bit_value;
        if (rec.rb_id == rb_id) rb_last_data_edge = edge_no;
      end
      if (rec.lookup) begin
        for (int i = 0; i < NumIndices; i++) rec.dut_mask[i] = 1'b0;
        for (int q = 0; q < QueueDepth; q++) begin
          if (!ovr_mask_r1[q].valid) continue;
          if (ovr_mask_r1[q].index >= NumIndices) begin
            fail($sformatf("ovr_mask_r1 index %0d out of range", ovr_mask_r1[q].index));
          end else begin
            rec.dut_mask[ovr_mask_r1[q].index] = 1'b1;
          end
        end
        for (int b = 0; b < NUM_BANKS; b++) rec.dut_flush[b] = flush_r1[b];
        for (int i = 0; i < NumIndices; i++) begin
          if (rec.dut_mask[i] != rec.exp_mask[i]) begin
            fail($sformatf(
                 "lookup at K3 edge %0d: ovr_mask_r1 %s index %0d",
                 rec.k3_edge,
                 rec.dut_mask[i] ? "has extra" : "lacks",
                 i
                 ));
            break;
          end
        end
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (rec.dut_flush[b] != rec.exp_flush[b]) begin
            fail($sformatf(
                 "lookup at K3 edge %0d: flush_r1[%0d] %0d, expected %0d",
                 rec.k3_edge,
                 b,
                 rec.dut_flush[b],
                 rec.exp_flush[b]
                 ));
          end
        end
      end
    end
    tap_valid_r2 <= tap_valid;
    tap_bit_r2   <= tap_bit;
  endtask

  // --------------------------------------------------------------------------
  // P4: override candidate
  // --------------------------------------------------------------------------
  function automatic void stage_p4(longint position);
    engine_position rec;
    rec = ring[position%Ring];
    if (rec == null || !rec.lookup) return;
    rec.dut_cand_valid = ovr_cand_p4.valid;
    rec.dut_cand       = ovr_cand_p4.index;
    if (rec.exp_cand_valid) n_cand++;
    if (ovr_cand_p4.valid != rec.exp_cand_valid ||
        (rec.exp_cand_valid && ovr_cand_p4.index != macl_index_t'(rec.exp_cand))) begin
      fail($sformatf(
           "lookup at K3 edge %0d: ovr_cand_p4 %0d/%0d, expected %0d/%0d",
           rec.k3_edge,
           ovr_cand_p4.valid,
           ovr_cand_p4.index,
           rec.exp_cand_valid,
           rec.exp_cand
           ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // G and A1: action access of a slot, action read of a lookup
  // --------------------------------------------------------------------------
  function automatic void stage_g(longint position);
    engine_position rec;
    engine_entry    entry;
    macl_act_op_t   op;
    bit             searched;
    int unsigned    i;

    op  = act_op_g;
    rec = ring[position%Ring];
    if (op.write && op.read) fail("action write and read in one slot");
    if ((op.write || op.read) && (rec == null || rec.lookup)) begin
      fail("action access at a lookup position");
      return;
    end
    if (rec == null) return;
    entry = rec.wb_entry;

    if (op.write) begin
      if (entry == null || !(entry.op inside {OP_WRITE_RULE, OP_WRITE_ACTION})) begin
        fail($sformatf(
             "action write of index %0d outside a Write rule or Write action slot", op.index));
      end else begin
        if (op.index != macl_index_t'(entry.index) || op.data != entry.action) begin
          fail($sformatf(
               "action write %0d:%h, entry seq %0d has %0d:%h",
               op.index,
               op.data,
               entry.seq,
               entry.index,
               entry.action
               ));
        end
        entry.act_writes++;
        if (entry.act_writes > 1) begin
          fail($sformatf("entry seq %0d wrote its action twice", entry.seq));
        end
      end
      if (op.index < NumIndices) amem[op.index] = op.data;
    end else if (entry != null && entry.op == OP_WRITE_ACTION) begin
      fail($sformatf("Write action seq %0d released without its action write", entry.seq));
    end
    if (rec.wb_last && entry != null && entry.op == OP_WRITE_RULE && entry.act_writes != 1) begin
      fail($sformatf(
           "Write rule seq %0d finished with %0d action writes", entry.seq, entry.act_writes));
    end

    // a read made for a readback that has since ended is legal, its data unused
    if (op.read) begin
      if (!rec.rb_read_ok) begin
        fail($sformatf(
             "action read of index %0d at K3 edge %0d with no readback ready for it",
             op.index,
             rec.k3_edge
             ));
      end else if (op.index != macl_index_t'(rec.rb_index)) begin
        fail($sformatf("action read of index %0d, readback of %0d", op.index, rec.rb_index));
      end else if (rec.rb_id == rb_id) begin
        rb_act_reads++;
        if (rb_act_reads > 1) fail("second action read of one readback");
      end
      pend_read  = 1'b1;
      pend_data  = (op.index < NumIndices) ? amem[op.index] : $urandom();
      pend_rb_id = rec.rb_id;
    end

    // lookup at A1
    if (!rec.lookup) return;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int m = 0; m < MODULES_PER_BANK; m++) begin
        searched = rec.ctx_mode[b] == rec.ktype && !rec.dut_flush[b] &&
                   (rec.ktype == MODE_IPV4 || m == 0);
        for (int r = 0; r < RulesPerModule; r++) begin
          i = make_index(b, m, r);
          if (rec.dut_cand_valid && rec.dut_cand == i) begin
            rec.view_match[i] = 1'b1;
            rec.view_known[i] = 1'b1;
          end else if (rec.dut_mask[i]) begin
            rec.view_match[i] = 1'b0;
            rec.view_known[i] = !(rec.dut_cand_valid && i > rec.dut_cand);
          end else begin
            rec.view_match[i] = searched && rec.match_vec[b][m][r];
            rec.view_known[i] = 1'b1;
          end
          rec.view_act[i] = amem[i];
        end
      end
    end
  endfunction

  function automatic void stage_a1(longint position);
    engine_position rec;
    bit             seen[int unsigned];
    bit             any;
    rec = ring[position%Ring];
    if (rec == null || !rec.lookup) return;
    for (int q = 0; q < QueueDepth; q++) begin
      if (!ovr_act_a1[q].valid) continue;
      if (ovr_act_a1[q].index >= NumIndices) begin
        fail($sformatf("ovr_act_a1 index %0d out of range", ovr_act_a1[q].index));
        continue;
      end
      if (seen.exists(ovr_act_a1[q].index)) begin
        fail($sformatf("ovr_act_a1 holds index %0d twice", ovr_act_a1[q].index));
      end
      seen[ovr_act_a1[q].index] = 1'b1;
      if (!rec.exp_act_valid[ovr_act_a1[q].index] ||
          rec.exp_act[ovr_act_a1[q].index] != ovr_act_a1[q].action) begin
        fail($sformatf(
             "lookup at K3 edge %0d: ovr_act_a1 %0d:%h, expected %0d:%h",
             rec.k3_edge,
             ovr_act_a1[q].index,
             ovr_act_a1[q].action,
             rec.exp_act_valid[ovr_act_a1[q].index],
             rec.exp_act[ovr_act_a1[q].index]
             ));
      end
      rec.view_act[ovr_act_a1[q].index] = ovr_act_a1[q].action;
    end
    for (int i = 0; i < NumIndices; i++) begin
      if (rec.exp_act_valid[i] && !seen.exists(i)) begin
        fail($sformatf("lookup at K3 edge %0d: ovr_act_a1 lacks index %0d", rec.k3_edge, i));
      end
    end
    n_lookups++;
    any = 1'b0;
    for (int i = 0; i < NumIndices; i++) any |= rec.view_match[i];
    if (any) n_hits++;
    check_prefix(rec);
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic macl_rule_t staged_rule();
    return random_rule();
  endfunction

  function automatic int unsigned random_index();
    int unsigned bank;
    int unsigned row;
    bank = $urandom_range(0, NUM_BANKS - 1);
    row = ($urandom_range(0, 99) < 70) ? $urandom_range(
        0, (RulesPerModule < 4) ? RulesPerModule - 1 : 3) : $urandom_range(0, RulesPerModule - 1);
    if (ref_mode[bank] == MODE_IPV6 && $urandom_range(0, 99) < 90) begin
      return make_index(bank, 0, row);
    end
    return make_index(bank, $urandom_range(0, 1), row);
  endfunction

  function automatic macl_cmd_t random_cmd();
    macl_cmd_t   c;
    int unsigned pick;
    c       = '0;
    c.rule  = staged_rule();
    c.index = macl_index_t'(random_index());
    c.bank  = BANK_W'($urandom_range(0, NUM_BANKS - 1));
    c.mode  = macl_mode_e'($urandom_range(0, 1));
    pick    = $urandom_range(0, 99);
    if (pick < 36) c.opcode = OP_WRITE_RULE;
    else if (pick < 45) c.opcode = OP_DELETE_RULE;
    else if (pick < 57) c.opcode = OP_WRITE_ACTION;
    else if (pick < 62) c.opcode = OP_COMMIT_CHECKERS;
    else if (pick < 67) c.opcode = OP_SET_BANK_MODE;
    else if (pick < 86) c.opcode = OP_READ_RULE;
    else if (pick < 90) begin
      c.opcode = macl_opcode_e'($urandom_range(1, 6));
      c.index  = macl_index_t'($urandom_range(NumIndices, (1 << RULE_IDX_W) - 1));
    end else if (pick < 94) begin
      c.opcode = macl_opcode_e'(($urandom_range(0, 1) == 0) ? 0 : $urandom_range(7, 15));
    end else begin
      c.opcode = macl_opcode_e'($urandom_range(1, 6));
    end
    return c;
  endfunction

  function automatic void pick_key(output macl_mode_e ktype, output macl_strides_t strides);
    int unsigned pick;
    int unsigned choice;
    pick = $urandom_range(0, 99);
    if (pick < 65 && pool_tern.size() > 0) begin
      choice  = $urandom_range(0, pool_tern.size() - 1);
      ktype   = pool_mode[choice];
      strides = strides_for(pool_tern[choice], ktype, V4Strides, V6Strides);
    end else begin
      ktype = (pick < 85) ? ref_mode[$urandom_range(0, NUM_BANKS-1)] :
          macl_mode_e'($urandom_range(0, 1));
      strides = random_strides(ktype, V4Strides, V6Strides);
    end
  endfunction

  function automatic void next_phase();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 40) k2_phase = PH_SATURATE;
    else if (pick < 80) k2_phase = PH_RANDOM;
    else k2_phase = PH_IDLE;
    k2_density = $urandom_range(30, 95);
    phase_left = $urandom_range(20, 400);
  endfunction

  task automatic drive_next();
    engine_position rec;
    bit             valid;
    macl_mode_e     ktype;
    macl_strides_t  strides;
    bit             rel_pulse;
    macl_cmd_t      c;

    // K2 stream
    if (phase_auto) begin
      if (phase_left == 0) next_phase();
      else phase_left--;
    end
    valid = 1'b0;
    if (rst_ni && init_hist[1]) begin
      case (k2_phase)
        PH_RANDOM:   valid = $urandom_range(0, 99) < k2_density;
        PH_SATURATE: valid = !(slot_req && since_bubble >= BUBBLE_SPACING - 1);
        default:     valid = 1'b0;
      endcase
    end
    since_bubble = valid ? since_bubble + 1 : 0;
    init_hist[1] = init_hist[0];
    init_hist[0] = rst_ni && init_done;
    if (valid) begin
      pick_key(ktype, strides);
    end else begin
      ktype   = macl_mode_e'($urandom_range(0, 1));
      strides = random_strides(MODE_IPV6, V4Strides, V6Strides);
    end
    rec                = new(NumIndices);
    rec.lookup         = valid;
    rec.ktype          = ktype;
    rec.strides        = strides;
    ring[edge_no%Ring] = rec;
    k2_valid   <= valid;
    k2_type    <= ktype;
    k2_strides <= strides;

    // command driver
    if (rst_ni && cmd_valid && cmd_ready) drv_busy = 1'b0;
    if (!drv_busy && (rst_ni || present_in_reset)) begin
      if (drv_gap > 0) begin
        drv_gap--;
      end else if (plan.size() > 0) begin
        plan_item_t item;
        item       = plan.pop_front();
        drv_busy   = 1'b1;
        drv_gap    = item.gap;
        drv_expect = item.expected;
        drv_what   = item.what;
        cmd <= item.cmd;
      end else if (random_cmds && rst_ni) begin
        c          = random_cmd();
        drv_busy   = 1'b1;
        drv_gap    = $urandom_range(0, cmd_gap_max);
        drv_expect = -1;
        cmd <= c;
      end
    end
    cmd_valid <= drv_busy;

    // readback release
    rel_pulse = 1'b0;
    if (rst_ni) begin
      if (rb_ref inside {RB_DONE, RB_SUPERSEDED} && auto_release) begin
        if (release_delay == 0) begin
          rel_pulse     = 1'b1;
          release_delay = $urandom_range(0, 24);
        end else begin
          release_delay--;
        end
      end
      if (release_request) begin
        rel_pulse       = 1'b1;
        release_request = 1'b0;
      end
      if (stray_release && $urandom_range(0, 99) < 2) rel_pulse = 1'b1;
    end
    rb_release <= rel_pulse;
  endtask

  function automatic void handle_release();
    if (rb_release && rb_ref inside {RB_DONE, RB_SUPERSEDED}) rb_ref = RB_IDLE;
  endfunction

  // --------------------------------------------------------------------------
  // Clock edge
  // --------------------------------------------------------------------------
  task automatic on_edge();
    edge_no++;
    if (edge_no > cycle_limit) begin
      fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
      $display("TEST FAILED: %s", first_error);
      $fatal(1, "watchdog");
    end
    if (!rst_ni) begin
      env_reset();
      reset_release_edge = edge_no + 1;
      // outputs settle once an edge has passed in reset
      reset_edges++;
      if (reset_edges > 1 &&
          (cmd_ready || queue_level != 0 || init_done || readback.state != RB_IDLE)) begin
        fail($sformatf(
             "outputs in reset: cmd_ready %0d queue_level %0d init_done %0d rb %0d",
             cmd_ready,
             queue_level,
             init_done,
             readback.state
             ));
      end
      tap_valid_r2  <= '0;
      act_rvalid_a2 <= 1'b0;
      drive_next();
      return;
    end

    reset_edges = 0;
    stage_k3(edge_no - 2);
    check_readback();
    check_outputs();
    if (ring[(edge_no-1)%Ring] != null && ring[(edge_no-1)%Ring].lookup) begin
      engine_position rec;
      rec            = ring[(edge_no-1)%Ring];
      rec.k3_edge    = edge_no;
      rec.seq_before = seq_count;
      rec.seq_lower  = seq_count;
      for (int c = commit_log.size() - 1; c >= 0; c--) begin
        if (commit_log[c].edge_no <= edge_no - 3) break;
        rec.seq_lower = commit_log[c].seq - 1;
      end
      for (int b = 0; b < NUM_BANKS; b++) rec.ctx_mode[b] = bank_mode[b];
      expect_snapshot(rec);
    end
    handle_command();
    handle_release();
    stage_t1(edge_no - 3);
    stage_r1(edge_no - 5);
    stage_p4(edge_no - 10);
    act_rvalid_a2 <= pend_read;
    act_rdata_a2  <= pend_read ? pend_data : $urandom();
    if (pend_read && pend_rb_id == rb_id) rb_last_data_edge = edge_no;
    pend_read = 1'b0;
    stage_g(edge_no - 11);
    stage_a1(edge_no - 12);
    drive_next();
  endtask

  always @(posedge clk_i) on_edge();

  // --------------------------------------------------------------------------
  // Test steps
  // --------------------------------------------------------------------------
  // Tests are lists of steps run by one interpreter, so the simulator
  // expands every waiting helper once instead of at each call.
  typedef enum int {
    ST_CMD,
    ST_SYNC,
    ST_ROOM,
    ST_IDLE,
    ST_CYCLES,
    ST_READ,
    ST_WAIT_RB,
    ST_RELEASE,
    ST_RELEASE_BUSY,
    ST_RESET,
    ST_PHASE,
    ST_WAIT_STEP,
    ST_WAIT_PROBES,
    ST_WAIT_QUEUE,
    ST_CHECK_LEVEL,
    ST_CHECK_RB_MODE,
    ST_FEED,
    ST_RANDOM
  } step_kind_e;

  typedef struct {
    step_kind_e   kind;
    macl_opcode_e op;
    int unsigned  index;
    int unsigned  bank;
    macl_mode_e   mode;
    int unsigned  value;
    int           expected;
    string        what;
  } step_t;

  step_t steps[$];

  function automatic void add_step(step_kind_e kind, int unsigned value = 0, string what = "",
                                   int expected = -1);
    step_t step;
    step.kind     = kind;
    step.op       = OP_NONE;
    step.index    = 0;
    step.bank     = 0;
    step.mode     = MODE_IPV4;
    step.value    = value;
    step.expected = expected;
    step.what     = what;
    steps.push_back(step);
  endfunction

  // Command offered without waiting, response checked when it is taken
  function automatic void add_cmd(string what, macl_opcode_e op, int unsigned index,
                                  macl_err_e expected, int unsigned bank = 0,
                                  macl_mode_e mode = MODE_IPV4, int unsigned gap = 0);
    step_t step;
    step.kind     = ST_CMD;
    step.op       = op;
    step.index    = index;
    step.bank     = bank;
    step.mode     = mode;
    step.value    = gap;
    step.expected = int'(expected);
    step.what     = what;
    steps.push_back(step);
  endfunction

  function automatic void add_write(int unsigned index);
    add_step(ST_ROOM);
    add_cmd("Write rule", OP_WRITE_RULE, index, ERR_NONE);
    add_step(ST_SYNC);
  endfunction

  function automatic void add_read(int unsigned index, macl_rb_state_e exp);
    add_cmd("Read rule", OP_READ_RULE, index, ERR_NONE);
    add_step(ST_SYNC);
    add_step(ST_WAIT_RB, int'(exp), $sformatf("readback of %0d", index));
    add_step(ST_RELEASE);
  endfunction

  function automatic void add_phase(phase_e phase, int unsigned density = 60);
    add_step(ST_PHASE, density, "", int'(phase));
  endfunction

  function automatic void plan_cmd(macl_cmd_t c, int unsigned gap, int expected, string what);
    plan_item_t item;
    item.gap    = gap;
    item.cmd    = c;
    item.expected = expected;
    item.what   = what;
    plan.push_back(item);
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  task automatic wait_until_idle();
    longint start;
    start = edge_no;
    while (queue.size() > 0 || rb_ref == RB_BUSY || plan.size() > 0 || drv_busy) begin
      @(posedge clk_i);
      if (edge_no - start > 200000) begin
        fail("engine did not become idle");
        return;
      end
    end
  endtask

  task automatic release_readback();
    release_request = 1'b1;
    repeat (3) @(posedge clk_i);
    if (rb_ref != RB_IDLE) fail("readback not IDLE after release");
  endtask

  task automatic apply_reset(int unsigned cycles, bit with_cmd, macl_cmd_t c);
    @(posedge clk_i);
    #3;
    rst_ni = 1'b0;
    n_resets++;
    if (with_cmd) begin
      // offered inside the reset and held until taken
      present_in_reset = 1'b1;
      plan_cmd(c, 0, int'(ERR_NONE), "command offered in reset");
    end
    repeat (cycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    present_in_reset = 1'b0;
  endtask

  task automatic wait_init();
    longint start;
    start = edge_no;
    while (!init_seen) begin
      @(posedge clk_i);
      if (edge_no - start > 100) begin
        fail("init_done never rose");
        return;
      end
    end
  endtask

  // Write rules and actions to the other bank while a readback runs
  task automatic feed_writeback(int unsigned entries);
    int unsigned start_probes;
    int unsigned start_releases;
    int unsigned fed;
    macl_cmd_t   c;
    start_probes   = n_probes;
    start_releases = n_releases;
    fed            = 0;
    while (rb_ref == RB_BUSY && fed < entries) begin
      if (queue.size() < QueueDepth && plan.size() == 0 && !drv_busy) begin
        c = '0;
        c.opcode = ($urandom_range(0, 3) == 0) ? OP_WRITE_ACTION : OP_WRITE_RULE;
        c.index = macl_index_t
            '(make_index(1 - rb_bank, $urandom_range(0, 1), $urandom_range(0, RulesPerModule - 1)));
        c.rule = staged_rule();
        plan_cmd(c, 0, int'(ERR_NONE), "fed write-back");
        fed++;
      end
      @(posedge clk_i);
    end
    if (n_releases - start_releases < entries / 3) begin
      fail("write-back did not proceed beside the readback");
    end
    if (n_probes - start_probes + 1 < n_releases - start_releases &&
        n_probes - start_probes < rb_probes_needed) begin
      fail($sformatf(
           "%0d probes beside %0d entries written back",
           n_probes - start_probes,
           n_releases - start_releases
           ));
    end
  endtask

  task automatic random_traffic(longint cycles, bit with_resets);
    longint    stop;
    macl_cmd_t none;
    none          = '0;
    random_cmds   = 1'b1;
    auto_release  = 1'b1;
    stray_release = 1'b1;
    phase_auto    = 1'b1;
    cmd_gap_max   = 30;
    stop          = edge_no + cycles;
    while (edge_no < stop) begin
      wait_cycles(500);
      if ($urandom_range(0, 99) < 20) cmd_gap_max = $urandom_range(0, 200);
      if (with_resets && $urandom_range(0, 99) < 8) begin
        apply_reset($urandom_range(1, 4), 1'b0, none);
        wait_init();
      end
    end
    random_cmds = 1'b0;
    require(n_commits[int'(OP_WRITE_RULE)] > 10, "Write rule commits");
    require(n_commits[int'(OP_SET_BANK_MODE)] > 0, "Set bank mode commits");
    require(n_rb_done > 0, "completed readbacks");
    require(n_refused[int'(ERR_QUEUE_FULL)] > 0, "QUEUE_FULL");
    require(n_cand > 0, "override candidates");
  endtask

  function automatic void require(bit cond, string what);
    if (!cond) fail($sformatf("test did not exercise: %s", what));
  endfunction

  task automatic run_steps();
    step_t     step;
    macl_cmd_t c;
    longint    start;
    bit        done;
    for (int k = 0; k < steps.size(); k++) begin
      step = steps[k];
      trace($sformatf("step %0d kind %0d %s", k, step.kind, step.what));
      case (step.kind)
        ST_CMD: begin
          c        = '0;
          c.opcode = step.op;
          c.index  = macl_index_t'(step.index);
          c.bank   = BANK_W'(step.bank);
          c.mode   = step.mode;
          c.rule   = staged_rule();
          plan_cmd(c, step.value, step.expected, step.what);
        end
        ST_SYNC, ST_ROOM, ST_IDLE, ST_WAIT_RB, ST_WAIT_STEP, ST_WAIT_PROBES, ST_WAIT_QUEUE: begin
          start = edge_no;
          done  = 1'b0;
          while (!done) begin
            case (step.kind)
              ST_SYNC: done = plan.size() == 0 && !drv_busy;
              ST_ROOM: done = queue.size() < QueueDepth && plan.size() == 0 && !drv_busy;
              ST_IDLE:
              done = queue.size() == 0 && rb_ref != RB_BUSY && plan.size() == 0 && !drv_busy;
              ST_WAIT_RB: done = rb_ref != RB_BUSY;
              ST_WAIT_STEP:
              done = queue.size() > 0 && queue[0].op == OP_WRITE_RULE &&
                                     queue[0].step >= step.value;
              ST_WAIT_PROBES: done = rb_probes >= step.value;
              default: done = queue.size() >= step.value;
            endcase
            if (!done) begin
              @(posedge clk_i);
              if (edge_no - start > 200000) begin
                fail($sformatf("step %0d (kind %0d) never completed", k, step.kind));
                done = 1'b1;
              end
            end
          end
          if (step.kind == ST_WAIT_RB && step.value != int'(RB_IDLE) && rb_ref != step.value) begin
            fail($sformatf("%s ended %0d, expected %0d", step.what, rb_ref, step.value));
          end
        end
        ST_CYCLES:  wait_cycles(step.value);
        ST_RELEASE: release_readback();
        ST_RELEASE_BUSY: begin
          // release has no effect while BUSY
          if (rb_ref == RB_BUSY) begin
            release_request = 1'b1;
            wait_cycles(2);
            if (rb_ref != RB_BUSY) fail("readback left BUSY on a release");
          end
        end
        ST_RESET: begin
          c        = '0;
          c.opcode = step.op;
          c.index  = macl_index_t'(step.index);
          c.rule   = staged_rule();
          apply_reset(step.value, step.op != OP_NONE, c);
          wait_init();
        end
        ST_PHASE: begin
          k2_phase   = phase_e'(step.expected);
          k2_density = step.value;
          phase_auto = 1'b0;
        end
        ST_CHECK_LEVEL: begin
          if (queue.size() != step.value) begin
            fail($sformatf("%s: %0d entries queued", step.what, queue.size()));
          end
        end
        ST_CHECK_RB_MODE: begin
          if (rb_hold.mode != macl_mode_e'(step.value)) fail(step.what);
        end
        ST_FEED:    feed_writeback(step.value);
        ST_RANDOM:  random_traffic(longint'(step.value), step.expected == 1);
        default:    fail("unknown step");
      endcase
    end
  endtask

  // Final state: tables and action memory hold the reference rule set
  task automatic final_check();
    int unsigned bank;
    int unsigned module_sel;
    macl_mode_e  mode;
    random_cmds  = 1'b0;
    auto_release = 1'b1;
    wait_until_idle();
    phase_auto = 1'b0;
    k2_phase   = PH_RANDOM;
    k2_density = 50;
    wait_cycles(40);
    for (int i = 0; i < NumIndices; i++) begin
      bank       = idx_bank(i);
      module_sel = idx_module(i);
      mode       = ref_mode[bank];
      if (mode == MODE_IPV6 && module_sel != 0) continue;
      if (ref_known[i]) begin
        check_columns("final", i, ref_tern[i], mode, ref_valid[i]);
      end else if (tmem[bank][valid_table(mode, module_sel)][0][idx_row(i)] != 1'b0) begin
        fail($sformatf("final: rule %0d has its valid bit set", i));
      end
      if (ref_act_known[i] && amem[i] != ref_act[i]) begin
        fail($sformatf("final: action of %0d is %h, expected %h", i, amem[i], ref_act[i]));
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int t = 0; t < NumTables; t++) begin
        if (tmem[b][t][PROBE_WORD] != '1) begin
          fail($sformatf("final: word 16 of table %0d bank %0d is not all ones", t, b));
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------
  function automatic void test_init();
    // a command offered from inside the reset waits for init_done
    add_phase(PH_RANDOM, 60);
    steps.push_back('{ST_RESET, OP_WRITE_RULE, make_index(0, 0, 0), 0, MODE_IPV4, 3, -1, ""});
    add_step(ST_IDLE);
    add_read(make_index(0, 0, 0), RB_DONE);
    add_read(make_index(1, 1, RulesPerModule - 1), RB_DONE);
    add_write(make_index(1, 0, 0));
    add_step(ST_IDLE);
    add_read(make_index(1, 0, 0), RB_DONE);
    add_phase(PH_SATURATE);
    add_step(ST_CYCLES, 300);
  endfunction

  function automatic void test_basic();
    int unsigned count;
    count = (NumIndices < 8) ? NumIndices : 8;
    add_phase(PH_RANDOM, 70);
    for (int k = 0; k < count; k++) begin
      add_write((k * 5) % NumIndices);
      add_step(ST_CYCLES, $urandom_range(0, 40));
    end
    add_phase(PH_SATURATE);
    add_step(ST_IDLE);
    add_step(ST_CYCLES, 200);
    for (int k = 0; k < count; k++) add_read((k * 5) % NumIndices, RB_DONE);
    add_cmd("Delete rule", OP_DELETE_RULE, 0, ERR_NONE);
    add_cmd("Write action", OP_WRITE_ACTION, 5 % NumIndices, ERR_NONE);
    add_step(ST_IDLE);
    add_read(0, RB_DONE);
    add_read(5 % NumIndices, RB_DONE);
    add_step(ST_CYCLES, 300);
  endfunction

  // Delete then Write action of one index, back to back
  function automatic void test_del_wa();
    int unsigned index;
    index = make_index(0, 1, RulesPerModule - 1);
    add_phase(PH_SATURATE);
    add_write(index);
    add_step(ST_IDLE);
    add_step(ST_CYCLES, 100);
    add_cmd("Delete rule", OP_DELETE_RULE, index, ERR_NONE);
    add_cmd("Write action after Delete", OP_WRITE_ACTION, index, ERR_NONE);
    add_step(ST_IDLE);
    add_step(ST_CYCLES, 100);
    add_read(index, RB_DONE);
    // the other order, after the rule is written again
    add_write(index);
    add_cmd("Write action", OP_WRITE_ACTION, index, ERR_NONE);
    add_cmd("Delete after Write action", OP_DELETE_RULE, index, ERR_NONE);
    add_step(ST_IDLE);
    add_read(index, RB_DONE);
    add_step(ST_CYCLES, 200);
  endfunction

  // Write rule then Write action of one index
  function automatic void test_wr_wa();
    int unsigned index;
    index = make_index(1, 0, 0);
    add_phase(PH_SATURATE);
    add_cmd("Write rule", OP_WRITE_RULE, index, ERR_NONE);
    add_cmd("Write action after Write rule", OP_WRITE_ACTION, index, ERR_NONE);
    add_step(ST_IDLE);
    add_read(index, RB_DONE);
    add_phase(PH_RANDOM, 70);
    add_cmd("Write rule", OP_WRITE_RULE, index, ERR_NONE, 0, MODE_IPV4, 3);
    add_cmd("Write action after a gap", OP_WRITE_ACTION, index, ERR_NONE);
    add_step(ST_IDLE);
    add_read(index, RB_DONE);
    add_step(ST_CYCLES, 200);
  endfunction

  // Read rule, then Set bank mode and Write rule of the same bank
  function automatic void test_read_mode_write();
    add_phase(PH_SATURATE);
    add_write(make_index(0, 0, 0));
    add_step(ST_IDLE);

    // the mode change supersedes the readback
    add_cmd("Read rule", OP_READ_RULE, make_index(0, 0, 0), ERR_NONE);
    add_cmd("Set bank mode", OP_SET_BANK_MODE, 0, ERR_NONE, 0, MODE_IPV6);
    add_cmd("IPv6 Write rule", OP_WRITE_RULE, make_index(0, 0, 0), ERR_NONE);
    add_step(ST_SYNC);
    add_step(ST_WAIT_RB, int'(RB_SUPERSEDED), "readback before Set bank mode");
    add_step(ST_RELEASE);
    add_step(ST_IDLE);
    add_read(make_index(0, 0, 0), RB_DONE);
    add_cmd("module 1 of an IPv6 bank", OP_READ_RULE, make_index(0, 1, 0), ERR_BAD_INDEX);

    // mode recorded at the doorbell, before the Set bank mode is written back
    add_cmd("Set bank mode", OP_SET_BANK_MODE, 0, ERR_NONE, 1, MODE_IPV6);
    add_cmd("Read rule behind Set bank mode", OP_READ_RULE, make_index(1, 0, 0), ERR_NONE);
    add_cmd("Write rule of another row", OP_WRITE_RULE, make_index(1, 0, RulesPerModule - 1),
            ERR_NONE);
    add_cmd("module 1 with Set bank mode queued", OP_WRITE_RULE, make_index(1, 1, 0),
            ERR_BAD_INDEX);
    add_step(ST_SYNC);
    add_step(ST_WAIT_RB, int'(RB_DONE), "readback behind Set bank mode");
    add_step(ST_CHECK_RB_MODE, int'(MODE_IPV6), "readback mode not the one at the doorbell");
    add_step(ST_RELEASE);

    // a mode change of the other bank does not disturb
    add_cmd("Read rule", OP_READ_RULE, make_index(0, 0, 0), ERR_NONE);
    add_cmd("Set bank mode of the other bank", OP_SET_BANK_MODE, 0, ERR_NONE, 1, MODE_IPV4);
    add_cmd("Write rule to the other bank", OP_WRITE_RULE, make_index(1, 1, 0), ERR_NONE);
    add_step(ST_SYNC);
    add_step(ST_WAIT_RB, int'(RB_DONE), "readback beside the other bank");
    add_step(ST_RELEASE);
    add_step(ST_IDLE);
    add_read(make_index(1, 1, 0), RB_DONE);
    add_step(ST_CYCLES, 200);
  endfunction

  // Read then Write of the same bank and row
  function automatic void test_read_supersede();
    int unsigned index;
    index = make_index(0, 0, RulesPerModule - 1);
    add_phase(PH_SATURATE);
    add_write(index);
    add_step(ST_IDLE);

    add_cmd("Read rule", OP_READ_RULE, index, ERR_NONE);
    add_cmd("Write rule of its row", OP_WRITE_RULE, index, ERR_NONE, 0, MODE_IPV4, 2);
    add_step(ST_SYNC);
    add_step(ST_WAIT_RB, int'(RB_SUPERSEDED), "readback before a Write of its row");
    add_step(ST_RELEASE);
    add_step(ST_IDLE);
    add_read(index, RB_DONE);

    // the other module of the row supersedes as well
    add_cmd("Read rule", OP_READ_RULE, index, ERR_NONE);
    add_cmd("Delete in the other module", OP_DELETE_RULE, make_index(0, 1, RulesPerModule - 1),
            ERR_NONE);
    add_step(ST_SYNC);
    add_step(ST_WAIT_RB, int'(RB_SUPERSEDED), "readback before the other module of its row");
    add_step(ST_RELEASE);
    add_step(ST_IDLE);

    // older entries first, then the younger one reaches the head
    add_cmd("older Write rule", OP_WRITE_RULE, make_index(1, 0, 0), ERR_NONE);
    add_cmd("older Write rule", OP_WRITE_RULE, make_index(1, 1, 0), ERR_NONE);
    add_cmd("Read rule", OP_READ_RULE, index, ERR_NONE);
    add_cmd("younger Write action", OP_WRITE_ACTION, index, ERR_NONE);
    add_step(ST_SYNC);
    add_step(ST_WAIT_RB, int'(RB_SUPERSEDED), "readback once the younger entry led");
    add_step(ST_RELEASE);
    add_step(ST_IDLE);

    // other bank, same row: no conflict
    add_cmd("Read rule", OP_READ_RULE, index, ERR_NONE);
    add_cmd("Write rule of the other bank", OP_WRITE_RULE, make_index(1, 0, RulesPerModule - 1),
            ERR_NONE);
    add_step(ST_SYNC);
    add_step(ST_WAIT_RB, int'(RB_DONE), "readback beside another bank");
    add_step(ST_RELEASE);

    // an older entry of the row holds the readback back
    add_cmd("older Write rule of the row", OP_WRITE_RULE, index, ERR_NONE);
    add_cmd("Read rule", OP_READ_RULE, index, ERR_NONE);
    add_step(ST_SYNC);
    add_step(ST_WAIT_RB, int'(RB_DONE), "readback after an older Write of its row");
    add_step(ST_RELEASE);
    add_step(ST_CYCLES, 200);
  endfunction

  // Four Write rules back to back fill the queue
  function automatic void test_four_writes();
    add_phase(PH_SATURATE);
    for (int k = 0; k < QueueDepth; k++) begin
      add_cmd("back-to-back Write rule", OP_WRITE_RULE, make_index(
              k % 2, (k / 2) % 2, k % RulesPerModule), ERR_NONE);
    end
    add_cmd("Write rule beyond QueueDepth", OP_WRITE_RULE, make_index(1, 1, 0), ERR_QUEUE_FULL);
    add_step(ST_SYNC);
    add_step(ST_IDLE);
    for (int k = 0; k < QueueDepth; k++) begin
      add_read(make_index(k % 2, (k / 2) % 2, k % RulesPerModule), RB_DONE);
    end
    add_step(ST_CYCLES, 200);
  endfunction

  // Responses and their order of checks
  function automatic void test_queue_full();
    int unsigned top;
    top = (1 << RULE_IDX_W) - 1;
    add_phase(PH_SATURATE);
    for (int k = 0; k < QueueDepth; k++) begin
      add_cmd("filling Write rule", OP_WRITE_RULE, make_index(k % 2, 0, 0), ERR_NONE);
    end
    add_step(ST_SYNC);
    add_step(ST_CHECK_LEVEL, QueueDepth, "queue after QueueDepth writes");
    add_cmd("Write rule when full", OP_WRITE_RULE, 1, ERR_QUEUE_FULL);
    add_cmd("Delete rule when full", OP_DELETE_RULE, 1, ERR_QUEUE_FULL);
    add_cmd("Write action when full", OP_WRITE_ACTION, 1, ERR_QUEUE_FULL);
    add_cmd("Set bank mode when full", OP_SET_BANK_MODE, 0, ERR_QUEUE_FULL, 0, MODE_IPV6);
    add_cmd("bad index before full", OP_WRITE_RULE, NumIndices, ERR_BAD_INDEX);
    add_cmd("bad opcode before bad index", OP_NONE, NumIndices, ERR_BAD_OPCODE);
    add_cmd("bad opcode 7", macl_opcode_e'(7), 0, ERR_BAD_OPCODE);
    add_cmd("bad opcode 15", macl_opcode_e'(15), 0, ERR_BAD_OPCODE);
    add_cmd("Commit checkers when full", OP_COMMIT_CHECKERS, top, ERR_NONE);
    add_cmd("Read rule when full", OP_READ_RULE, 0, ERR_NONE);
    add_cmd("second Read rule", OP_READ_RULE, 1, ERR_READBACK_BUSY);
    add_cmd("bad index before busy", OP_READ_RULE, top, ERR_BAD_INDEX);
    add_step(ST_SYNC);
    add_step(ST_RELEASE_BUSY);
    add_step(ST_IDLE);
    add_step(ST_RELEASE);
    add_cmd("Set bank mode ignores its index", OP_SET_BANK_MODE, top, ERR_NONE, 1, MODE_IPV4);
    add_cmd("Write rule index 4R", OP_WRITE_RULE, NumIndices, ERR_BAD_INDEX);
    add_cmd("Delete rule index 4095", OP_DELETE_RULE, top, ERR_BAD_INDEX);
    add_step(ST_IDLE);
    // Set bank mode to IPv6 makes module 1 a bad index at once
    add_cmd("Set bank mode", OP_SET_BANK_MODE, 0, ERR_NONE, 1, MODE_IPV6);
    add_cmd("Write action in module 1 of IPv6", OP_WRITE_ACTION, make_index(1, 1, 0),
            ERR_BAD_INDEX);
    add_cmd("Delete in module 1 of IPv6", OP_DELETE_RULE, make_index(1, 1, 0), ERR_BAD_INDEX);
    add_cmd("Write rule in module 0 of IPv6", OP_WRITE_RULE, make_index(1, 0, 0), ERR_NONE);
    add_step(ST_IDLE);
    add_read(make_index(1, 0, 0), RB_DONE);
    add_step(ST_CYCLES, 200);
  endfunction

  // One probe slot after each entry while write-back has work
  function automatic void test_probe_share();
    add_phase(PH_SATURATE);
    for (int k = 0; k < QueueDepth; k++) begin
      add_cmd("Write rule", OP_WRITE_RULE, make_index(1, k % 2, k % RulesPerModule), ERR_NONE);
    end
    add_step(ST_SYNC);
    add_cmd("Read rule", OP_READ_RULE, make_index(0, 0, 0), ERR_NONE);
    add_step(ST_SYNC);
    add_step(ST_FEED, 24);
    add_step(ST_WAIT_RB, int'(RB_DONE), "readback beside write-back");
    add_step(ST_RELEASE);
    add_step(ST_CYCLES, 200);
  endfunction

  // Reset in the middle of write-back
  function automatic void test_reset_wb();
    add_phase(PH_SATURATE);
    for (int k = 0; k < 3; k++) begin
      add_cmd("Write rule", OP_WRITE_RULE, make_index(k % 2, 0, 0), ERR_NONE);
    end
    add_cmd("Set bank mode", OP_SET_BANK_MODE, 0, ERR_NONE, 1, MODE_IPV6);
    add_step(ST_WAIT_STEP, 5);
    add_step(ST_RESET, $urandom_range(1, 4));
    add_step(ST_CYCLES, 100);
    add_write(make_index(0, 0, 0));
    add_step(ST_IDLE);
    add_read(make_index(0, 0, 0), RB_DONE);
    add_read(make_index(1, 0, 0), RB_DONE);
    // reset while a Set bank mode flushes its bank, then a command right after
    add_cmd("Set bank mode", OP_SET_BANK_MODE, 0, ERR_NONE, 0, MODE_IPV6);
    add_step(ST_WAIT_QUEUE, 1);
    add_step(ST_CYCLES, $urandom_range(0, 3));
    add_step(ST_RESET, 2);
    add_cmd("module 1 after reset", OP_WRITE_RULE, make_index(0, 1, 0), ERR_NONE);
    add_step(ST_IDLE);
    add_read(make_index(0, 1, 0), RB_DONE);
    add_step(ST_CYCLES, 200);
  endfunction

  // Reset in the middle of a readback
  function automatic void test_reset_rb();
    add_phase(PH_SATURATE);
    add_write(make_index(0, 0, 0));
    add_step(ST_IDLE);
    add_cmd("Read rule", OP_READ_RULE, make_index(0, 0, 0), ERR_NONE);
    add_step(ST_SYNC);
    add_step(ST_WAIT_PROBES, 6);
    add_step(ST_RESET, 2);
    add_read(make_index(0, 0, 0), RB_DONE);
    // reset while DONE and not released
    add_write(make_index(0, 0, 0));
    add_cmd("Read rule", OP_READ_RULE, make_index(0, 0, 0), ERR_NONE);
    add_step(ST_SYNC);
    add_step(ST_WAIT_RB, int'(RB_IDLE));
    add_step(ST_CYCLES, 5);
    add_step(ST_RESET, 1);
    add_read(make_index(0, 0, 0), RB_DONE);
    add_step(ST_CYCLES, 200);
  endfunction

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    longint cycles;
    rst_ni             = 1'b0;
    edge_no            = 0;
    errors             = 0;
    drv_busy           = 1'b0;
    drv_gap            = 0;
    rb_id              = 0;
    k2_phase           = PH_RANDOM;
    k2_density         = 60;
    phase_auto         = 1'b0;
    phase_left         = 0;
    since_bubble       = 0;
    init_hist[0]       = 1'b0;
    init_hist[1]       = 1'b0;
    random_cmds        = 1'b0;
    cmd_gap_max        = 20;
    auto_release       = 1'b0;
    stray_release      = 1'b0;
    release_request    = 1'b0;
    release_delay      = 0;
    present_in_reset   = 1'b0;
    last_progress_edge = 0;
    reset_release_edge = 0;
    reset_edges        = 0;
    n_lookups          = 0;
    n_hits             = 0;
    n_releases         = 0;
    n_probes           = 0;
    n_rb_done          = 0;
    n_rb_super         = 0;
    n_resets           = 0;
    n_cand             = 0;
    n_shared           = 0;
    foreach (n_commits[k]) n_commits[k] = 0;
    foreach (n_refused[k]) n_refused[k] = 0;
    cmd_valid     = 1'b0;
    cmd           = '0;
    k2_valid      = 1'b0;
    k2_type       = MODE_IPV4;
    k2_strides    = '0;
    tap_valid_r2  = '0;
    tap_bit_r2    = '0;
    act_rvalid_a2 = 1'b0;
    act_rdata_a2  = '0;
    rb_release    = 1'b0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAXERR=%d", max_errors)) max_errors = 1;
    trace_on = $test$plusargs("TRACE");
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 40000;
    void'($urandom(seed));
    cycle_limit = cycles + 400000;

    // the tables and action memory are not reset
    foreach (tmem[b, t, w]) begin
      for (int r = 0; r < RulesPerModule; r++) tmem[b][t][w][r] = 1'($urandom());
    end
    foreach (amem[i]) amem[i] = $urandom();

    repeat (4) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    wait_init();

    case (test_name)
      "init":            test_init();
      "basic":           test_basic();
      "del_wa":          test_del_wa();
      "wr_wa":           test_wr_wa();
      "read_mode_write": test_read_mode_write();
      "read_supersede":  test_read_supersede();
      "four_writes":     test_four_writes();
      "queue_full":      test_queue_full();
      "probe_share":     test_probe_share();
      "reset_wb":        test_reset_wb();
      "reset_rb":        test_reset_rb();
      "random":          add_step(ST_RANDOM, cycles, "", 0);
      "random_reset":    add_step(ST_RANDOM, cycles, "", 1);
      default:           fail($sformatf("unknown test %s", test_name));
    endcase
    run_steps();
    final_check();
    require(n_lookups > 100, "lookups");

    $display("lookups %0d (hits %0d, candidates %0d), releases %0d", n_lookups, n_hits, n_cand,
             n_releases);
    $display(
        "commits WR %0d DR %0d WA %0d CC %0d SM %0d RR %0d, refused full %0d busy %0d index %0d opcode %0d",
        n_commits[1], n_commits[2], n_commits[3], n_commits[4], n_commits[5], n_commits[6],
        n_refused[1], n_refused[2], n_refused[3], n_refused[4]);
    $display("probes %0d (beside write-back %0d), readbacks done %0d superseded %0d, resets %0d",
             n_probes, n_shared, n_rb_done, n_rb_super, n_resets);
    if (errors > 0) begin
      $display("TEST FAILED: %s", first_error);
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
