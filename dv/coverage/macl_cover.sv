// ============================================================================
// macl_cover.sv
// Test plan cover points bound into macl_top
// ============================================================================

module macl_cover
  import macl_pkg::*;
  import macl_update_pkg::*;
#(
    parameter int unsigned RulesPerModule = RULES_PER_MODULE,
    parameter int unsigned QueueDepth     = QUEUE_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_ni,

    // Key and result ports
    input logic                  key_valid_i,
    input logic                  key_ready_i,
    input logic                  res_valid_i,
    input logic                  res_ready_i,
    input logic                  res_type_i,
    input logic                  res_hit_i,
    input logic [RULE_IDX_W-1:0] res_index_i,

    // AXI ports
    input logic                  awvalid_i,
    input logic                  awready_i,
    input logic [AXI_ADDR_W-1:0] awaddr_i,
    input logic                  wvalid_i,
    input logic                  wready_i,
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic                  arvalid_i,
    input logic                  bvalid_i,
    input logic                  bready_i,
    input logic [           1:0] bresp_i,
    input logic                  rvalid_i,
    input logic                  rready_i,
    input logic [           1:0] rresp_i,
    input logic                  irq_i,

    // Front end and checkers
    input logic                                              forced_bubble_i,
    input logic         [             4:0]                   credits_i,
    input logic                                              k1_valid_i,
    input logic         [NUM_CHECKERS-1:0]                   src_hit_k1_i,
    input logic         [NUM_CHECKERS-1:0]                   dst_hit_k1_i,
    input macl_bounds_t [             1:0][NUM_CHECKERS-1:0] bounds_active_i,
    input macl_ctx_t                                         ctx_k3_i,
    input macl_ctx_t                                         ctx_p4_i,

    // Reduction and resolver
    input logic [NUM_BANKS-1:0][MODULES_PER_BANK-1:0][RulesPerModule-1:0] module_bits_r2_i,
    input logic [NUM_BANKS-1:0] flush_r1_i,
    input logic table_hit_p4_i,
    input macl_index_t table_index_p4_i,
    input macl_ovr_idx_t ovr_cand_p4_i,
    input logic lookup_a1_i,
    input logic [QueueDepth-1:0] ovr_match_a1_i,

    // Update engine
    input logic                          cmd_valid_i,
    input logic                          cmd_ready_i,
    input macl_cmd_t                     cmd_i,
    input macl_err_e                     cmd_resp_i,
    input macl_mode_e                    cmd_bank_mode_i,
    input macl_mode_e   [ NUM_BANKS-1:0] bank_mode_i,
    input logic                          new_push_i,
    input macl_entry_t                   new_entry_i,
    input logic                          new_rb_conflict_i,
    input macl_entry_t  [QueueDepth-1:0] entry_i,
    input logic         [QueueDepth-1:0] occupied_i,
    input logic         [QueueDepth-1:0] same_index_i,
    input logic         [QueueDepth-1:0] same_bank_i,
    input logic                          head_valid_i,
    input macl_entry_t                   head_i,
    input logic                          wb_release_i,
    input logic         [   QUEUE_W-1:0] queue_level_i,
    input macl_rb_t                      readback_i,
    input logic                          rb_release_i,
    input macl_tbl_wr_t [ NUM_BANKS-1:0] tbl_wr_k3_i,
    input macl_probe_t                   probe_k3_i,

    // Control and status
    input logic                  wr_exec_i,
    input logic [AXI_ADDR_W-1:0] wr_addr_i,
    input logic [AXI_DATA_W-1:0] wr_data_i,
    input logic                  ar_fire_i,
    input logic [AXI_ADDR_W-1:0] araddr_i,
    input logic [           2:0] irq_status_i,
    input logic                  rb_ended_i,
    input logic                  cmd_error_i,
    input logic                  queue_drained_i
);

  localparam int unsigned RowBits = $clog2(RulesPerModule);
  localparam logic [4:0] AllCredits = 5'(RESULT_DEPTH);

  // Arms the history registers one cycle after the first edge, because
  // they start from random values and reset never reaches them.
  bit armed;

  initial begin
    armed = 1'b0;
    @(posedge clk_i);
    @(negedge clk_i);
    armed = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Key type against bank modes
  // --------------------------------------------------------------------------
  covergroup key_mode_cg;
    key_type: coverpoint ctx_k3_i.ktype {bins ipv4 = {MODE_IPV4}; bins ipv6 = {MODE_IPV6};}
    bank0_mode: coverpoint ctx_k3_i.mode[0] {bins ipv4 = {MODE_IPV4}; bins ipv6 = {MODE_IPV6};}
    bank1_mode: coverpoint ctx_k3_i.mode[1] {bins ipv4 = {MODE_IPV4}; bins ipv6 = {MODE_IPV6};}
    type_x_modes: cross key_type, bank0_mode, bank1_mode;
  endgroup

  key_mode_cg key_mode_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && ctx_k3_i.valid) key_mode_cov.sample();
  end

  // --------------------------------------------------------------------------
  // Winning module of a hit
  // --------------------------------------------------------------------------
  logic [1:0] winner_module;

  assign winner_module = res_index_i[RowBits+1:RowBits];

  covergroup winner_v4_cg;
    module_id: coverpoint winner_module {
      bins bank0_module0 = {2'd0};
      bins bank0_module1 = {2'd1};
      bins bank1_module0 = {2'd2};
      bins bank1_module1 = {2'd3};
    }
  endgroup

  covergroup winner_v6_cg;
    module_id: coverpoint winner_module {bins bank0_module0 = {2'd0}; bins bank1_module0 = {2'd2};}
  endgroup

  winner_v4_cg winner_v4_cov = new;
  winner_v6_cg winner_v6_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && res_valid_i && res_ready_i && res_hit_i) begin
      if (res_type_i == MODE_IPV4) winner_v4_cov.sample();
      else winner_v6_cov.sample();
    end
  end

  // --------------------------------------------------------------------------
  // Range checker hits
  // --------------------------------------------------------------------------
  logic [4:0] src_hits;
  logic [4:0] dst_hits;
  logic [NUM_CHECKERS-1:0] src_full;
  logic [NUM_CHECKERS-1:0] dst_full;

  assign src_hits = 5'($countones(src_hit_k1_i));
  assign dst_hits = 5'($countones(dst_hit_k1_i));

  for (genvar k = 0; k < NUM_CHECKERS; k++) begin : g_full
    assign src_full[k] = bounds_active_i[DIR_SRC][k] == {16'hFFFF, 16'h0000};
    assign dst_full[k] = bounds_active_i[DIR_DST][k] == {16'hFFFF, 16'h0000};
  end

  covergroup checker_cg;
    src_hits: coverpoint src_hits {
      bins none = {0}; bins one = {1}; bins several = {[2 : 15]}; bins every = {16};
    }
    dst_hits: coverpoint dst_hits {
      bins none = {0}; bins one = {1}; bins several = {[2 : 15]}; bins every = {16};
    }
  endgroup

  checker_cg checker_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && k1_valid_i) checker_cov.sample();
  end

  FullRangeSrcHit_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) k1_valid_i && |(src_full & src_hit_k1_i));
  FullRangeDstHit_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) k1_valid_i && |(dst_full & dst_hit_k1_i));

  // --------------------------------------------------------------------------
  // Every rule matching
  // --------------------------------------------------------------------------
  AllMatchBank0_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    &module_bits_r2_i[0][0] && &module_bits_r2_i[0][1]);
  AllMatchBank1_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    &module_bits_r2_i[1][0] && &module_bits_r2_i[1][1]);

  // --------------------------------------------------------------------------
  // Rules as committed
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PREFIX_ZERO,
    PREFIX_PARTIAL,
    PREFIX_FULL
  } prefix_e;

  typedef enum logic [1:0] {
    PORT_VALUE,
    PORT_ANY,
    PORT_CHECKER
  } port_e;

  function automatic prefix_e prefix_of(logic [ADDR_W-1:0] mask, macl_mode_e mode);
    logic [ADDR_W-1:0] used;

    used = (mode == MODE_IPV6) ? mask : {96'b0, mask[V4_ADDR_W-1:0]};
    if (used == '0) return PREFIX_ZERO;
    if (mode == MODE_IPV6 ? &mask : &mask[V4_ADDR_W-1:0]) return PREFIX_FULL;
    return PREFIX_PARTIAL;
  endfunction

  function automatic port_e port_of(logic use_checker, logic [PORT_W-1:0] mask);
    if (use_checker) return PORT_CHECKER;
    if (mask == '0) return PORT_ANY;
    return PORT_VALUE;
  endfunction

  logic    cmd_take;
  prefix_e src_prefix;
  prefix_e dst_prefix;
  port_e   sport_kind;
  port_e   dport_kind;

  assign cmd_take   = cmd_valid_i && cmd_ready_i;
  assign src_prefix = prefix_of(cmd_i.rule.src_mask, cmd_bank_mode_i);
  assign dst_prefix = prefix_of(cmd_i.rule.dst_mask, cmd_bank_mode_i);
  assign sport_kind = port_of(cmd_i.rule.sport_use_checker, cmd_i.rule.sport_mask);
  assign dport_kind = port_of(cmd_i.rule.dport_use_checker, cmd_i.rule.dport_mask);

  covergroup rule_cg;
    mode: coverpoint cmd_bank_mode_i {bins ipv4 = {MODE_IPV4}; bins ipv6 = {MODE_IPV6};}
    src_prefix: coverpoint src_prefix {
      bins zero = {PREFIX_ZERO}; bins partial = {PREFIX_PARTIAL}; bins full = {PREFIX_FULL};
    }
    dst_prefix: coverpoint dst_prefix {
      bins zero = {PREFIX_ZERO}; bins partial = {PREFIX_PARTIAL}; bins full = {PREFIX_FULL};
    }
    sport: coverpoint sport_kind {
      bins value = {PORT_VALUE}; bins any = {PORT_ANY}; bins range = {PORT_CHECKER};
    }
    dport: coverpoint dport_kind {
      bins value = {PORT_VALUE}; bins any = {PORT_ANY}; bins range = {PORT_CHECKER};
    }
    mode_x_src_prefix: cross mode, src_prefix;
    sport_x_dport: cross sport, dport;
  endgroup

  rule_cg rule_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && cmd_take && cmd_i.opcode == OP_WRITE_RULE && cmd_resp_i == ERR_NONE) begin
      rule_cov.sample();
    end
  end

  // --------------------------------------------------------------------------
  // Commands and error codes
  // --------------------------------------------------------------------------
  logic [3:0] opcode;

  assign opcode = cmd_i.opcode;

  covergroup command_cg;
    opcode: coverpoint opcode {
      bins write_rule = {OP_WRITE_RULE};
      bins delete_rule = {OP_DELETE_RULE};
      bins write_action = {OP_WRITE_ACTION};
      bins commit_checkers = {OP_COMMIT_CHECKERS};
      bins set_bank_mode = {OP_SET_BANK_MODE};
      bins read_rule = {OP_READ_RULE};
      bins unknown = {0, [7 : 15]};
    }
    outcome: coverpoint cmd_resp_i {
      bins accepted = {ERR_NONE};
      bins queue_full = {ERR_QUEUE_FULL};
      bins readback_busy = {ERR_READBACK_BUSY};
      bins bad_index = {ERR_BAD_INDEX};
      bins bad_opcode = {ERR_BAD_OPCODE};
    }
  endgroup

  command_cg command_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && cmd_take) command_cov.sample();
  end

  QueueFull_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) queue_level_i == QUEUE_W'(QueueDepth));

  covergroup writeback_cg;
    entry: coverpoint head_i.op {
      bins write_rule = {ENTRY_WRITE_RULE};
      bins delete_rule = {ENTRY_DELETE_RULE};
      bins write_action = {ENTRY_WRITE_ACTION};
      bins set_bank_mode = {ENTRY_SET_MODE};
    }
  endgroup

  writeback_cg writeback_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && wb_release_i) writeback_cov.sample();
  end

  // --------------------------------------------------------------------------
  // Readback
  // --------------------------------------------------------------------------
  macl_rb_state_e rb_state_q;
  logic           rb_mode_q;

  always_ff @(posedge clk_i) begin
    rb_state_q <= readback_i.state;
    rb_mode_q  <= readback_i.mode;
  end

  covergroup readback_cg;
    outcome: coverpoint readback_i.state {bins done = {RB_DONE}; bins superseded = {RB_SUPERSEDED};}
    mode: coverpoint rb_mode_q {bins ipv4 = {MODE_IPV4}; bins ipv6 = {MODE_IPV6};}
  endgroup

  readback_cg readback_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && armed && rb_state_q == RB_BUSY && readback_i.state != RB_BUSY &&
        readback_i.state != RB_IDLE) begin
      readback_cov.sample();
    end
  end

  ReleaseWhileBusy_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rb_release_i && readback_i.state == RB_BUSY);
  ReleaseAfterDone_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rb_release_i && readback_i.state == RB_DONE);

  // --------------------------------------------------------------------------
  // Override and table hits
  // --------------------------------------------------------------------------
  logic [1:0] cand_vs_table;

  assign cand_vs_table = {table_hit_p4_i, ovr_cand_p4_i.index < table_index_p4_i};

  covergroup override_cg;
    outcome: coverpoint cand_vs_table {
      bins alone = {2'b00, 2'b01}; bins beats_table = {2'b11}; bins loses_table = {2'b10};
    }
  endgroup

  override_cg override_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && ctx_p4_i.valid && ovr_cand_p4_i.valid) override_cov.sample();
  end

  OverrideAction_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup_a1_i && |ovr_match_a1_i);
  FlushedBankSearched_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |flush_r1_i && ctx_k3_i.valid);

  // --------------------------------------------------------------------------
  // Key and result streams
  // --------------------------------------------------------------------------
  ResultMiss_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i && res_ready_i && !res_hit_i);
  ResultBackpressure_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i && !res_ready_i);
  KeyHeldByCredits_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) key_valid_i && credits_i == '0);
  BubbleWithKeyOffered_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forced_bubble_i && key_valid_i);

  // Slot operations squeezed between two lookups at K3
  logic any_write;
  logic write_q;
  logic probe_q;
  logic lookup_q;
  logic lookup_q2;

  assign any_write = tbl_wr_k3_i[0].valid || tbl_wr_k3_i[1].valid;

  always_ff @(posedge clk_i) begin
    write_q   <= any_write;
    probe_q   <= probe_k3_i.valid;
    lookup_q  <= ctx_k3_i.valid;
    lookup_q2 <= lookup_q;
  end

  WriteBetweenLookups_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    armed && ctx_k3_i.valid && write_q && lookup_q2);
  ProbeBetweenLookups_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    armed && ctx_k3_i.valid && probe_q && lookup_q2);

  // --------------------------------------------------------------------------
  // Requests that meet
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    WRITE_OTHER,
    WRITE_STAGING,
    WRITE_SHADOW,
    WRITE_DOORBELL,
    WRITE_COMMIT
  } last_write_e;

  logic        wr_staging;
  logic        wr_shadow;
  logic        wr_doorbell;
  logic        wr_commit;
  last_write_e last_write_q;

  assign wr_staging  = wr_addr_i >= 12'h100 && wr_addr_i <= 12'h150 && wr_addr_i[1:0] == 2'b00;
  assign wr_shadow   = wr_addr_i >= 12'h200 && wr_addr_i <= 12'h27C && wr_addr_i[1:0] == 2'b00;
  assign wr_doorbell = wr_addr_i == 12'h024;
  assign wr_commit   = wr_doorbell && wr_data_i[27:24] == 4'(OP_COMMIT_CHECKERS);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_write_q <= WRITE_OTHER;
    end else if (wr_exec_i) begin
      if (wr_commit) last_write_q <= WRITE_COMMIT;
      else if (wr_doorbell) last_write_q <= WRITE_DOORBELL;
      else if (wr_staging) last_write_q <= WRITE_STAGING;
      else if (wr_shadow) last_write_q <= WRITE_SHADOW;
      else last_write_q <= WRITE_OTHER;
    end
  end

  DoorbellAfterStaging_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    armed && wr_exec_i && wr_doorbell && last_write_q == WRITE_STAGING);
  StagingAfterDoorbell_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    armed && wr_exec_i && wr_staging && last_write_q == WRITE_DOORBELL);
  CommitAfterShadow_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    armed && wr_exec_i && wr_commit && last_write_q == WRITE_SHADOW);
  ShadowAfterCommit_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    armed && wr_exec_i && wr_shadow && last_write_q == WRITE_COMMIT);
  ReadWriteSameRegister_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    wr_exec_i && ar_fire_i && araddr_i == wr_addr_i);

  // Two commands on one index, by the older entry of that index
  logic [QueueDepth-1:0] older_write;
  logic [QueueDepth-1:0] older_delete;
  logic [QueueDepth-1:0] older_action;
  logic [QueueDepth-1:0] older_in_bank;

  for (genvar e = 0; e < QueueDepth; e++) begin : g_older
    assign older_write[e] = occupied_i[e] && same_index_i[e] && entry_i[e].op == ENTRY_WRITE_RULE;
    assign older_delete[e] = occupied_i[e] && same_index_i[e] && entry_i[e].op == ENTRY_DELETE_RULE;
    assign older_action[e]  = occupied_i[e] && same_index_i[e] && entry_i[e].op == ENTRY_WRITE_ACTION;
    assign older_in_bank[e] = occupied_i[e] && same_bank_i[e] && entry_i[e].op != ENTRY_SET_MODE;
  end

  WriteAfterWrite_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_push_i && new_entry_i.op == ENTRY_WRITE_RULE && |older_write);
  DeleteAfterWrite_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_push_i && new_entry_i.op == ENTRY_DELETE_RULE && |older_write);
  WriteAfterDelete_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_push_i && new_entry_i.op == ENTRY_WRITE_RULE && |older_delete);
  ActionAfterWrite_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_push_i && new_entry_i.op == ENTRY_WRITE_ACTION && |older_write);
  ActionAfterDelete_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_push_i && new_entry_i.op == ENTRY_WRITE_ACTION && |older_delete);
  WriteAfterAction_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_push_i && new_entry_i.op == ENTRY_WRITE_RULE && |older_action);

  SetModeOverQueued_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_push_i && new_entry_i.op == ENTRY_SET_MODE && |older_in_bank);
  DoorbellDuringWriteback_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) new_push_i && head_valid_i);
  ReadThenSameRow_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_push_i && new_entry_i.op != ENTRY_SET_MODE && new_rb_conflict_i &&
    readback_i.state == RB_BUSY);
  ReadThenSetMode_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_push_i && new_entry_i.op == ENTRY_SET_MODE && new_rb_conflict_i &&
    readback_i.state == RB_BUSY);

  // --------------------------------------------------------------------------
  // Keys at the edges of a doorbell visibility window
  // --------------------------------------------------------------------------
  // Only a DOORBELL write answered OKAY with an opcode from Write rule to Set
  // bank mode counts. Read rule and refused doorbells change nothing that a
  // lookup sees, and a DEFAULT_ACTION write has a window of its own.
  logic       key_take;
  logic       aw_take;
  logic       w_take;
  logic       b_take;
  logic [1:0] key_before_q;
  logic [2:0] key_near_w_q;
  logic       aw_doorbell_q;
  logic       w_changes_q;
  logic       window_end;

  assign key_take   = key_valid_i && key_ready_i;
  assign aw_take    = awvalid_i && awready_i;
  assign w_take     = wvalid_i && wready_i;
  assign b_take     = bvalid_i && bready_i;
  assign window_end = b_take && bresp_i == 2'b00 && aw_doorbell_q && w_changes_q;

  // The B of one write and the AW or W of the next may share an edge, so
  // window_end reads the registers before this edge updates them.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      key_before_q  <= '0;
      key_near_w_q  <= '0;
      aw_doorbell_q <= 1'b0;
      w_changes_q   <= 1'b0;
    end else begin
      key_before_q <= {key_before_q[0], key_take};
      if (aw_take) aw_doorbell_q <= awaddr_i == 12'h024;
      if (w_take) begin
        key_near_w_q <= {key_before_q, key_take};
        w_changes_q  <= wdata_i[27:24] inside {
          OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION, OP_COMMIT_CHECKERS, OP_SET_BANK_MODE
        };
      end
    end
  end

  KeyAtWMinus2_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_end && key_near_w_q[2]);
  KeyAtWMinus1_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_end && key_near_w_q[1]);
  KeyAtW_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_end && key_near_w_q[0]);
  KeyAtBMinus1_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_end && key_before_q[0]);
  KeyAtB_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_end && key_take);

  // --------------------------------------------------------------------------
  // Bank switch while the other bank serves
  // --------------------------------------------------------------------------
  logic       switch_bank;
  logic       other_serving;
  logic [1:0] switch_modes;

  assign switch_bank = new_entry_i.index[RowBits+1];
  assign other_serving = (ctx_k3_i.valid && ctx_k3_i.search[!switch_bank]) ||
                         (ctx_p4_i.valid && ctx_p4_i.search[!switch_bank]);
  assign switch_modes = {bank_mode_i[switch_bank], new_entry_i.mode};

  covergroup bank_switch_cg;
    bank: coverpoint switch_bank {bins bank0 = {0}; bins bank1 = {1};}
    direction: coverpoint switch_modes {bins ipv4_to_ipv6 = {2'b01}; bins ipv6_to_ipv4 = {2'b10};}
    bank_x_direction: cross bank, direction;
  endgroup

  bank_switch_cg bank_switch_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && new_push_i && new_entry_i.op == ENTRY_SET_MODE && other_serving) begin
      bank_switch_cov.sample();
    end
  end

  // --------------------------------------------------------------------------
  // Register accesses
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ACCESS_WRITABLE,
    ACCESS_COMMAND,
    ACCESS_READ_ONLY,
    ACCESS_UNMAPPED,
    ACCESS_UNALIGNED
  } access_e;

  function automatic access_e access_of(logic [AXI_ADDR_W-1:0] addr);
    if (addr[1:0] != 2'b00) return ACCESS_UNALIGNED;
    if (addr == 12'h024 || addr == 12'h028) return ACCESS_COMMAND;
    if (addr inside {12'h008, 12'h010, 12'h018, 12'h01C, 12'h020}) return ACCESS_WRITABLE;
    if (addr inside {[12'h100 : 12'h150], [12'h200 : 12'h27C]}) return ACCESS_WRITABLE;
    if (addr inside {12'h000, 12'h004, 12'h00C, 12'h014, 12'h02C}) return ACCESS_READ_ONLY;
    if (addr inside {[12'h180 : 12'h1D0], [12'h280 : 12'h2FC]}) return ACCESS_READ_ONLY;
    return ACCESS_UNMAPPED;
  endfunction

  access_e write_access;
  access_e read_access;

  assign write_access = access_of(wr_addr_i);
  assign read_access  = access_of(araddr_i);

  covergroup axi_write_cg;
    target: coverpoint write_access {
      bins writable = {ACCESS_WRITABLE};
      bins command = {ACCESS_COMMAND};
      bins read_only = {ACCESS_READ_ONLY};
      bins unmapped = {ACCESS_UNMAPPED};
      bins unaligned = {ACCESS_UNALIGNED};
    }
  endgroup

  covergroup axi_read_cg;
    target: coverpoint read_access {
      bins writable = {ACCESS_WRITABLE};
      bins write_only = {ACCESS_COMMAND};
      bins read_only = {ACCESS_READ_ONLY};
      bins unmapped = {ACCESS_UNMAPPED};
      bins unaligned = {ACCESS_UNALIGNED};
    }
  endgroup

  axi_write_cg axi_write_cov = new;
  axi_read_cg  axi_read_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && wr_exec_i) axi_write_cov.sample();
    if (rst_ni && ar_fire_i) axi_read_cov.sample();
  end

  WriteSlverr_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i && bready_i && bresp_i == 2'b10);
  ReadSlverr_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i && rready_i && rresp_i == 2'b10);
  BresponseHeld_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i && !bready_i);
  RresponseHeld_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i && !rready_i);

  // --------------------------------------------------------------------------
  // Interrupts and default action
  // --------------------------------------------------------------------------
  logic irq_status_write;

  assign irq_status_write = wr_exec_i && wr_addr_i == 12'h018;

  IrqRbDone_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_status_i[0]);
  IrqCmdError_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_status_i[1]);
  IrqQueueEmpty_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_status_i[2]);
  IrqRaised_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_i);
  StatusSetDuringClear_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    irq_status_write && (rb_ended_i || cmd_error_i || queue_drained_i));
  DefaultActionUnderTraffic_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    wr_exec_i && wr_addr_i == 12'h020 && credits_i != AllCredits);

  // --------------------------------------------------------------------------
  // Reset in mid-operation
  // --------------------------------------------------------------------------
  logic port_rst_q;
  logic traffic_q;
  logic update_q;
  logic readback_q;
  logic ready_seen_q;
  logic reset_start;
  logic reset_end;

  always_ff @(posedge clk_i) begin
    port_rst_q <= port_rst_ni;
    traffic_q  <= rst_ni && credits_i != AllCredits;
    update_q   <= rst_ni && queue_level_i != '0;
    readback_q <= rst_ni && readback_i.state == RB_BUSY;
    if (!rst_ni) ready_seen_q <= 1'b0;
    else if (key_ready_i) ready_seen_q <= 1'b1;
  end

  assign reset_start = armed && !port_rst_ni && port_rst_q;
  assign reset_end   = armed && port_rst_ni && !port_rst_q;

  ResetMidTraffic_C :
  cover property (@(posedge clk_i) reset_start && traffic_q);
  ResetMidUpdate_C :
  cover property (@(posedge clk_i) reset_start && update_q);
  ResetMidReadback_C :
  cover property (@(posedge clk_i) reset_start && readback_q);
  AxiFirstCycle_C :
  cover property (@(posedge clk_i) reset_end && (awvalid_i || wvalid_i || arvalid_i));
  KeyFirstReadyCycle_C :
  cover property (@(posedge clk_i) armed && rst_ni && key_ready_i && !ready_seen_q && key_valid_i);

endmodule

bind macl_top macl_cover #(
    .RulesPerModule(RulesPerModule),
    .QueueDepth    (QueueDepth)
) u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .port_rst_ni(rst_ni),
    .key_valid_i(key_valid_i),
    .key_ready_i(key_ready_o),
    .res_valid_i(res_valid_o),
    .res_ready_i(res_ready_i),
    .res_type_i(res_type_o),
    .res_hit_i(res_hit_o),
    .res_index_i(res_index_o),
    .awvalid_i(s_axi_awvalid_i),
    .awready_i(s_axi_awready_o),
    .awaddr_i(s_axi_awaddr_i),
    .wvalid_i(s_axi_wvalid_i),
    .wready_i(s_axi_wready_o),
    .wdata_i(s_axi_wdata_i),
    .arvalid_i(s_axi_arvalid_i),
    .bvalid_i(s_axi_bvalid_o),
    .bready_i(s_axi_bready_i),
    .bresp_i(s_axi_bresp_o),
    .rvalid_i(s_axi_rvalid_o),
    .rready_i(s_axi_rready_i),
    .rresp_i(s_axi_rresp_o),
    .irq_i(irq_o),
    .forced_bubble_i(forced_bubble),
    .credits_i(5'(u_frontend.credits_q)),
    .k1_valid_i(u_frontend.k1_valid_q),
    .src_hit_k1_i(src_hit_k1),
    .dst_hit_k1_i(dst_hit_k1),
    .bounds_active_i(bounds_active),
    .ctx_k3_i(ctx_k3),
    .ctx_p4_i(ctx_p4),
    .module_bits_r2_i({g_bank[1].u_match_reduce.module_bits, g_bank[0].u_match_reduce.module_bits}),
    .flush_r1_i(flush_r1),
    .table_hit_p4_i(u_resolver.table_hit_p4),
    .table_index_p4_i(u_resolver.table_index_p4),
    .ovr_cand_p4_i(ovr_cand_p4),
    .lookup_a1_i(u_resolver.ctx_a1_q.valid && u_resolver.hit_a1_q),
    .ovr_match_a1_i(u_resolver.ovr_match_a1),
    .cmd_valid_i(cmd_valid),
    .cmd_ready_i(cmd_ready),
    .cmd_i(cmd),
    .cmd_resp_i(cmd_resp),
    .cmd_bank_mode_i(u_update_engine.cmd_bank_mode),
    .bank_mode_i(bank_mode),
    .new_push_i(u_update_engine.new_push),
    .new_entry_i(u_update_engine.new_entry),
    .new_rb_conflict_i(u_update_engine.new_rb_conflict),
    .entry_i(u_update_engine.entry_q),
    .occupied_i(u_update_engine.occupied_q),
    .same_index_i(u_update_engine.same_index),
    .same_bank_i(u_update_engine.same_bank),
    .head_valid_i(u_update_engine.head_valid),
    .head_i(u_update_engine.entry_q[u_update_engine.head_q]),
    .wb_release_i(u_update_engine.wb_release),
    .queue_level_i(queue_level),
    .readback_i(readback),
    .rb_release_i(rb_release),
    .tbl_wr_k3_i(tbl_wr_k3),
    .probe_k3_i(probe_k3),
    .wr_exec_i(u_csr.wr_exec),
    .wr_addr_i(u_csr.wr_addr),
    .wr_data_i(u_csr.wr_data),
    .ar_fire_i(u_csr.ar_fire),
    .araddr_i(s_axi_araddr_i),
    .irq_status_i(u_csr.irq_status_q),
    .rb_ended_i(u_csr.rb_ended),
    .cmd_error_i(u_csr.cmd_error),
    .queue_drained_i(u_csr.queue_drained)
);
