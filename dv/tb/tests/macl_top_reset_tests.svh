// ============================================================================
// macl_top_reset_tests.svh
// Reset tests of the top-level bench
// ============================================================================

  // ==========================================================================
  // Reset with keys in flight
  // ==========================================================================
  // Reset in mid-traffic, then a key and an AXI read in the first cycle after
  task automatic test_reset();
    bit [31:0] id;
    longint    hits_before;
    longint    checked_before;
    longint    release_edge;
    longint    first_accept;

    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    preload(2'b11);
    env.axi.set_default_action(rng.next32() | 1);

    for (int n = 0; n < 3; n++) begin
      env.drv.valid_percent = (n == 0) ? 100 : 80;
      env.mon.ready_percent = 70;
      env.drv.keys_left     = -1;
      env.drv.enable        = 1;
      repeat (300 + rng.below(300)) @(posedge clk_i);
      check(env.sb.outstanding() > 0, "no key in flight at reset");

      // reset with keys in flight and keys still offered
      env.drv.valid_percent = 100;
      apply_reset(2 + rng.below(8));
      release_edge = longint'(tb_if.cycle);
      fork
        begin
          @(posedge clk_i);
          check(tb_if.key_valid_i === 1'b1 && tb_if.s_axi_arvalid_i === 1'b1, $sformatf(
                "first edge after reset: key_valid %b arvalid %b",
                tb_if.key_valid_i,
                tb_if.s_axi_arvalid_i
                ));
        end
      join_none
      hits_before    = env.sb.hits;
      checked_before = env.sb.checked;
      env.axi.max_delay = 0;
      env.axi.read_reg(REG_ID, id);
      env.axi.max_delay = 3;
      check(id == ID_VALUE, $sformatf("ID after reset reads %h", id));
      env.drv.valid_percent = (n == 0) ? 100 : 80;
      first_accept = -1;
      for (int i = 0; i < 2000 && first_accept < 0; i++) begin
        @(posedge clk_i);
        if (env.drv.last_accept_edge > release_edge) first_accept = env.drv.last_accept_edge;
      end
      check(first_accept >= 0, "key port did not come back after reset");
      $display("[%s] reset %0d: first key accepted %0d cycles after release", test_name, n,
               first_accept - release_edge);
      repeat (400) @(posedge clk_i);
      env.drv.enable = 0;
      env.drv.keys_left = 0;
      drain();
      $display("[%s] reset %0d: %0d results after reset, %0d hits", test_name, n,
               env.sb.checked - checked_before, env.sb.hits - hits_before);
      check(env.sb.checked - checked_before > 100, "too few results after reset");
      check(env.sb.hits == hits_before, "a rule still matches after reset");

      // the block serves again once rules are written
      env.axi.load_bounds();
      for (int i = 0; i < 6; i++) begin
        int index = rng.below(NumRules);

        env.axi.write_rule(index, env.rs.rule[index]);
      end
      env.axi.wait_idle();
      env.drv.enable = 1;
      env.drv.keys_left = 500;
      drain();
      env.drv.enable = 0;
    end
  endtask

  // ==========================================================================
  // State after reset
  // ==========================================================================
  // Bounds never committed hit port 0 only, a reset with every credit taken
  // and bank 1 in IPv6 mode returns both banks to IPv4, and the key port
  // takes all 17 credits again.
  task automatic test_reset_state();
    logic           [ADDR_W-1:0] dst_src;
    logic           [ADDR_W-1:0] dst_dst;
    bit             [      31:0] value;
    int                          src_checker;
    int                          dst_checker;
    int                          ports_list      [4];
    longint                      accepted_before;
    macl_rule_t                  r;
    macl_key_item_t              item;
    macl_key_t                   key;

    ports.reset_checks     = 1;
    ports.enable           = 1;
    ports.updates_expected = 1;

    for (int round = 0; round < 2; round++) begin
      // active bounds read 0 and hit port 0 only
      for (int k = 0; k < NUM_CHECKERS; k++) begin
        env.axi.read_reg(REG_SRC_ACTIVE + 12'(4 * k), value);
        check(value == 0, $sformatf("round %0d: SRC_ACTIVE%0d reads %h", round, k, value));
        env.axi.read_reg(REG_DST_ACTIVE + 12'(4 * k), value);
        check(value == 0, $sformatf("round %0d: DST_ACTIVE%0d reads %h", round, k, value));
      end
      env.axi.read_reg(REG_STATUS, value);
      check(value[9:8] == 2'b00, $sformatf("round %0d: STATUS %h, banks not IPv4", round, value));
      foreach (env.rs.bounds[d, k]) env.rs.bounds[d][k] = '0;

      src_checker = rng.below(NUM_CHECKERS);
      dst_checker = rng.below(NUM_CHECKERS);
      dst_src = rng.bits128();
      dst_dst = rng.bits128();
      r = host_rule(dst_src, MODE_IPV4);
      r.sport_use_checker = 1;
      r.sport_checker = 4'(src_checker);
      env.axi.write_rule(BankRules + RulesPerModule + 3, r);
      r = host_rule(dst_dst, MODE_IPV4);
      r.dport_use_checker = 1;
      r.dport_checker = 4'(dst_checker);
      env.axi.write_rule(BankRules + RulesPerModule + 5, r);
      env.axi.wait_idle();
      env.rs.refresh();

      ports_list = '{0, 1, 65535, 1 + rng.below(65534)};
      for (int n = 0; n < 20; n++) begin
        foreach (ports_list[p]) begin
          item = key_to(dst_src, MODE_IPV4);
          key = item.data;
          key.sport = 16'(ports_list[p]);
          item.data = key;
          env.drv.push(directed(item, p == 0, (p == 0) ? BankRules + RulesPerModule + 3 : 0));
          item = key_to(dst_dst, MODE_IPV4);
          key = item.data;
          key.dport = 16'(ports_list[p]);
          item.data = key;
          env.drv.push(directed(item, p == 0, (p == 0) ? BankRules + RulesPerModule + 5 : 0));
          // IPv6 keys miss in IPv4 banks
          item = key_to(dst_src, MODE_IPV6);
          env.drv.push(directed(item, 0, 0));
        end
      end
      env.drv.valid_percent = 90;
      env.mon.ready_percent = 80;
      drain();
      if (round == 1) break;

      // bank 1 to IPv6 with a full table, checkers committed, then a reset
      // in mid-traffic with every credit taken
      env.axi.set_bank_mode(1, MODE_IPV6);
      env.axi.wait_idle();
      env.rgen.gen_bounds(env.rs);
      env.axi.load_bounds();
      env.rgen.fill(env.rs, 0, NumRules);
      preload(2'b11);
      env.kgen.v6_percent = 60;
      saturate(300, 100);
      env.mon.hold_low = 1;
      repeat (40) @(posedge clk_i);
      check(env.sb.outstanding() == RESULT_DEPTH && tb_if.res_valid_o === 1'b1,
            "results not waiting before the reset");
      ports.enable = 0;
      @(negedge clk_i);
      tb_if.rst_ni = 1'b0;
      #1;
      check(tb_if.res_valid_o === 1'b0 && tb_if.key_ready_o === 1'b0,
            "res_valid_o or key_ready_o still high once rst_ni is low");
      repeat (3) @(posedge clk_i);
      #4 tb_if.rst_ni = 1'b1;
      accepted_before = env.drv.accepted;
      env.axi.reset_cache();
      env.rs.clear();
      env.rs.refresh();
      env.axi.wait_init_done();
      ports.enable = 1;

      // 17 keys accepted back to back with the result port stalled, then
      // the port closes
      repeat (60) @(posedge clk_i);
      check(env.drv.accepted - accepted_before == RESULT_DEPTH, $sformatf(
            "%0d keys accepted after the reset with the result port stalled",
            env.drv.accepted - accepted_before
            ));
      env.mon.hold_low = 0;
      stop_keys();
      drain();
    end
  endtask

  // ==========================================================================
  // First forced bubble after a reset
  // ==========================================================================
  // The key port first opens in the cycle after the fourth rising edge that
  // follows the rise of rst_ni. Cycles are counted from 1, the cycle that
  // ends on the first edge after the rise.
  localparam int BubbleOpenCycle = 5;
  localparam int BubbleRounds = 21;
  localparam int BubbleRoundChecks = 8;

  bit     bubble_ready       [$];
  bit     bubble_valid       [$];
  longint bubble_first_edge;
  int     bubble_b_cycle;
  int     bubble_delay;
  int     bubble_code;
  int     bubble_checks;
  int     bubble_errors;
  string  bubble_first_error;
  bit     bubble_first_done;

  function automatic void bubble_expect(bit condition, string message);
    bubble_checks++;
    if (condition) return;
    bubble_errors++;
    if (bubble_errors == 1) bubble_first_error = message;
    $display("[%s] ERROR %s", test_name, message);
  endfunction

  function automatic longint bubble_edge(int cycle);
    return bubble_first_edge + longint'(cycle) - 1;
  endfunction

  // First cycle from the given one with key_ready_o low, 0 if none
  function automatic int bubble_first_low(int from);
    for (int cycle = from; cycle <= bubble_ready.size(); cycle++) begin
      if (!bubble_ready[cycle-1]) return cycle;
    end
    return 0;
  endfunction

  function automatic string bubble_where(int cycle);
    return (cycle == 0) ? "no cycle" : $sformatf("cycle %0d", bubble_edge(cycle));
  endfunction

  // Called in the time step in which rst_ni rises. The Write rule doorbell
  // uses the staging registers as reset left them, because a staging write
  // would hold it back past the chosen cycle. That rule matches every key
  // with action 0.
  task automatic bubble_sample(int delay);
    int saved_delay;
    int index;

    bubble_ready.delete();
    bubble_valid.delete();
    bubble_b_cycle = 0;
    bubble_delay   = delay;
    bubble_code    = -1;
    index          = rng.below(NumRules);

    fork
      begin
        repeat (delay) @(posedge clk_i);
        saved_delay       = env.axi.max_delay;
        env.axi.max_delay = 0;
        env.axi.doorbell(OP_WRITE_RULE, index, 0, 0, bubble_code);
        env.axi.max_delay = saved_delay;
        env.rs.add(index, '0);
        env.rs.refresh();
      end
      begin
        for (int cycle = 1; cycle <= 64 + delay; cycle++) begin
          @(posedge clk_i);
          if (cycle == 1) bubble_first_edge = longint'(tb_if.cycle);
          bubble_ready.push_back(tb_if.key_ready_o === 1'b1);
          bubble_valid.push_back(tb_if.key_valid_i === 1'b1);
          if (bubble_b_cycle == 0 && tb_if.s_axi_bvalid_o === 1'b1) bubble_b_cycle = cycle;
          if (bubble_b_cycle > 0 && cycle >= bubble_b_cycle + int'(BUBBLE_SPACING)) break;
        end
      end
    join
  endtask

  // CTRL resets with INTAKE_EN set, so no CTRL write is made and the key port
  // opens on its own in cycle BubbleOpenCycle. The other conditions of a
  // forced bubble then hold in the B cycle of every round: the block answers
  // a doorbell only after initialization, INTAKE_EN is 1, and results are
  // taken at once, so at most 16 of the 17 credits are ever taken.
  task automatic bubble_check(int round);
    int            expected;
    int            first_low;
    int            next_low;
    bit            valid_held;
    bit            closed_before_open;
    bit     [31:0] value;
    longint        expected_edge;

    check(bubble_b_cycle > 0, $sformatf(
          "round %0d: no B response within %0d cycles of release", round, bubble_ready.size()));
    expected      = bubble_b_cycle;
    expected_edge = bubble_edge(expected);

    // doorbell accepted
    bubble_expect(bubble_code == 0, $sformatf(
                  "round %0d: doorbell refused with code %0d", round, bubble_code));

    // key port closed until initialization ends
    closed_before_open = 1;
    for (int cycle = 1; cycle < BubbleOpenCycle; cycle++) begin
      if (bubble_ready[cycle-1]) closed_before_open = 0;
    end
    bubble_expect(
        closed_before_open, $sformatf(
        "round %0d: key_ready_o high before cycle %0d after release", round, BubbleOpenCycle));

    // B response after initialization
    bubble_expect(expected >= BubbleOpenCycle, $sformatf(
                  "round %0d: B response offered in cycle %0d after release, before initialization ended",
                  round,
                  expected
                  ));

    // a key offered in every cycle
    valid_held = 1;
    foreach (bubble_valid[i]) if (i + 1 >= BubbleOpenCycle && !bubble_valid[i]) valid_held = 0;
    bubble_expect(valid_held, $sformatf("round %0d: key_valid_i dropped after release", round));

    // first forced bubble in the B cycle
    first_low = bubble_first_low(BubbleOpenCycle);
    bubble_expect(first_low == expected, $sformatf(
                  "round %0d: first forced bubble expected in cycle %0d (B response first offered), observed in %s",
                  round,
                  expected_edge,
                  bubble_where(first_low)
                  ));

    // next one BubbleSpacing cycles later
    next_low = bubble_first_low(expected + 1);
    bubble_expect(next_low == expected + int'(BUBBLE_SPACING), $sformatf(
                  "round %0d: second forced bubble expected in cycle %0d, observed in %s",
                  round,
                  expected_edge + BUBBLE_SPACING,
                  bubble_where(next_low)
                  ));

    // The entry needs 17 slots and has had two, so it is still queued
    env.axi.read_reg(REG_STATUS, value);
    bubble_expect(value[STATUS_QUEUE_LEVEL_LSB+:3] == 3'd1, $sformatf(
                  "round %0d: QUEUE_LEVEL %0d after the second forced bubble, expected 1",
                  round,
                  value[STATUS_QUEUE_LEVEL_LSB+:3]
                  ));
    env.axi.read_reg(REG_CTRL, value);
    bubble_expect(value == 32'h1, $sformatf("round %0d: CTRL reads %h after reset", round, value));

    $display(
        "[%s] round %0d: doorbell offered in cycle %0d after release, B in cycle %0d, forced bubbles in cycles %0d and %0d (expected %0d and %0d)",
        test_name, round, bubble_delay + 1, expected, first_low, next_low, expected,
        expected + int'(BUBBLE_SPACING));
  endtask

  // Round 0 starts from the reset of start_up, with random initial state, so
  // it runs beside the STATUS polls that end start_up. Those use the read
  // channel only.
  initial begin
    @(posedge clk_i);
    if (test_name == "bubble_reset") begin
      env.drv.valid_percent = 100;
      env.drv.keys_left     = -1;
      env.drv.enable        = 1;
      wait (tb_if.rst_ni === 1'b1);
      bubble_sample(0);
      bubble_first_done = 1;
    end
  end

  // Each later round rings Write rule doorbells under a saturating key
  // stream, resets within 15 cycles of a forced bubble, and rings one more
  // doorbell 0 to 20 cycles after the release.
  task automatic test_bubble_reset();
    int     gap;
    int     doorbells;
    int     close_rounds;
    longint bubble_seen;
    longint reset_edge;
    longint distance;

    env.mon.ready_percent = 100;
    env.mon.hold_low      = 0;
    wait (bubble_first_done);
    bubble_check(0);

    for (int round = 1; round <= BubbleRounds; round++) begin
      doorbells = 1 + rng.below(2);
      for (int n = 0; n < doorbells; n++) begin
        env.axi.write_rule(rng.below(NumRules), env.rgen.gen_rule(MODE_IPV4));
      end

      // forced bubble before the reset
      bubble_seen = -1;
      for (int cycle = 0; cycle < 4 * BUBBLE_SPACING && bubble_seen < 0; cycle++) begin
        @(posedge clk_i);
        if (tb_if.key_valid_i === 1'b1 && tb_if.key_ready_o === 1'b0) bubble_seen = tb_if.cycle;
      end
      bubble_expect(bubble_seen >= 0, $sformatf(
                    "round %0d: no forced bubble seen before the reset", round));

      gap = (7 * round) % BUBBLE_SPACING;
      repeat (gap) @(posedge clk_i);
      reset_edge = longint'(tb_if.cycle);
      apply_reset(1 + rng.below(3));
      env.rs.clear();
      env.rs.refresh();
      bubble_sample(round - 1);
      bubble_check(round);
      distance = bubble_edge(bubble_b_cycle) - bubble_seen;
      if (distance < BUBBLE_SPACING) close_rounds++;
      $display(
          "[%s] round %0d: reset %0d cycles after the forced bubble of cycle %0d, which is %0d cycles before the B cycle",
          test_name, round, reset_edge - bubble_seen, bubble_seen, distance);
    end

    $display(
        "[%s] %0d rounds, %0d with fewer than %0d cycles between the bubbles around the reset, %0d bubble checks, %0d failed",
        test_name, BubbleRounds + 1, close_rounds, BUBBLE_SPACING, bubble_checks, bubble_errors);
    check(bubble_checks == BubbleRounds * (BubbleRoundChecks + 1) + BubbleRoundChecks, $sformatf(
          "%0d bubble checks made", bubble_checks));
    check(bubble_errors == 0, $sformatf(
          "%0d bubble checks failed, first: %s", bubble_errors, bubble_first_error));
    stop_keys();
  endtask
