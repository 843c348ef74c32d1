// ============================================================================
// macl_top_mode_tests.svh
// Bank mode pair and bank switch tests
// ============================================================================

  // ==========================================================================
  // Bank mode pairs
  // ==========================================================================
  // Both key types against the four pairs of bank modes
  task automatic test_key_types();
    macl_mode_e     modes        [NUM_BANKS];
    int             catch_all    [NUM_BANKS];
    int             expect_index;
    int             index;
    macl_key_item_t item;

    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.kgen.v6_percent = 50;
    for (int b = 0; b < NUM_BANKS; b++) catch_all[b] = b * BankRules + RulesPerModule - 1;

    for (int pair = 0; pair < 4; pair++) begin
      modes[0] = macl_mode_e'(pair[0]);
      modes[1] = macl_mode_e'(pair[1]);
      for (int b = 0; b < NUM_BANKS; b++) env.axi.set_bank_mode(b, modes[b]);
      env.axi.set_default_action(rng.next32());

      // catch-all per bank, so a key hits the lowest bank of its own type
      for (int b = 0; b < NUM_BANKS; b++) env.axi.write_rule(catch_all[b], env.rgen.match_all());
      env.axi.wait_idle();
      env.rs.refresh();
      for (int i = 0; i < 100; i++) begin
        item = env.kgen.random_key(macl_mode_e'(rng.chance(50)));
        expect_index = -1;
        for (int b = NUM_BANKS - 1; b >= 0; b--) begin
          if (modes[b] == item.ktype) expect_index = catch_all[b];
        end
        env.drv.push(directed(item, expect_index >= 0, expect_index));
      end
      env.drv.valid_percent = 90;
      env.mon.ready_percent = 80;
      drain();

      // random rules ahead of the catch-alls
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int i = 0; i < 10; i++) begin
          index = b * BankRules + rng.below(RulesPerModule - 1);
          env.axi.write_rule(index, env.rgen.gen_rule(modes[b]));
        end
      end
      env.axi.wait_idle();
      env.rs.refresh();
      run_keys(500, 90, 80);
      $display("[%s] banks %s/%s checked", test_name, modes[0].name(), modes[1].name());
    end
  endtask

  // Bank 0 full in IPv4 mode, bank 1 full in IPv6 mode, keys interleaved
  task automatic test_mixed();
    env.axi.set_bank_mode(1, MODE_IPV6);
    env.axi.wait_idle();
    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    check(env.rs.by_type[0].size() == BankRules && env.rs.by_type[1].size() == RulesPerModule,
          "mixed rule counts");
    preload(2'b11);
    env.kgen.v6_percent = 50;
    run_keys(4000, 85, 75);
    run_keys(2000, 100, 100);
  endtask

  // ==========================================================================
  // Bank switch under traffic
  // ==========================================================================
  // Bank 1 switched to IPv6 and refilled under traffic, bank 0 keeps serving
  task automatic test_bank_switch();
    int index;

    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    preload(2'b11);
    env.sb.clear_stats();

    env.kgen.v6_percent   = 30;
    env.drv.valid_percent = 100;
    env.mon.ready_percent = 100;
    env.drv.keys_left     = -1;
    env.drv.enable        = 1;
    repeat (200) @(posedge clk_i);
    env.drv.clear_measure();
    env.drv.measure = 1;

    env.axi.set_bank_mode(1, MODE_IPV6);
    env.rs.refresh();
    for (int i = 0; i < 24; i++) begin
      index = BankRules + rng.below(RulesPerModule);
      env.axi.write_rule(index, env.rgen.gen_rule(MODE_IPV6));
      env.rs.refresh();
    end
    env.axi.wait_idle();
    repeat (200) @(posedge clk_i);
    env.drv.measure = 0;
    env.drv.enable = 0;
    env.drv.keys_left = 0;
    drain();

    $display(
        "[%s] MEASURED during the switch: %0d keys in %0d cycles, fewest in a 16-cycle window %0d, %0d forced bubbles, latency min %0d max %0d",
        test_name, env.drv.measured_keys, env.drv.measured_cycles, env.drv.min_window,
        env.drv.measured_bubbles, env.sb.latency_min, env.sb.latency_max);
    check(env.drv.min_window >= 15, "fewer than 15 keys in a 16-cycle window");
    check(env.sb.latency_min == LATENCY && env.sb.latency_max == LATENCY, "latency not exactly 16");
    env.kgen.v6_percent = 50;
    run_keys(1000, 90, 80);
  endtask

  // ==========================================================================
  // Full tables in other bank-mode pairs
  // ==========================================================================
  // Both banks in IPv6 mode, dense overlaps, IPv4 keys miss everywhere
  task automatic test_v6_full();
    longint misses_before;

    env.axi.set_bank_mode(0, MODE_IPV6);
    env.axi.set_bank_mode(1, MODE_IPV6);
    env.axi.wait_idle();
    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    check(env.rs.by_type[1].size() == 2 * RulesPerModule && env.rs.by_type[0].size() == 0,
          "IPv6 rule counts");
    broaden_rules(15);

    // Bank 0 rules all want source bit 127 clear, so that a broad rule there
    // cannot hide bank 1 from every key.
    for (int i = 0; i < int'(RulesPerModule); i++) begin
      env.rs.rule[i].src_mask[ADDR_W-1]  = 1'b1;
      env.rs.rule[i].src_value[ADDR_W-1] = 1'b0;
    end
    preload(2'b11);
    env.axi.set_default_action(rng.next32());
    ports.enable = 1;
    env.kgen.v6_percent = 90;
    clear_tally();
    run_keys(4000, 85, 70);
    run_keys(2000, 100, 100);
    $display("[%s] IPv6 hits %0d in bank 0 and %0d in bank 1, IPv4 hits %0d, IPv4 misses %0d",
             test_name, tally_hits[1][0], tally_hits[1][1], tally_hits[0][0] + tally_hits[0][1],
             tally_misses[0]);
    check(env.sb.hits > 3000, "too few hits");
    check(tally_hits[1][1] > 0, "no winner in bank 1");
    check(tally_hits[0][0] + tally_hits[0][1] == 0 && tally_misses[0] > 100,
          "IPv4 keys must all miss");
    check(env.sb.strict_failed == 0, "latency not 16 for a key with res_ready high");
  endtask

  // Bank 0 in IPv6 mode ahead of bank 1 in IPv4 mode
  task automatic test_mixed_reverse();
    env.axi.set_bank_mode(0, MODE_IPV6);
    env.axi.wait_idle();
    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    check(env.rs.by_type[1].size() == RulesPerModule && env.rs.by_type[0].size() == BankRules,
          "mixed rule counts");
    broaden_rules(15);
    preload(2'b11);
    ports.enable = 1;
    env.kgen.v6_percent = 50;
    run_keys(4000, 85, 70);
    run_keys(2000, 100, 100);
    check(env.sb.hits > 3000, "too few hits");
  endtask

  // Bank 0 switched back and forth under saturating keys, bank 1 serving
  task automatic test_switch_back();
    macl_mode_e mode;
    int         index;
    int         rows;

    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    preload(2'b11);
    env.sb.clear_stats();
    env.kgen.v6_percent = 40;
    ports.updates_expected = 1;
    ports.enable = 1;

    for (int n = 0; n < 6; n++) begin
      env.drv.valid_percent = 100;
      env.mon.ready_percent = (n < 3) ? 100 : 85;
      env.drv.keys_left = -1;
      env.drv.enable = 1;
      repeat (100) @(posedge clk_i);
      if (n < 3) begin
        env.drv.clear_measure();
        env.drv.measure = 1;
      end

      mode = macl_mode_e'(n % 2 == 0);
      env.axi.set_bank_mode(0, mode);
      env.rs.refresh();
      rows = (mode == MODE_IPV6) ? RulesPerModule : BankRules;
      for (int i = 0; i < 10; i++) begin
        index = rng.below(rows);
        env.axi.write_rule(index, env.rgen.gen_rule(mode));
        env.rs.refresh();
      end
      env.axi.wait_idle();
      repeat (100) @(posedge clk_i);
      if (n < 3) begin
        env.drv.measure = 0;
        $display(
            "[%s] MEASURED switch %0d to %s: %0d keys in %0d cycles, fewest in a 16-cycle window %0d, %0d forced bubbles",
            test_name, n, mode.name(), env.drv.measured_keys, env.drv.measured_cycles,
            env.drv.min_window, env.drv.measured_bubbles);
        check(env.drv.min_window >= 15, "fewer than 15 keys in a 16-cycle window");
      end
    end
    stop_keys();
    drain();
    check(env.sb.strict_failed == 0, "latency not 16 for a key with res_ready high");
    check(ports.bubbles > 0, "no forced bubble seen");
  endtask

  // ==========================================================================
  // Every rule matching, both banks in IPv6 mode
  // ==========================================================================
  // Rows of bank 0 are then deleted in order through the front door under
  // saturating keys, so the winner walks up to bank 1.
  task automatic test_all_match_v6();
    macl_key_item_t item;

    env.axi.set_bank_mode(0, MODE_IPV6);
    env.axi.set_bank_mode(1, MODE_IPV6);
    env.axi.wait_idle();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < int'(RulesPerModule); i++)
      env.rs.add(b * BankRules + i, env.rgen.match_all());
    end
    preload(2'b11);
    env.axi.set_default_action(rng.next32());
    ports.enable = 1;
    for (int i = 0; i < 600; i++) begin
      item = env.kgen.random_key(macl_mode_e'(rng.chance(70)));
      env.drv.push(directed(item, item.ktype == MODE_IPV6, 0));
    end
    env.drv.valid_percent = 100;
    env.mon.ready_percent = 80;
    drain();

    ports.updates_expected = 1;
    env.kgen.v6_percent = 80;
    env.kgen.hit_percent = 0;
    env.drv.valid_percent = 100;
    env.mon.ready_percent = 100;
    env.drv.keys_left = -1;
    env.drv.enable = 1;
    for (int i = 0; i < int'(RulesPerModule); i++) begin
      env.axi.delete_rule(i);
      env.rs.refresh();
    end
    env.axi.wait_idle();
    stop_keys();
    drain();

    for (int i = 0; i < 400; i++) begin
      item = env.kgen.random_key(macl_mode_e'(rng.chance(70)));
      env.drv.push(directed(item, item.ktype == MODE_IPV6, BankRules));
    end
    drain();
  endtask

  // ==========================================================================
  // Bank 1 switched while bank 0 serves IPv6 keys
  // ==========================================================================
  task automatic test_switch_v6();
    int         index;
    macl_mode_e mode;

    env.axi.set_bank_mode(0, MODE_IPV6);
    env.axi.wait_idle();
    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    preload(2'b11);
    env.sb.clear_stats();
    env.kgen.v6_percent = 50;
    ports.updates_expected = 1;
    ports.enable = 1;

    for (int n = 0; n < 4; n++) begin
      saturate(100, 100);
      clear_tally();
      env.drv.clear_measure();
      env.drv.measure = 1;
      mode = macl_mode_e'(n % 2 == 0);
      env.axi.set_bank_mode(1, mode);
      env.rs.refresh();
      for (int i = 0; i < 8; i++) begin
        index = BankRules + rng.below((mode == MODE_IPV6) ? RulesPerModule : BankRules);
        env.axi.write_rule(index, env.rgen.gen_rule(mode));
        env.rs.refresh();
      end
      env.axi.wait_idle();
      repeat (100) @(posedge clk_i);
      env.drv.measure = 0;
      $display(
          "[%s] MEASURED bank 1 to %s: %0d keys in %0d cycles, fewest in a 16-cycle window %0d, %0d IPv6 hits in bank 0",
          test_name, mode.name(), env.drv.measured_keys, env.drv.measured_cycles,
          env.drv.min_window, tally_hits[MODE_IPV6][0]);
      check(env.drv.min_window >= 15, "fewer than 15 keys in a 16-cycle window");
      check(tally_hits[MODE_IPV6][0] > 200, "bank 0 served too few IPv6 keys during the switch");
    end
    stop_keys();
    drain();
    check(env.sb.strict_failed == 0 && env.sb.latency_max == LATENCY, "latency not 16");
  endtask
