// ============================================================================
// tb_top.sv
// Motala-ACL top-level testbench and test dispatcher
// ============================================================================

module tb_top #(
    parameter int unsigned RulesPerModule = macl_pkg::RULES_PER_MODULE,
    parameter int unsigned V4Strides      = macl_pkg::V4_STRIDES,
    parameter int unsigned V6Strides      = macl_pkg::V6_STRIDES
);

  import macl_pkg::*;
  import macl_model_pkg::*;
  import macl_tb_pkg::*;

  localparam int unsigned BankRules = MODULES_PER_BANK * RulesPerModule;
  localparam int unsigned NumRules = NUM_BANKS * BankRules;

  // --------------------------------------------------------------------------
  // Clock, edge counter, watchdog
  // --------------------------------------------------------------------------
  logic clk_i;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  macl_tb_if tb_if (.clk_i(clk_i));

  initial tb_if.cycle = 0;
  always @(posedge clk_i) tb_if.cycle <= tb_if.cycle + 1;

  longint unsigned watchdog_cycles;

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 120000;
    wait (tb_if.cycle >= watchdog_cycles);
    fail($sformatf("watchdog after %0d cycles", watchdog_cycles));
  end

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  macl_top #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides)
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

  macl_tb_backdoor #(.RulesPerModule(RulesPerModule)) u_backdoor (.clk_i(clk_i));

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  macl_env     env;
  string       test_name;
  int unsigned seed;
  macl_rng     rng;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  task automatic check(bit condition, string reason);
    if (!condition) fail(reason);
  endtask

  // Reset asserted and released away from the clock edges
  task automatic apply_reset(int unsigned cycles);
    #3 tb_if.rst_ni = 1'b0;
    repeat (cycles) @(posedge clk_i);
    #4 tb_if.rst_ni = 1'b1;
    env.axi.reset_cache();
  endtask

  // Reset gets a falling edge at time 1, because a low level from time 0
  // alone would not reach the asynchronous resets of the design.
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
    #1 tb_if.rst_ni = 1'b0;
    env.start();
    repeat (4) @(posedge clk_i);
    #4 tb_if.rst_ni = 1'b1;
    env.axi.wait_init_done();
  endtask

  // Waits for every offered key's result, with the result port open
  task automatic drain(int unsigned limit = 20000);
    env.mon.hold_low = 0;
    for (int unsigned i = 0; i < limit; i++) begin
      @(posedge clk_i);
      if (env.drv.idle() && env.sb.outstanding() == 0) return;
    end
    fail($sformatf("drain: %0d results missing", env.sb.outstanding()));
  endtask

  task automatic finish_test();
    drain();
    repeat (4) @(posedge clk_i);
    env.sb.report(test_name);
    $display("[%s] %0d cycles simulated", test_name, tb_if.cycle);
    if (env.errors() > 0) fail($sformatf("%0d errors", env.errors()));
    if (env.sb.checked == 0) fail("no result checked");
    $display("TEST PASSED");
    $finish;
  endtask

  // Runs n keys from the generator
  task automatic run_keys(longint n, int unsigned valid_percent, int unsigned ready_percent);
    env.drv.valid_percent = valid_percent;
    env.mon.ready_percent = ready_percent;
    env.drv.keys_left     = n;
    env.drv.enable        = 1;
    drain(100 * n + 20000);
    env.drv.enable = 0;
  endtask

  // --------------------------------------------------------------------------
  // Rule loading
  // --------------------------------------------------------------------------
  // Backdoor preload of the rule set into the selected banks. Needs an empty
  // queue and no key in flight.
  task automatic preload(logic [NUM_BANKS-1:0] banks);
    logic [ACTION_W-1:0] actions[NumRules];

    drain();
    env.axi.wait_idle();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (banks[b]) env.comp.build_bank(env.rs, b, rng);
    end
    u_backdoor.load_tables(env.comp, banks);

    for (int i = 0; i < NumRules; i++) begin
      actions[i] = env.rs.rule.exists(i) ? env.rs.rule[i].action : rng.next32();
      if (banks[env.rs.bank_of(i)] && env.rs.usable(i)) begin
        env.tl.backdoor_rule(i, env.rs.rule.exists(i) ? env.rs.rule[i] : '0, env.rs.rule.exists(i));
      end
    end
    u_backdoor.load_actions(actions, banks);
    env.rs.refresh();
    repeat (2) @(posedge clk_i);
  endtask

  // Front-door load of every rule of the rule set in the given index range
  task automatic frontdoor_load(int first, int last);
    int loaded;

    loaded = 0;
    foreach (env.rs.rule[i]) begin
      if (i >= first && i <= last) begin
        env.axi.write_rule(i, env.rs.rule[i]);
        loaded++;
      end
    end
    env.rs.refresh();
    $display(
        "[%s] %0d rules written through the front door, %0d doorbells refused for a full queue",
        test_name, loaded, env.axi.queue_full);
  endtask

  function automatic macl_key_item_t directed(macl_key_item_t item, bit hit, int index);
    item.check_exp = 1;
    item.exp_hit   = hit;
    item.exp_index = index;
    return item;
  endfunction

  function automatic macl_rule_t host_rule(logic [ADDR_W-1:0] dst, macl_mode_e mode);
    macl_rule_t r;

    r = env.rgen.match_all();
    r.dst_value = dst;
    r.dst_mask =
        prefix_mask((mode == MODE_IPV6) ? ADDR_W : V4_ADDR_W, (mode == MODE_IPV6) ? 128 : 32);
    if (mode == MODE_IPV4) r.dst_mask[ADDR_W-1:V4_ADDR_W] = rng.bits128();
    return r;
  endfunction

  function automatic macl_key_item_t key_to(logic [ADDR_W-1:0] dst, macl_mode_e ktype);
    macl_key_item_t item;
    macl_key_t      key;

    item      = env.kgen.random_key(ktype);
    key       = item.data;
    key.dst   = dst;
    item.data = key;
    return item;
  endfunction

  // ==========================================================================
  // Tests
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
  // Dispatcher
  // ==========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "empty";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("[%s] seed %0d", test_name, seed);

    env = new(tb_if, {32'(seed), 32'h4D41434C}, RulesPerModule);
    rng = new({32'(seed), 32'h0BADCAFE});
    start_up();

    case (test_name)
      "empty":         test_empty();
      "prefix":        test_prefix();
      "full_range":    test_full_range();
      "multi_checker": test_multi_checker();
      "all_match":     test_all_match();
      "index_edges":   test_index_edges();
      "mixed":         test_mixed();
      "key_types":     test_key_types();
      "random_full":   test_random_full();
      "latency":       test_latency();
      "throughput":    test_throughput();
      "stall":         test_stall();
      "reset":         test_reset();
      "frontdoor_v4":  test_frontdoor_v4();
      "frontdoor_v6":  test_frontdoor_v6();
      "selfcheck":     test_selfcheck();
      "bank_switch":   test_bank_switch();
      default:         fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
