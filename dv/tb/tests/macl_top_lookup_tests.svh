// ============================================================================
// macl_top_lookup_tests.svh
// Directed lookup tests at the rule set corners
// ============================================================================

  // ==========================================================================
  // Corner cases
  // ==========================================================================
  // Empty tables: every key misses and returns the default action
  task automatic test_empty();
    bit [31:0] action;

    for (int phase = 0; phase < 3; phase++) begin
      if (phase == 2) env.axi.set_bank_mode(1, MODE_IPV6);
      action = rng.next32();
      env.axi.set_default_action(action);
      for (int i = 0; i < 600; i++) begin
        env.drv.push(directed(env.kgen.random_key(macl_mode_e'(rng.chance(40))), 0, 0));
      end
      env.drv.valid_percent = 80;
      env.mon.ready_percent = 70;
      drain();
    end
  endtask

  // /0, /32 and /128 prefixes in an IPv4 bank and an IPv6 bank
  task automatic test_prefix();
    localparam int V4Any = BankRules - 1;
    localparam int V6Src = BankRules + 2;
    localparam int V6Dst = BankRules + 4;
    localparam int V6Near = BankRules + 6;
    localparam int V6Any = BankRules + RulesPerModule - 1;

    logic           [ADDR_W-1:0] host4;
    logic           [ADDR_W-1:0] host6_src;
    logic           [ADDR_W-1:0] host6_dst;
    logic           [ADDR_W-1:0] a;
    macl_rule_t                  r;
    macl_key_item_t              item;
    macl_key_t                   key;
    int                          bit_index;

    env.axi.set_bank_mode(1, MODE_IPV6);
    host4       = rng.bits128();
    host6_src   = rng.bits128();
    host6_dst   = rng.bits128();

    // IPv4: host /32 at 3, neighbour /31 at 7, everything /0 last in bank 0
    r           = env.rgen.match_all();
    r.src_value = host4;
    r.src_mask  = {rng.bits128() >> 32, 32'hFFFF_FFFF};
    env.rs.add(3, r);
    r = env.rgen.match_all();
    r.src_value = host4 ^ 128'h1;
    r.src_mask = {96'h0, 32'hFFFF_FFFE};
    env.rs.add(7, r);
    env.rs.add(V4Any, env.rgen.match_all());

    // IPv6: source host, destination host, source /127, everything /0 last
    r = env.rgen.match_all();
    r.src_value = host6_src;
    r.src_mask = '1;
    env.rs.add(V6Src, r);
    env.rs.add(V6Dst, host_rule(host6_dst, MODE_IPV6));
    r = env.rgen.match_all();
    r.src_value = host6_src;
    r.src_mask = prefix_mask(ADDR_W, 127);
    env.rs.add(V6Near, r);
    env.rs.add(V6Any, env.rgen.match_all());
    frontdoor_load(0, NumRules - 1);

    for (int i = 0; i < 40; i++) begin
      // IPv4 host, its /31 neighbour, the upper address bits ignored
      item = env.kgen.random_key(MODE_IPV4);
      key = item.data;
      key.src[31:0] = host4[31:0];
      item.data = key;
      env.drv.push(directed(item, 1, 3));
      key.src[0] = ~key.src[0];
      item.data  = key;
      env.drv.push(directed(item, 1, 7));
      bit_index = 1 + rng.below(31);
      key.src[bit_index] = ~key.src[bit_index];
      item.data = key;
      env.drv.push(directed(item, 1, V4Any));

      // IPv6 hosts and single-bit misses over the whole address
      item = env.kgen.random_key(MODE_IPV6);
      key = item.data;
      key.src = host6_src;
      item.data = key;
      env.drv.push(directed(item, 1, V6Src));
      key.src[0] = ~key.src[0];
      item.data  = key;
      env.drv.push(directed(item, 1, V6Near));
      a = host6_src;
      bit_index = (i == 0) ? 127 : 1 + rng.below(127);
      a[bit_index] = ~a[bit_index];
      key.src = a;
      item.data = key;
      env.drv.push(directed(item, 1, V6Any));
      key.src   = rng.bits128();
      key.dst   = host6_dst;
      item.data = key;
      env.drv.push(directed(item, 1, V6Dst));
      bit_index = (i == 1) ? 127 : rng.below(128);
      key.dst[bit_index] = ~key.dst[bit_index];
      item.data = key;
      env.drv.push(directed(item, 1, V6Any));
    end
    env.drv.valid_percent = 90;
    env.mon.ready_percent = 80;
    drain();
    env.kgen.v6_percent = 50;
    run_keys(1500, 90, 80);
  endtask

  // A 0 to 65,535 checker next to a don't-care port, unset and empty checkers
  task automatic test_full_range();
    logic           [ADDR_W-1:0] dst_x;
    logic           [ADDR_W-1:0] dst_y;
    logic           [ADDR_W-1:0] dst_z;
    macl_rule_t                  r;
    macl_key_item_t              item;
    macl_key_t                   key;
    int unsigned                 ports [6];

    env.rgen.gen_bounds(env.rs);
    env.rs.bounds[0][5]  = '{upper: 16'hFFFF, lower: 16'h0000};
    env.rs.bounds[1][9]  = '{upper: 16'hFFFF, lower: 16'h0000};
    env.rs.bounds[0][3]  = '{upper: 16'd50, lower: 16'd100};
    env.rs.bounds[0][15] = '{upper: 16'h0000, lower: 16'h0000};
    env.axi.load_bounds();

    dst_x               = rng.bits128();
    dst_y               = rng.bits128();
    dst_z               = rng.bits128();

    r                   = host_rule(dst_x, MODE_IPV4);
    r.sport_use_checker = 1;
    r.sport_checker     = 5;
    env.rs.add(10, r);
    env.rs.add(11, host_rule(dst_x, MODE_IPV4));
    env.rs.add(20, host_rule(dst_y, MODE_IPV4));
    r                   = host_rule(dst_y, MODE_IPV4);
    r.dport_use_checker = 1;
    r.dport_checker     = 9;
    env.rs.add(21, r);
    r                   = host_rule(dst_z, MODE_IPV4);
    r.sport_use_checker = 1;
    r.sport_checker     = 15;
    env.rs.add(30, r);
    r                   = host_rule(dst_z, MODE_IPV4);
    r.sport_use_checker = 1;
    r.sport_checker     = 3;
    env.rs.add(31, r);
    r                   = host_rule(dst_z, MODE_IPV4);
    r.dport_use_checker = 1;
    r.dport_checker     = 9;
    env.rs.add(32, r);
    frontdoor_load(0, NumRules - 1);

    ports = '{0, 1, 65534, 65535, 75, 0};
    for (int i = 0; i < 60; i++) begin
      ports[5] = rng.below(65536);
      foreach (ports[p]) begin
        item = key_to(dst_x, MODE_IPV4);
        key = item.data;
        key.sport = 16'(ports[p]);
        key.dport = 16'(ports[(p+i)%6]);
        item.data = key;
        env.drv.push(directed(item, 1, 10));
        key.dst   = dst_y;
        item.data = key;
        env.drv.push(directed(item, 1, 20));
        key.dst   = dst_z;
        item.data = key;
        env.drv.push(directed(item, 1, (ports[p] == 0) ? 30 : 32));
      end
    end
    env.drv.valid_percent = 85;
    env.mon.ready_percent = 75;
    drain();
  endtask

  // Keys that hit several overlapping checkers at once
  task automatic test_multi_checker();
    logic           [ADDR_W-1:0] dst_x;
    macl_rule_t                  r;
    macl_key_item_t              item;
    macl_key_t                   key;
    int                          order     [16];
    int                          checker_at[int];
    int unsigned                 probes    [ $];
    int                          best;
    int                          hits;
    int                          max_hits;
    macl_bounds_t                b;

    env.rgen.gen_bounds(env.rs);
    env.rs.bounds[0][0]  = '{lower: 16'd0, upper: 16'd1023};
    env.rs.bounds[0][1]  = '{lower: 16'd80, upper: 16'd80};
    env.rs.bounds[0][2]  = '{lower: 16'd0, upper: 16'd65535};
    env.rs.bounds[0][3]  = '{lower: 16'd50, upper: 16'd100};
    env.rs.bounds[0][4]  = '{lower: 16'd1024, upper: 16'd65535};
    env.rs.bounds[0][5]  = '{lower: 16'd79, upper: 16'd81};
    env.rs.bounds[0][6]  = '{lower: 16'd443, upper: 16'd443};
    env.rs.bounds[0][7]  = '{lower: 16'd0, upper: 16'd0};
    env.rs.bounds[0][8]  = '{lower: 16'd65535, upper: 16'd65535};
    env.rs.bounds[0][9]  = '{lower: 16'd1000, upper: 16'd2000};
    env.rs.bounds[0][10] = '{lower: 16'd1500, upper: 16'd1600};
    env.rs.bounds[0][11] = '{lower: 16'd80, upper: 16'd443};
    env.rs.bounds[0][12] = '{lower: 16'd2000, upper: 16'd1000};
    env.rs.bounds[0][13] = '{lower: 16'd1, upper: 16'd65534};
    env.rs.bounds[0][14] = '{lower: 16'd1600, upper: 16'd1600};
    env.rs.bounds[0][15] = '{lower: 16'd81, upper: 16'd1023};
    env.axi.load_bounds();

    // one rule per source checker, in shuffled priority
    foreach (order[k]) order[k] = k;
    for (int k = 15; k > 0; k--) begin
      int j = rng.below(k + 1);
      int t = order[k];
      order[k] = order[j];
      order[j] = t;
    end
    dst_x = rng.bits128();
    foreach (order[k]) begin
      r                   = host_rule(dst_x, MODE_IPV4);
      r.sport_use_checker = 1;
      r.sport_checker     = 4'(order[k]);
      env.rs.add(100 + 7 * k, r);
      checker_at[100+7*k] = order[k];
    end
    // and pairs that need both ports in range
    for (int k = 0; k < 8; k++) begin
      r                   = host_rule(dst_x, MODE_IPV4);
      r.sport_use_checker = 1;
      r.sport_checker     = 4'(rng.below(16));
      r.dport_use_checker = 1;
      r.dport_checker     = 4'(rng.below(16));
      env.rs.add(50 + k, r);
    end
    frontdoor_load(0, NumRules - 1);

    probes = '{
        0,
        1,
        49,
        50,
        79,
        80,
        81,
        82,
        100,
        101,
        442,
        443,
        444,
        999,
        1000,
        1023,
        1024,
        1499,
        1500,
        1600,
        1601,
        2000,
        2001,
        65534,
        65535
    };
    max_hits = 0;
    for (int i = 0; i < 30; i++) begin
      foreach (probes[p]) begin
        item = key_to(dst_x, MODE_IPV4);
        key = item.data;
        key.sport = 16'(probes[p]);
        if (i > 0 && p == 0) key.sport = 16'(rng.below(65536));
        item.data = key;

        // lowest single-checker rule whose checker holds the port, when no
        // two-port rule applies
        best = -1;
        hits = 0;
        foreach (checker_at[idx]) begin
          b = env.rs.bounds[0][checker_at[idx]];
          if (b.lower <= key.sport && key.sport <= b.upper) begin
            hits++;
            if (best < 0 || idx < best) best = idx;
          end
        end
        if (hits > max_hits) max_hits = hits;
        if (i < 10) key.dport = 16'hFFFF;
        item.data = key;
        if (i < 10 && !dport_pair_hit(key)) env.drv.push(directed(item, best >= 0, best));
        else env.drv.push(item);
      end
    end
    $display("[%s] a key hits up to %0d source checkers", test_name, max_hits);
    check(max_hits >= 4, "no key hits several checkers");
    env.drv.valid_percent = 85;
    env.mon.ready_percent = 75;
    drain();
  endtask

  function automatic bit dport_pair_hit(macl_key_t key);
    macl_bounds_t s;
    macl_bounds_t d;

    for (int k = 0; k < 8; k++) begin
      s = env.rs.bounds[0][env.rs.rule[50+k].sport_checker];
      d = env.rs.bounds[1][env.rs.rule[50+k].dport_checker];
      if (s.lower <= key.sport && key.sport <= s.upper && d.lower <= key.dport &&
          key.dport <= d.upper) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Every rule matches every key
  task automatic test_all_match();
    macl_key_item_t item;

    for (int i = 0; i < NumRules; i++) env.rs.add(i, env.rgen.match_all());
    preload(2'b11);
    for (int i = 0; i < 400; i++) begin
      env.drv.push(directed(env.kgen.random_key(MODE_IPV4), 1, 0));
    end
    env.drv.valid_percent = 100;
    env.mon.ready_percent = 70;
    drain();

    // rules 0 and 1 deleted through the front door
    env.axi.delete_rule(0);
    env.axi.delete_rule(1);
    env.axi.wait_idle();
    for (int i = 0; i < 200; i++) begin
      env.drv.push(directed(env.kgen.random_key(MODE_IPV4), 1, 2));
    end
    drain();

    // bank 0 in IPv6 mode with every rule matching, bank 1 keeps IPv4
    env.axi.set_bank_mode(0, MODE_IPV6);
    env.axi.wait_idle();
    for (int i = 0; i < int'(RulesPerModule); i++) env.rs.add(i, env.rgen.match_all());
    preload(2'b01);
    for (int i = 0; i < 400; i++) begin
      item = env.kgen.random_key(macl_mode_e'(rng.chance(50)));
      env.drv.push(directed(item, 1, (item.ktype == MODE_IPV6) ? 0 : BankRules));
    end
    drain();
  endtask

  // Rules at the first and last index and at module and bank boundaries
  task automatic test_index_edges();
    logic           [ADDR_W-1:0] dst         [5];
    int                          idx         [5];
    int                          expect_index[5];
    macl_key_item_t              item;

    idx          = '{0, RulesPerModule - 1, RulesPerModule, BankRules - 1, BankRules};
    expect_index = '{0, RulesPerModule - 1, RulesPerModule - 1, BankRules - 1, BankRules};

    foreach (dst[i]) dst[i] = rng.bits128();
    dst[2] = dst[1];
    foreach (idx[i]) env.rs.add(idx[i], host_rule(dst[i], MODE_IPV4));
    env.rs.add(NumRules - 1, env.rgen.match_all());
    frontdoor_load(0, NumRules - 1);
    env.axi.wait_idle();

    for (int n = 0; n < 80; n++) begin
      foreach (dst[i]) env.drv.push(directed(key_to(dst[i], MODE_IPV4), 1, expect_index[i]));
      item = env.kgen.random_key(MODE_IPV4);
      env.drv.push(directed(item, 1, NumRules - 1));
    end
    env.drv.valid_percent = 90;
    env.mon.ready_percent = 80;
    drain();

    // rule 0 gone: its keys fall through to the last rule
    env.axi.delete_rule(0);
    env.axi.wait_idle();
    for (int n = 0; n < 100; n++) begin
      env.drv.push(directed(key_to(dst[0], MODE_IPV4), 1, NumRules - 1));
    end
    drain();
  endtask
