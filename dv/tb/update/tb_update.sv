// ============================================================================
// tb_update.sv
// Update engine and control path tests at the top level
// ============================================================================

`timescale 1ns / 1ps

module tb_update #(
    parameter int unsigned RulesPerModule = macl_pkg::RULES_PER_MODULE,
    parameter int unsigned V4Strides      = macl_pkg::V4_STRIDES,
    parameter int unsigned V6Strides      = macl_pkg::V6_STRIDES
);

  import macl_pkg::*;
  import macl_model_pkg::*;
  import macl_tb_pkg::*;
  import macl_upd_pkg::*;

  localparam int unsigned BankRules = MODULES_PER_BANK * RulesPerModule;
  localparam int unsigned NumRules = NUM_BANKS * BankRules;
  localparam int WriteTarget = 300;

  // --------------------------------------------------------------------------
  // Clock, edge counter, watchdog
  // --------------------------------------------------------------------------
  logic clk_i;

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  macl_tb_if tb_if (.clk_i(clk_i));

  initial tb_if.cycle = 0;
  always @(posedge clk_i) tb_if.cycle <= tb_if.cycle + 1;

  longint unsigned watchdog_cycles;

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 150000;
    wait (tb_if.cycle >= watchdog_cycles);
    fail($sformatf("watchdog after %0d cycles", watchdog_cycles));
  end

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  // A synthesized netlist has its size built in and no internal names, so
  // the bench parameters must match it and the backdoor is left out.
  macl_top #(
`ifndef MACL_NETLIST
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides)
`endif
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (tb_if.rst_ni),
      .key_valid_i    (tb_if.key_valid_i),
      .key_ready_o    (tb_if.key_ready_o),
      .key_data_i     (tb_if.key_data_i),
      .key_type_i     (tb_if.key_type_i),
      .key_inner_i    (tb_if.key_inner_i),
      .key_tag_i      (tb_if.key_tag_i),
      .res_valid_o    (tb_if.res_valid_o),
      .res_ready_i    (tb_if.res_ready_i),
      .res_tag_o      (tb_if.res_tag_o),
      .res_type_o     (tb_if.res_type_o),
      .res_inner_o    (tb_if.res_inner_o),
      .res_hit_o      (tb_if.res_hit_o),
      .res_index_o    (tb_if.res_index_o),
      .res_action_o   (tb_if.res_action_o),
      .s_axi_awvalid_i(tb_if.s_axi_awvalid_i),
      .s_axi_awready_o(tb_if.s_axi_awready_o),
      .s_axi_awaddr_i (tb_if.s_axi_awaddr_i),
      .s_axi_awprot_i (tb_if.s_axi_awprot_i),
      .s_axi_wvalid_i (tb_if.s_axi_wvalid_i),
      .s_axi_wready_o (tb_if.s_axi_wready_o),
      .s_axi_wdata_i  (tb_if.s_axi_wdata_i),
      .s_axi_wstrb_i  (tb_if.s_axi_wstrb_i),
      .s_axi_bvalid_o (tb_if.s_axi_bvalid_o),
      .s_axi_bready_i (tb_if.s_axi_bready_i),
      .s_axi_bresp_o  (tb_if.s_axi_bresp_o),
      .s_axi_arvalid_i(tb_if.s_axi_arvalid_i),
      .s_axi_arready_o(tb_if.s_axi_arready_o),
      .s_axi_araddr_i (tb_if.s_axi_araddr_i),
      .s_axi_arprot_i (tb_if.s_axi_arprot_i),
      .s_axi_rvalid_o (tb_if.s_axi_rvalid_o),
      .s_axi_rready_i (tb_if.s_axi_rready_i),
      .s_axi_rdata_o  (tb_if.s_axi_rdata_o),
      .s_axi_rresp_o  (tb_if.s_axi_rresp_o),
      .irq_o          (tb_if.irq_o)
  );

`ifndef MACL_NETLIST
  macl_tb_backdoor #(
      .RulesPerModule(RulesPerModule),
      .V6Strides     (V6Strides)
  ) u_backdoor (
      .clk_i(clk_i)
  );
`endif

  // --------------------------------------------------------------------------
  // Slave-side AXI rules
  // --------------------------------------------------------------------------
  logic        out_of_reset;
  logic        b_waiting;
  logic        r_waiting;
  logic [33:0] r_payload;
  logic [ 7:0] control_outputs;

  assign out_of_reset    = tb_if.rst_ni === 1'b1;
  assign b_waiting       = tb_if.s_axi_bvalid_o && !tb_if.s_axi_bready_i;
  assign r_waiting       = tb_if.s_axi_rvalid_o && !tb_if.s_axi_rready_i;
  assign r_payload       = {tb_if.s_axi_rresp_o, tb_if.s_axi_rdata_o};
  assign control_outputs = {
    tb_if.key_ready_o,
    tb_if.res_valid_o,
    tb_if.irq_o,
    tb_if.s_axi_awready_o,
    tb_if.s_axi_wready_o,
    tb_if.s_axi_bvalid_o,
    tb_if.s_axi_arready_o,
    tb_if.s_axi_rvalid_o
  };

  // verilog_format: off
  B_Hold_A: assert property (@(posedge clk_i) disable iff (!out_of_reset)
    b_waiting |=> tb_if.s_axi_bvalid_o && $stable(tb_if.s_axi_bresp_o))
    else fail("BVALID dropped or BRESP changed before BREADY");

  R_Hold_A: assert property (@(posedge clk_i) disable iff (!out_of_reset)
    r_waiting |=> tb_if.s_axi_rvalid_o && $stable(r_payload))
    else fail("RVALID dropped or R payload changed before RREADY");

  Out_Known_A: assert property (@(posedge clk_i) disable iff (!out_of_reset)
    !$isunknown(control_outputs))
    else fail("control output unknown out of reset");
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  macl_env            env;
  macl_upd_regs       regs;
  macl_upd_scoreboard usb;
  macl_upd_focus      focus;
  string              test_name;
  int unsigned        seed;
  macl_rng            rng;

  longint             reset_release_edge;
  longint             accept_watch_from = -1;
  longint             first_accept_edge;
  longint             init_running_edge;

  // key feeder: fills the driver's queue, so 100 percent saturates the port
  bit                 feeding;
  int unsigned        feed_percent = 100;
  int unsigned        focus_percent = 40;

  // keys drawn from a fixed list while it is not empty
  macl_key_item_t     race_keys              [$];

  // keys of a protocol that no rule names, for tests that preload with
  // exact protocols
  int unsigned        miss_percent = 0;

  // First key accepted on or after the edge in accept_watch_from
  always @(posedge clk_i) begin
    if (accept_watch_from >= 0 && longint'(tb_if.cycle) >= accept_watch_from &&
        tb_if.key_valid_i === 1'b1 && tb_if.key_ready_o === 1'b1) begin
      first_accept_edge = longint'(tb_if.cycle);
      accept_watch_from = -1;
    end
  end

  // Forced bubbles: key offered, intake closed, credits free
  bit     bubble_watch;
  longint bubble_edge  [$];

  always @(posedge clk_i) begin
    if (bubble_watch && tb_if.rst_ni === 1'b1 && tb_if.key_valid_i === 1'b1 &&
        tb_if.key_ready_o !== 1'b1) begin
      bubble_edge.push_back(longint'(tb_if.cycle));
    end
  end

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  task automatic check(bit condition, string reason);
    if (!condition) fail(reason);
  endtask

  task automatic check_eq(string what, longint got, longint expected);
    if (got != expected) fail($sformatf("%s is %0h, expected %0h", what, got, expected));
  endtask

  function automatic macl_key_item_t next_key();
    macl_key_item_t item;
    macl_key_t      key;

    if (race_keys.size() > 0) return race_keys[rng.below(race_keys.size())];
    if (rng.chance(miss_percent)) begin
      item      = env.kgen.random_key(macl_mode_e'(rng.chance(env.kgen.v6_percent)));
      key       = item.data;
      key.proto = 8'(18 + rng.below(200));
      item.data = key;
      return item;
    end
    if (!focus.empty() && rng.chance(focus_percent)) return focus.next();
    return env.kgen.next();
  endfunction

  task automatic feed();
    forever begin
      @(posedge clk_i);
      if (feeding && tb_if.rst_ni === 1'b1 && env.drv.queue.size() < 2) begin
        if (rng.chance(feed_percent)) env.drv.push(next_key());
      end
    end
  endtask

  task automatic traffic(int unsigned percent, int unsigned v6_percent = 0,
                         int unsigned ready_percent = 100);
    feed_percent          = percent;
    env.kgen.v6_percent   = v6_percent;
    env.mon.ready_percent = ready_percent;
    feeding               = percent > 0;
  endtask

  task automatic cycles(int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic clear_model_state();
    env.rs.clear();
    env.rs.refresh();
    focus.clear();
    regs.reset_cache();
  endtask

  // The reset falls after time 0, so the asynchronous reset sees an edge
  // whatever the random initial state. The monitors start once a clock edge
  // has passed in reset, because a reset synchronizer that starts at 0 gives
  // the other flip-flops no falling edge, and they leave their random state
  // only at the first clock edge.
  task automatic start_up();
    tb_if.rst_ni          = 1'b1;
    tb_if.key_valid_i     = 1'b0;
    tb_if.res_ready_i     = 1'b0;
    tb_if.s_axi_awvalid_i = 1'b0;
    tb_if.s_axi_wvalid_i  = 1'b0;
    tb_if.s_axi_bready_i  = 1'b0;
    tb_if.s_axi_arvalid_i = 1'b0;
    tb_if.s_axi_rready_i  = 1'b0;
    tb_if.s_axi_awaddr_i  = '0;
    tb_if.s_axi_awprot_i  = '0;
    tb_if.s_axi_wdata_i   = '0;
    tb_if.s_axi_wstrb_i   = '0;
    tb_if.s_axi_araddr_i  = '0;
    tb_if.s_axi_arprot_i  = '0;
    #0.2 tb_if.rst_ni = 1'b0;
    repeat (2) @(posedge clk_i);
    env.start();
    fork
      usb.run();
      feed();
    join_none
    repeat (4) @(posedge clk_i);
    #0.4 tb_if.rst_ni = 1'b1;
    begin
      longint at_edge;

      regs.wait_status("STATUS.INIT_DONE", 1, 2000, at_edge);
    end
    begin
      macl_upd_status_t st;

      regs.read_status(st);
      check(st.init_done, "INIT_DONE low after start-up");
    end
  endtask

  // Reset asserted and released away from the clock edges
  task automatic assert_reset(int unsigned edges);
    #0.3 tb_if.rst_ni = 1'b0;
    repeat (edges) @(posedge clk_i);
    clear_model_state();
  endtask

  task automatic release_reset();
    #0.4 tb_if.rst_ni = 1'b1;
  endtask

  task automatic drain(int unsigned limit = 20000);
    feeding = 0;
    env.mon.hold_low = 0;
    for (int unsigned i = 0; i < limit; i++) begin
      @(posedge clk_i);
      if (env.drv.idle() && env.sb.outstanding() == 0 && usb.outstanding() == 0) return;
    end
    fail($sformatf("drain: %0d results missing", usb.outstanding()));
  endtask

  task automatic finish_test();
    int total;

    drain();
    repeat (4) @(posedge clk_i);
    env.sb.report(test_name);
    usb.report();
    total = env.errors() + regs.errors + usb.errors;
    if (total > 0)
      fail($sformatf(
           "%0d errors (environment %0d, registers %0d, update scoreboard %0d)",
           total,
           env.errors(),
           regs.errors,
           usb.errors
           ));
    if (usb.checked == 0) fail("no result checked");
    $display("TEST PASSED");
    $finish;
  endtask

  // --------------------------------------------------------------------------
  // Rule loading
  // --------------------------------------------------------------------------
  // Backdoor preload of the rule set into the selected banks, with no key
  // in flight and an empty queue
  task automatic preload(logic [NUM_BANKS-1:0] banks);
    logic [ACTION_W-1:0] actions     [NumRules];
    bit                  was_feeding;

    was_feeding = feeding;
    drain();
    regs.wait_idle();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (banks[b]) env.comp.build_bank(env.rs, b, rng);
    end
`ifdef MACL_NETLIST
    fail("backdoor preload in a netlist build");
`else
    u_backdoor.load_tables(env.comp, banks);
`endif

    for (int i = 0; i < int'(NumRules); i++) begin
      actions[i] = env.rs.rule.exists(i) ? env.rs.rule[i].action : rng.next32();
      if (banks[env.rs.bank_of(i)] && env.rs.usable(i)) begin
        env.tl.backdoor_rule(i, env.rs.rule.exists(i) ? env.rs.rule[i] : '0, env.rs.rule.exists(i));
        usb.backdoor_rule(i, env.rs.rule.exists(i) ? env.rs.rule[i] : '0, env.rs.rule.exists(i));
      end
    end
`ifndef MACL_NETLIST
    u_backdoor.load_actions(actions, banks);
`endif
    env.rs.refresh();
    repeat (2) @(posedge clk_i);
    feeding = was_feeding;
  endtask

  // Bank modes, checkers and a full rule set, preloaded
  task automatic setup_full(macl_mode_e mode0, macl_mode_e mode1, int unsigned fill_percent = 100,
                            bit exact_proto = 0);
    macl_upd_db_t db;
    macl_mode_e   mode[NUM_BANKS];

    mode[0] = mode0;
    mode[1] = mode1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (mode[b] != MODE_IPV4) regs.set_bank_mode(b, mode[b], db);
    end
    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    regs.wait_idle();
    for (int i = 0; i < int'(NumRules); i++) begin
      macl_rule_t r;

      if (!env.rs.usable(i) || !rng.chance(fill_percent)) continue;
      r = env.rgen.gen_rule(env.rs.type_of(i));
      if (exact_proto) begin
        r.proto_value = rng.chance(50) ? 8'd6 : 8'd17;
        r.proto_mask  = '1;
      end
      env.rs.add(i, r);
    end
    env.rs.refresh();
    preload(2'b11);
    regs.set_default_action(rng.next32() | 32'h1);
    $display("[%s] preloaded %0d rules, bank modes %0d/%0d", test_name, env.rs.rule.num(), mode0,
             mode1);
  endtask

  function automatic int index_of(int bank, int module_sel, int row);
    return macl_regs_rule_index(bank, module_sel, row, $clog2(RulesPerModule));
  endfunction

  function automatic int random_index(int bank, bit low = 0);
    int index;
    bit usable;

    do begin
      index  = bank * int'(BankRules) + int'(rng.below(low ? 16 : BankRules));
      usable = env.rs.usable(index);
    end while (!usable);
    return index;
  endfunction

  // Usable index away from the first rows of the bank, which directed tests use
  function automatic int far_index(int bank);
    int index;

    do index = random_index(bank); while (index % int'(BankRules) < 16);
    return index;
  endfunction

  function automatic int random_usable();
    return random_index(rng.below(NUM_BANKS));
  endfunction

  // Edges at which STATUS.QUEUE_LEVEL fell, until it reads 0
  task automatic track_queue(output longint drops[$], input int unsigned limit = 20000);
    macl_upd_status_t st;
    int               level;
    longint           start;

    drops.delete();
    start = longint'(tb_if.cycle);
    level = -1;
    forever begin
      regs.read_status(st);
      if (level >= 0) begin
        for (int k = st.queue_level; k < level; k++) drops.push_back(longint'(tb_if.cycle));
      end
      level = st.queue_level;
      if (level == 0) break;
      if (longint'(tb_if.cycle) - start > longint'(limit)) begin
        fail($sformatf("queue still at %0d after %0d cycles", level, limit));
      end
    end
  endtask

  // One random command of the given kinds, keys aimed at its rules
  task automatic random_command(bit allow_mode, bit allow_read, output int op);
    macl_upd_db_t db;
    macl_rule_t   r;
    int           index;
    int           roll;
    int           state;

    index = random_usable();
    roll  = rng.below(100);
    if (roll < 50) begin
      op = OP_WRITE_RULE;
      r  = env.rgen.gen_rule(env.rs.type_of(index));
      focus.add_index(index);
      focus.add(r, env.rs.type_of(index));
      regs.write_rule(index, r, db);
      soak_note(op, index, 0);
    end else if (roll < 62) begin
      op = OP_DELETE_RULE;
      focus.add_index(index);
      regs.delete_rule(index, db);
      soak_note(op, index, 0);
    end else if (roll < 78) begin
      op = OP_WRITE_ACTION;
      focus.add_index(index);
      regs.write_action(index, rng.next32(), db);
      soak_note(op, index, 0);
    end else if (roll < 88) begin
      op = OP_COMMIT_CHECKERS;
      for (int i = 0; i < 1 + int'(rng.below(3)); i++) begin
        macl_bounds_t bounds;
        int           dir;
        int           number;

        dir    = rng.below(2);
        number = rng.below(NUM_CHECKERS);
        bounds = env.rs.bounds[dir][number];
        bounds.lower = bounds.lower + 16'(rng.below(9)) - 16'd4;
        bounds.upper = bounds.upper + 16'(rng.below(9)) - 16'd4;
        regs.set_shadow(dir, number, bounds);
      end
      regs.commit_checkers(db);
    end else if (roll < 94 && allow_read) begin
      op = OP_READ_RULE;
      regs.read_rule(index, state);
      check(state == int'(RB_DONE), $sformatf("Read rule of %0d ended in state %0d", index, state));
    end else if (allow_mode) begin
      int bank;

      op   = OP_SET_BANK_MODE;
      bank = rng.below(NUM_BANKS);
      regs.set_bank_mode(bank, macl_mode_e'(rng.below(2)), db);
      soak_note(op, 0, bank);
      if (db.resp == RESP_OKAY) begin
        for (int i = 0; i < 4; i++) begin
          index = random_index(bank, rng.chance(50));
          r = env.rgen.gen_rule(env.rs.type_of(index));
          focus.add(r, env.rs.type_of(index));
          regs.write_rule(index, r, db);
          soak_note(OP_WRITE_RULE, index, 0);
        end
      end
    end else begin
      op = OP_WRITE_ACTION;
      regs.write_action(index, rng.next32(), db);
      soak_note(op, index, 0);
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // --------------------------------------------------------------------------
  // Register header against the block
  // --------------------------------------------------------------------------
  task automatic test_regmap();
    bit         [ 31:0] value;
    string              what;
    bit         [ 31:0] data;
    bit         [ 31:0] old_value;
    bit         [  3:0] strb;
    bit         [ 31:0] words          [STAGING_WORDS];
    bit         [671:0] spec_words;
    macl_rule_t         r;
    bit         [ 11:0] addr;
    bit         [ 11:0] unmapped       [            $];
    bit         [ 11:0] read_only      [            $];
    bit         [ 31:0] masks          [bit             [11:0]];
    longint             accepted;
    string              control_names  [           12];
    string              reset_names    [            7];
    string              selector_fields[            4];
    bit         [ 11:0] control_offsets[           12];

    // header encoders against the spec encoders of the environment
    for (int i = 0; i < 200; i++) begin
      int op = rng.below(16);
      int index = rng.below(4096);
      int bank = rng.below(2);
      int mode = rng.below(2);

      check_eq("header DOORBELL encoding", macl_regs_doorbell(op, index, bank, mode), doorbell_word(
               op, index, bank, mode));
      r = env.rgen.gen_rule(macl_mode_e'(mode));
      r.sport_use_checker = rng.chance(50);
      r.dport_use_checker = rng.chance(50);
      rule_words(r, words);
      spec_words = rule_to_staging(r);
      for (int k = 0; k < STAGING_WORDS; k++) begin
        check_eq($sformatf("header staging word %0d", k), words[k], spec_words[32*k+:32]);
      end
    end
    control_names = '{
        "ID",
        "CONFIG",
        "CTRL",
        "STATUS",
        "ERROR",
        "ERROR_CODE",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "DEFAULT_ACTION",
        "DOORBELL",
        "RB_CTRL",
        "RB_STATUS"
    };
    control_offsets = '{
        REG_ID,
        REG_CONFIG,
        REG_CTRL,
        REG_STATUS,
        REG_ERROR,
        REG_ERROR_CODE,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_DEFAULT_ACTION,
        REG_DOORBELL,
        REG_RB_CTRL,
        REG_RB_STATUS
    };
    reset_names = '{
        "CTRL",
        "ERROR",
        "ERROR_CODE",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "DEFAULT_ACTION",
        "RB_STATUS"
    };
    selector_fields = '{
        "CHECKER_SEL.SPORT_CHECKER",
        "CHECKER_SEL.SPORT_USE",
        "CHECKER_SEL.DPORT_CHECKER",
        "CHECKER_SEL.DPORT_USE"
    };
    foreach (control_names[i]) begin
      check_eq({"header offset of ", control_names[i]}, reg_addr(control_names[i]),
               control_offsets[i]);
    end
    for (int k = 0; k < STAGING_WORDS; k++) begin
      check_eq("header staging offset", staging_addr(k), REG_STAGING + 12'(4 * k));
      check_eq("header readback offset", staging_addr(k, 1), REG_RB_STAGING + 12'(4 * k));
    end
    for (int k = 0; k < NUM_CHECKERS; k++) begin
      check_eq("header SRC_SHADOW offset", reg_addr("SRC_SHADOW", k), REG_SRC_SHADOW + 12'(4 * k));
      check_eq("header DST_SHADOW offset", reg_addr("DST_SHADOW", k), REG_DST_SHADOW + 12'(4 * k));
      check_eq("header SRC_ACTIVE offset", reg_addr("SRC_ACTIVE", k), REG_SRC_ACTIVE + 12'(4 * k));
      check_eq("header DST_ACTIVE offset", reg_addr("DST_ACTIVE", k), REG_DST_ACTIVE + 12'(4 * k));
    end

    // identification and configuration
    regs.read_named("ID", value);
    check_eq("ID", value, reg_const("ID_VALUE"));
    regs.read_named("CONFIG", value);
    check_eq("CONFIG.LOG2_RULES", reg_field("CONFIG.LOG2_RULES", value), $clog2(RulesPerModule));
    check_eq("CONFIG.V4_STRIDES", reg_field("CONFIG.V4_STRIDES", value), V4Strides);
    check_eq("CONFIG.V6_STRIDES", reg_field("CONFIG.V6_STRIDES", value), V6Strides);
    check_eq("CONFIG.QUEUE_DEPTH", reg_field("CONFIG.QUEUE_DEPTH", value), QUEUE_DEPTH);
    check_eq("CONFIG.BUBBLE_SPACING", reg_field("CONFIG.BUBBLE_SPACING", value), BUBBLE_SPACING);

    // reset values
    // The simulator crashes when an element of a string array is passed to
    // a task that waits, so only the offset goes to the read.
    foreach (reset_names[i]) begin
      addr = reg_addr(reset_names[i]);
      regs.read_reg(addr, value);
      check_eq({reset_names[i], " after reset"}, value, reg_const({reset_names[i], "_RESET"}));
    end
    regs.read_named("STATUS", value);
    check_eq("STATUS.QUEUE_LEVEL", reg_field("STATUS.QUEUE_LEVEL", value), 0);
    check_eq("STATUS.BUSY", reg_field("STATUS.BUSY", value), 0);
    check_eq("STATUS.INIT_DONE", reg_field("STATUS.INIT_DONE", value), 1);
    check_eq("STATUS.RB_STATE", reg_field("STATUS.RB_STATE", value), 0);
    check_eq("STATUS.BANK0_MODE", reg_field("STATUS.BANK0_MODE", value), 0);
    check_eq("STATUS.BANK1_MODE", reg_field("STATUS.BANK1_MODE", value), 0);
    for (int k = 0; k < STAGING_WORDS; k++) begin
      regs.read_reg(staging_addr(k), value);
      check(value == 0, $sformatf("staging word %0d resets to %h", k, value));
    end
    for (int k = 0; k < NUM_CHECKERS; k++) begin
      regs.read_named("SRC_SHADOW", value, k);
      check(value == 0, "SRC_SHADOW reset");
      regs.read_named("DST_SHADOW", value, k);
      check(value == 0, "DST_SHADOW reset");
      regs.read_named("SRC_ACTIVE", value, k);
      check(value == 0, "SRC_ACTIVE reset");
      regs.read_named("DST_ACTIVE", value, k);
      check(value == 0, "DST_ACTIVE reset");
    end

    // read-write registers with byte strobes and every channel order;
    // fields narrower than the word are compared under their masks
    masks[reg_addr("DEFAULT_ACTION")] = '1;
    masks[reg_addr("IRQ_ENABLE")]     = reg_const("IRQ_ALL");
    masks[reg_addr("CTRL")]           = macl_regs_field_mask("CTRL.INTAKE_EN");
    for (int k = 0; k < STAGING_WORDS; k++) masks[staging_addr(k)] = '1;
    masks[staging_addr(STG_PROTO)] = macl_regs_field_mask("PROTO.VALUE");
    masks[staging_addr(STG_PROTO)] |= macl_regs_field_mask("PROTO.MASK");
    masks[staging_addr(STG_CHECKER_SEL)] = '0;
    foreach (selector_fields[i]) begin
      masks[staging_addr(STG_CHECKER_SEL)] |= macl_regs_field_mask(selector_fields[i]);
    end
    for (int k = 0; k < NUM_CHECKERS; k += 5) begin
      masks[reg_addr("SRC_SHADOW", k)] = '1;
      masks[reg_addr("DST_SHADOW", k)] = '1;
    end
    for (int pass = 0; pass < 3; pass++) begin
      foreach (masks[a]) begin
        regs.read_reg(a, old_value);
        data = rng.next32();
        strb = 4'(rng.next32());
        if (a == reg_addr("CTRL")) data[0] = 1'b1;
        regs.write_reg(a, data, RESP_OKAY, macl_upd_order_e'(rng.below(4)), strb);
        regs.read_reg(a, value);
        for (int i = 0; i < 4; i++) if (strb[i]) old_value[8*i+:8] = data[8*i+:8];
        check((value & masks[a]) == (old_value & masks[a]), $sformatf(
              "register %h reads %h after strobed write %h/%b", a, value, data, strb));
      end
    end
    for (int k = 0; k < STAGING_WORDS; k++) begin
      regs.read_reg(staging_addr(k), value);
      regs.staging[k] = value;
      env.axi.staging_cache[k] = value;
      env.tl.set_staging(k, value);
    end
    for (int k = 0; k < NUM_CHECKERS; k += 5) begin
      regs.read_named("SRC_SHADOW", value, k);
      regs.shadow[0][k] = value;
      env.tl.set_shadow(0, k, value);
      regs.read_named("DST_SHADOW", value, k);
      regs.shadow[1][k] = value;
      env.tl.set_shadow(1, k, value);
    end
    regs.write_named("IRQ_ENABLE", 0);
    regs.read_named("DEFAULT_ACTION", value);
    env.tl.set_default_action(value);

    // write-only registers read 0
    regs.read_named("DOORBELL", value);
    check(value == 0, $sformatf("DOORBELL reads %h", value));
    regs.read_named("RB_CTRL", value);
    check(value == 0, $sformatf("RB_CTRL reads %h", value));

    // read-only registers refuse writes and keep their value
    read_only = '{
        reg_addr("ID"),
        reg_addr("CONFIG"),
        reg_addr("STATUS"),
        reg_addr("ERROR_CODE"),
        reg_addr("RB_STATUS"),
        reg_addr("RB_SRC_VALUE", 0),
        reg_addr("RB_DST_MASK", 3),
        reg_addr("RB_PORT_VALUE"),
        reg_addr("RB_CHECKER_SEL"),
        reg_addr("RB_ACTION"),
        reg_addr("SRC_ACTIVE", 0),
        reg_addr("DST_ACTIVE", 15)
    };
    foreach (read_only[i]) begin
      regs.read_reg(read_only[i], old_value);
      regs.write_reg(read_only[i], rng.next32(), RESP_SLVERR, macl_upd_order_e'(rng.below(4)));
      regs.read_reg(read_only[i], value);
      check_eq($sformatf("read-only %h after a write", read_only[i]), value, old_value);
    end

    // unmapped and unaligned addresses; an unaligned write leaves its word
    unmapped = '{
        12'h030,
        12'h0FC,
        12'h154,
        12'h17C,
        12'h1D4,
        12'h1FC,
        12'h300,
        12'h7F0,
        12'hFFC,
        12'h101,
        12'h022,
        12'h283,
        12'h14E
    };
    foreach (unmapped[i]) begin
      addr = unmapped[i] & ~12'h3;
      if (addr != unmapped[i]) regs.read_reg(addr, old_value);
      regs.read_reg(unmapped[i], value, RESP_SLVERR);
      check(value == 0, $sformatf("unmapped %h reads %h", unmapped[i], value));
      regs.write_reg(unmapped[i], rng.next32(), RESP_SLVERR, macl_upd_order_e'(rng.below(4)));
      if (addr != unmapped[i]) begin
        regs.read_reg(addr, value);
        check(value == old_value, $sformatf("write to %h changed %h", unmapped[i], addr));
      end
    end
    regs.read_named("ERROR", value);
    check(value == 0, $sformatf("ERROR %h after accesses that were no doorbell", value));
    regs.read_named("IRQ_STATUS", value);
    check(reg_field("IRQ.CMD_ERROR", value) == 0,
          "CMD_ERROR set by an access that was no doorbell");

    // a read meeting a write of the same register returns the value before
    // the write when its AR handshake is no later than the W handshake
    for (int i = 0; i < 40; i++) begin
      bit [31:0] new_value;
      bit [31:0] got;
      bit [ 1:0] resp;
      int        word;

      // words with reserved bits are left out
      word = rng.below(STAGING_WORDS - 2);
      if (word >= STG_PROTO) word = STG_ACTION;
      addr = staging_addr(word);
      regs.read_reg(addr, old_value);
      new_value = rng.next32();
      fork
        regs.write(addr, new_value, 4'hF, resp, 0, macl_upd_order_e'(1 + rng.below(3)));
        begin
          repeat (rng.below(4)) @(posedge clk_i);
          regs.read_paced(addr, 0, rng.below(2), got, resp);
        end
      join
      regs.staging[word] = new_value;
      env.axi.staging_cache[word] = new_value;
      env.tl.set_staging(word, new_value);
      what = $sformatf(
          "read of %h at edge %0d, write W %0d B %0d",
          addr,
          regs.last_ar_edge,
          regs.last_w_edge,
          regs.last_b_edge
      );
      if (regs.last_ar_edge <= regs.last_w_edge) check_eq(what, got, old_value);
      else if (regs.last_ar_edge > regs.last_b_edge) check_eq(what, got, new_value);
      else check(got == old_value || got == new_value, {what, ": neither value"});
    end

    // CTRL.INTAKE_EN stops and restarts intake
    traffic(100);
    cycles(100);
    regs.write_named("CTRL", 0);
    cycles(3);
    accepted = env.drv.accepted;
    cycles(200);
    check(env.drv.accepted == accepted, "keys accepted with INTAKE_EN 0");
    regs.write_named("CTRL", reg_place("CTRL.INTAKE_EN", 1));
    cycles(100);
    check(env.drv.accepted - accepted > 80, "intake did not resume with INTAKE_EN 1");
    drain();
  endtask

  // --------------------------------------------------------------------------
  // Random updates under a saturating key stream, full tables
  // --------------------------------------------------------------------------
  task automatic test_saturate();
    int  op;
    int  count[int];
    bit  stop;
    real rate;

    setup_full(MODE_IPV4, MODE_IPV6);
    traffic(100, 40);
    focus_percent = 40;
    usb.clear_stats();
    env.sb.clear_stats();
    stop = 0;
    fork
      begin
        while (!stop) begin
          random_command(0, 0, op);
          if (count.exists(op)) count[op]++;
          else count[op] = 1;
        end
      end
      begin
        cycles(200);
        env.drv.clear_measure();
        env.drv.measure = 1;
        cycles(7000);
        env.drv.measure = 0;
        stop = 1;
      end
    join
    drain();

    rate = 16.0 * real'(env.drv.measured_keys) / real'(env.drv.measured_cycles);
    $display(
        "[%s] MEASURED throughput %0d keys in %0d cycles, %.3f keys per 16 cycles, fewest in a 16-cycle window %0d, forced bubbles %0d",
        test_name, env.drv.measured_keys, env.drv.measured_cycles, rate, env.drv.min_window,
        env.drv.measured_bubbles);
    $display(
        "[%s] MEASURED latency %0d..%0d cycles over %0d keys, %0d with res_ready high throughout",
        test_name, usb.latency_min, usb.latency_max, usb.checked, usb.strict_checked);
    $display(
        "[%s] commands: %0d Write rule, %0d Delete rule, %0d Write action, %0d Commit checkers, %0d queue-full refusals, longest refusal %0d cycles",
        test_name, count.exists(1) ? count[1] : 0, count.exists(2) ? count[2] : 0, count.exists(3
        ) ? count[3] : 0, count.exists(4) ? count[4] : 0, regs.refusals(ERR_QUEUE_FULL),
        regs.longest_refusal);
    check(env.drv.measured_bubbles > 0, "no forced bubble, update load missing");
    check(env.drv.min_window >= 15, "fewer than 15 keys in a 16-cycle window");
    check_eq("keys with res_ready high throughout", usb.strict_checked, usb.checked);
    check_eq("smallest latency under updates", usb.latency_min, LATENCY);
    check_eq("largest latency under updates", usb.latency_max, LATENCY);
    check(count.exists(1) && count[1] >= 10, "too few Write rule commands");
  endtask

  // --------------------------------------------------------------------------
  // Four Write rule doorbells back to back, IPv4 bank then IPv6 bank
  // --------------------------------------------------------------------------
  task automatic test_burst4();
    macl_upd_db_t db               [4];
    macl_rule_t   r;
    int           index            [4];
    longint       drops            [$];
    longint       sensitive_before;
    int           rows             [8];

    rows = '{0, 1, 2, 3, 4, 5, 6, 7};
    setup_full(MODE_IPV4, MODE_IPV6);
    traffic(100, 50);
    focus_percent = 70;
    cycles(100);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      // the first rows of the bank, which no other rule of the bank shadows
      focus.clear();
      rows.shuffle();
      for (int i = 0; i < 4; i++) begin
        index[i] = bank * int'(BankRules) + rows[i];
        focus.add_index(index[i]);
      end
      sensitive_before = usb.watch_sensitive;
      // the four rules share most staging words, so the doorbells follow each
      // other within a few accesses
      r = env.rgen.gen_rule(env.rs.type_of(index[0]));
      r.sport_use_checker = 0;
      r.dport_use_checker = 0;
      regs.stage_rule(r);
      cycles(20);
      for (int i = 0; i < 4; i++) begin
        if (i > 0) begin
          r.src_value[31:0] = rng.next32();
          r.dport_value     = 16'(rng.next32());
          r.action          = rng.next32();
        end
        focus.add(r, env.rs.type_of(index[i]));
        regs.stage_rule(r);
        regs.doorbell(OP_WRITE_RULE, index[i], 0, 0, db[i]);
        check(db[i].resp == RESP_OKAY, $sformatf(
              "Write rule %0d of the burst refused with code %0d", i, db[i].code));
        regs.note_command(OP_WRITE_RULE, index[i], 0, 0, r);
        usb.watch(regs.tl.at(db[i].cmd - 1), regs.tl.at(db[i].cmd), db[i].w_edge);
      end
      track_queue(drops, 3000);
      check(drops.size() == 4, $sformatf("queue held %0d entries after the burst", drops.size()));
      cycles(WriteTarget + 1500);
      for (int i = 0; i < 4; i++) begin
        $display(
            "[%s] MEASURED bank %0d (%s) Write rule %0d index %0d: doorbell to commit (W to B) %0d cycles, doorbell to write-back done %0d cycles",
            test_name, bank, env.rs.mode[bank] == MODE_IPV6 ? "IPv6" : "IPv4", i, index[i],
            db[i].b_edge - db[i].w_edge, drops[i] - db[i].w_edge);
        check(db[i].b_edge - db[i].w_edge <= WriteTarget,
              "Write rule did not commit within 300 cycles");
      end
      $display(
          "[%s] bank %0d: %0d keys accepted 300 or more cycles after a doorbell depended on it",
          test_name, bank, usb.watch_sensitive - sensitive_before);
      check(usb.watch_sensitive - sensitive_before >= 20, "too few keys depended on the burst");
      usb.unwatch();
    end
  endtask

  // --------------------------------------------------------------------------
  // IPv6 Read rule, then Write rule of another index, saturating keys
  // --------------------------------------------------------------------------
  task automatic test_read_v6_write();
    macl_upd_db_t db;
    macl_rule_t   r;
    int           read_index;
    int           write_index;
    int           state;
    longint       drops       [$];
    longint       rb_edge;
    longint       rb_start;

    setup_full(MODE_IPV4, MODE_IPV6);
    traffic(100, 60);
    cycles(100);
    for (int n = 0; n < 2; n++) begin
      do read_index = random_index(1); while (!env.rs.rule.exists(read_index));
      do begin
        write_index = random_index(1, n == 0);
      end while (write_index % RulesPerModule == read_index % RulesPerModule);
      focus.clear();
      focus.add_index(write_index);
      r = env.rgen.gen_rule(MODE_IPV6);
      focus.add(r, MODE_IPV6);
      regs.stage_rule(r);

      regs.doorbell(OP_READ_RULE, read_index, 0, 0, db);
      check(db.resp == RESP_OKAY, "Read rule refused");
      rb_start = db.w_edge;
      regs.doorbell(OP_WRITE_RULE, write_index, 0, 0, db);
      check(db.resp == RESP_OKAY, "Write rule after Read rule refused");
      regs.note_command(OP_WRITE_RULE, write_index, 0, 0, r);
      track_queue(drops, 3000);
      check(drops.size() == 1, "queue level after the write");
      $display(
          "[%s] MEASURED Write rule %0d behind Read rule %0d: W to B %0d cycles, write-back done %0d cycles after the doorbell",
          test_name, write_index, read_index, db.b_edge - db.w_edge, drops[0] - db.w_edge);
      check(db.b_edge - db.w_edge <= WriteTarget && drops[0] - db.w_edge <= WriteTarget,
            "Write rule behind a readback did not commit within 300 cycles");

      regs.wait_readback(state, rb_edge, 64);
      $display("[%s] MEASURED IPv6 readback under saturating keys: %0d cycles", test_name,
               rb_edge - rb_start);
      check(state == int'(RB_DONE), $sformatf("IPv6 readback ended in state %0d", state));
      regs.check_readback(rng.below(4));
      regs.release_readback();
    end
  endtask

  // --------------------------------------------------------------------------
  // Mixed banks, catch-all rules rewritten in both, keys interleaved
  // --------------------------------------------------------------------------
  task automatic test_mixed_catchall();
    macl_upd_db_t db;
    macl_rule_t   r;
    int           index;
    int unsigned  pick;
    macl_mode_e   mode0;

    mode0 = macl_mode_e'(rng.below(2));
    setup_full(mode0, macl_mode_e'(!mode0), 70);
    traffic(90, 50);
    focus_percent = 30;
    cycles(200);
    for (int n = 0; n < 12; n++) begin
      int bank = n % NUM_BANKS;

      pick = rng.below(4);
      case (pick)
        0: index = bank * int'(BankRules);
        1: index = random_index(bank, 1);
        2: index = random_index(bank);
        default: begin
          index = bank * int'(BankRules) + int'(BankRules) - 1;
          if (env.rs.mode[bank] == MODE_IPV6) index -= int'(RulesPerModule);
        end
      endcase
      r = env.rgen.match_all();
      focus.add_index(index);
      focus.add(r, env.rs.type_of(index));
      regs.write_rule(index, r, db);
      cycles(150 + rng.below(300));
      pick = rng.below(3);
      case (pick)
        0: regs.write_action(index, rng.next32(), db);
        1: regs.delete_rule(index, db);
        default: begin
          r = env.rgen.gen_rule(env.rs.type_of(index));
          focus.add(r, env.rs.type_of(index));
          regs.write_rule(index, r, db);
        end
      endcase
      cycles(100 + rng.below(300));
    end
    regs.wait_queue_empty();
    cycles(300);
  endtask

  // --------------------------------------------------------------------------
  // Random updates with random idle gaps
  // --------------------------------------------------------------------------
  task automatic test_random_gaps();
    int op;
    int percent;

    setup_full(macl_mode_e'(rng.below(2)), macl_mode_e'(rng.below(2)), 60 + rng.below(41));
    for (int phase = 0; phase < 8; phase++) begin
      percent = (phase % 4 == 0) ? 100 : int'(rng.below(90));
      traffic(percent, rng.below(101), (phase % 3 == 2) ? 60 + rng.below(41) : 100);
      focus_percent = 20 + rng.below(50);
      for (int i = 0; i < 6; i++) begin
        random_command(1, percent < 80, op);
        cycles(rng.chance(30) ? 0 : rng.below(250));
      end

      // write-back runs on idle cycles while intake is stopped
      if (phase == 5) begin
        regs.write_named("CTRL", 0);
        for (int i = 0; i < 3; i++) random_command(0, 0, op);
        regs.wait_queue_empty(2000);
        regs.write_named("CTRL", reg_place("CTRL.INTAKE_EN", 1));
      end
      if (rng.chance(30)) begin
        drain();
        regs.set_default_action(rng.next32());
      end
    end
    regs.wait_idle();
    cycles(200);
  endtask

  // --------------------------------------------------------------------------
  // Commit checkers followed at once by shadow writes
  // --------------------------------------------------------------------------
  task automatic test_commit_shadow();
    macl_upd_db_t        db;
    macl_bounds_t        bounds;
    bit           [31:0] value;
    int                  dir;
    int                  number;
    chandle              state;

    setup_full(MODE_IPV4, macl_mode_e'(rng.below(2)), 50);
    traffic(100, 30);
    focus_percent = 0;
    cycles(100);
    for (int n = 0; n < 12; n++) begin
      // new shadow values, commit, then immediately overwrite shadows
      for (int i = 0; i < 3; i++) begin
        dir    = rng.below(2);
        number = rng.below(NUM_CHECKERS);
        bounds.lower = 16'(rng.below(4096));
        bounds.upper = bounds.lower + 16'(rng.below(30000));
        regs.set_shadow(dir, number, bounds);
      end
      regs.doorbell(OP_COMMIT_CHECKERS, rng.below(4096), rng.below(2), rng.below(2), db);
      check(db.resp == RESP_OKAY, "Commit checkers refused");
      regs.note_command(OP_COMMIT_CHECKERS, 0, 0, 0, '0);
      for (int i = 0; i < 4; i++) begin
        dir    = rng.below(2);
        number = rng.below(NUM_CHECKERS);
        bounds.lower = 16'(rng.next32());
        bounds.upper = 16'(rng.next32());
        regs.write_reg(reg_addr(dir == 0 ? "SRC_SHADOW" : "DST_SHADOW", number), macl_regs_bounds(
                       int'(bounds.lower), int'(bounds.upper)), RESP_OKAY,
                       macl_upd_order_e'(rng.below(4)));
        regs.shadow[dir][number] = bounds;
        regs.tl.set_shadow(dir, number, bounds);
      end
      cycles(200 + rng.below(200));

      // active bounds are those of the commit, shadows the later writes
      state = regs.tl.last();
      for (int d = 0; d < 2; d++) begin
        for (int k = 0; k < NUM_CHECKERS; k++) begin
          regs.read_named(d == 0 ? "SRC_ACTIVE" : "DST_ACTIVE", value, k);
          check(value == macl_model_active_bounds(state, d, k), $sformatf(
                "%s_ACTIVE%0d reads %h, expected %h",
                d == 0 ? "SRC" : "DST",
                k,
                value,
                macl_model_active_bounds(
                    state, d, k
                )
                ));
          regs.read_named(d == 0 ? "SRC_SHADOW" : "DST_SHADOW", value, k);
          check(value == macl_model_shadow_bounds(state, d, k), $sformatf(
                "%s_SHADOW%0d reads %h", d == 0 ? "SRC" : "DST", k, value));
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Two Read rule doorbells back to back
  // --------------------------------------------------------------------------
  task automatic test_read_twice();
    macl_upd_db_t        db;
    int                  first;
    int                  second;
    int                  state;
    longint              at_edge;
    bit           [31:0] value;

    setup_full(MODE_IPV4, MODE_IPV6);
    traffic(60, 40);
    for (int n = 0; n < 6; n++) begin
      do first = random_usable(); while (!env.rs.rule.exists(first) && rng.chance(90));
      second = random_usable();
      regs.doorbell(OP_READ_RULE, first, 0, 0, db);
      check(db.resp == RESP_OKAY, "first Read rule refused");
      regs.doorbell(OP_READ_RULE, second, 0, 0, db);
      check(db.resp == RESP_SLVERR && db.code == int'(ERR_READBACK_BUSY), $sformatf(
            "second Read rule: resp %0d code %0d, expected READBACK_BUSY", db.resp, db.code));
      regs.read_named("ERROR", value);
      check(reg_field("ERROR.READBACK_BUSY", value) == 1, "ERROR.READBACK_BUSY not set");
      regs.write_named("ERROR", value);

      if (n % 2 == 1) begin
        // RELEASE while BUSY has no effect
        regs.write_named("RB_CTRL", reg_place("RB_CTRL.RELEASE", 1));
      end
      regs.wait_readback(state, at_edge);
      check(state == int'(RB_DONE), $sformatf("readback of %0d ended in state %0d", first, state));
      regs.doorbell(OP_READ_RULE, second, 0, 0, db);
      check(db.resp == RESP_SLVERR && db.code == int'(ERR_READBACK_BUSY),
            "Read rule accepted in state DONE");
      regs.check_readback(4 + rng.below(12));
      regs.check_readback(rng.below(20));
      regs.release_readback();
    end
  endtask

  // --------------------------------------------------------------------------
  // One bank IPv4 -> IPv6 -> IPv4 while the other keeps serving
  // --------------------------------------------------------------------------
  task automatic test_bank_switch();
    macl_upd_db_t     db;
    macl_upd_status_t st;
    macl_rule_t       r;
    int               index;
    int               bank;

    setup_full(MODE_IPV4, MODE_IPV4);
    bank = rng.below(2);
    traffic(100, 40);
    focus_percent = 50;
    cycles(200);
    for (int step = 0; step < 2; step++) begin
      macl_mode_e mode;

      mode = (step == 0) ? MODE_IPV6 : MODE_IPV4;
      focus.clear();
      for (int i = 0; i < 4; i++) focus.add_index(random_index(bank, 1));
      regs.set_bank_mode(bank, mode, db);
      check(db.resp == RESP_OKAY, "Set bank mode refused");
      regs.read_status(st);
      check(st.bank_mode[bank] == mode, $sformatf(
            "STATUS bank %0d mode %0d after Set bank mode", bank, st.bank_mode[bank]));
      check(st.bank_mode[!bank] == MODE_IPV4, "other bank changed mode");
      cycles(300);
      for (int i = 0; i < 8; i++) begin
        index = random_index(bank, i < 4);
        r = (i == 7) ? env.rgen.match_all() : env.rgen.gen_rule(mode);
        focus.add(r, mode);
        regs.write_rule(index, r, db);
        cycles(rng.below(100));
      end
      cycles(1500);
    end
    $display("[%s] bank %0d switched IPv4 -> IPv6 -> IPv4 under traffic", test_name, bank);
  endtask

  // --------------------------------------------------------------------------
  // Every doorbell and access error
  // --------------------------------------------------------------------------
  task automatic expect_code(macl_upd_db_t db, int code, string what, bit check_irq = 1);
    bit [31:0] value;

    check(db.resp == RESP_SLVERR && db.code == code, $sformatf(
          "%s: resp %0d code %0d, expected SLVERR code %0d", what, db.resp, db.code, code));
    regs.read_named("ERROR", value);
    check_eq({what, ": ERROR bit of the code"}, value & macl_regs_error_bit(code),
             macl_regs_error_bit(code));
    if (check_irq) begin
      regs.read_named("IRQ_STATUS", value);
      check_eq({what, ": IRQ_STATUS.CMD_ERROR"}, reg_field("IRQ.CMD_ERROR", value), 1);
    end
    regs.write_named("ERROR", macl_regs_error_bit(code));
    regs.read_named("ERROR", value);
    check_eq({what, ": ERROR bit after W1C"}, value & macl_regs_error_bit(code), 0);
    regs.write_named("IRQ_STATUS", reg_place("IRQ.CMD_ERROR", 1));
  endtask

  task automatic test_errors();
    macl_upd_db_t            db;
    macl_upd_status_t        st;
    macl_rule_t              r;
    bit               [31:0] value;
    bit               [31:0] old_value;
    int                      bad;
    int                      state;
    longint                  at_edge;
    int                      bad_ops   [5];
    int                      rule_ops  [4];
    macl_upd_db_t            full_db   [4];

    bad_ops  = '{0, 7, 8, 12, 15};
    rule_ops = '{OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION, OP_READ_RULE};
    setup_full(MODE_IPV4, MODE_IPV6, 50);
    bad = index_of(1, 1, rng.below(RulesPerModule));

    // bad opcode, every channel order
    foreach (bad_ops[i]) begin
      int op = bad_ops[i];

      regs.doorbell(op, rng.below(4096), rng.below(2), rng.below(2), db, macl_upd_order_e'(i % 4));
      expect_code(db, ERR_BAD_OPCODE, $sformatf("opcode %0d", op));
    end
    regs.doorbell(9, bad, 1, 1, db, ORDER_W_FIRST);
    expect_code(db, ERR_BAD_OPCODE, "bad opcode with a bad index");

    // bad index: module 1 of the IPv6 bank
    foreach (rule_ops[i]) begin
      int op = rule_ops[i];

      regs.doorbell(op, bad, 0, 0, db, macl_upd_order_e'(i % 4));
      expect_code(db, ERR_BAD_INDEX, $sformatf("opcode %0d on index %0d", op, bad));
    end
    regs.read_status(st);
    check_eq("QUEUE_LEVEL after refused doorbells", st.queue_level, 0);
    check_eq("RB_STATE after refused doorbells", st.rb_state, RB_IDLE);
    regs.doorbell(OP_COMMIT_CHECKERS, bad, 1, 1, db, ORDER_AW_FIRST);
    check(db.resp == RESP_OKAY, "Commit checkers with an index refused");

    // queue full under saturating keys, then BAD_INDEX before QUEUE_FULL.
    // One staged rule serves all four writes, so the doorbells come well
    // inside one write-back.
    traffic(100, 40);
    cycles(50);
    r = env.rgen.gen_rule(MODE_IPV4);
    regs.stage_rule(r);
    for (int i = 0; i < int'(QUEUE_DEPTH); i++) begin
      int index = random_index(0);

      regs.doorbell(OP_WRITE_RULE, index, 0, 0, db, macl_upd_order_e'(i % 4));
      check(db.resp == RESP_OKAY, "Write rule refused before the queue was full");
      regs.note_command(OP_WRITE_RULE, index, 0, 0, r);
    end
    regs.doorbell(OP_DELETE_RULE, random_index(0), 0, 0, full_db[0], ORDER_W_FIRST);
    regs.doorbell(OP_WRITE_ACTION, random_index(0), 0, 0, full_db[1], ORDER_AW_FIRST);
    regs.doorbell(OP_SET_BANK_MODE, 0, 0, 1, full_db[2]);
    regs.doorbell(OP_WRITE_RULE, bad, 0, 0, full_db[3]);
    regs.read_status(st);
    check_eq("QUEUE_LEVEL with four commands queued", st.queue_level, QUEUE_DEPTH);
    regs.doorbell(OP_COMMIT_CHECKERS, 0, 0, 0, db);
    check(db.resp == RESP_OKAY, "Commit checkers refused with the queue full");
    regs.read_named("ERROR_CODE", value);
    check_eq("ERROR_CODE after the last refusal", reg_field("ERROR_CODE.CODE", value),
             ERR_BAD_INDEX);
    for (int i = 0; i < 3; i++) begin
      check(full_db[i].resp == RESP_SLVERR && full_db[i].code == int'(ERR_QUEUE_FULL), $sformatf(
            "queue command %0d with the queue full: resp %0d code %0d",
            i,
            full_db[i].resp,
            full_db[i].code
            ));
    end
    expect_code(full_db[3], ERR_BAD_INDEX, "bad index with the queue full");
    expect_code(full_db[0], ERR_QUEUE_FULL, "queue command with the queue full", 0);

    // readback busy, then BAD_INDEX before READBACK_BUSY
    regs.doorbell(OP_READ_RULE, random_index(0), 0, 0, db);
    check(db.resp == RESP_OKAY, "Read rule refused with an idle readback");
    regs.doorbell(OP_READ_RULE, random_index(1), 0, 0, db, ORDER_W_FIRST);
    expect_code(db, ERR_READBACK_BUSY, "Read rule while busy");
    regs.doorbell(OP_READ_RULE, bad, 0, 0, db, ORDER_AW_FIRST);
    expect_code(db, ERR_BAD_INDEX, "bad index while the readback is busy");
    traffic(50, 40);
    regs.wait_readback(state, at_edge);
    check(state == int'(RB_DONE), $sformatf("readback ended in state %0d", state));
    regs.check_readback();
    regs.release_readback();
    regs.wait_queue_empty();

    // writes in both channel orders, good and bad
    for (int i = 0; i < 8; i++) begin
      macl_upd_order_e order = (i % 2 == 0) ? ORDER_AW_FIRST : ORDER_W_FIRST;

      regs.read_reg(staging_addr(STG_ACTION), old_value);
      value = rng.next32();
      regs.write_reg(staging_addr(STG_ACTION), value, RESP_OKAY, order);
      regs.staging[STG_ACTION] = value;
      env.axi.staging_cache[STG_ACTION] = value;
      regs.tl.set_staging(STG_ACTION, value);
      regs.read_reg(staging_addr(STG_ACTION), old_value);
      check(old_value == value, "staging write lost in channel order test");
      regs.write_reg(reg_addr("RB_STATUS"), rng.next32(), RESP_SLVERR, order);
      regs.write_reg(12'h3F0, rng.next32(), RESP_SLVERR, order);
      regs.write_reg(reg_addr("SRC_VALUE", 0) + 12'h2, rng.next32(), RESP_SLVERR, order);
      regs.read_reg(12'h3F0, value, RESP_SLVERR, 6);
      check(value == 0, "unmapped read returned data");
      begin
        int         index = random_usable();
        macl_rule_t action_only;

        action_only        = '0;
        action_only.action = regs.staging[STG_ACTION];
        regs.doorbell(OP_WRITE_ACTION, index, 0, 0, db, order);
        check(db.resp == RESP_OKAY || db.code == int'(ERR_QUEUE_FULL),
              "Write action refused in channel order test");
        if (db.resp == RESP_OKAY) regs.note_command(OP_WRITE_ACTION, index, 0, 0, action_only);
      end
      regs.doorbell(13, 0, 0, 0, db, order);
      expect_code(db, ERR_BAD_OPCODE, "bad opcode in channel order test");
    end

    // accesses that are no doorbell leave ERROR and CMD_ERROR alone
    regs.write_named("ERROR", reg_const("ERROR_ALL"));
    regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
    regs.write_reg(reg_addr("ID"), 0, RESP_SLVERR);
    regs.write_reg(12'h400, 0, RESP_SLVERR);
    regs.read_named("ERROR", value);
    check(value == 0, "ERROR set by an access that was no doorbell");
    regs.read_named("IRQ_STATUS", value);
    check(reg_field("IRQ.CMD_ERROR", value) == 0,
          "CMD_ERROR set by an access that was no doorbell");
    // BAD_INDEX follows the mode after all committed commands, queued or not
    traffic(100, 40);
    for (int n = 0; n < 2; n++) begin
      int row = rng.below(RulesPerModule);

      regs.set_bank_mode(0, MODE_IPV6, db);
      regs.doorbell(OP_WRITE_RULE, index_of(0, 1, row), 0, 0, db, ORDER_TOGETHER);
      expect_code(db, ERR_BAD_INDEX, "Write rule to module 1 behind a queued Set bank mode");
      regs.doorbell(OP_READ_RULE, index_of(0, 1, row), 0, 0, db);
      expect_code(db, ERR_BAD_INDEX, "Read rule of module 1 behind a queued Set bank mode");
      regs.set_bank_mode(0, MODE_IPV4, db);
      r = env.rgen.gen_rule(MODE_IPV4);
      regs.stage_rule(r);
      regs.doorbell(OP_WRITE_RULE, index_of(0, 1, row), 0, 0, db);
      check(db.resp == RESP_OKAY || db.code == int'(ERR_QUEUE_FULL),
            "Write rule to module 1 refused after the bank went back to IPv4");
      if (db.resp == RESP_OKAY) regs.note_command(OP_WRITE_RULE, index_of(0, 1, row), 0, 0, r);
    end

    regs.wait_idle();
    $display("[%s] refusals: %0d QUEUE_FULL, %0d READBACK_BUSY, %0d BAD_INDEX, %0d BAD_OPCODE",
             test_name, regs.refusals(ERR_QUEUE_FULL), regs.refusals(ERR_READBACK_BUSY),
             regs.refusals(ERR_BAD_INDEX), regs.refusals(ERR_BAD_OPCODE));
  endtask

  // --------------------------------------------------------------------------
  // Readback of every field in both modes
  // --------------------------------------------------------------------------
  task automatic read_and_check(int index);
    int state;

    regs.read_rule(index, state, 1, rng.below(6));
    check(state == int'(RB_DONE), $sformatf("readback of %0d ended in state %0d", index, state));
  endtask

  task automatic test_readback_fields();
    macl_upd_db_t db;
    macl_rule_t   r;
    int           index;
    int           fresh   [$];
    int           deleted;

    regs.set_bank_mode(1, MODE_IPV6, db);
    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    traffic(30, 50);

    // never written since reset
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      index = random_index(bank);
      fresh.push_back(index);
      read_and_check(index);
    end

    // directed field patterns
    for (int n = 0; n < 16; n++) begin
      macl_mode_e mode;

      index = random_index(n % 2);
      while (index inside {fresh}) index = random_index(n % 2);
      mode = env.rs.type_of(index);
      r = env.rgen.gen_rule(mode);
      case (n / 2)
        0: begin
          r.src_value = rng.bits128();
          r.dst_value = rng.bits128();
          r.src_mask = '1;
          r.dst_mask = '1;
          r.sport_mask = '1;
          r.dport_mask = '1;
          r.proto_mask = '1;
          r.sport_use_checker = 0;
          r.dport_use_checker = 0;
        end
        1: begin
          r.sport_use_checker = 1;
          r.dport_use_checker = 1;
          r.sport_checker = 4'd15;
          r.dport_checker = 4'd0;
        end
        2: begin
          r = env.rgen.match_all();
        end
        3: begin
          r.src_value = rng.bits128();
          r.src_mask = rng.bits128();
          r.dst_value = rng.bits128();
          r.dst_mask = rng.bits128();
          r.sport_value = 16'(rng.next32());
          r.sport_mask = 16'(rng.next32());
          r.dport_value = 16'(rng.next32());
          r.dport_mask = 16'(rng.next32());
          r.proto_value = 8'(rng.next32());
          r.proto_mask = 8'(rng.next32());
          r.sport_use_checker = 0;
          r.dport_use_checker = 0;
        end
        4: begin
          r.sport_use_checker = 1;
          r.sport_checker = 4'(rng.next32());
          r.dport_use_checker = 0;
          r.dport_value = 16'hFFFF;
          r.dport_mask = 16'hFFFF;
        end
        5: begin
          r.src_mask = prefix_mask(mode == MODE_IPV6 ? ADDR_W : V4_ADDR_W, 1);
          r.dst_mask = prefix_mask(mode == MODE_IPV6 ? ADDR_W : V4_ADDR_W,
                                   mode == MODE_IPV6 ? ADDR_W - 1 : V4_ADDR_W - 1);
          r.action = '1;
        end
        default: ;
      endcase
      if (n == 3) index = index_of(0, 1, RulesPerModule - 1);
      regs.write_rule(index, r, db);
      read_and_check(index);
    end

    // random rules, then a delete and a Write action
    for (int n = 0; n < 8; n++) begin
      index = random_usable();
      r = env.rgen.gen_rule(env.rs.type_of(index));
      regs.write_rule(index, r, db);
      if (n % 3 == 1) regs.write_action(index, rng.next32(), db);
      if (n % 3 == 2) begin
        regs.delete_rule(index, db);
        deleted = index;
      end
      read_and_check(index);
    end
    read_and_check(deleted);

    // a rule of a bank after Set bank mode
    index = random_index(0);
    regs.write_rule(index, env.rgen.gen_rule(env.rs.type_of(index)), db);
    regs.set_bank_mode(0, MODE_IPV4, db);
    read_and_check(index);
    regs.wait_idle();
  endtask

  // --------------------------------------------------------------------------
  // Delete rule then Write action, Write rule then Write action, same index
  // --------------------------------------------------------------------------
  task automatic test_delete_action();
    macl_upd_db_t        db;
    macl_rule_t          r;
    int                  x;
    int                  y;
    int                  z;
    bit           [31:0] action;
    longint              hits_y;

    setup_full(MODE_IPV4, MODE_IPV6);
    traffic(100, 50);
    focus_percent = 60;
    cycles(100);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      x = bank * int'(BankRules) + 1 + int'(rng.below(4));
      y = bank * int'(BankRules);
      focus.clear();
      focus.add_index(x);
      focus.add_index(y);

      // other commands queued ahead
      for (int i = 0; i < 2; i++) begin
        int other = far_index(!bank);

        r = env.rgen.gen_rule(env.rs.type_of(other));
        regs.write_rule(other, r, db);
      end

      // Delete rule x then Write action x
      regs.delete_rule(x, db);
      check(db.resp == RESP_OKAY, "Delete rule refused");
      usb.forbid_from[x] = db.b_edge;
      regs.write_action(x, rng.next32(), db);

      // Write rule y then Write action y, with more queued behind. The rule
      // matches ports by value, so an empty checker range cannot hide it.
      r = env.rgen.gen_rule(env.rs.type_of(y));
      r.sport_use_checker = 0;
      r.dport_use_checker = 0;
      focus.add(r, env.rs.type_of(y));
      regs.write_rule(y, r, db);
      action = rng.next32();
      regs.write_action(y, action, db);
      check(db.resp == RESP_OKAY, "Write action refused");
      usb.action_from[y] = db.b_edge;
      usb.action_need[y] = action;
      r.action = action;
      focus.add(r, env.rs.type_of(y));
      begin
        int other = far_index(!bank);

        regs.write_rule(other, env.rgen.gen_rule(env.rs.type_of(other)), db);
      end

      // two Write rules of z, then Delete rule and Write rule of z
      z = bank * int'(BankRules) + 8 + int'(rng.below(8));
      focus.add_index(z);
      for (int i = 0; i < 3; i++) begin
        r = env.rgen.gen_rule(env.rs.type_of(z));
        focus.add(r, env.rs.type_of(z));
        if (i == 2) regs.delete_rule(z, db);
        regs.write_rule(z, r, db);
      end
      hits_y = usb.directed_checked;
      regs.wait_queue_empty(4000);
      cycles(1500);
      $display("[%s] bank %0d: %0d results hit index %0d with the new action", test_name, bank,
               usb.directed_checked - hits_y, y);
      check(usb.directed_checked - hits_y >= 50, "new rule rarely hit after Write action");
    end
  endtask

  // --------------------------------------------------------------------------
  // Read rule, Set bank mode, Write rule in the same bank
  // --------------------------------------------------------------------------
  task automatic test_read_mode_write();
    macl_upd_db_t db;
    macl_rule_t   r;
    int           row;
    int           index;
    int           state;
    int           bank;
    longint       at_edge;
    int           done_count;
    int           superseded_count;

    setup_full(MODE_IPV4, MODE_IPV4);
    traffic(100, 40);
    focus_percent = 30;
    done_count = 0;
    superseded_count = 0;
    for (int n = 0; n < 4; n++) begin
      macl_mode_e mode;

      bank = n % NUM_BANKS;
      row  = rng.below(RulesPerModule);
      if (env.rs.mode[bank] == MODE_IPV4) index = index_of(bank, 1, row);
      else index = index_of(bank, 0, row);
      if (!env.rs.rule.exists(index)) begin
        r = env.rgen.gen_rule(env.rs.type_of(index));
        regs.write_rule(index, r, db);
        regs.wait_queue_empty();
      end

      // Read rule, Set bank mode, Write rule of the same row
      mode = (n < 2) ? macl_mode_e'(!env.rs.mode[bank]) : env.rs.mode[bank];
      regs.doorbell(OP_READ_RULE, index, 0, 0, db);
      check(db.resp == RESP_OKAY, "Read rule refused");
      regs.set_bank_mode(bank, mode, db);
      r = env.rgen.gen_rule(mode);
      focus.add(r, mode);
      regs.write_rule(index_of(bank, 0, row), r, db);
      regs.wait_readback(state, at_edge);
      if (state == int'(RB_DONE)) begin
        done_count++;
        regs.check_readback(rng.below(4));
      end else begin
        superseded_count++;
        check(state == int'(RB_SUPERSEDED), $sformatf("readback ended in state %0d", state));
      end
      regs.release_readback();

      // Read rule just after Set bank mode never sees a flushed rule valid
      index = random_index(!bank);
      if (!env.rs.rule.exists(index)) begin
        regs.write_rule(index, env.rgen.gen_rule(env.rs.type_of(index)), db);
        regs.wait_queue_empty();
      end
      regs.set_bank_mode(!bank, macl_mode_e'(rng.below(2)), db);
      if (!env.rs.usable(index)) index = index - int'(RulesPerModule);
      regs.doorbell(OP_READ_RULE, index, 0, 0, db);
      check(db.resp == RESP_OKAY, "Read rule after Set bank mode refused");
      check(regs.rb_flags[0] == 0, "model holds a rule of a flushed bank");
      regs.wait_readback(state, at_edge);
      check(state == int'(RB_DONE), $sformatf(
            "readback after Set bank mode ended in state %0d", state));
      regs.check_readback();
      regs.release_readback();
      for (int i = 0; i < 3; i++) begin
        index = random_index(!bank, 1);
        r = env.rgen.gen_rule(env.rs.type_of(index));
        focus.add(r, env.rs.type_of(index));
        regs.write_rule(index, r, db);
      end
    end
    $display("[%s] Read rule, Set bank mode, Write rule: %0d readbacks intact, %0d superseded",
             test_name, done_count, superseded_count);
  endtask

  // --------------------------------------------------------------------------
  // Read rule superseded by a Write rule of the same bank and row
  // --------------------------------------------------------------------------
  task automatic test_read_supersede();
    macl_upd_db_t        db;
    macl_rule_t          r;
    int                  index;
    int                  state;
    int                  writes;
    longint              at_edge;
    longint              drops   [$];
    longint              start;
    bit           [31:0] value;

    setup_full(MODE_IPV4, MODE_IPV4);
    traffic(100, 0);
    focus_percent = 40;
    cycles(100);
    regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
    for (int n = 0; n < 2; n++) begin
      do index = random_index(n); while (!env.rs.rule.exists(index));
      regs.clear_stats();
      regs.doorbell(OP_READ_RULE, index, 0, 0, db);
      check(db.resp == RESP_OKAY, "Read rule refused");

      // same bank and row, the other module on the second pass
      r = env.rgen.gen_rule(MODE_IPV4);
      focus.add(r, MODE_IPV4);
      regs.write_rule(n == 0 ? index : index ^ int'(RulesPerModule), r, db);
      check(db.resp == RESP_OKAY, "superseding Write rule refused");
      start  = db.w_edge;

      // keep the queue full for a while
      writes = 0;
      while (longint'(tb_if.cycle) - start < 1800) begin
        int other = random_usable();

        r = env.rgen.gen_rule(env.rs.type_of(other));
        regs.write_rule(other, r, db);
        writes++;
      end
      regs.wait_readback(state, at_edge);
      check(state == int'(RB_SUPERSEDED), $sformatf(
            "readback ended in state %0d, expected SUPERSEDED", state));
      regs.read_named("IRQ_STATUS", value);
      check(reg_field("IRQ.RB_DONE", value) == 1, "RB_DONE not set by SUPERSEDED");
      regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
      track_queue(drops, 3000);
      $display(
          "[%s] MEASURED pass %0d: %0d Write rules accepted in %0d cycles (%.1f cycles per rule), longest refusal %0d cycles, W to B %0d..%0d cycles",
          test_name, n, writes, drops[drops.size()-1] - start,
          real'(drops[drops.size()-1] - start) / real'(writes + 1), regs.longest_refusal,
          regs.commit_min, regs.commit_max);
      check(regs.longest_refusal <= WriteTarget,
            "a doorbell was refused for longer than one write-back");
      check(writes >= 5, "queue did not drain behind a superseded readback");
      regs.release_readback();

      // a retry now completes
      regs.read_rule(index, state);
      check(state == int'(RB_DONE), $sformatf("retried readback ended in state %0d", state));
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-update and mid-readback, access right after reset
  // --------------------------------------------------------------------------
  task automatic first_cycle_access(bit queue_idle);
    bit               [31:0] value;
    bit               [ 1:0] resp;
    longint                  release_edge;
    macl_upd_status_t        st;

    release_reset();
    release_edge = longint'(tb_if.cycle);
    reset_release_edge = release_edge;
    accept_watch_from = release_edge;
    check(tb_if.key_valid_i === 1'b1, "no key offered in the first cycle after reset");
    regs.read_paced(reg_addr("ID"), 0, 0, value, resp);
    check(resp == RESP_OKAY && value == reg_const("ID_VALUE"), $sformatf(
          "ID read in the first cycle after reset: resp %0d data %h", resp, value));

    // the block leaves reset two edges after rst_ni rises
    $display("[%s] MEASURED AR handshake %0d edges after the first edge out of reset", test_name,
             regs.last_ar_edge - release_edge);
    check(regs.last_ar_edge >= release_edge + 2, "AR accepted while the block was in reset");

    // the last edge at which STATUS still showed initialization running
    init_running_edge = release_edge;
    do begin
      regs.read_paced(reg_addr("STATUS"), 0, 0, value, resp);
      if (reg_field("STATUS.INIT_DONE", value) == 0) init_running_edge = regs.last_ar_edge;
    end while (reg_field(
        "STATUS.INIT_DONE", value
    ) == 0 && tb_if.cycle < release_edge + 2000);
    $display("[%s] MEASURED INIT_DONE read 0 up to %0d and 1 at %0d edges after release",
             test_name, init_running_edge - release_edge, regs.last_ar_edge - release_edge);
    regs.read_status(st);
    if (queue_idle) check_eq("QUEUE_LEVEL after reset", st.queue_level, 0);
    check(
        st.rb_state == int'(RB_IDLE) && st.bank_mode[0] == MODE_IPV4 &&
          st.bank_mode[1] == MODE_IPV4,
        $sformatf("STATUS %h after reset", st.raw));
    regs.read_named("RB_STATUS", value);
    check(value == reg_const("RB_STATUS_RESET"), $sformatf("RB_STATUS %h after reset", value));
    regs.read_named("DEFAULT_ACTION", value);
    check(value == 0, "DEFAULT_ACTION not reset");
    regs.read_named("SRC_ACTIVE", value, rng.below(16));
    check(value == 0, "active bounds not reset");
    while (accept_watch_from >= 0 && longint'(tb_if.cycle) - release_edge < 2000) cycles(1);
    check(accept_watch_from < 0, "no key accepted after reset");
    $display("[%s] MEASURED first key accepted %0d cycles after the first edge out of reset",
             test_name, first_accept_edge - release_edge);
  endtask

  task automatic test_reset_mid();
    macl_upd_db_t            db;
    macl_rule_t              r;
    int                      index;
    int                      state;
    bit               [31:0] value;
    macl_upd_status_t        st;
    longint                  hits_before;
    int                      written     [$];

    setup_full(MODE_IPV4, MODE_IPV6);
    traffic(100, 40);
    focus_percent = 40;
    cycles(100);

    // reset in mid-update, queue full
    for (int i = 0; i < int'(QUEUE_DEPTH); i++) begin
      index = random_usable();
      r = env.rgen.gen_rule(env.rs.type_of(index));
      focus.add(r, env.rs.type_of(index));
      regs.write_rule(index, r, db);
    end
    cycles(100 + rng.below(200));
    regs.read_status(st);
    check(st.queue_level > 0, "queue empty before reset");
    check(usb.outstanding() > 0, "no key in flight at reset");
    assert_reset(2 + rng.below(5));
    hits_before = usb.hits;
    first_cycle_access(1);
    check(usb.hits == hits_before, "a rule matched after reset");

    // rules again, a doorbell right after a reset, then reset in mid-readback
    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    for (int i = 0; i < 6; i++) begin
      index = random_index(0, i < 3);
      r = env.rgen.gen_rule(MODE_IPV4);
      focus.add(r, MODE_IPV4);
      regs.write_rule(index, r, db);
      written.push_back(index);
    end
    regs.wait_queue_empty();
    cycles(300);
    regs.doorbell(OP_READ_RULE, index, 0, 0, db);
    check(db.resp == RESP_OKAY, "Read rule refused");
    cycles(200 + rng.below(200));
    regs.read_named("RB_STATUS", value);
    check(reg_field("RB_STATUS.STATE", value) == RB_BUSY, "readback not busy at reset");
    assert_reset(2 + rng.below(5));
    usb.check_b_latency = 0;
    fork
      first_cycle_access(0);
      begin
        // a doorbell taken before initialization ends
        #0.5;
        regs.doorbell(OP_WRITE_RULE, index, 0, 0, db, ORDER_TOGETHER);
        check(db.resp == RESP_OKAY, "Write rule right after reset refused");
        regs.note_command(OP_WRITE_RULE, index, 0, 0, '0);
        $display(
            "[%s] MEASURED doorbell in the first cycle after reset: W %0d, B %0d edges after release",
            test_name, db.w_edge - reset_release_edge, db.b_edge - reset_release_edge);
        check(db.w_edge >= reset_release_edge + 2, "W accepted while the block was in reset");
      end
    join
    check(db.b_edge > init_running_edge, $sformatf(
          "B of a doorbell at edge %0d, before initialization ended (INIT_DONE 0 at edge %0d)",
          db.b_edge,
          init_running_edge
          ));
    usb.check_b_latency = 1;
    regs.read_rule(index, state);
    check(state == int'(RB_DONE), "readback after reset did not complete");
    check(regs.rb_flags[0] == 1, "model lost the rule written after reset");
    foreach (written[i]) begin
      if (written[i] == index) continue;
      regs.read_rule(written[i], state);
      check_eq("readback state", state, RB_DONE);
      check_eq("model valid bit of a rule written before reset", regs.rb_flags[0], 0);
      break;
    end
    regs.wait_idle();
    cycles(300);
  endtask

  // --------------------------------------------------------------------------
  // Key intake resumes once INIT_DONE reads 1 after a reset
  // --------------------------------------------------------------------------
  task automatic test_reset_ready();
    bit     [31:0] value;
    bit     [ 1:0] resp;
    longint        release_edge;
    longint        known_edge;
    longint        first_accept;
    longint        worst;

    traffic(100, 30);
    cycles(200);
    worst = 0;
    for (int n = 0; n < 3; n++) begin
      assert_reset(2 + rng.below(5));
      release_reset();
      release_edge = longint'(tb_if.cycle);
      accept_watch_from = release_edge;
      do begin
        regs.read_paced(reg_addr("STATUS"), 0, 0, value, resp);
      end while (reg_field(
          "STATUS.INIT_DONE", value
      ) == 0 && tb_if.cycle < release_edge + 2000);
      known_edge = longint'(tb_if.cycle) - 1;
      while (accept_watch_from >= 0 && longint'(tb_if.cycle) - release_edge < 2000) cycles(1);
      check(accept_watch_from < 0, "no key accepted after reset");
      first_accept = first_accept_edge;
      $display(
          "[%s] MEASURED reset %0d: INIT_DONE read 1 at edge %0d, first key accepted at edge %0d after release",
          test_name, n, known_edge - release_edge, first_accept - release_edge);
      if (first_accept - known_edge > worst) worst = first_accept - known_edge;
      cycles(300);
    end

    // keys are offered throughout, INTAKE_EN is 1, credits are free and the
    // engine has no work, so key_ready_o must be high once INIT_DONE is 1
    check(worst <= 3, $sformatf("key_ready_o low %0d cycles after INIT_DONE read 1", worst));
  endtask

  // --------------------------------------------------------------------------
  // Interrupt status, enable and irq_o
  // --------------------------------------------------------------------------
  task automatic expect_irq(bit level, string what);
    cycles(2);
    check(tb_if.irq_o === level, $sformatf("%s: irq_o %b, expected %b", what, tb_if.irq_o, level));
  endtask

  task automatic irq_status(output bit [31:0] value);
    regs.read_named("IRQ_STATUS", value);
  endtask

  task automatic test_irq();
    macl_upd_db_t        db;
    macl_rule_t          r;
    bit           [31:0] value;
    int                  state;
    int                  index;
    bit           [31:0] bit_of  [3];
    string               name_of [3];
    longint              at_edge;

    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    traffic(50, 30);
    bit_of[0] = reg_place("IRQ.RB_DONE", 1);
    bit_of[1] = reg_place("IRQ.CMD_ERROR", 1);
    bit_of[2] = reg_place("IRQ.QUEUE_EMPTY", 1);
    name_of   = '{"RB_DONE", "CMD_ERROR", "QUEUE_EMPTY"};
    regs.wait_idle();
    regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
    irq_status(value);
    check(value == 0, $sformatf("IRQ_STATUS %h after clearing", value));
    expect_irq(0, "nothing pending");

    for (int n = 0; n < 3; n++) begin
      // raise one status bit with its enable off
      case (n)
        0: begin
          index = random_index(0);
          regs.write_rule(index, env.rgen.gen_rule(MODE_IPV4), db);
          regs.wait_queue_empty();
          regs.write_named("IRQ_STATUS", bit_of[2]);
          regs.read_rule(index, state, 0);
          check(state == int'(RB_DONE), "readback did not finish");
        end
        1: begin
          regs.doorbell(14, 0, 0, 0, db);
          check(db.resp == RESP_SLVERR, "bad opcode accepted");
        end
        default: begin
          index = random_index(0);
          r = env.rgen.gen_rule(MODE_IPV4);
          regs.write_rule(index, r, db);
          regs.wait_queue_empty();
        end
      endcase
      cycles(4);
      irq_status(value);
      check((value & bit_of[n]) != 0, $sformatf("IRQ_STATUS.%s not set (%h)", name_of[n], value));
      regs.write_named("IRQ_ENABLE", reg_const("IRQ_ALL") & ~bit_of[n]);
      value &= reg_const("IRQ_ALL") & ~bit_of[n];
      expect_irq(value != 0, $sformatf("%s pending, disabled", name_of[n]));
      regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL") & ~bit_of[n]);
      expect_irq(0, $sformatf("only %s pending, disabled", name_of[n]));

      // enable: irq_o rises
      regs.write_named("IRQ_ENABLE", bit_of[n]);
      expect_irq(1, $sformatf("%s pending and enabled", name_of[n]));

      // W1C with the bit clear leaves it, strobes off leave it
      regs.write_named("IRQ_STATUS", ~bit_of[n]);
      expect_irq(1, $sformatf("%s after writing 0 to it", name_of[n]));
      regs.write_reg(reg_addr("IRQ_STATUS"), '1, RESP_OKAY, ORDER_RANDOM, 4'b0000);
      expect_irq(1, $sformatf("%s after a write with no strobes", name_of[n]));
      irq_status(value);
      check((value & bit_of[n]) != 0, $sformatf("IRQ_STATUS.%s cleared by a write of 0", name_of[n]
            ));

      // disable and enable again
      regs.write_named("IRQ_ENABLE", 0);
      expect_irq(0, $sformatf("%s disabled", name_of[n]));
      regs.write_named("IRQ_ENABLE", bit_of[n]);
      expect_irq(1, $sformatf("%s enabled again", name_of[n]));

      // W1C clears it and irq_o falls
      regs.write_named("IRQ_STATUS", bit_of[n]);
      expect_irq(0, $sformatf("%s cleared", name_of[n]));
      irq_status(value);
      check((value & bit_of[n]) == 0, $sformatf("IRQ_STATUS.%s not cleared", name_of[n]));
      if (n == 0) regs.release_readback();
      regs.write_named("IRQ_ENABLE", 0);
      regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
    end

    // all enabled: each event raises irq_o by itself
    regs.write_named("IRQ_ENABLE", reg_const("IRQ_ALL"));
    expect_irq(0, "all enabled, none pending");
    regs.doorbell(OP_READ_RULE, index_of(0, 1, 0), 0, 0, db);
    check(db.resp == RESP_OKAY, "Read rule refused");
    regs.wait_readback(state, at_edge);
    expect_irq(1, "readback done with all enabled");
    regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
    expect_irq(0, "cleared with all enabled");
    regs.release_readback();
    regs.write_named("IRQ_ENABLE", 0);
  endtask

  // --------------------------------------------------------------------------
  // Default action written under traffic
  // --------------------------------------------------------------------------
  // Key of the given type that misses every rule of the newest state
  task automatic miss_key(macl_mode_e ktype, output macl_key_item_t item);
    macl_key_t   key;
    int          index;
    int unsigned action;

    for (int tries = 0; tries < 200; tries++) begin
      item      = env.kgen.random_key(ktype);
      key       = item.data;
      key.proto = 8'(18 + rng.below(200));
      item.data = key;
      if (macl_model_lookup(env.tl.last(), item.data, int'(ktype), index, action) == 0) return;
    end
    fail("no key found that misses every rule");
  endtask

  task automatic test_default_action();
    macl_timeline          spare_tl;
    macl_scoreboard        spare;
    macl_key_item_t        item;
    bit             [31:0] current;
    bit             [31:0] previous;
    bit             [31:0] value;
    bit             [ 3:0] strb;
    int                    writes;
    longint                accepted_last;

    // every rule names its protocol, so keys of other protocols miss
    setup_full(MODE_IPV4, MODE_IPV6, 60, 1);
    regs.read_named("DEFAULT_ACTION", current);
    miss_percent = 30;
    focus_percent = 0;

    // The environment scoreboard takes the default action as fixed, so the
    // results go to the update scoreboard alone, which knows the window.
    spare_tl = new(RulesPerModule);
    spare = new(spare_tl);
    spare.max_report = 0;
    env.drv.sb = spare;
    env.mon.sb = spare;

    // writes at random spacing, saturating and random keys of both types
    writes = 0;
    for (int phase = 0; phase < 8; phase++) begin
      traffic((phase % 2 == 0) ? 100 : 30 + rng.below(60), 50, (phase % 4 == 3) ? 70 : 100);
      cycles(40);
      for (int i = 0; i < 12; i++) begin
        value = rng.next32();
        strb  = (i % 4 == 3) ? 4'(rng.next32()) : 4'hF;
        regs.write_reg(reg_addr("DEFAULT_ACTION"), value, RESP_OKAY, macl_upd_order_e'(rng.below(4
                       )), strb);
        for (int b = 0; b < 4; b++) if (strb[b]) current[8*b+:8] = value[8*b+:8];
        writes++;
        cycles(rng.chance(40) ? 0 : rng.below(60));
      end
    end
    regs.read_named("DEFAULT_ACTION", value);
    check_eq("DEFAULT_ACTION after the writes", value, current);

    // Results stalled across a write. Every stalled key was accepted 16 or
    // more cycles before the W handshake, so the first result taken after
    // the write is a miss with the old value.
    for (int n = 0; n < 4; n++) begin
      macl_mode_e ktype;

      ktype = macl_mode_e'(n % 2);
      drain();
      env.mon.hold_low = 1;
      cycles(2);
      for (int i = 0; i < int'(RESULT_DEPTH) + 4; i++) begin
        miss_key(ktype, item);
        env.drv.push(item);
      end
      cycles(40 + rng.below(40));
      accepted_last = env.drv.last_accept_edge;
      check(tb_if.key_ready_o === 1'b0, "intake still open with every credit taken");
      previous = current;
      current  = rng.next32();
      regs.write_named("DEFAULT_ACTION", current);
      check(regs.last_w_edge >= accepted_last + LATENCY, "stalled key accepted inside the window");
      env.mon.hold_low = 0;
      do @(posedge clk_i); while (!(tb_if.res_valid_o === 1'b1 && tb_if.res_ready_i === 1'b1));
      check(tb_if.res_hit_o === 1'b0 && tb_if.res_action_o === previous, $sformatf(
            "first result after a write with results stalled: hit %b action %h, expected a miss with %h (new value %h)",
            tb_if.res_hit_o,
            tb_if.res_action_o,
            previous,
            current
            ));
    end
    drain();

    $display(
        "[%s] %0d DEFAULT_ACTION writes under traffic, %0d misses checked, %0d inside a window (%0d with the new value), 4 stalled writes",
        test_name, writes, usb.default_misses, usb.default_open, usb.default_early);
    check(usb.default_misses >= 500, "too few misses");
    check(usb.default_open >= 20, "too few misses inside a write window");
  endtask

  // --------------------------------------------------------------------------
  // Front-door sequence, also run on the synthesized netlist
  // --------------------------------------------------------------------------
  // Fields in strides that the build does not search become wildcards, so
  // the model's match over the whole key equals the block's.
  function automatic macl_rule_t fit_strides(macl_rule_t r, macl_mode_e mode);
    int limit;
    int off   [7];
    int addr_w;

    limit = int'(STRIDE_W) * int'((mode == MODE_IPV6) ? V6Strides : V4Strides);
    macl_rule_compiler::offsets(mode, off, addr_w);
    for (int i = 0; i < addr_w; i++) begin
      if (off[0] + i >= limit) r.src_mask[i] = 1'b0;
      if (off[1] + i >= limit) r.dst_mask[i] = 1'b0;
    end
    for (int i = 0; i < int'(PORT_W); i++) begin
      if (off[2] + i >= limit) r.sport_mask[i] = 1'b0;
      if (off[3] + i >= limit) r.dport_mask[i] = 1'b0;
    end
    for (int i = 0; i < int'(PROTO_W); i++) if (off[4] + i >= limit) r.proto_mask[i] = 1'b0;
    if (r.sport_use_checker && off[5] + int'(r.sport_checker) >= limit) begin
      r.sport_use_checker = 1'b0;
      r.sport_mask        = '0;
    end
    if (r.dport_use_checker && off[6] + int'(r.dport_checker) >= limit) begin
      r.dport_use_checker = 1'b0;
      r.dport_mask        = '0;
    end
    return r;
  endfunction

  // Hits by key type and bank
  bit     type_bank_watch;
  longint type_bank_hits  [2][NUM_BANKS];

  always @(posedge clk_i) begin
    if (type_bank_watch && tb_if.res_valid_o === 1'b1 && tb_if.res_ready_i === 1'b1 &&
        tb_if.res_hit_o === 1'b1) begin
      type_bank_hits[tb_if.res_type_o][int'(tb_if.res_index_o)/int'(BankRules)]++;
    end
  end

  task automatic test_netlist();
    macl_upd_db_t        db;
    macl_rule_t          r;
    bit           [31:0] value;
    longint              start;
    longint              hits_before;
    int                  rows;
    int                  index;
    int                  state;
    macl_mode_e          mode;

    start = longint'(tb_if.cycle);
    type_bank_watch = 1;
    regs.read_named("CONFIG", value);
    check_eq("CONFIG.LOG2_RULES against the bench", reg_field("CONFIG.LOG2_RULES", value), $clog2(
             RulesPerModule));
    check_eq("CONFIG.V4_STRIDES against the bench", reg_field("CONFIG.V4_STRIDES", value),
             V4Strides);
    check_eq("CONFIG.V6_STRIDES against the bench", reg_field("CONFIG.V6_STRIDES", value),
             V6Strides);

    // bank 1 in IPv6 mode, checkers and default action
    regs.set_bank_mode(1, MODE_IPV6, db);
    check(db.resp == RESP_OKAY, "Set bank mode refused");
    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    regs.set_default_action(rng.next32());

    // a few rules in every module in use, row 0 of each bank kept apart
    rows = (RulesPerModule < 4) ? int'(RulesPerModule) : 4;
    traffic(60, 50);
    focus_percent = 30;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int module_sel = 0; module_sel < MODULES_PER_BANK; module_sel++) begin
        for (int row = 0; row < rows; row++) begin
          index = index_of(bank, module_sel, row);
          if (!env.rs.usable(index) || index == index_of(bank, 0, 0)) continue;
          mode = env.rs.type_of(index);
          r = fit_strides(env.rgen.gen_rule(mode), mode);
          focus.add(r, mode);
          regs.write_rule(index, r, db);
          check(db.resp == RESP_OKAY, $sformatf("Write rule %0d refused", index));
        end
      end
    end
    regs.wait_queue_empty();
    traffic(100, 50);
    cycles(400);

    // a rule rewritten with a new action, then deleted
    traffic(70, 50);
    focus_percent = 50;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      index               = index_of(bank, 0, 0);
      mode                = env.rs.type_of(index);
      r                   = env.rgen.gen_rule(mode);
      r.sport_use_checker = 1'b0;
      r.dport_use_checker = 1'b0;
      r                   = fit_strides(r, mode);
      focus.clear();
      focus.add(r, mode);
      regs.write_rule(index, r, db);
      check(db.resp == RESP_OKAY, "Write rule refused");
      regs.wait_queue_empty();
      cycles(200);

      r.action = ~r.action;
      focus.clear();
      focus.add(r, mode);
      regs.write_rule(index, r, db);
      check(db.resp == RESP_OKAY, "rewrite refused");
      usb.action_from[index] = db.b_edge;
      usb.action_need[index] = r.action;
      hits_before = usb.directed_checked;
      regs.wait_queue_empty();
      cycles(200);
      check(usb.directed_checked - hits_before >= 10, $sformatf(
            "rewritten rule %0d hit %0d times", index, usb.directed_checked - hits_before));
      regs.read_rule(index, state);
      check(state == int'(RB_DONE), $sformatf("readback of %0d ended in state %0d", index, state));

      regs.delete_rule(index, db);
      check(db.resp == RESP_OKAY, "Delete rule refused");
      usb.forbid_from[index] = db.b_edge;
      regs.wait_queue_empty();
      cycles(200);
    end

    // The bank modes swap, so each key type meets each bank in each mode. A
    // catch-all heads each bank, and the one in the IPv6 bank comes first
    // in priority, so an IPv4 key that it caught would show.
    usb.forbid_from.delete();
    usb.action_from.delete();
    traffic(70, 50);
    focus_percent = 40;
    focus.clear();
    regs.set_bank_mode(0, MODE_IPV6, db);
    check(db.resp == RESP_OKAY, "Set bank mode of bank 0 refused");
    regs.set_bank_mode(1, MODE_IPV4, db);
    check(db.resp == RESP_OKAY, "Set bank mode of bank 1 refused");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int module_sel = 0; module_sel < MODULES_PER_BANK; module_sel++) begin
        for (int row = 0; row < rows; row++) begin
          index = index_of(bank, module_sel, row);
          if (!env.rs.usable(index)) continue;
          mode = env.rs.type_of(index);
          if (index == index_of(bank, 0, 0)) r = env.rgen.match_all();
          else r = fit_strides(env.rgen.gen_rule(mode), mode);
          if (index != index_of(bank, 0, 0)) focus.add(r, mode);
          regs.write_rule(index, r, db);
          check(db.resp == RESP_OKAY, $sformatf("Write rule %0d refused", index));
        end
      end
    end
    regs.wait_queue_empty();
    traffic(100, 50);
    cycles(400);
    drain();
    type_bank_watch = 0;
    for (int ktype = 0; ktype < 2; ktype++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        $display("[%s] %s keys hit bank %0d %0d times", test_name, ktype ? "IPv6" : "IPv4", bank,
                 type_bank_hits[ktype][bank]);
        check(type_bank_hits[ktype][bank] >= 20, $sformatf(
              "%s keys hit bank %0d only %0d times",
              ktype ? "IPv6" : "IPv4",
              bank,
              type_bank_hits[ktype][bank]
              ));
      end
    end

    $display("[%s] MEASURED front-door sequence of %0d cycles, %0d results, %0d hits", test_name,
             longint'(tb_if.cycle) - start, usb.checked, usb.hits);
    check(longint'(tb_if.cycle) - start < 20000, "sequence longer than 20,000 cycles");
    check(usb.hits >= 100, "too few hits");
  endtask

  // --------------------------------------------------------------------------
  // Override candidate against table hits
  // --------------------------------------------------------------------------
  task automatic test_override_race();
    macl_upd_db_t   db;
    macl_rule_t     r;
    macl_key_item_t item;
    macl_key_item_t samples     [$];
    int             firsts      [$];
    int             best;
    int             hit;
    int             index;
    int             first;
    int unsigned    action;
    longint         beat_before;
    longint         lost_before;

    setup_full(MODE_IPV4, MODE_IPV6);
    focus_percent = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      traffic(100, (bank == 0) ? 0 : 100);
      cycles(100);
      beat_before = usb.race_beat;
      lost_before = usb.race_lost;

      samples.delete();
      firsts.delete();
      for (int tries = 0; tries < 4000 && samples.size() < 200; tries++) begin
        item = env.kgen.next();
        if (macl_model_lookup(
                regs.tl.last(), item.data, int'(item.ktype), first, action
            ) == 0) begin
          continue;
        end
        if (env.rs.bank_of(first) != bank) continue;
        samples.push_back(item);
        firsts.push_back(first);
      end
      check(samples.size() >= 50, $sformatf("%0d sample keys hit bank %0d", samples.size(), bank));
      best = -1;
      foreach (firsts[k]) begin
        for (int step = 0; step < 2; step++) begin
          int place = firsts[k] + step;
          int below = 0;
          int above = 0;
          int score;
          bit fits;

          foreach (firsts[i]) begin
            if (firsts[i] < place) below++;
            if (firsts[i] > place) above++;
          end
          score = (below < above) ? below : above;
          fits  = env.rs.bank_of(place) == bank && env.rs.usable(place);
          if (fits && score > best) begin
            best  = score;
            index = place;
          end
        end
      end

      // Three rules of the other bank are queued first. Their 48 slots hold
      // this write-back for several hundred cycles under saturating keys, so
      // keys of the next 600 cycles are served by the override.
      for (int i = 0; i < 3; i++) begin
        int other = far_index(!bank);

        regs.write_rule(other, env.rgen.gen_rule(env.rs.type_of(other)), db);
      end

      // a catch-all where about as many sample keys match first above it as
      // below it, and those keys repeated during the race
      r = env.rgen.match_all();
      regs.stage_rule(r);
      foreach (samples[i]) if (firsts[i] != index) race_keys.push_back(samples[i]);
      regs.doorbell(OP_WRITE_RULE, index, 0, 0, db);
      check(db.resp == RESP_OKAY, "Write rule refused");
      regs.note_command(OP_WRITE_RULE, index, 0, 0, r);
      check(regs.tl.at(db.cmd - 1) != null, "state before the command no longer held");
      usb.race_start(index, regs.tl.at(db.cmd - 1), regs.tl.at(db.cmd), db.b_edge, db.b_edge + 600);
      cycles(700);
      usb.race_end();
      race_keys.delete();
      $display("[%s] bank %0d: override candidate %0d beat %0d table hits and lost to %0d",
               test_name, bank, index, usb.race_beat - beat_before, usb.race_lost - lost_before);
      check(usb.race_beat - beat_before >= 20, "candidate rarely beat a table hit");
      check(usb.race_lost - lost_before >= 20, "candidate rarely lost to a table hit");
      regs.wait_queue_empty();
    end
  endtask

  // --------------------------------------------------------------------------
  // Staging writes right before and right after a doorbell
  // --------------------------------------------------------------------------
  task automatic test_staging_race();
    macl_upd_db_t        db;
    macl_rule_t          r;
    macl_rule_t          later;
    bit           [31:0] words [STAGING_WORDS];
    int                  index;
    int                  state;
    int                  word;

    setup_full(MODE_IPV4, MODE_IPV6, 50);
    traffic(80, 50);
    focus_percent = 40;
    cycles(100);
    for (int n = 0; n < 8; n++) begin
      index = random_usable();
      r = env.rgen.gen_rule(env.rs.type_of(index));
      later = env.rgen.gen_rule(env.rs.type_of(index));
      focus.add(r, env.rs.type_of(index));
      focus.add(later, env.rs.type_of(index));

      // one staging word written just before the doorbell
      rule_words(r, words);
      word = rng.below(STAGING_WORDS);
      for (int k = 0; k < STAGING_WORDS; k++) if (k != word) regs.stage_word(k, words[k]);
      regs.write_reg(staging_addr(word), words[word], RESP_OKAY, macl_upd_order_e'(rng.below(4)));
      regs.staging[word] = words[word];
      env.axi.staging_cache[word] = words[word];
      regs.tl.set_staging(word, words[word]);
      regs.doorbell(OP_WRITE_RULE, index, 0, 0, db, macl_upd_order_e'(rng.below(4)));
      check(db.resp == RESP_OKAY || db.code == int'(ERR_QUEUE_FULL), "Write rule refused");
      if (db.resp != RESP_OKAY) continue;
      regs.note_command(OP_WRITE_RULE, index, 0, 0, r);

      // every staging word rewritten at once behind it
      rule_words(later, words);
      for (int k = 0; k < STAGING_WORDS; k++) begin
        regs.write_reg(staging_addr(k), words[k], RESP_OKAY, ORDER_TOGETHER);
        regs.staging[k] = words[k];
        env.axi.staging_cache[k] = words[k];
        regs.tl.set_staging(k, words[k]);
      end

      // the readback returns the rule as staged before the doorbell
      regs.read_rule(index, state, 1, rng.below(4));
      check(state == int'(RB_DONE), $sformatf("readback of %0d ended in state %0d", index, state));
    end
    regs.wait_idle();
    cycles(300);
  endtask

  // --------------------------------------------------------------------------
  // Set bank mode behind queued rules of the same bank
  // --------------------------------------------------------------------------
  task automatic test_mode_queued();
    macl_upd_db_t     db;
    macl_upd_status_t st;
    macl_rule_t       r;
    int               queued[$];
    int               index;
    int               state;
    macl_mode_e       mode;

    setup_full(MODE_IPV4, MODE_IPV4);
    focus_percent = 50;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      traffic(100, 30);
      cycles(100);
      focus.clear();
      queued.delete();

      // catch-alls at the top of the bank, still queued at the switch
      for (int i = 0; i < 3; i++) begin
        index = bank * int'(BankRules) + i;
        r = env.rgen.match_all();
        focus.add(r, MODE_IPV4);
        regs.write_rule(index, r, db);
        check(db.resp == RESP_OKAY, "Write rule refused");
        queued.push_back(index);
      end
      mode = (bank == 0) ? MODE_IPV6 : MODE_IPV4;
      regs.set_bank_mode(bank, mode, db);
      check(db.resp == RESP_OKAY, "Set bank mode refused");
      regs.read_status(st);
      check(st.queue_level >= 2, $sformatf("queue level %0d at the switch", st.queue_level));

      // no rule of the bank may hit from the switch on
      for (int i = 0; i < int'(BankRules); i++) usb.forbid_from[bank*int'(BankRules)+i] = db.b_edge;
      cycles(1500);
      regs.read_rule(queued[rng.below(3)], state);
      check(state == int'(RB_DONE), $sformatf("readback ended in state %0d", state));
      check(regs.rb_flags[0] == 0, "model holds a rule queued before the switch");
      regs.wait_idle();
      cycles(300);
      for (int i = 0; i < int'(BankRules); i++) usb.forbid_from.delete(bank * int'(BankRules) + i);
    end
  endtask

  // --------------------------------------------------------------------------
  // Forced bubbles under saturating keys
  // --------------------------------------------------------------------------
  task automatic test_bubbles();
    macl_upd_db_t db;
    longint       from;
    int           index;
    int           state;
    int           closest;
    int           busy_bubbles;

    setup_full(MODE_IPV4, MODE_IPV6);
    traffic(100, 40);
    cycles(100);

    // no engine work, no bubble
    regs.wait_idle();
    bubble_edge.delete();
    bubble_watch = 1;
    cycles(1000);
    bubble_watch = 0;
    check(bubble_edge.size() == 0, $sformatf(
          "%0d forced bubbles with the engine idle, first at edge %0d",
          bubble_edge.size(),
          (bubble_edge.size() > 0) ? bubble_edge[0] : 0
          ));

    // Write rules and a readback: bubbles at least BubbleSpacing apart
    bubble_watch = 1;
    for (int i = 0; i < 6; i++) begin
      index = random_usable();
      regs.write_rule(index, env.rgen.gen_rule(env.rs.type_of(index)), db);
    end
    regs.read_rule(index, state);
    check(state == int'(RB_DONE), $sformatf("readback ended in state %0d", state));
    regs.wait_idle();
    bubble_watch = 0;
    busy_bubbles = bubble_edge.size();
    closest = 1 << 30;
    for (int i = 1; i < bubble_edge.size(); i++) begin
      if (bubble_edge[i] - bubble_edge[i-1] < closest) closest = bubble_edge[i] - bubble_edge[i-1];
    end
    $display("[%s] MEASURED %0d forced bubbles under updates, closest pair %0d cycles apart",
             test_name, busy_bubbles, closest);
    check(busy_bubbles >= 100, "too few forced bubbles under updates");
    check(closest >= int'(BUBBLE_SPACING), "two forced bubbles closer than BubbleSpacing");

    // idle again
    bubble_edge.delete();
    cycles(4);
    bubble_watch = 1;
    cycles(500);
    bubble_watch = 0;
    check(bubble_edge.size() == 0, "forced bubble after the engine went idle");
  endtask

  // --------------------------------------------------------------------------
  // Write action then Write rule of one index, both queued
  // --------------------------------------------------------------------------
  task automatic test_action_rule();
    macl_upd_db_t            db;
    macl_upd_status_t        st;
    macl_rule_t              r;
    int                      index;
    bit               [31:0] first_action;
    bit               [31:0] rule_action;
    longint                  hits_before;

    setup_full(MODE_IPV4, MODE_IPV6);
    traffic(100, 50);
    focus_percent = 60;
    cycles(100);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      focus.clear();
      hits_before = usb.directed_checked;
      for (int n = 0; n < 3; n++) begin
        index = index_of(bank, 0, 1 + 4 * n + int'(rng.below(4)));
        focus.add_index(index);

        // two slow Write rules ahead
        for (int k = 0; k < 2; k++) begin
          int other = far_index(!bank);

          regs.write_rule(other, env.rgen.gen_rule(env.rs.type_of(other)), db);
        end

        // The rule is staged before the Write action, so only ACTION is
        // written between the two doorbells and the action is still queued.
        r                   = env.rgen.gen_rule(env.rs.type_of(index));
        r.sport_use_checker = 0;
        r.dport_use_checker = 0;
        first_action        = rng.next32();
        rule_action         = first_action ^ (rng.next32() | 32'h1);
        r.action            = rule_action;
        regs.stage_rule(r);
        regs.write_action(index, first_action, db);
        check(db.resp == RESP_OKAY, "Write action refused");
        regs.write_rule(index, r, db);
        check(db.resp == RESP_OKAY, "Write rule refused");
        usb.action_from[index] = db.b_edge;
        usb.action_need[index] = rule_action;
        focus.add(r, env.rs.type_of(index));

        // entries retire in commit order, so a level of 2 or more means the
        // Write action was still queued behind the Write rule ahead
        regs.read_status(st);
        check(st.queue_level >= 2, $sformatf(
              "Write action of %0d written back before its Write rule was queued", index));
      end

      regs.wait_queue_empty(8000);
      cycles(1500);
      $display("[%s] bank %0d: %0d results hit a rewritten index with the rule action", test_name,
               bank, usb.directed_checked - hits_before);
      check(usb.directed_checked - hits_before >= 50, "rewritten rules rarely hit");
    end
  endtask

  // --------------------------------------------------------------------------
  // QUEUE_EMPTY set while W1C writes clear it
  // --------------------------------------------------------------------------
  bit     irq_watch;
  longint irq_first_high = -1;
  longint irq_last_high = -1;

  always @(posedge clk_i) begin
    if (irq_watch && tb_if.irq_o === 1'b1) begin
      if (irq_first_high < 0) irq_first_high = longint'(tb_if.cycle);
      irq_last_high = longint'(tb_if.cycle);
    end
  end

  task automatic test_irq_clear_race();
    macl_upd_db_t            db;
    macl_upd_status_t        st;
    bit               [31:0] empty_bit;
    bit               [31:0] value;
    bit               [ 1:0] resp;
    longint                  lag;
    longint                  set_edge;
    longint                  start;
    longint                  w_edge        [$];
    longint                  read_w        [$];
    longint                  read_ar       [$];
    longint                  read_r        [$];
    bit                      read_bit      [$];
    int                      extra;
    int                      met;
    int                      met_last;
    int                      reads_checked;
    macl_upd_order_e         order;

    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    empty_bit = reg_place("IRQ.QUEUE_EMPTY", 1);
    regs.wait_idle();
    regs.write_named("IRQ_ENABLE", empty_bit);

    // Lag from a W1C write to irq_o falling. A status bit set by the block
    // reaches irq_o with the same lag, so the edge of the set, in write
    // handshake terms, is the first high sample minus this lag.
    regs.write_action(random_usable(), rng.next32(), db);
    regs.wait_queue_empty();
    cycles(4);
    check(tb_if.irq_o === 1'b1, "irq_o low with QUEUE_EMPTY set and enabled");
    irq_watch = 1;
    regs.write(reg_addr("IRQ_STATUS"), empty_bit, 4'hF, resp, 0, ORDER_TOGETHER);
    start = regs.last_w_edge;
    cycles(6);
    irq_watch = 0;
    check(tb_if.irq_o === 1'b0, "irq_o high after clearing QUEUE_EMPTY");
    lag = irq_last_high + 1 - start;
    $display("[%s] W1C to irq_o lag %0d cycles", test_name, lag);
    check(lag >= 1 && lag <= 4, $sformatf("irq_o fell %0d cycles after the W1C write", lag));

    met           = 0;
    met_last      = 0;
    reads_checked = 0;
    for (int round = 0; round < 100; round++) begin
      traffic(rng.chance(30) ? 0 : 50 + rng.below(51), 30);

      // clear and confirm nothing pending
      regs.write_named("IRQ_STATUS", empty_bit);
      cycles(lag + 1);
      irq_status(value);
      check((value & empty_bit) == 0, $sformatf(
            "round %0d: QUEUE_EMPTY %h before the doorbell", round, value));
      check(tb_if.irq_o === 1'b0, $sformatf("round %0d: irq_o high before the doorbell", round));

      // one queued command, so the queue drains exactly once
      irq_first_high = -1;
      irq_last_high  = -1;
      irq_watch      = 1;
      begin
        int index = random_usable();
        int roll = rng.below(100);

        focus.add_index(index);
        if (roll < 50) regs.write_action(index, rng.next32(), db);
        else if (roll < 80) regs.write_rule(index, env.rgen.gen_rule(env.rs.type_of(index)), db);
        else regs.delete_rule(index, db);
      end
      check(db.resp == RESP_OKAY, $sformatf("round %0d: doorbell refused", round));
      cycles(rng.below(4));

      // back-to-back W1C writes until some after the set
      w_edge.delete();
      read_w.delete();
      read_ar.delete();
      read_r.delete();
      read_bit.delete();
      extra = rng.chance(60) ? 0 : 1 + rng.below(2);
      start = longint'(tb_if.cycle);
      forever begin
        if (irq_first_high >= 0 && w_edge.size() > 0) begin
          if (extra == 0) break;
          extra--;
        end
        if (longint'(tb_if.cycle) - start > 4000) begin
          regs.read_status(st);
          if (st.queue_level == 0)
            fail($sformatf("round %0d: queue drained and QUEUE_EMPTY never seen set", round));
          fail($sformatf("round %0d: queue still at %0d", round, st.queue_level));
        end

        order = rng.chance(50) ? ORDER_TOGETHER : ORDER_AW_FIRST;
        regs.write(reg_addr("IRQ_STATUS"), empty_bit, 4'hF, resp, 0, order);
        check(resp == RESP_OKAY, "W1C write of IRQ_STATUS refused");
        w_edge.push_back(regs.last_w_edge);
        if (rng.chance(50)) begin
          regs.read(reg_addr("IRQ_STATUS"), value, resp, 1);
          read_w.push_back(regs.last_w_edge);
          read_ar.push_back(regs.last_ar_edge);
          read_r.push_back(longint'(tb_if.cycle));
          read_bit.push_back((value & empty_bit) != 0);
        end
        if (rng.chance(30)) cycles(1 + rng.below(3));
      end
      cycles(lag + 2);
      irq_watch = 0;
      set_edge  = irq_first_high - lag;

      // reads after each B: set before the read and not cleared since, or not
      foreach (read_w[k]) begin
        bit expect_set;

        if (read_w[k] <= set_edge && irq_first_high < read_ar[k]) expect_set = 1;
        else if (set_edge < read_w[k] || set_edge > read_r[k]) expect_set = 0;
        else continue;
        reads_checked++;
        check(read_bit[k] == expect_set, $sformatf(
              "round %0d: IRQ_STATUS.QUEUE_EMPTY read %0d after the W1C write at edge %0d, set at edge %0d",
              round,
              read_bit[k],
              read_w[k],
              set_edge
              ));
      end

      // final value: only a write after the set clears it
      foreach (w_edge[k]) if (w_edge[k] == set_edge) met++;
      if (w_edge[$] == set_edge) met_last++;
      irq_status(value);
      check(((value & empty_bit) != 0) == (w_edge[$] <= set_edge), $sformatf(
            "round %0d: QUEUE_EMPTY %0d after the last W1C write at edge %0d, set at edge %0d",
            round,
            (value & empty_bit) != 0,
            w_edge[$],
            set_edge
            ));
    end
    $display(
        "[%s] W1C write met the set in %0d rounds, %0d of them as the last write, %0d reads checked",
        test_name, met, met_last, reads_checked);
    check(met_last > 0, "no round had its last W1C write meet the set");
    regs.write_named("IRQ_ENABLE", 0);
  endtask

  // --------------------------------------------------------------------------
  // Helpers of the tests below
  // --------------------------------------------------------------------------
  localparam int AccessNone = 0;
  localparam int AccessRo = 1;
  localparam int AccessRw = 2;
  localparam int AccessW1c = 3;
  localparam int AccessWo = 4;

  // Access kind and used bits of an aligned offset, from the register map
  function automatic int access_of(bit [11:0] addr, output bit [31:0] used);
    bit [11:0] offset;

    used = '1;
    case (addr)
      REG_ID, REG_CONFIG: return AccessRo;
      REG_CTRL: begin
        used = 32'h0000_0001;
        return AccessRw;
      end
      REG_STATUS: begin
        used = 32'h0000_037F;
        return AccessRo;
      end
      REG_ERROR: begin
        used = 32'h0000_000F;
        return AccessW1c;
      end
      REG_ERROR_CODE: begin
        used = 32'h0000_0007;
        return AccessRo;
      end
      REG_IRQ_STATUS: begin
        used = 32'h0000_0007;
        return AccessW1c;
      end
      REG_IRQ_ENABLE: begin
        used = 32'h0000_0007;
        return AccessRw;
      end
      REG_DEFAULT_ACTION: return AccessRw;
      REG_DOORBELL, REG_RB_CTRL: begin
        used = '0;
        return AccessWo;
      end
      REG_RB_STATUS: begin
        used = 32'h0FFF_000F;
        return AccessRo;
      end
      default: ;
    endcase

    // staging and readback words
    if (addr >= REG_STAGING && addr <= REG_STAGING + 12'h050 ||
        addr >= REG_RB_STAGING && addr <= REG_RB_STAGING + 12'h050) begin
      offset = (addr >= REG_RB_STAGING) ? addr - REG_RB_STAGING : addr - REG_STAGING;
      if (offset == 12'h048) used = 32'h0000_FFFF;
      if (offset == 12'h04C) used = 32'h0000_8F8F;
      return (addr >= REG_RB_STAGING) ? AccessRo : AccessRw;
    end

    // checker bounds
    if (addr >= REG_SRC_SHADOW && addr < REG_SRC_ACTIVE) return AccessRw;
    if (addr >= REG_SRC_ACTIVE && addr < REG_DST_ACTIVE + 12'h040) return AccessRo;
    used = '0;
    return AccessNone;
  endfunction

  // Keeps the register layer's caches in step with a write made by hand
  task automatic note_write(bit [11:0] addr, bit [31:0] value);
    for (int k = 0; k < STAGING_WORDS; k++) begin
      if (addr == staging_addr(k)) begin
        regs.staging[k] = value;
        env.axi.staging_cache[k] = value;
        regs.tl.set_staging(k, value);
      end
    end
    for (int d = 0; d < 2; d++) begin
      for (int k = 0; k < NUM_CHECKERS; k++) begin
        if (addr == reg_addr(d == 0 ? "SRC_SHADOW" : "DST_SHADOW", k)) begin
          regs.shadow[d][k] = value;
          regs.tl.set_shadow(d, k, value);
        end
      end
    end
  endtask

  // Results go to the update scoreboard alone, which knows the visibility
  // window of DEFAULT_ACTION writes
  task automatic update_scoreboard_only();
    macl_timeline   spare_tl;
    macl_scoreboard spare;

    spare_tl = new(RulesPerModule);
    spare = new(spare_tl);
    spare.max_report = 0;
    env.drv.sb = spare;
    env.mon.sb = spare;
  endtask

  // --------------------------------------------------------------------------
  // Every word of the register space, reserved bits, DOORBELL reserved bits
  // --------------------------------------------------------------------------
  task automatic test_regsweep();
    macl_upd_db_t            db;
    macl_upd_status_t        st;
    macl_upd_status_t        st_before;
    macl_rule_t              r;
    bit               [31:0] value;
    bit               [31:0] used;
    bit               [31:0] reserved;
    bit               [31:0] error_code;
    bit               [11:0] addr;
    bit               [31:0] saved      [bit [11:0]];
    int                      access;
    int                      unmapped;
    int                      state;
    longint                  at_edge;
    int                      rule_ops   [4];

    setup_full(MODE_IPV4, MODE_IPV6, 50);
    regs.wait_idle();
    regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
    regs.write_named("ERROR", reg_const("ERROR_ALL"));
    regs.read_status(st_before);
    regs.read_named("ERROR_CODE", error_code);

    // reads of every aligned word and of one unaligned address in each
    unmapped = 0;
    for (int a = 0; a < 4096; a += 4) begin
      addr   = 12'(a);
      access = access_of(addr, used);
      if (access == AccessNone) begin
        unmapped++;
        regs.read_reg(addr, value, RESP_SLVERR);
        check(value == 0, $sformatf("unmapped %h reads %h", addr, value));
        continue;
      end
      regs.read_reg(addr, value);
      check((value & ~used) == 0, $sformatf("reserved bits of %h read %h", addr, value));
      if (access == AccessRw) saved[addr] = value;
      regs.read_reg(addr + 12'(1 + rng.below(3)), value, RESP_SLVERR);
      check(value == 0, $sformatf("unaligned read near %h returned %h", addr, value));
    end
    check_eq("unmapped words in the map", unmapped, 1024 - 118);

    // read-write registers keep exactly their fields
    foreach (saved[a]) begin
      void'(access_of(a, used));
      regs.write_reg(a, '1);
      regs.read_reg(a, value);
      check_eq($sformatf("register %h after writing all ones", a), value, used);
      regs.write_reg(a, '0, RESP_OKAY, ORDER_TOGETHER);
      regs.read_reg(a, value);
      check_eq($sformatf("register %h after writing 0", a), value, 0);
      regs.write_reg(a, saved[a]);
    end
    regs.write_named("ERROR", '1);
    regs.write_named("IRQ_STATUS", '1);
    regs.read_named("ERROR", value);
    check_eq("ERROR after writing all ones", value, 0);
    regs.read_named("IRQ_STATUS", value);
    check_eq("IRQ_STATUS after writing all ones", value, 0);

    // writes to every unmapped word and beside every read-write word
    for (int a = 0; a < 4096; a += 4) begin
      addr = 12'(a);
      if (access_of(addr, used) == AccessNone) begin
        regs.write_reg(addr, rng.next32(), RESP_SLVERR, macl_upd_order_e'(rng.below(4)));
      end
    end
    foreach (saved[a]) begin
      regs.write_reg(a + 12'(1 + rng.below(3)), rng.next32(), RESP_SLVERR,
                     macl_upd_order_e'(rng.below(4)));
    end
    foreach (saved[a]) begin
      regs.read_reg(a, value);
      check_eq($sformatf("register %h after writes elsewhere", a), value, saved[a]);
    end
    regs.read_status(st);
    check_eq("STATUS after writes elsewhere", st.raw, st_before.raw);
    regs.read_named("ERROR", value);
    check_eq("ERROR after writes elsewhere", value, 0);
    regs.read_named("IRQ_STATUS", value);
    check_eq("IRQ_STATUS after writes elsewhere", value, 0);
    regs.read_named("ERROR_CODE", value);
    check_eq("ERROR_CODE after writes elsewhere", value, error_code);

    // DOORBELL words with reserved bits set act as the same word without them
    reserved = ~(macl_regs_field_mask("DOORBELL.INDEX") | macl_regs_field_mask("DOORBELL.BANK") |
                 macl_regs_field_mask("DOORBELL.MODE") | macl_regs_field_mask("DOORBELL.OPCODE"));
    traffic(60, 40);
    focus_percent = 50;
    for (int n = 0; n < 30; n++) begin
      bit [31:0] word;
      int        op;
      int        index;
      int        bank;
      int        mode;

      index = random_usable();
      bank  = rng.below(2);
      mode  = rng.below(2);
      r     = '0;
      case (n % 10)
        0, 3, 6: begin
          op = OP_WRITE_RULE;
          r  = env.rgen.gen_rule(env.rs.type_of(index));
          focus.add_index(index);
          focus.add(r, env.rs.type_of(index));
          regs.stage_rule(r);
        end
        1, 7: begin
          op       = OP_WRITE_ACTION;
          r.action = rng.next32();
          focus.add_index(index);
          regs.stage_word(STG_ACTION, r.action);
        end
        2, 8: begin
          op = OP_DELETE_RULE;
          focus.add_index(index);
        end
        4: begin
          macl_bounds_t bounds;

          op = OP_COMMIT_CHECKERS;
          bounds.lower = 16'(rng.below(2000));
          bounds.upper = bounds.lower + 16'(rng.below(20000));
          regs.set_shadow(rng.below(2), rng.below(NUM_CHECKERS), bounds);
        end
        5: op = OP_READ_RULE;
        default: begin
          op   = OP_SET_BANK_MODE;
          bank = 1;
          mode = !env.rs.mode[1];
        end
      endcase
      word = macl_regs_doorbell(op, index, bank, mode) | (rng.next32() & reserved);
      if ((word & reserved) == 0) word |= reserved & ~(reserved - 1);
      for (int attempt = 0; attempt < 400; attempt++) begin
        regs.doorbell_word(word, db);
        if (db.resp == RESP_OKAY || db.code != int'(ERR_QUEUE_FULL)) break;
        cycles(2 + rng.below(8));
      end
      check(db.resp == RESP_OKAY, $sformatf("doorbell %h refused with code %0d", word, db.code));
      regs.note_command(op, index, bank, mode, r);
      if (op == OP_READ_RULE) begin
        regs.wait_readback(state, at_edge);
        check(state == int'(RB_DONE), $sformatf("readback of %h ended in state %0d", word, state));
        regs.check_readback(rng.below(4));
        regs.release_readback();
      end
    end

    // an index of 4R or more, where the build leaves such indices
    rule_ops = '{OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION, OP_READ_RULE};
    if (NumRules < 4096) begin
      foreach (rule_ops[i]) begin
        regs.doorbell(rule_ops[i], int'(NumRules) + int'(rng.below(4096 - NumRules)), 0, 0, db);
        expect_code(db, ERR_BAD_INDEX, $sformatf("opcode %0d on an index of 4R or more", rule_ops[i]
                    ));
      end
    end else begin
      $display("[%s] every 12-bit index is below 4R in this build", test_name);
    end
    regs.wait_idle();
    cycles(200);
  endtask

  // --------------------------------------------------------------------------
  // AXI pacing: reads meeting writes of every writable register, a master
  // that offers the next write while a response waits, doorbells with long
  // response stalls
  // --------------------------------------------------------------------------
  bit eager_watch;
  int eager_aw;
  int eager_w;
  int eager_b;

  always @(posedge clk_i) begin
    if (eager_watch && out_of_reset) begin
      if (tb_if.s_axi_bvalid_o === 1'b1 && tb_if.s_axi_bready_i === 1'b1) eager_b++;
      if (tb_if.s_axi_awvalid_i === 1'b1 && tb_if.s_axi_awready_o === 1'b1) begin
        eager_aw++;
        if (eager_aw > eager_b + 1) begin
          fail(
              $sformatf(
              "AW %0d accepted at edge %0d with %0d responses taken", eager_aw, tb_if.cycle, eager_b
              ));
        end
      end
      if (tb_if.s_axi_wvalid_i === 1'b1 && tb_if.s_axi_wready_o === 1'b1) begin
        eager_w++;
        if (eager_w > eager_b + 1) begin
          fail($sformatf(
               "W %0d accepted at edge %0d with %0d responses taken", eager_w, tb_if.cycle, eager_b
               ));
        end
      end
    end
  end

  // Writes offered back to back on AW and W, BREADY held low for a while
  // before each response. A valid stays high between back-to-back offers,
  // because Verilator drops the later of two nonblocking writes of one
  // signal made at one time step across a loop iteration.
  task automatic eager_writes(bit [11:0] addr[$], bit [31:0] data[$]);
    int count;

    count = addr.size();
    regs.lock_write();
    eager_aw    = 0;
    eager_w     = 0;
    eager_b     = 0;
    eager_watch = 1;
    fork
      begin
        for (int k = 0; k < count; k++) begin
          if (rng.chance(30)) begin
            tb_if.s_axi_awvalid_i <= 1'b0;
            cycles(1 + rng.below(3));
          end
          tb_if.s_axi_awvalid_i <= 1'b1;
          tb_if.s_axi_awaddr_i  <= addr[k];
          do @(posedge clk_i); while (tb_if.s_axi_awready_o !== 1'b1);
        end
        tb_if.s_axi_awvalid_i <= 1'b0;
      end
      begin
        for (int k = 0; k < count; k++) begin
          if (rng.chance(30)) begin
            tb_if.s_axi_wvalid_i <= 1'b0;
            cycles(1 + rng.below(3));
          end
          tb_if.s_axi_wvalid_i <= 1'b1;
          tb_if.s_axi_wdata_i  <= data[k];
          tb_if.s_axi_wstrb_i  <= 4'hF;
          do @(posedge clk_i); while (tb_if.s_axi_wready_o !== 1'b1);
        end
        tb_if.s_axi_wvalid_i <= 1'b0;
      end
      begin
        for (int k = 0; k < count; k++) begin
          int waited = 0;

          do begin
            @(posedge clk_i);
            if (++waited > 2000) fail($sformatf("no response to eager write %0d", k));
          end while (tb_if.s_axi_bvalid_o !== 1'b1);
          cycles(rng.below(30));
          tb_if.s_axi_bready_i <= 1'b1;
          do @(posedge clk_i); while (tb_if.s_axi_bvalid_o !== 1'b1);
          check(tb_if.s_axi_bresp_o === RESP_OKAY, $sformatf(
                "eager write %0d to %h answered %0d", k, addr[k], tb_if.s_axi_bresp_o));
          tb_if.s_axi_bready_i <= 1'b0;
        end
      end
    join
    cycles(2);
    eager_watch = 0;
    check_eq("responses to eager writes", eager_b, count);
    regs.wr_busy = 0;
  endtask

  task automatic test_axi_pace();
    macl_upd_db_t        db;
    bit           [11:0] addr;
    bit           [31:0] used;
    bit           [31:0] old_value;
    bit           [31:0] new_value;
    bit           [31:0] data;
    bit           [31:0] got;
    bit           [ 3:0] strb;
    bit           [ 1:0] write_resp;
    bit           [ 1:0] read_resp;
    bit           [11:0] targets     [$];
    bit           [11:0] eager_addr  [$];
    bit           [31:0] eager_data  [$];
    bit           [31:0] final_value [bit [11:0]];
    int                  access;
    int                  early;
    int                  late;
    int                  open_window;
    int                  op;
    string               what;

    setup_full(MODE_IPV4, MODE_IPV6, 60, 1);
    update_scoreboard_only();
    miss_percent = 20;
    traffic(100, 40, 90);
    cycles(50);

    // every writable register but DOORBELL and RB_CTRL
    for (int k = 0; k < STAGING_WORDS; k++) targets.push_back(staging_addr(k));
    for (int k = 0; k < NUM_CHECKERS; k += 3) begin
      targets.push_back(reg_addr("SRC_SHADOW", k));
      targets.push_back(reg_addr("DST_SHADOW", k));
    end
    targets.push_back(reg_addr("DEFAULT_ACTION"));
    targets.push_back(reg_addr("IRQ_ENABLE"));
    targets.push_back(reg_addr("CTRL"));
    targets.push_back(reg_addr("ERROR"));
    targets.push_back(reg_addr("IRQ_STATUS"));

    // A read meets a write of the same register with wide AW to W gaps and
    // long response stalls on both channels.
    early = 0;
    late = 0;
    open_window = 0;
    for (int i = 0; i < 160; i++) begin
      addr   = targets[rng.below(targets.size())];
      access = access_of(addr, used);
      if (access == AccessW1c) begin
        regs.doorbell(12 + rng.below(4), 0, 0, 0, db);
        check(db.resp == RESP_SLVERR, "bad opcode accepted");
      end
      regs.read_reg(addr, old_value);
      data = rng.next32();
      strb = 4'(rng.next32());
      if (addr == reg_addr("CTRL")) data[0] = 1'b1;
      if (access == AccessW1c) new_value = old_value & ~strobe_merge('0, data, strb);
      else new_value = strobe_merge(old_value, data, strb) & used;
      fork
        begin
          regs.lock_write();
          regs.write_ordered(addr, data, strb, rng.chance(50) ? 0 : rng.below(25), rng.chance(50
                             ) ? 0 : rng.below(25), rng.below(30), write_resp);
          regs.wr_busy = 0;
        end
        begin
          cycles(rng.below(30));
          regs.read_paced(addr, 0, rng.below(20), got, read_resp);
        end
      join
      check(write_resp == RESP_OKAY && read_resp == RESP_OKAY, $sformatf(
            "write and read of %h answered %0d and %0d", addr, write_resp, read_resp));
      note_write(addr, new_value);
      what = $sformatf(
          "read of %h at edge %0d, write of %h/%b W %0d B %0d, before %h",
          addr,
          regs.last_ar_edge,
          data,
          strb,
          regs.last_w_edge,
          regs.last_b_edge,
          old_value
      );
      if (regs.last_ar_edge <= regs.last_w_edge) begin
        early++;
        check_eq(what, got, old_value);
      end else if (regs.last_ar_edge > regs.last_b_edge) begin
        late++;
        check_eq(what, got, new_value);
      end else begin
        open_window++;
        check(got == old_value || got == new_value, {what, ": neither value"});
      end
      regs.read_reg(addr, got);
      check_eq({what, ": value after the write"}, got, new_value);
    end
    $display("[%s] read against write: %0d reads before the W, %0d after the B, %0d between",
             test_name, early, late, open_window);
    check(early >= 20 && late >= 20, "too few reads on one side of a write");

    // Each AW and W offered as soon as the previous one was taken. No second
    // write may be taken before the first response.
    for (int n = 0; n < 4; n++) begin
      eager_addr.delete();
      eager_data.delete();
      final_value.delete();
      for (int k = 0; k < 12; k++) begin
        addr = (k % 3 == 2) ? reg_addr("DEFAULT_ACTION") : staging_addr(rng.below(STAGING_WORDS));
        void'(access_of(addr, used));
        data = rng.next32();
        eager_addr.push_back(addr);
        eager_data.push_back(data);
        final_value[addr] = data & used;
      end
      eager_writes(eager_addr, eager_data);
      foreach (final_value[a]) begin
        regs.read_reg(a, got);
        check_eq($sformatf("register %h after eager writes", a), got, final_value[a]);
        note_write(a, final_value[a]);
      end
    end

    // Commands with long response stalls and wide channel gaps on every
    // access, keys saturating
    regs.stress      = 1;
    regs.gap_max     = 25;
    regs.b_delay_max = 40;
    regs.r_pacing    = 25;
    traffic(100, 40);
    for (int i = 0; i < 24; i++) begin
      if (i % 6 == 5) regs.write_reg(reg_addr("DEFAULT_ACTION"), rng.next32());
      else random_command(0, 0, op);
    end
    regs.wait_idle();
    regs.stress = 0;
    $display("[%s] doorbells under response stalls: W to B %0d..%0d cycles", test_name,
             usb.commit_min, usb.commit_max);
  endtask

  // --------------------------------------------------------------------------
  // Reset with an AXI transfer half done
  // --------------------------------------------------------------------------
  task automatic test_reset_axi();
    bit     [31:0] value;
    bit     [31:0] used;
    bit     [31:0] first_data;
    bit     [31:0] second_data;
    bit     [11:0] first_addr;
    bit     [11:0] second_addr;
    bit     [ 1:0] resp;
    int            kind;
    int            word;
    longint        at_edge;
    string         kind_name   [5];

    kind_name = '{"AW taken, W not", "W taken, AW not", "B waiting", "R waiting", "AR just taken"};
    traffic(100, 40);
    cycles(50);
    for (int n = 0; n < 15; n++) begin
      kind = n % 5;
      case (rng.below(
          4
      ))
        0: first_addr = reg_addr("DEFAULT_ACTION");
        1: first_addr = reg_addr("IRQ_ENABLE");
        2: first_addr = reg_addr("DOORBELL");
        default: first_addr = staging_addr(rng.below(STAGING_WORDS));
      endcase
      first_data = rng.next32();
      if (first_addr == reg_addr("DOORBELL")) begin
        first_data = macl_regs_doorbell(OP_WRITE_ACTION, random_usable(), 0, 0);
      end
      do begin
        word = rng.below(STAGING_WORDS);
        second_addr = staging_addr(word);
      end while (second_addr == first_addr);
      second_data = rng.next32();

      // the transfer left half done
      regs.lock_write();
      regs.lock_read();
      case (kind)
        0: begin
          tb_if.s_axi_awvalid_i <= 1'b1;
          tb_if.s_axi_awaddr_i  <= first_addr;
          do @(posedge clk_i); while (tb_if.s_axi_awready_o !== 1'b1);
          tb_if.s_axi_awvalid_i <= 1'b0;
        end
        1: begin
          tb_if.s_axi_wvalid_i <= 1'b1;
          tb_if.s_axi_wdata_i  <= first_data;
          tb_if.s_axi_wstrb_i  <= 4'hF;
          do @(posedge clk_i); while (tb_if.s_axi_wready_o !== 1'b1);
          tb_if.s_axi_wvalid_i <= 1'b0;
        end
        2: begin
          tb_if.s_axi_awvalid_i <= 1'b1;
          tb_if.s_axi_awaddr_i  <= first_addr;
          tb_if.s_axi_wvalid_i  <= 1'b1;
          tb_if.s_axi_wdata_i   <= first_data;
          tb_if.s_axi_wstrb_i   <= 4'hF;
          fork
            begin
              do @(posedge clk_i); while (tb_if.s_axi_awready_o !== 1'b1);
              tb_if.s_axi_awvalid_i <= 1'b0;
            end
            begin
              do @(posedge clk_i); while (tb_if.s_axi_wready_o !== 1'b1);
              tb_if.s_axi_wvalid_i <= 1'b0;
            end
          join
          do @(posedge clk_i); while (tb_if.s_axi_bvalid_o !== 1'b1);
        end
        default: begin
          tb_if.s_axi_arvalid_i <= 1'b1;
          tb_if.s_axi_araddr_i  <= reg_addr("ID");
          do @(posedge clk_i); while (tb_if.s_axi_arready_o !== 1'b1);
          tb_if.s_axi_arvalid_i <= 1'b0;
          if (kind == 3) do @(posedge clk_i); while (tb_if.s_axi_rvalid_o !== 1'b1);
        end
      endcase
      if (kind != 4) cycles(rng.below(6));

      // the master drops its valids and readies with the reset
      tb_if.s_axi_awvalid_i <= 1'b0;
      tb_if.s_axi_wvalid_i  <= 1'b0;
      tb_if.s_axi_arvalid_i <= 1'b0;
      tb_if.s_axi_bready_i  <= 1'b0;
      tb_if.s_axi_rready_i  <= 1'b0;
      assert_reset(2 + rng.below(4));
      release_reset();
      regs.wr_busy = 0;
      regs.rd_busy = 0;

      // nothing left over: no response, and the next write and read pair up
      // with their own address
      for (int i = 0; i < 6; i++) begin
        @(posedge clk_i);
        check(tb_if.s_axi_bvalid_o === 1'b0 && tb_if.s_axi_rvalid_o === 1'b0, $sformatf(
              "%s: BVALID %b RVALID %b %0d edges after reset",
              kind_name[kind],
              tb_if.s_axi_bvalid_o,
              tb_if.s_axi_rvalid_o,
              i + 1
              ));
      end
      regs.write_reg(second_addr, second_data, RESP_OKAY,
                     (kind == 0) ? ORDER_W_FIRST : ORDER_AW_FIRST);
      void'(access_of(second_addr, used));
      note_write(second_addr, second_data & used);
      regs.read_reg(second_addr, value);
      check_eq($sformatf("%s: register %h after reset and one write", kind_name[kind], second_addr),
               value, second_data & used);
      regs.read_reg(first_addr, value);
      check_eq($sformatf("%s: register %h after reset", kind_name[kind], first_addr), value, 0);
      regs.read_named("CONFIG", value);
      check_eq($sformatf("%s: CONFIG.LOG2_RULES after reset", kind_name[kind]), reg_field(
               "CONFIG.LOG2_RULES", value), $clog2(RulesPerModule));
      regs.wait_status("STATUS.INIT_DONE", 1, 2000, at_edge);
      cycles(50 + rng.below(100));
    end
  endtask

  // --------------------------------------------------------------------------
  // Long random run: every command kind, readbacks left open, default
  // action writes, intake toggles, keys at full rate, paced AXI handshakes
  // --------------------------------------------------------------------------
  int soak_read_index = -1;
  bit soak_read_conflict;
  bit soak_read_rewrite;

  // A younger command on the bank and row of an open readback may end it
  // as superseded
  function automatic void soak_note(int op, int index, int bank);
    int row_bits;

    if (soak_read_index < 0) return;
    row_bits = $clog2(RulesPerModule);
    if (op == OP_SET_BANK_MODE && bank == env.rs.bank_of(soak_read_index)) soak_read_conflict = 1;
    if (op inside {OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION} && env.rs.bank_of(
            index
        ) == env.rs.bank_of(
            soak_read_index
        ) && index % int'(RulesPerModule) == soak_read_index % int'(RulesPerModule)) begin
      soak_read_conflict = 1;
    end
  endfunction

  task automatic test_soak();
    macl_upd_db_t        db;
    macl_rule_t          r;
    bit           [31:0] value;
    int                  state;
    int                  index;
    int                  bank;
    int                  roll;
    int                  count            [int];
    int                  reads_done;
    int                  reads_superseded;
    int                  default_writes;
    longint              at_edge;
    longint              start;

    setup_full(macl_mode_e'(rng.below(2)), macl_mode_e'(rng.below(2)), 80, 1);
    update_scoreboard_only();
    miss_percent     = 15;
    regs.gap_max     = 12;
    regs.b_delay_max = 20;
    regs.r_pacing    = 12;
    reads_done       = 0;
    reads_superseded = 0;
    default_writes   = 0;
    start            = longint'(tb_if.cycle);
    for (int phase = 0; phase < 8; phase++) begin
      // paced handshakes in every other phase
      if (phase % 2 == 0) begin
        regs.stress = 1;
      end else begin
        regs.stress = 0;
      end
      traffic((phase % 3 == 0) ? 100 : 70 + rng.below(31), rng.below(101),
              (phase % 4 == 3) ? 70 + rng.below(31) : 100);
      focus_percent = 20 + rng.below(50);

      // One Set bank mode in every third phase, on the bank without an open
      // readback, which must not end the readback
      if (phase % 3 == 1) begin
        bank = rng.below(NUM_BANKS);
        if (soak_read_index >= 0) bank = !env.rs.bank_of(soak_read_index);
        regs.set_bank_mode(bank, macl_mode_e'(rng.below(2)), db);
        soak_note(OP_SET_BANK_MODE, 0, bank);
        count[OP_SET_BANK_MODE] = count.exists(OP_SET_BANK_MODE) ? count[OP_SET_BANK_MODE] + 1 : 1;
        for (int i = 0; i < 3; i++) begin
          index = random_index(bank, rng.chance(50));
          r = env.rgen.gen_rule(env.rs.type_of(index));
          focus.add(r, env.rs.type_of(index));
          regs.write_rule(index, r, db);
          soak_note(OP_WRITE_RULE, index, 0);
        end
      end
      for (int i = 0; i < 10; i++) begin
        roll = rng.below(100);
        if (roll < 10) begin
          regs.write_reg(reg_addr("DEFAULT_ACTION"), rng.next32(), RESP_OKAY, ORDER_RANDOM,
                         4'(rng.next32()));
          default_writes++;
          continue;
        end
        if (roll < 30 && soak_read_index < 0) begin
          index = random_usable();
          regs.doorbell(OP_READ_RULE, index, 0, 0, db);
          check(db.resp == RESP_OKAY, $sformatf(
                "Read rule of %0d refused with code %0d", index, db.code));
          soak_read_index    = index;
          soak_read_conflict = 0;
          soak_read_rewrite  = rng.chance(30);
          count[OP_READ_RULE] = count.exists(OP_READ_RULE) ? count[OP_READ_RULE] + 1 : 1;
          continue;
        end
        if (roll < 34) begin
          regs.write_named("CTRL", 0);
          cycles(rng.below(80));
          regs.write_named("CTRL", reg_place("CTRL.INTAKE_EN", 1));
          continue;
        end

        // a command on the row of the open readback for some readbacks
        if (soak_read_index >= 0 && soak_read_rewrite) begin
          soak_read_rewrite = 0;
          index = soak_read_index;
          if (!env.rs.usable(index)) index = random_usable();
          r = env.rgen.gen_rule(env.rs.type_of(index));
          focus.add_index(index);
          focus.add(r, env.rs.type_of(index));
          regs.write_rule(index, r, db);
          soak_note(OP_WRITE_RULE, index, 0);
          count[OP_WRITE_RULE] = count.exists(OP_WRITE_RULE) ? count[OP_WRITE_RULE] + 1 : 1;
        end else begin
          // no Set bank mode while a readback is open, so that most end DONE
          random_command(soak_read_index < 0, 0, roll);
          count[roll] = count.exists(roll) ? count[roll] + 1 : 1;
        end
        if (rng.chance(40)) cycles(rng.below(150));

        // close the readback once it has ended
        if (soak_read_index >= 0) begin
          regs.read_named("RB_STATUS", value);
          state = int'(reg_field("RB_STATUS.STATE", value));
          if (state == int'(RB_DONE)) begin
            regs.check_readback(rng.below(4));
            regs.release_readback();
            reads_done++;
            soak_read_index = -1;
          end else if (state == int'(RB_SUPERSEDED)) begin
            check(soak_read_conflict, $sformatf(
                  "readback of %0d superseded with no younger command on its row or bank",
                  soak_read_index
                  ));
            regs.release_readback();
            reads_superseded++;
            soak_read_index = -1;
          end
        end
      end
    end
    if (soak_read_index >= 0) begin
      regs.wait_readback(state, at_edge);
      if (state == int'(RB_DONE)) begin
        regs.check_readback();
        reads_done++;
      end else begin
        check(state == int'(RB_SUPERSEDED) && soak_read_conflict, $sformatf(
              "last readback of %0d ended in state %0d", soak_read_index, state));
        reads_superseded++;
      end
      regs.release_readback();
      soak_read_index = -1;
    end
    regs.wait_idle();
    regs.stress = 0;
    $display(
        "[%s] %0d cycles: %0d Write rule, %0d Delete rule, %0d Write action, %0d Commit checkers, %0d Set bank mode, %0d Read rule (%0d done, %0d superseded), %0d DEFAULT_ACTION writes",
        test_name, longint'(tb_if.cycle) - start, count.exists(1) ? count[1] : 0, count.exists(2
        ) ? count[2] : 0, count.exists(3) ? count[3] : 0, count.exists(4) ? count[4] : 0,
        count.exists(5) ? count[5] : 0, count.exists(6) ? count[6] : 0, reads_done,
        reads_superseded, default_writes);
    check(reads_done >= 1, "no readback completed");
    check(count.exists(OP_SET_BANK_MODE), "no Set bank mode issued");
  endtask


  // --------------------------------------------------------------------------
  // A readback survives younger commands on other rows and on the other bank
  // --------------------------------------------------------------------------
  task automatic test_read_other_row();
    macl_upd_db_t db;
    macl_rule_t   r;
    int           index;
    int           row;
    int           other;
    int           state;
    longint       at_edge;

    setup_full(MODE_IPV4, macl_mode_e'(rng.below(2)));
    focus_percent = 30;
    for (int n = 0; n < 4; n++) begin
      traffic(100, 30);
      cycles(50);
      do index = random_index(0); while (!env.rs.rule.exists(index) && rng.chance(80));
      row = index % int'(RulesPerModule);
      regs.doorbell(OP_READ_RULE, index, 0, 0, db);
      check(db.resp == RESP_OKAY, "Read rule refused");

      // younger commands on other rows of the bank and on the other bank
      regs.set_bank_mode(1, macl_mode_e'(!env.rs.mode[1]), db);
      for (int i = 0; i < 4; i++) begin
        do begin
          other = index_of(0, rng.below(2), rng.below(RulesPerModule));
        end while (other % int'(RulesPerModule) == row);
        focus.add_index(other);
        case (i % 3)
          0: begin
            r = env.rgen.gen_rule(MODE_IPV4);
            focus.add(r, MODE_IPV4);
            regs.write_rule(other, r, db);
          end
          1: regs.delete_rule(other, db);
          default: regs.write_action(other, rng.next32(), db);
        endcase
        other = random_index(1);
        r = env.rgen.gen_rule(env.rs.type_of(other));
        focus.add(r, env.rs.type_of(other));
        regs.write_rule(other, r, db);
      end

      // idle cycles let the probes finish
      traffic(60, 30);
      regs.wait_readback(state, at_edge);
      check(state == int'(RB_DONE), $sformatf(
            "readback of %0d ended in state %0d with no younger command on its row", index, state));
      regs.check_readback(rng.below(4));
      regs.release_readback();
      regs.wait_queue_empty();
    end
  endtask

  // --------------------------------------------------------------------------
  // Set bank mode to the mode the bank already has
  // --------------------------------------------------------------------------
  task automatic test_mode_same();
    macl_upd_db_t db;
    macl_rule_t   r;
    int           index;
    int           state;
    int           old_index   [$];
    longint       hits_before;

    setup_full(MODE_IPV4, MODE_IPV6);
    focus_percent = 60;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      traffic(100, 50);
      focus.clear();
      old_index.delete();
      for (int i = 0; i < int'(BankRules) && old_index.size() < 8; i++) begin
        index = bank * int'(BankRules) + i;
        if (env.rs.rule.exists(index) && rng.chance(30)) begin
          focus.add_index(index);
          old_index.push_back(index);
        end
      end
      cycles(200);
      hits_before = usb.hits;

      // every rule of the bank stops matching at the commit
      regs.set_bank_mode(bank, env.rs.mode[bank], db);
      check(db.resp == RESP_OKAY, "Set bank mode refused");
      for (int i = 0; i < int'(BankRules); i++) begin
        usb.forbid_from[bank*int'(BankRules)+i] = db.b_edge;
      end
      cycles(800);
      regs.read_rule(old_index[rng.below(old_index.size())], state, 0);
      check(state == int'(RB_DONE), $sformatf("readback ended in state %0d", state));
      check(regs.rb_flags[0] == 0, "model holds a rule of the flushed bank");
      regs.release_readback();
      for (int i = 0; i < int'(BankRules); i++) usb.forbid_from.delete(bank * int'(BankRules) + i);

      // the bank serves new rules
      for (int i = 0; i < 4; i++) begin
        index = old_index[i];
        r = env.rgen.gen_rule(env.rs.type_of(index));
        focus.add(r, env.rs.type_of(index));
        regs.write_rule(index, r, db);
      end
      regs.wait_queue_empty();
      cycles(400);
    end
  endtask

  // --------------------------------------------------------------------------
  // Doorbells at the edge of a full queue
  // --------------------------------------------------------------------------
  task automatic test_queue_edge();
    macl_upd_db_t     db;
    macl_upd_status_t st;
    macl_rule_t       r;
    int               index;
    int               op;
    int               accepted;
    int               refused;
    int               level_seen;
    int               state;
    longint           start;
    longint           at_edge;

    setup_full(MODE_IPV4, MODE_IPV6);
    traffic(100, 40);
    focus_percent = 30;
    cycles(100);
    accepted = 0;
    refused  = 0;
    start    = longint'(tb_if.cycle);
    while (longint'(tb_if.cycle) - start < 5000) begin
      regs.read_status(st);
      level_seen = st.queue_level;
      index = random_usable();
      op = rng.chance(50) ? OP_DELETE_RULE : OP_WRITE_ACTION;
      r = '0;
      if (op == OP_WRITE_ACTION) begin
        r.action = rng.next32();
        regs.stage_word(STG_ACTION, r.action);
      end
      focus.add_index(index);
      regs.doorbell(op, index, 0, 0, db, ORDER_TOGETHER);

      // only this master rings, so the queue can only have drained since
      if (level_seen < int'(QUEUE_DEPTH)) begin
        check(db.resp == RESP_OKAY, $sformatf(
              "doorbell refused with code %0d after STATUS showed QUEUE_LEVEL %0d",
              db.code,
              level_seen
              ));
      end
      if (db.resp == RESP_OKAY) begin
        regs.note_command(op, index, 0, 0, r);
        accepted++;
      end else begin
        check_eq("code of a refused queue command", db.code, ERR_QUEUE_FULL);
        regs.write_named("ERROR", reg_const("ERROR_ALL"));
        refused++;

        // Read rule holds no queue entry
        if (refused == 1) begin
          regs.doorbell(OP_READ_RULE, random_usable(), 0, 0, db, ORDER_TOGETHER);
          check(db.resp == RESP_OKAY, $sformatf(
                "Read rule refused with code %0d while the queue was full", db.code));
        end
      end
    end
    $display("[%s] %0d doorbells accepted, %0d refused with the queue full", test_name, accepted,
             refused);
    check(accepted >= 20 && refused >= 5, "queue rarely full or rarely free");
    traffic(50, 40);
    regs.wait_readback(state, at_edge);
    check(state == int'(RB_DONE) || state == int'(RB_SUPERSEDED), $sformatf(
          "readback started with the queue full ended in state %0d", state));
    if (state == int'(RB_DONE)) regs.check_readback();
    regs.release_readback();
    regs.wait_idle();
  endtask

  // --------------------------------------------------------------------------
  // Write action on an index never written and on a flushed bank
  // --------------------------------------------------------------------------
  task automatic test_action_unwritten();
    macl_upd_db_t        db;
    macl_rule_t          r;
    int                  index;
    int                  state;
    bit           [31:0] action;
    longint              hits_before;

    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    regs.set_default_action(rng.next32());
    traffic(80, 40);
    focus_percent = 60;
    for (int n = 0; n < 4; n++) begin
      int bank = n % NUM_BANKS;

      // a flushed bank on the second pass
      if (n >= 2) begin
        index = random_index(bank, 1);
        regs.write_rule(index, env.rgen.gen_rule(env.rs.type_of(index)), db);
        regs.wait_queue_empty();
        regs.set_bank_mode(bank, env.rs.mode[bank], db);
        check(db.resp == RESP_OKAY, "Set bank mode refused");
      end else begin
        do index = random_index(bank); while (env.rs.rule.exists(index));
      end

      // the action alone makes no rule
      r = env.rgen.gen_rule(env.rs.type_of(index));
      r.sport_use_checker = 0;
      r.dport_use_checker = 0;
      focus.clear();
      focus.add(r, env.rs.type_of(index));
      regs.write_action(index, rng.next32(), db);
      check(db.resp == RESP_OKAY, "Write action refused");
      usb.forbid_from[index] = db.b_edge;
      regs.wait_queue_empty();
      cycles(300);
      regs.read_rule(index, state, 0);
      check(state == int'(RB_DONE), $sformatf("readback ended in state %0d", state));
      check_eq("RULE_VALID after Write action alone", regs.rb_flags[0], 0);
      regs.release_readback();

      // a Write rule brings its own staged action
      usb.forbid_from.delete(index);
      action   = rng.next32();
      r.action = action;
      focus.clear();
      focus.add(r, env.rs.type_of(index));
      hits_before = usb.directed_checked;
      regs.write_rule(index, r, db);
      check(db.resp == RESP_OKAY, "Write rule refused");
      usb.action_from[index] = db.b_edge;
      usb.action_need[index] = action;
      regs.wait_queue_empty();
      cycles(400);
      check(usb.directed_checked - hits_before >= 20, $sformatf(
            "rule %0d hit %0d times after its Write rule", index, usb.directed_checked - hits_before
            ));
      usb.action_from.delete(index);
    end
  endtask


  // --------------------------------------------------------------------------
  // Read rule behind queued commands on the same bank and row
  // --------------------------------------------------------------------------
  task automatic test_read_queued();
    macl_upd_db_t     db;
    macl_upd_status_t st;
    macl_rule_t       r;
    int               index;
    int               twin;
    int               state;
    int               bank;
    longint           at_edge;

    setup_full(MODE_IPV4, MODE_IPV6);
    focus_percent = 40;
    for (int n = 0; n < 6; n++) begin
      bank = n % NUM_BANKS;
      traffic(100, 40);
      cycles(50);

      // slow Write rules of the other bank ahead in the queue
      for (int i = 0; i < 2; i++) begin
        int other = far_index(!bank);

        regs.write_rule(other, env.rgen.gen_rule(env.rs.type_of(other)), db);
      end

      index = random_index(bank);
      r = env.rgen.gen_rule(env.rs.type_of(index));
      focus.add_index(index);
      focus.add(r, env.rs.type_of(index));
      case (n / 2)
        0: begin
          regs.write_rule(index, r, db);
          regs.write_action(index, rng.next32(), db);
        end
        1: begin
          regs.write_rule(index, r, db);
          regs.delete_rule(index, db);
        end
        default: begin
          // the twin index of the same row in the other module, where the
          // bank has two
          twin = index ^ int'(RulesPerModule);
          if (!env.rs.usable(twin)) twin = index;
          regs.write_rule(twin, r, db);
          regs.write_action(index, rng.next32(), db);
        end
      endcase
      regs.read_status(st);
      check(st.queue_level >= 2, $sformatf("queue level %0d before the Read rule", st.queue_level));
      regs.doorbell(OP_READ_RULE, index, 0, 0, db);
      check(db.resp == RESP_OKAY, $sformatf("Read rule refused with code %0d", db.code));

      // idle cycles let the probes finish
      traffic(60, 40);
      regs.wait_readback(state, at_edge);
      check(state == int'(RB_DONE), $sformatf(
            "readback of %0d behind older commands on its row ended in state %0d", index, state));
      regs.check_readback(rng.below(4));
      regs.release_readback();
      regs.wait_queue_empty();
    end
  endtask


  // --------------------------------------------------------------------------
  // RB_DONE set while W1C writes clear it
  // --------------------------------------------------------------------------
  task automatic test_irq_rb_race();
    macl_upd_db_t        db;
    bit           [31:0] done_bit;
    bit           [31:0] value;
    bit           [ 1:0] resp;
    longint              lag;
    longint              set_edge;
    longint              start;
    longint              read_w;
    longint              duration;
    longint              w_edge   [$];
    int                  state;
    int                  met;
    int                  met_last;
    int                  index;

    done_bit = reg_place("IRQ.RB_DONE", 1);
    regs.wait_idle();
    regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
    regs.write_named("IRQ_ENABLE", done_bit);
    traffic(0);

    // Lag from a W1C write to irq_o falling, and the length of a readback
    // with no key offered, which is the same every time
    index = random_usable();
    regs.doorbell(OP_READ_RULE, index, 0, 0, db);
    check(db.resp == RESP_OKAY, "Read rule refused");
    read_w = db.w_edge;
    irq_first_high = -1;
    irq_watch = 1;
    do cycles(1); while (tb_if.irq_o !== 1'b1 && longint'(tb_if.cycle) - read_w < 20000);
    check(tb_if.irq_o === 1'b1, "irq_o did not rise with RB_DONE enabled");
    regs.write(reg_addr("IRQ_STATUS"), done_bit, 4'hF, resp, 0, ORDER_TOGETHER);
    start = regs.last_w_edge;
    cycles(6);
    irq_watch = 0;
    check(tb_if.irq_o === 1'b0, "irq_o high after clearing RB_DONE");
    lag = irq_last_high + 1 - start;
    duration = irq_first_high - lag - read_w;
    $display("[%s] W1C to irq_o lag %0d cycles, readback set RB_DONE %0d cycles after its W",
             test_name, lag, duration);
    check(lag >= 1 && lag <= 4, $sformatf("irq_o fell %0d cycles after the W1C write", lag));
    regs.release_readback();

    met = 0;
    met_last = 0;
    for (int round = 0; round < 40; round++) begin
      index = random_usable();
      regs.doorbell(OP_READ_RULE, index, 0, 0, db);
      check(db.resp == RESP_OKAY, "Read rule refused");
      read_w = db.w_edge;
      irq_first_high = -1;
      irq_last_high = -1;
      irq_watch = 1;

      // back-to-back W1C writes around the expected set edge
      while (longint'(tb_if.cycle) < read_w + duration - 12 + longint'(rng.below(8))) cycles(1);
      w_edge.delete();
      start = longint'(tb_if.cycle);
      while (!(irq_first_high >= 0 && w_edge.size() > 0 && rng.chance(
          60
      ))) begin
        if (longint'(tb_if.cycle) - start > 2000) fail("RB_DONE never seen set");
        regs.write(reg_addr("IRQ_STATUS"), done_bit, 4'hF, resp, 0, rng.chance(50
                   ) ? ORDER_TOGETHER : ORDER_AW_FIRST);
        check(resp == RESP_OKAY, "W1C write of IRQ_STATUS refused");
        w_edge.push_back(regs.last_w_edge);
      end
      cycles(lag + 2);
      irq_watch = 0;
      set_edge  = irq_first_high - lag;

      // only a write after the set clears it
      foreach (w_edge[k]) if (w_edge[k] == set_edge) met++;
      if (w_edge[$] == set_edge) met_last++;
      regs.read_named("IRQ_STATUS", value);
      check(((value & done_bit) != 0) == (w_edge[$] <= set_edge), $sformatf(
            "round %0d: RB_DONE %0d after the last W1C write at edge %0d, set at edge %0d",
            round,
            (value & done_bit) != 0,
            w_edge[$],
            set_edge
            ));
      regs.read_named("RB_STATUS", value);
      state = int'(reg_field("RB_STATUS.STATE", value));
      check(state == int'(RB_DONE), $sformatf("round %0d: readback in state %0d", round, state));
      regs.check_readback();
      regs.release_readback();
      regs.write_named("IRQ_STATUS", done_bit);
    end
    $display("[%s] W1C write met the set of RB_DONE in %0d rounds, %0d of them as the last write",
             test_name, met, met_last);
    check(met > 0, "no W1C write met the set of RB_DONE");
    regs.write_named("IRQ_ENABLE", 0);
    traffic(30, 30);
    cycles(200);
  endtask

  // Register, AXI and reset tests
  `include "dv/tb/update/macl_upd_regs_tests.svh"

  // Write-back and refusal bounds
  `include "dv/tb/update/macl_upd_drain_tests.svh"

  // Visibility window tests
  `include "dv/tb/update/macl_upd_window_tests.svh"

  // Shadow bound read and commit right after the write
  `include "dv/tb/update/macl_upd_shadow_tests.svh"

  // ==========================================================================
  // Dispatcher
  // ==========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regmap";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("[%s] seed %0d", test_name, seed);

    env   = new(tb_if, {32'(seed), 32'h55504454}, RulesPerModule);
    rng   = new({32'(seed), 32'h0BEEF00D});
    regs  = new(tb_if, env.axi, env.tl, env.rs, rng.fork_child());
    usb   = new(tb_if, RulesPerModule, test_name);
    focus = new(rng.fork_child(), env.rs, env.rgen);
    start_up();

    case (test_name)
      "regmap":           test_regmap();
      "saturate":         test_saturate();
      "burst4":           test_burst4();
      "read_v6_write":    test_read_v6_write();
      "mixed_catchall":   test_mixed_catchall();
      "random_gaps":      test_random_gaps();
      "commit_shadow":    test_commit_shadow();
      "read_twice":       test_read_twice();
      "bank_switch":      test_bank_switch();
      "errors":           test_errors();
      "readback_fields":  test_readback_fields();
      "delete_action":    test_delete_action();
      "read_mode_write":  test_read_mode_write();
      "read_supersede":   test_read_supersede();
      "reset_mid":        test_reset_mid();
      "irq":              test_irq();
      "reset_ready":      test_reset_ready();
      "default_action":   test_default_action();
      "netlist":          test_netlist();
      "override_race":    test_override_race();
      "staging_race":     test_staging_race();
      "mode_queued":      test_mode_queued();
      "bubbles":          test_bubbles();
      "action_rule":      test_action_rule();
      "irq_clear_race":   test_irq_clear_race();
      "regsweep":         test_regsweep();
      "axi_pace":         test_axi_pace();
      "reset_axi":        test_reset_axi();
      "soak":             test_soak();
      "read_other_row":   test_read_other_row();
      "mode_same":        test_mode_same();
      "queue_edge":       test_queue_edge();
      "action_unwritten": test_action_unwritten();
      "read_queued":      test_read_queued();
      "irq_rb_race":      test_irq_rb_race();
      "queue_drain":      test_queue_drain();
      "window_edges":     test_window_edges();
      "shadow_after_b":   test_shadow_after_b();
      default:            run_regs_test(test_name);
    endcase
    finish_test();
  end

endmodule
