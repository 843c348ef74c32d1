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
