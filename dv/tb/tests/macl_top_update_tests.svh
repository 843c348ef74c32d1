// ============================================================================
// macl_top_update_tests.svh
// Command, readback and commit tests under traffic
// ============================================================================

  // ==========================================================================
  // Commands on a few indices at module and bank edges under full traffic
  // ==========================================================================
  // Broad rules at the edges compete with a full table, and writes, deletes
  // and action writes on them are rung back to back, so the queue is often
  // full and one index often has several entries in flight.
  task automatic test_override_mix();
    int         hot      [$];
    int         usable   [$];
    int         index;
    int         commands;
    macl_rule_t r;
    macl_mode_e mode;

    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    broaden_rules(20);
    preload(2'b11);
    env.sb.clear_stats();
    hot = '{
        0,
        1,
        RulesPerModule - 1,
        RulesPerModule,
        RulesPerModule + 1,
        BankRules - 1,
        BankRules,
        BankRules + 1,
        BankRules + RulesPerModule - 1,
        BankRules + RulesPerModule,
        NumRules - 1
    };
    env.kgen.v6_percent = 30;
    env.kgen.recent_percent = 50;
    ports.updates_expected = 1;
    ports.enable = 1;
    commands = 0;

    for (int phase = 0; phase < 3; phase++) begin
      env.drv.valid_percent = 100;
      env.mon.ready_percent = (phase == 1) ? 80 : 100;
      env.drv.keys_left     = -1;
      env.drv.enable        = 1;
      if (phase == 2) begin
        pattern_kind = 1;
        pattern_stop = 0;
        fork
          ready_pattern();
        join_none
      end
      if (phase == 1) begin
        env.axi.set_bank_mode(1, MODE_IPV6);
        env.rs.refresh();
      end

      usable.delete();
      foreach (hot[i]) if (env.rs.usable(hot[i])) usable.push_back(hot[i]);
      for (int n = 0; n < 40; n++) begin
        index = usable[rng.below(usable.size())];
        mode  = env.rs.type_of(index);
        if (env.rs.rule.exists(index)) env.kgen.note_recent(env.rs.rule[index], mode);
        case (rng.below(
            10
        ))
          0, 1, 2, 3: begin
            r = env.rgen.gen_rule(mode);
            if (rng.chance(50)) begin
              r.src_mask = prefix_mask((mode == MODE_IPV6) ? ADDR_W : V4_ADDR_W, rng.below(5));
              r.dst_mask = '0;
            end
            env.kgen.note_recent(r, mode);
            env.axi.write_rule(index, r);
          end
          4, 5, 6: env.axi.delete_rule(index);
          default: env.axi.write_action(index, rng.next32());
        endcase
        env.rs.refresh();
        commands++;
      end
      env.axi.wait_idle();
      repeat (50) @(posedge clk_i);
      pattern_stop = 1;
      stop_keys();
      drain();
    end
    $display("[%s] %0d commands on %0d edge indices, %0d doorbells refused for a full queue",
             test_name, commands, hot.size(), env.axi.queue_full);
    check(env.axi.queue_full > 0, "queue never full");
    check(env.sb.strict_failed == 0, "latency not 16 for a key with res_ready high");
  endtask

  // Random mix of commands, checker commits, bank switches, backpressure
  // patterns and withdrawn keys over a full table
  task automatic test_soak();
    int         index;
    int         bank;
    int         dir;
    int         number;
    macl_mode_e mode;

    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    broaden_rules(10);
    preload(2'b11);
    env.kgen.v6_percent      = 35;
    env.kgen.recent_percent  = 30;
    env.drv.withdraw_percent = 20;
    ports.updates_expected   = 1;
    ports.enable             = 1;
    env.drv.valid_percent    = 100;
    env.mon.ready_percent    = 100;
    env.drv.keys_left        = -1;
    env.drv.enable           = 1;

    for (int n = 0; n < 48; n++) begin
      if (n % 8 == 0) begin
        pattern_stop = 1;
        @(posedge clk_i);
        pattern_kind = rng.below(6);
        pattern_stop = 0;
        env.drv.valid_percent = rng.chance(70) ? 100 : 50 + rng.below(50);
        fork
          ready_pattern();
        join_none
      end
      case (rng.below(
          20
      ))
        0: begin
          bank = rng.below(NUM_BANKS);
          env.axi.set_bank_mode(bank, macl_mode_e'(~env.rs.mode[bank]));
        end
        1, 2: begin
          for (int i = 0; i < 4; i++) begin
            dir    = rng.below(2);
            number = rng.below(NUM_CHECKERS);
            env.rgen.gen_bounds(env.rs);
            env.axi.set_shadow(dir, number, env.rs.bounds[dir][number]);
          end
          for (int d = 0; d < 2; d++) begin
            for (int k = 0; k < NUM_CHECKERS; k++) begin
              env.rs.bounds[d][k] = macl_bounds_t'(macl_model_shadow_bounds(env.tl.last(), d, k));
            end
          end
          env.axi.commit_checkers();
        end
        3, 4, 5: begin
          index = rng.below(NumRules);
          if (env.rs.usable(index)) env.axi.delete_rule(index);
        end
        6, 7: begin
          index = rng.below(NumRules);
          if (env.rs.usable(index)) env.axi.write_action(index, rng.next32());
        end
        default: begin
          index = rng.chance(50) ? rng.below(NumRules) :
              env.rs.bank_of(rng.below(NumRules)) * BankRules;
          if (env.rs.usable(index)) begin
            mode = env.rs.type_of(index);
            if (env.rs.rule.exists(index)) env.kgen.note_recent(env.rs.rule[index], mode);
            env.axi.write_rule(index, env.rgen.gen_rule(mode));
            env.kgen.note_recent(env.rs.rule[index], mode);
          end
        end
      endcase
      env.rs.refresh();
      repeat (rng.below(120)) @(posedge clk_i);
    end
    env.axi.wait_idle();
    pattern_stop = 1;
    stop_keys();
    drain();
    $display("[%s] %0d doorbells, %0d refused for a full queue, %0d keys withdrawn", test_name,
             env.axi.doorbells, env.axi.queue_full, env.drv.withdrawn);
  endtask

  // ==========================================================================
  // Readback probes under saturating keys
  // ==========================================================================
  // Probes take slots like write-back, so intake keeps 15 keys in every 16
  // cycles. The second readback shares its slots with a Write rule.
  task automatic test_readback_load();
    localparam bit [1:0] RbDone = 2'd2;

    bit [31:0] value;
    int        index;
    int        other;
    int        code;
    int        polls;

    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    preload(2'b11);
    env.sb.clear_stats();
    ports.updates_expected = 1;
    ports.enable = 1;
    saturate(100, 100);
    env.drv.clear_measure();
    env.drv.measure = 1;

    for (int n = 0; n < 2; n++) begin
      index = env.rs.by_type[0][rng.below(env.rs.by_type[0].size())];
      env.axi.doorbell(OP_READ_RULE, index, 0, 0, code);
      check(code == 0, $sformatf("Read rule of %0d refused with code %0d", index, code));
      if (n == 1) begin
        do
        other = rng.below(NumRules);
        while (other % BankRules % RulesPerModule == index % BankRules % RulesPerModule);
        env.axi.write_rule(other, env.rgen.gen_rule(MODE_IPV4));
        env.rs.refresh();
      end
      polls = 0;
      do begin
        repeat (64) @(posedge clk_i);
        env.axi.read_reg(REG_RB_STATUS, value);
        polls++;
      end while (value[1:0] != RbDone && polls < 2000);
      check(value[1:0] == RbDone, $sformatf("readback of %0d ended in state %0d", index, value[1:0]
            ));
      check(value[2] == 1'b1 && value[27:16] == 12'(index), $sformatf(
            "readback of %0d: RB_STATUS %h", index, value));
      env.axi.write_reg(REG_RB_CTRL, 32'h1);
    end
    env.drv.measure = 0;
    stop_keys();
    drain();
    $display(
        "[%s] MEASURED during two readbacks: %0d keys in %0d cycles, fewest in a 16-cycle window %0d, %0d forced bubbles",
        test_name, env.drv.measured_keys, env.drv.measured_cycles, env.drv.min_window,
        env.drv.measured_bubbles);
    check(env.drv.min_window >= 15, "fewer than 15 keys in a 16-cycle window");
    check(env.drv.measured_bubbles > 500, "too few forced bubbles for the probes");
    check(env.sb.strict_failed == 0 && env.sb.latency_max == LATENCY, "latency not 16");
  endtask

  // ==========================================================================
  // Commit checkers and a Write rule naming a moved checker, back to back
  // ==========================================================================
  // The rule is staged before the commit, so the two doorbells are only a
  // few cycles apart, and keys between them must see neither, the commit, or
  // both.
  task automatic test_commit_then_write();
    logic           [ADDR_W-1:0] dst;
    macl_bounds_t                set_a    [NUM_CHECKERS];
    macl_bounds_t                set_b    [NUM_CHECKERS];
    macl_rule_t                  r;
    macl_key_item_t              item;
    macl_key_t                   key;
    int                          index;
    int                          number;
    int                          p;
    longint                      commit_b;
    longint                      min_gap;

    min_gap = 1000;
    for (int c = 0; c < NUM_CHECKERS; c++) begin
      int unsigned lo;

      lo = rng.below(30000);
      set_a[c] = '{lower: 16'(lo), upper: 16'(lo + rng.below(500))};
      lo = 32768 + rng.below(30000);
      set_b[c] = '{lower: 16'(lo), upper: 16'(lo + rng.below(500))};
    end
    env.axi.set_bank_mode(1, MODE_IPV6);
    env.rs.bounds[0] = set_a;
    env.rs.bounds[1] = set_a;
    env.axi.load_bounds();
    env.rs.add(RulesPerModule - 1, env.rgen.match_all());
    env.rs.add(BankRules + RulesPerModule - 1, env.rgen.match_all());
    frontdoor_load(0, NumRules - 1);
    env.axi.wait_idle();
    ports.updates_expected = 1;
    ports.enable = 1;
    env.drv.valid_percent = 100;
    env.mon.ready_percent = 95;
    env.drv.keys_left = -1;
    env.drv.enable = 1;
    env.kgen.hit_percent = 0;
    env.kgen.v6_percent = 30;

    for (int n = 0; n < 40; n++) begin
      index  = (n % 2) * BankRules + rng.below(RulesPerModule - 1);
      number = rng.below(NUM_CHECKERS);
      dst    = rng.bits128();
      r      = host_rule(dst, env.rs.type_of(index));
      if (rng.chance(50)) begin
        r.sport_use_checker = 1;
        r.sport_checker     = 4'(number);
      end else begin
        r.dport_use_checker = 1;
        r.dport_checker     = 4'(number);
      end

      // new shadow set and the staged rule first
      for (int d = 0; d < 2; d++) begin
        for (int c = 0; c < NUM_CHECKERS; c++) begin
          env.axi.set_shadow(d, c, (n % 2 == 0) ? set_b[c] : set_a[c]);
        end
      end
      env.axi.stage_rule(r);

      // keys at the old and new range of the number, to the new rule
      for (int m = 0; m < 24; m++) begin
        item = key_to(dst, env.rs.type_of(index));
        key  = item.data;
        p    = port_in((m % 2 == 0) ? set_a[number] : set_b[number]);
        if (r.sport_use_checker) key.sport = 16'(p);
        else key.dport = 16'(p);
        item.data = key;
        env.drv.push(item);
      end
      env.axi.commit_checkers();
      commit_b = env.axi.last_b_edge;
      env.axi.command(OP_WRITE_RULE, index, 0, 0);
      if (env.axi.last_w_edge - commit_b < min_gap) min_gap = env.axi.last_w_edge - commit_b;
      env.rs.add(index, r);
      for (int d = 0; d < 2; d++) env.rs.bounds[d] = (n % 2 == 0) ? set_b : set_a;
      while (env.drv.queue.size() > 0) @(posedge clk_i);
      env.axi.delete_rule(index);
      repeat (rng.below(20)) @(posedge clk_i);
    end
    stop_keys();
    drain();
    $display("[%s] Write rule W handshake %0d edges or more after the B of its Commit checkers",
             test_name, min_gap);
    check(min_gap <= 4, "the two doorbells were not back to back");
  endtask
