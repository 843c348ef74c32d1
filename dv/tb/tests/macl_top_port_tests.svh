// ============================================================================
// macl_top_port_tests.svh
// Key port, result port and range checker tests
// ============================================================================

  // ==========================================================================
  // Tests of the key and result ports
  // ==========================================================================
  // Credits, result offers and latency under backpressure patterns,
  // INTAKE_EN, and a reset with every credit taken
  task automatic test_credits();
    longint strict_before;
    longint accepted_before;
    longint hits_before;
    longint release_edge;

    env.axi.set_bank_mode(1, MODE_IPV6);
    env.axi.wait_idle();
    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    preload(2'b11);
    env.kgen.v6_percent = 40;

    ports.enable = 1;
    probe_stop = 0;
    fork
      comb_probe();
    join_none

    // each pattern with a saturating source and a bursty one
    for (int kind = 0; kind < 6; kind++) begin
      pattern_kind  = kind;
      pattern_stop  = 0;
      strict_before = env.sb.strict_checked;
      fork
        ready_pattern();
      join_none
      saturate(1500, (kind == 5) ? 60 : 100);
      pattern_stop = 1;
      stop_keys();
      drain();
      $display("[%s] pattern %0d: %0d keys with res_ready high throughout, latency 16 checked",
               test_name, kind, env.sb.strict_checked - strict_before);
    end
    check(env.sb.strict_failed == 0, "latency not 16 for a key with res_ready high");
    check(ports.credit_stops > 0, "credits never ran out");

    // INTAKE_EN 0 closes the key port, checked from the B handshake on
    saturate(100, 100);
    ports.enable = 0;
    env.axi.write_reg(REG_CTRL, 32'h0);
    ports.intake_open = 0;
    ports.enable = 1;
    accepted_before = env.drv.accepted;
    repeat (300) @(posedge clk_i);
    check(env.drv.accepted == accepted_before, "keys accepted with INTAKE_EN 0");
    ports.enable = 0;
    env.axi.write_reg(REG_CTRL, 32'h1);
    ports.intake_open = 1;
    ports.enable = 1;
    repeat (300) @(posedge clk_i);
    check(env.drv.accepted - accepted_before > 250, "intake did not resume with INTAKE_EN 1");

    // reset while every credit is taken and the result port is stalled
    env.mon.hold_low = 1;
    repeat (60) @(posedge clk_i);
    check(env.sb.outstanding() == RESULT_DEPTH, $sformatf(
          "%0d keys in flight before the reset, %0d expected", env.sb.outstanding(), RESULT_DEPTH));
    ports.enable = 0;
    hits_before  = env.sb.hits;
    apply_reset(3);
    release_edge = longint'(tb_if.cycle);
    env.mon.hold_low = 0;
    env.axi.wait_init_done();
    ports.enable = 1;
    repeat (400) @(posedge clk_i);
    stop_keys();
    drain();
    check(env.drv.last_accept_edge > release_edge, "no key accepted after the reset");
    check(env.sb.hits == hits_before, "a rule still matches after reset");

    probe_stop = 1;
    @(posedge clk_i);
    $display("[%s] %0d mid-cycle probes of key_ready_o, %0d changes", test_name, probe_count,
             probe_errors);
    check(probe_count > 5000, "too few mid-cycle probes");
    check(probe_errors == 0, "key_ready_o follows key_valid_i or res_ready_i combinationally");
  endtask

  // Keys withdrawn or replaced while key_ready_o is low, under forced
  // bubbles, exhausted credits and a closed intake
  task automatic test_withdraw();
    int index;

    env.axi.set_bank_mode(1, MODE_IPV6);
    env.axi.wait_idle();
    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    preload(2'b11);
    env.kgen.v6_percent      = 40;
    env.drv.withdraw_percent = 50;
    ports.updates_expected   = 1;
    ports.enable             = 1;
    probe_stop               = 0;
    fork
      comb_probe();
    join_none

    // forced bubbles from Write rule doorbells, results taken at once
    saturate(50, 100);
    for (int i = 0; i < 12; i++) begin
      index = rng.below(NumRules);
      if (env.rs.usable(index)) env.axi.write_rule(index, env.rgen.gen_rule(env.rs.type_of(index)));
      env.rs.refresh();
    end
    env.axi.wait_idle();

    // credits used up by result stalls
    pattern_kind = 3;
    pattern_stop = 0;
    fork
      ready_pattern();
    join_none
    saturate(1500, 100);
    pattern_stop = 1;

    // intake closed for a while
    ports.enable = 0;
    env.axi.write_reg(REG_CTRL, 32'h0);
    repeat (100) @(posedge clk_i);
    env.axi.write_reg(REG_CTRL, 32'h1);
    ports.enable = 1;
    repeat (300) @(posedge clk_i);
    stop_keys();
    drain();
    probe_stop = 1;
    @(posedge clk_i);
    $display(
        "[%s] %0d keys withdrawn before a handshake, %0d mid-cycle probes of key_ready_o, %0d changes",
        test_name, env.drv.withdrawn, probe_count, probe_errors);
    check(env.drv.withdrawn > 200, "too few keys withdrawn");
    check(probe_errors == 0, "key_ready_o follows key_valid_i or res_ready_i combinationally");
  endtask

  // ==========================================================================
  // Range checkers at their edges, and Commit checkers under traffic
  // ==========================================================================
  task automatic test_checker_edges();
    macl_bounds_t                edges        [       16];
    macl_bounds_t                set_a        [        2] [NUM_CHECKERS];
    macl_bounds_t                set_b        [        2] [NUM_CHECKERS];
    macl_bounds_t                old_set      [        2] [NUM_CHECKERS];
    logic           [ADDR_W-1:0] dst_of       [int];
    int                          pair_src     [int];
    int                          pair_dst     [int];
    int                          catch_all    [NUM_BANKS];
    int                          probes       [        $];
    int                          base;
    int                          index;
    int                          expect_index;
    int                          p;
    int                          q;
    int                          dir;
    int                          k;
    macl_mode_e                  mode;
    macl_rule_t                  r;
    macl_key_item_t              item;
    macl_key_t                   key;
    longint                      mixes;
    macl_key_item_t              batch        [        $];
    chandle                      before_state;
    chandle                      after_state;
    logic           [ TAG_W-1:0] first_tag;
    int                          raced_tag    [        $];
    int                          raced_commit [        $];
    bit                          raced_differs[        $];
    longint                      commit_w     [       24];
    longint                      commit_b     [       24];
    int                          differing;
    int                          in_window;

    edges = '{
        '{lower: 16'd0, upper: 16'd0},
        '{lower: 16'd65535, upper: 16'd65535},
        '{lower: 16'd0, upper: 16'd65535},
        '{lower: 16'd32767, upper: 16'd32768},
        '{lower: 16'd32768, upper: 16'd65535},
        '{lower: 16'd0, upper: 16'd32767},
        '{lower: 16'd255, upper: 16'd256},
        '{lower: 16'd15, upper: 16'd16},
        '{lower: 16'd4095, upper: 16'd4096},
        '{lower: 16'd1000, upper: 16'd999},
        '{lower: 16'd1, upper: 16'd1},
        '{lower: 16'd65534, upper: 16'd65535},
        '{lower: 16'd0, upper: 16'd1},
        '{lower: 16'd65535, upper: 16'd0},
        '{lower: 16'd32768, upper: 16'd32768},
        '{lower: 16'd61440, upper: 16'd61695}
    };

    // both directions get the edges in their own order
    for (int d = 0; d < 2; d++) begin
      int order[16];

      foreach (order[i]) order[i] = i;
      for (int i = 15; i > 0; i--) begin
        int j = rng.below(i + 1);
        int t = order[i];
        order[i] = order[j];
        order[j] = t;
      end
      foreach (order[i]) env.rs.bounds[d][i] = edges[order[i]];
    end
    env.axi.set_bank_mode(1, MODE_IPV6);
    env.axi.load_bounds();
    ports.updates_expected = 1;
    ports.enable = 1;

    // per bank: one rule per checker and direction, eight pairs, a catch-all
    for (int b = 0; b < NUM_BANKS; b++) begin
      mode         = (b == 0) ? MODE_IPV4 : MODE_IPV6;
      base         = b * BankRules;
      catch_all[b] = base + RulesPerModule - 1;
      for (int d = 0; d < 2; d++) begin
        for (int c = 0; c < NUM_CHECKERS; c++) begin
          index = base + 2 * (d * NUM_CHECKERS + c);
          dst_of[index] = rng.bits128();
          r = host_rule(dst_of[index], mode);
          if (d == 0) begin
            r.sport_use_checker = 1;
            r.sport_checker     = 4'(c);
          end else begin
            r.dport_use_checker = 1;
            r.dport_checker     = 4'(c);
          end
          env.rs.add(index, r);
        end
      end
      for (int j = 0; j < 8; j++) begin
        index = base + 2 * 2 * NUM_CHECKERS + 1 + j;
        dst_of[index] = rng.bits128();
        pair_src[index] = rng.below(NUM_CHECKERS);
        pair_dst[index] = rng.below(NUM_CHECKERS);
        r = host_rule(dst_of[index], mode);
        r.sport_use_checker = 1;
        r.sport_checker = 4'(pair_src[index]);
        r.dport_use_checker = 1;
        r.dport_checker = 4'(pair_dst[index]);
        env.rs.add(index, r);
      end
      env.rs.add(catch_all[b], env.rgen.match_all());
    end
    frontdoor_load(0, NumRules - 1);
    env.axi.wait_idle();

    // every single-checker rule probed at and next to both bounds
    for (int n = 0; n < 3; n++) begin
      foreach (dst_of[i]) begin
        if (pair_src.exists(i)) continue;
        dir = ((i % BankRules) / 2) / NUM_CHECKERS;
        k = ((i % BankRules) / 2) % NUM_CHECKERS;
        mode = env.rs.type_of(i);
        probes = '{
            env.rs.bounds[dir][k].lower,
            env.rs.bounds[dir][k].upper,
            (env.rs.bounds[dir][k].lower + 65535) % 65536,
            (env.rs.bounds[dir][k].upper + 1) % 65536,
            0,
            65535,
            rng.below(65536)
        };
        foreach (probes[j]) begin
          item = key_to(dst_of[i], mode);
          key  = item.data;
          if (dir == 0) key.sport = 16'(probes[j]);
          else key.dport = 16'(probes[j]);
          item.data = key;
          expect_index = in_range(env.rs.bounds[dir][k], probes[j]) ? i :
              catch_all[env.rs.bank_of(i)];
          env.drv.push(directed(item, 1, expect_index));
        end
      end
      env.drv.valid_percent = 95;
      env.mon.ready_percent = 85;
      drain();
    end

    // pairs: both ports must be in range
    foreach (pair_src[i]) begin
      mode = env.rs.type_of(i);
      for (int n = 0; n < 12; n++) begin
        item = key_to(dst_of[i], mode);
        key = item.data;
        p = port_in(env.rs.bounds[0][pair_src[i]]);
        q = port_in(env.rs.bounds[1][pair_dst[i]]);
        key.sport = (p >= 0 && n % 3 != 0) ? 16'(p) : 16'(rng.next32());
        key.dport = (q >= 0 && n % 3 != 1) ? 16'(q) : 16'(rng.next32());
        item.data = key;
        expect_index = (in_range(env.rs.bounds[0][pair_src[i]], key.sport) &&
                        in_range(env.rs.bounds[1][pair_dst[i]], key.dport)) ? i :
            catch_all[env.rs.bank_of(i)];
        env.drv.push(directed(item, 1, expect_index));
      end
    end
    drain();

    // Two sets whose ranges never overlap: a lookup that took the source
    // bounds of one set and the destination bounds of the other would hit
    // a pair rule that neither set lets through.
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < NUM_CHECKERS; c++) begin
        int unsigned lo;

        lo = rng.below(30000);
        set_a[d][c] = '{lower: 16'(lo), upper: 16'(lo + rng.below(2000))};
        lo = 32768 + rng.below(30000);
        set_b[d][c] = '{lower: 16'(lo), upper: 16'(lo + rng.below(2000))};
      end
    end

    env.kgen.v6_percent = 50;
    env.kgen.hit_percent = 95;
    env.kgen.mutate_percent = 30;
    env.drv.valid_percent = 100;
    env.mon.ready_percent = 90;
    env.drv.keys_left = -1;
    env.drv.enable = 1;
    mixes = 0;
    for (int n = 0; n < 24; n++) begin
      old_set = env.rs.bounds;
      if (n % 4 == 3) env.rgen.gen_bounds(env.rs);
      else if (n % 2 == 0) env.rs.bounds = set_a;
      else env.rs.bounds = set_b;
      for (int d = 0; d < 2; d++) begin
        for (int c = 0; c < NUM_CHECKERS; c++) env.axi.set_shadow(d, c, env.rs.bounds[d][c]);
      end

      // Keys queued so that they meet the commit: keys that only a mixed
      // set would let hit a pair rule, and keys at the old and new edges of
      // the single-checker rules. Each key's result before and after the
      // commit comes from the model.
      batch.delete();
      foreach (pair_src[i]) begin
        for (int m = 0; m < 2; m++) begin
          item = key_to(dst_of[i], env.rs.type_of(i));
          key  = item.data;
          p    = port_in((m == 1) ? env.rs.bounds[0][pair_src[i]] : old_set[0][pair_src[i]]);
          q    = port_in((m == 1) ? old_set[1][pair_dst[i]] : env.rs.bounds[1][pair_dst[i]]);
          if (p < 0 || q < 0) continue;
          key.sport = 16'(p);
          key.dport = 16'(q);
          item.data = key;
          batch.push_back(item);
          mixes++;
        end
      end
      for (int j = 0; j < 48; j++) begin
        int i;
        int edge_port;

        do i = rng.below(NumRules); while (!dst_of.exists(i) || pair_src.exists(i));
        dir = ((i % BankRules) / 2) / NUM_CHECKERS;
        k   = ((i % BankRules) / 2) % NUM_CHECKERS;
        case (rng.below(
            4
        ))
          0: edge_port = old_set[dir][k].lower;
          1: edge_port = old_set[dir][k].upper;
          2: edge_port = env.rs.bounds[dir][k].lower;
          default: edge_port = env.rs.bounds[dir][k].upper;
        endcase
        item = key_to(dst_of[i], env.rs.type_of(i));
        key  = item.data;
        if (dir == 0) key.sport = 16'(edge_port);
        else key.dport = 16'(edge_port);
        item.data = key;
        batch.push_back(item);
      end
      batch.shuffle();

      before_state = macl_model_copy(env.tl.last());
      after_state  = macl_model_copy(env.tl.last());
      void'(macl_model_doorbell(after_state, doorbell_word(OP_COMMIT_CHECKERS, 0, 0, 0)));
      first_tag = env.drv.next_tag;
      foreach (batch[j]) begin
        int          hit_before;
        int          hit_after;
        int          index_before;
        int          index_after;
        int unsigned action_before;
        int unsigned action_after;

        hit_before = macl_model_lookup(before_state, batch[j].data, int'(batch[j].ktype),
                                       index_before, action_before);
        hit_after = macl_model_lookup(after_state, batch[j].data, int'(batch[j].ktype), index_after,
                                      action_after);
        raced_tag.push_back(int'(TAG_W'(first_tag + j)));
        raced_commit.push_back(n);
        raced_differs.push_back(hit_before != hit_after || index_before != index_after);
        env.drv.push(batch[j]);
      end
      macl_model_free(before_state);
      macl_model_free(after_state);

      env.axi.commit_checkers();
      commit_w[n] = env.axi.last_w_edge;
      commit_b[n] = env.axi.last_b_edge;
      while (env.drv.queue.size() > 0) @(posedge clk_i);
      repeat (10 + rng.below(40)) @(posedge clk_i);
    end
    stop_keys();
    drain();
    @(posedge clk_i);

    // keys accepted between the W and B edges of their commit, or just
    // before, whose first match the commit changes
    differing = 0;
    in_window = 0;
    foreach (raced_tag[j]) begin
      longint at_edge;

      check(accept_edge_by_tag.exists(raced_tag[j]), "a raced key was never accepted");
      at_edge = accept_edge_by_tag[raced_tag[j]];
      if (at_edge >= commit_w[raced_commit[j]] - 2 && at_edge <= commit_b[raced_commit[j]]) begin
        in_window++;
        if (raced_differs[j]) differing++;
      end
    end
    $display(
        "[%s] 24 commits under traffic, %0d keys aimed at a mixed set, %0d keys accepted in a commit window, %0d of them with a result the commit changes",
        test_name, mixes, in_window, differing);
    check(mixes > 100, "too few keys aimed at a mixed set");
    check(differing >= 20, "too few keys in a commit window depend on the bounds");
  endtask
