// ============================================================================
// macl_top_traffic_tests.svh
// Random traffic, performance and bench self-checks
// ============================================================================

  // ==========================================================================
  // Random traffic and performance
  // ==========================================================================
  // Full IPv4 table, keys biased to hit, random backpressure
  task automatic test_random_full();
    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    preload(2'b11);
    run_keys(6000, 75, 65);
    run_keys(3000, 100, 90);
  endtask

  // Full table, saturating source, result port open: latency 16 for every key
  task automatic test_latency();
    longint checked_before;

    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    preload(2'b11);
    env.sb.clear_stats();
    checked_before = env.sb.checked;
    env.drv.clear_measure();
    env.drv.measure = 1;
    run_keys(3000, 100, 100);
    env.drv.measure = 0;
    $display("[%s] MEASURED latency: %0d keys, min %0d max %0d cycles, %0d with latency 16",
             test_name, env.sb.checked - checked_before, env.sb.latency_min, env.sb.latency_max,
             env.sb.strict_checked - env.sb.strict_failed);
    check(env.sb.strict_checked == env.sb.checked - checked_before,
          "latency check did not cover every key");
    check(env.sb.latency_min == LATENCY && env.sb.latency_max == LATENCY, "latency not exactly 16");
    $display("[%s] MEASURED without updates: %0d forced bubbles in %0d cycles", test_name,
             env.drv.measured_bubbles, env.drv.measured_cycles);
    check(env.drv.measured_bubbles == 0, "key_ready dropped with no update work");
  endtask

  // Saturating source while Write rule doorbells keep the engine busy
  task automatic test_throughput();
    bit  stop;
    int  writes;
    real rate;

    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    preload(2'b11);
    env.sb.clear_stats();
    env.kgen.recent_percent = 40;

    stop                    = 0;
    writes                  = 0;
    env.drv.valid_percent   = 100;
    env.mon.ready_percent   = 100;
    env.drv.keys_left       = -1;
    env.drv.enable          = 1;
    fork
      begin
        while (!stop) begin
          int         index = rng.chance(50) ? rng.below(64) : rng.below(NumRules);
          macl_rule_t r = env.rgen.gen_rule(env.rs.type_of(index));

          if (env.rs.rule.exists(index))
            env.kgen.note_recent(env.rs.rule[index], env.rs.type_of(index));
          env.kgen.note_recent(r, env.rs.type_of(index));
          env.axi.write_rule(index, r);
          writes++;
        end
      end
      begin
        repeat (100) @(posedge clk_i);
        env.drv.clear_measure();
        env.drv.measure = 1;
        repeat (6000) @(posedge clk_i);
        env.drv.measure = 0;
        stop = 1;
      end
    join
    env.drv.enable = 0;
    env.drv.keys_left = 0;
    drain();

    rate = 16.0 * real'(env.drv.measured_keys) / real'(env.drv.measured_cycles);
    $display(
        "[%s] MEASURED throughput: %0d keys in %0d cycles (%.3f keys per 16 cycles), fewest keys in any 16-cycle window %0d, %0d forced bubbles, %0d Write rule doorbells (%0d refused for a full queue)",
        test_name, env.drv.measured_keys, env.drv.measured_cycles, rate, env.drv.min_window,
        env.drv.measured_bubbles, writes, env.axi.queue_full);
    $display("[%s] MEASURED latency under updates: min %0d max %0d", test_name, env.sb.latency_min,
             env.sb.latency_max);
    check(env.drv.measured_bubbles > 0, "no forced bubble seen, update load missing");
    check(env.drv.min_window >= 15, "fewer than 15 keys in a 16-cycle window");
    check(env.sb.latency_min == LATENCY && env.sb.latency_max == LATENCY,
          "latency not exactly 16 under updates");
  endtask

  // Result stalls of 100 cycles or more with a saturating source
  task automatic test_stall();
    longint accepted_at_start;
    longint strict_before;
    longint checked_before;
    int     stall_cycles;
    int     during_stall;
    int     max_during_stall;

    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    preload(2'b11);

    env.drv.valid_percent = 100;
    env.mon.ready_percent = 100;
    env.drv.keys_left     = -1;
    env.drv.enable        = 1;
    max_during_stall      = 0;
    for (int n = 0; n < 4; n++) begin
      repeat (200 + rng.below(200)) @(posedge clk_i);
      stall_cycles = 100 + rng.below(120);
      accepted_at_start = env.drv.accepted;
      env.mon.hold_low = 1;
      repeat (stall_cycles) @(posedge clk_i);
      check(tb_if.key_ready_o === 1'b0 && tb_if.res_valid_o === 1'b1, $sformatf(
            "stall %0d: key_ready %b res_valid %b with every credit taken",
            n,
            tb_if.key_ready_o,
            tb_if.res_valid_o
            ));
      check(env.sb.outstanding() == RESULT_DEPTH, $sformatf(
            "stall %0d: %0d keys in flight, %0d credits expected",
            n,
            env.sb.outstanding(),
            RESULT_DEPTH
            ));
      during_stall = env.drv.accepted - accepted_at_start;
      if (during_stall > max_during_stall) max_during_stall = during_stall;
      env.mon.hold_low = 0;
      strict_before = env.sb.strict_checked;
      checked_before = env.sb.checked;
      repeat (300) @(posedge clk_i);
      $display(
          "[%s] MEASURED stall %0d: %0d cycles, %0d keys accepted during it, %0d results after it, %0d keys accepted after it with latency exactly 16",
          test_name, n, stall_cycles, during_stall, env.sb.checked - checked_before,
          env.sb.strict_checked - strict_before);
      check(env.sb.strict_checked - strict_before > 200, "too few keys after the stall");
    end
    env.drv.enable = 0;
    env.drv.keys_left = 0;
    drain();
    check(max_during_stall <= RESULT_DEPTH, "intake did not stop during a result stall");
    check(env.sb.strict_failed == 0, "latency after a stall not 16");
  endtask

  // ==========================================================================
  // Front-door loads
  // ==========================================================================
  // Rules, checkers and edits through the front door, IPv4 banks
  task automatic test_frontdoor_v4();
    int index;

    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    for (int i = 0; i < 96; i++) begin
      index = rng.below(NumRules);
      env.rs.add(index, env.rgen.gen_rule(MODE_IPV4));
    end
    frontdoor_load(0, NumRules - 1);
    env.axi.wait_idle();
    run_keys(1500, 80, 75);

    // deletes, action edits and rewrites under traffic
    env.drv.valid_percent = 70;
    env.drv.keys_left     = -1;
    env.drv.enable        = 1;
    for (int i = 0; i < 30; i++) begin
      env.rs.refresh();
      index = env.rs.by_type[0][rng.below(env.rs.by_type[0].size())];
      case (rng.below(
          3
      ))
        0: env.axi.delete_rule(index);
        1: env.axi.write_action(index, rng.next32());
        default: env.axi.write_rule(index, env.rgen.gen_rule(MODE_IPV4));
      endcase
    end
    env.axi.wait_idle();
    env.rs.refresh();
    env.drv.keys_left = 1000;
    drain();
  endtask

  // IPv6 in both banks, rules through the front door
  task automatic test_frontdoor_v6();
    int index;

    env.axi.set_bank_mode(0, MODE_IPV6);
    env.axi.set_bank_mode(1, MODE_IPV6);
    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    for (int i = 0; i < 64; i++) begin
      index = rng.below(NUM_BANKS) * BankRules + rng.below(RulesPerModule);
      env.rs.add(index, env.rgen.gen_rule(MODE_IPV6));
    end
    frontdoor_load(0, NumRules - 1);
    env.axi.wait_idle();
    env.kgen.v6_percent = 90;
    run_keys(2000, 80, 75);
  endtask

  // ==========================================================================
  // Bench self-checks
  // ==========================================================================
  // Stride compiler against the model's field semantics, no lookups
  task automatic test_selfcheck();
    macl_rule_t     r;
    macl_key_item_t item;
    macl_strides_t  value;
    macl_strides_t  mask;
    macl_strides_t  strides;
    chandle         m;
    int             agree;
    int             matched;
    int             index;
    int             strides_n;

    env.rgen.gen_bounds(env.rs);
    m = env.tl.last();
    for (int d = 0; d < 2; d++) begin
      for (int k = 0; k < NUM_CHECKERS; k++) macl_model_set_shadow(m, d, k, env.rs.bounds[d][k]);
    end
    void'(macl_model_doorbell(m, doorbell_word(OP_COMMIT_CHECKERS, 0, 0, 0)));
    void'(macl_model_doorbell(m, doorbell_word(OP_SET_BANK_MODE, 0, 1, 1)));
    env.rs.mode[1] = MODE_IPV6;
    agree = 0;
    matched = 0;
    for (int i = 0; i < 4000; i++) begin
      index = (i % 2 == 0) ? 5 : BankRules + 5;
      r = env.rgen.gen_rule(env.rs.type_of(index));
      env.rs.add(index, r);
      void'(macl_model_write_rule(m, index, rule_to_staging(r)));
      item = rng.chance(80) ? env.kgen.from_rule(index, rng.chance(30)) :
          env.kgen.random_key(env.rs.type_of(index));
      macl_rule_compiler::compile(r, env.rs.type_of(index), value, mask);
      strides = macl_rule_compiler::key_strides(
          item.data,
          item.ktype,
          16'(macl_model_checker_hits(
              m, 0, int'(item.data[271:256])
          )),
          16'(macl_model_checker_hits(
              m, 1, int'(item.data[287:272])))
      );
      strides_n = (item.ktype == MODE_IPV6) ? V6_STRIDES : V4_STRIDES;
      if (macl_rule_compiler::stride_match(
              value, mask, strides, strides_n
          ) != 1'(macl_model_rule_matches(
              m, index, item.data, int'(item.ktype)
          ))) begin
        fail($sformatf("compiler and model disagree on rule %0d", index));
      end
      agree++;
      if (macl_model_rule_matches(m, index, item.data, int'(item.ktype)) != 0) matched++;
    end
    $display("[%s] %0d rule/key pairs agree, %0d of them match", test_name, agree, matched);
    check(matched > 1000 && matched < agree - 500, "selfcheck keys not balanced");
    env.rs.clear();
    env.tl.reset();
    scoreboard_selfcheck();

    // a few lookups so the DUT path runs too
    run_keys(200, 100, 100);
  endtask

  // The scoreboard must flag each wrong field and a wrong latency
  task automatic scoreboard_selfcheck();
    macl_key_item_t probe;
    macl_result_t   good;
    macl_result_t   bad;
    int             errors_before;
    int             checked_before;
    int             flagged;

    probe             = env.kgen.random_key(MODE_IPV4);
    probe.tag         = 16'h1234;
    good.tag          = probe.tag;
    good.ktype        = probe.ktype;
    good.inner        = probe.inner;
    good.hit          = 1'b0;
    good.index        = '0;
    good.action       = macl_model_default_action(env.tl.last());
    errors_before     = env.sb.errors;
    checked_before    = env.sb.checked;
    env.sb.max_report = 0;
    flagged           = 0;
    for (int f = 0; f < 8; f++) begin
      bad = good;
      case (f)
        0: bad.tag = good.tag ^ 16'h1;
        1: bad.ktype = macl_mode_e'(~good.ktype);
        2: bad.inner = ~good.inner;
        3: bad.hit = 1'b1;
        4: bad.index = RULE_IDX_W'(5);
        5: bad.action = good.action ^ 32'h8000_0000;
        default: ;
      endcase
      env.sb.key_accepted(probe, 1000 * (f + 1));
      env.sb.result(bad, 1000 * (f + 1) + ((f == 6) ? 17 : (f == 7) ? 15 : 16), -1);
      if (env.sb.errors > errors_before + flagged) flagged++;
    end
    env.sb.key_accepted(probe, 9000);
    env.sb.result(good, 9016, -1);
    check(env.sb.errors == errors_before + 8, $sformatf(
          "scoreboard flagged %0d of 8 faults", env.sb.errors - errors_before));
    env.sb.errors     = errors_before;
    env.sb.checked    = checked_before;
    env.sb.max_report = 10;
    env.sb.clear_stats();
    $display("[%s] scoreboard flags all 8 planted faults", test_name);
  endtask
