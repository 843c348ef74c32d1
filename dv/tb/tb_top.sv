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
  macl_env          env;
  macl_port_checker ports;
  string            test_name;
  int unsigned      seed;
  macl_rng          rng;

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
    if (ports.cycles_checked > 0) ports.report(test_name);
    if (env.errors() + ports.errors > 0) fail($sformatf("%0d errors", env.errors() + ports.errors));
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

  // --------------------------------------------------------------------------
  // Helpers of the port and checker tests
  // --------------------------------------------------------------------------
  bit          pattern_stop;
  int unsigned pattern_kind;
  bit          probe_stop;
  longint      probe_count;
  int          probe_errors;

  // Result backpressure by pattern, through the monitor's hold_low
  task automatic ready_pattern();
    int unsigned run_length;

    while (!pattern_stop) begin
      case (pattern_kind)
        // long open periods, short stalls
        1: begin
          env.mon.hold_low = 0;
          repeat (20 + rng.below(40)) @(posedge clk_i);
          env.mon.hold_low = 1;
          repeat (1 + rng.below(3)) @(posedge clk_i);
        end
        // ready every other cycle
        2: begin
          env.mon.hold_low = ~env.mon.hold_low;
          @(posedge clk_i);
        end
        // long stalls that use up every credit
        3: begin
          env.mon.hold_low = 1;
          repeat (30 + rng.below(50)) @(posedge clk_i);
          env.mon.hold_low = 0;
          repeat (5 + rng.below(35)) @(posedge clk_i);
        end
        // one stall cycle in every RESULT_DEPTH + 2, near the credit limit
        4: begin
          env.mon.hold_low = 0;
          repeat (RESULT_DEPTH + 1) @(posedge clk_i);
          env.mon.hold_low = 1;
          @(posedge clk_i);
        end
        // stall of random length, then a random open period
        default: begin
          run_length = 1 + rng.below(20);
          env.mon.hold_low = rng.chance(50);
          repeat (run_length) @(posedge clk_i);
        end
      endcase
    end
    env.mon.hold_low = 0;
  endtask

  // Flips key_valid_i and res_ready_i between two edges and back, so that a
  // combinational path from either input to key_ready_o shows as a change.
  // The edge values are restored before the next rising edge.
  task automatic comb_probe();
    logic ready_before;
    logic valid_saved;
    logic res_ready_saved;

    while (!probe_stop) begin
      @(negedge clk_i);
      if (tb_if.rst_ni !== 1'b1) continue;
      ready_before      = tb_if.key_ready_o;
      valid_saved       = tb_if.key_valid_i;
      res_ready_saved   = tb_if.res_ready_i;
      tb_if.key_valid_i = ~valid_saved;
      #1;
      if (tb_if.key_ready_o !== ready_before) probe_errors++;
      tb_if.res_ready_i = ~res_ready_saved;
      #1;
      if (tb_if.key_ready_o !== ready_before) probe_errors++;
      tb_if.key_valid_i = valid_saved;
      #1;
      if (tb_if.key_ready_o !== ready_before) probe_errors++;
      tb_if.res_ready_i = res_ready_saved;
      #1;
      if (tb_if.key_ready_o !== ready_before) probe_errors++;
      probe_count++;
    end
  endtask

  // Saturating key source for the given number of cycles
  task automatic saturate(int unsigned cycles, int unsigned valid_percent);
    env.drv.valid_percent = valid_percent;
    env.mon.ready_percent = 100;
    env.drv.keys_left     = -1;
    env.drv.enable        = 1;
    repeat (cycles) @(posedge clk_i);
  endtask

  task automatic stop_keys();
    env.drv.enable    = 0;
    env.drv.keys_left = 0;
  endtask

  // Some rules made broad, so that many overlap and priority decides
  task automatic broaden_rules(int unsigned percent);
    foreach (env.rs.rule[i]) begin
      if (rng.chance(percent)) begin
        int width;

        width = (env.rs.type_of(i) == MODE_IPV6) ? ADDR_W : V4_ADDR_W;
        env.rs.rule[i].src_mask = prefix_mask(width, rng.below(9));
        env.rs.rule[i].dst_mask = prefix_mask(width, rng.below(9));
        if (rng.chance(50)) env.rs.rule[i].proto_mask = '0;
      end
    end
    env.rs.refresh();
  endtask

  function automatic bit in_range(macl_bounds_t b, int unsigned port);
    return b.lower <= port && port <= b.upper;
  endfunction

  // Port inside a checker range, or -1 for an empty range
  function automatic int port_in(macl_bounds_t b);
    if (b.lower > b.upper) return -1;
    return int'(b.lower) + int'(rng.below(int'(b.upper) - int'(b.lower) + 1));
  endfunction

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
  // Every key bit of every field, by value and by wildcard
  // ==========================================================================
  // Rule j matches the base key exactly except at key bit j, where it wants
  // the other value (variant 0) or takes either value (variant 1). The key
  // with bit j flipped must then hit rule j and no other.
  task automatic test_field_bits();
    logic           [KEY_W-1:0] base_key;
    logic           [KEY_W-1:0] flipped;
    logic           [KEY_W-1:0] r_value;
    logic           [KEY_W-1:0] r_mask;
    macl_key_t                  bk;
    macl_rule_t                 r;
    macl_key_item_t             item;
    macl_mode_e                 mode;
    int                         key_bits     [$];
    int                         bank;
    int                         width;
    int                         rows;
    int                         first;
    int                         count;
    int                         catch_all;
    int                         checked_bits;

    env.axi.set_bank_mode(1, MODE_IPV6);
    env.axi.wait_idle();
    ports.enable = 1;
    checked_bits = 0;

    for (int b = 0; b < NUM_BANKS; b++) begin
      bank = b;
      mode = (b == 0) ? MODE_IPV4 : MODE_IPV6;
      width = (mode == MODE_IPV6) ? ADDR_W : V4_ADDR_W;
      rows = (mode == MODE_IPV6) ? RulesPerModule : BankRules;
      catch_all = bank * BankRules + rows - 1;

      key_bits.delete();
      for (int i = 0; i < width; i++) key_bits.push_back(i);
      for (int i = 0; i < width; i++) key_bits.push_back(ADDR_W + i);
      for (int i = 2 * ADDR_W; i < 2 * ADDR_W + 2 * PORT_W + PROTO_W; i++) key_bits.push_back(i);

      for (int variant = 0; variant < 2; variant++) begin
        for (first = 0; first < key_bits.size(); first += rows - 1) begin
          count = key_bits.size() - first;
          if (count > rows - 1) count = rows - 1;
          base_key = {rng.bits128(), rng.bits128(), rng.next64()};
          bk       = base_key;

          for (int i = bank * BankRules; i < (bank + 1) * BankRules; i++) env.rs.remove(i);
          for (int j = 0; j < count; j++) begin
            r_value = base_key;
            r_mask  = '1;
            if (variant == 0) r_value[key_bits[first+j]] = ~r_value[key_bits[first+j]];
            else r_mask[key_bits[first+j]] = 1'b0;
            r             = '0;
            r.src_value   = r_value[ADDR_W-1:0];
            r.src_mask    = r_mask[ADDR_W-1:0];
            r.dst_value   = r_value[2*ADDR_W-1:ADDR_W];
            r.dst_mask    = r_mask[2*ADDR_W-1:ADDR_W];
            r.sport_value = r_value[2*ADDR_W+:PORT_W];
            r.sport_mask  = r_mask[2*ADDR_W+:PORT_W];
            r.dport_value = r_value[2*ADDR_W+PORT_W+:PORT_W];
            r.dport_mask  = r_mask[2*ADDR_W+PORT_W+:PORT_W];
            r.proto_value = r_value[2*ADDR_W+2*PORT_W+:PROTO_W];
            r.proto_mask  = r_mask[2*ADDR_W+2*PORT_W+:PROTO_W];
            if (mode == MODE_IPV4) begin
              r.src_value[ADDR_W-1:V4_ADDR_W] = rng.bits128();
              r.src_mask[ADDR_W-1:V4_ADDR_W]  = rng.bits128();
              r.dst_value[ADDR_W-1:V4_ADDR_W] = rng.bits128();
              r.dst_mask[ADDR_W-1:V4_ADDR_W]  = rng.bits128();
            end
            r.action = rng.next32();
            env.rs.add(bank * BankRules + j, r);
          end
          env.rs.add(catch_all, env.rgen.match_all());
          preload(2'b01 << bank);

          for (int n = 0; n < 2; n++) begin
            for (int j = 0; j < count; j++) begin
              flipped = base_key;
              flipped[key_bits[first+j]] = ~flipped[key_bits[first+j]];
              // IPv4 keys carry junk in the unused address bits and key bits
              if (mode == MODE_IPV4) begin
                flipped[ADDR_W-1:V4_ADDR_W] = rng.bits128();
                flipped[2*ADDR_W-1:ADDR_W+V4_ADDR_W] = rng.bits128();
              end
              flipped[KEY_W-1:2*ADDR_W+2*PORT_W+PROTO_W] = 24'(rng.next32());
              item = env.kgen.random_key(mode);
              item.data = flipped;
              env.drv.push(directed(item, 1, bank * BankRules + j));
              checked_bits++;
            end
            item = env.kgen.random_key(mode);
            item.data = base_key;
            env.drv.push(directed(item, 1, (variant == 0) ? catch_all : bank * BankRules));
          end
          env.drv.valid_percent = 90;
          env.mon.ready_percent = 80;
          drain();
        end
      end
    end
    $display("[%s] %0d keys with one key bit flipped", test_name, checked_bits);
  endtask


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
  // Result record
  // ==========================================================================
  // Results by tag, and hit counts by key type and bank, for checks that
  // compare results with each other
  typedef struct {
    logic                  hit;
    logic [RULE_IDX_W-1:0] index;
    logic [ACTION_W-1:0]   action;
  } macl_seen_t;

  macl_seen_t seen_by_tag       [int];
  longint     accept_edge_by_tag[int];
  longint     tally_hits        [2]   [NUM_BANKS];
  longint     tally_misses      [2];

  always @(posedge clk_i) begin
    if (tb_if.rst_ni === 1'b1 && tb_if.key_valid_i === 1'b1 && tb_if.key_ready_o === 1'b1) begin
      accept_edge_by_tag[int'(tb_if.key_tag_i)] = longint'(tb_if.cycle);
    end
    if (tb_if.rst_ni === 1'b1 && tb_if.res_valid_o === 1'b1 && tb_if.res_ready_i === 1'b1) begin
      seen_by_tag[int'(tb_if.res_tag_o)] = '{
          hit: tb_if.res_hit_o,
          index: tb_if.res_index_o,
          action: tb_if.res_action_o
      };
      if (tb_if.res_hit_o === 1'b1)
        tally_hits[tb_if.res_type_o][int'(tb_if.res_index_o)/BankRules]++;
      else tally_misses[tb_if.res_type_o]++;
    end
  end

  function automatic void clear_tally();
    foreach (tally_hits[t, b]) tally_hits[t][b] = 0;
    foreach (tally_misses[t]) tally_misses[t] = 0;
  endfunction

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
  // Unused key bits
  // ==========================================================================
  // Every hit key is sent twice, the second time with bits 319:296 and, for
  // IPv4, the upper 96 address bits redrawn. Both must give one result.
  task automatic test_ignored_bits();
    macl_key_item_t             item;
    macl_key_t                  key;
    logic           [TAG_W-1:0] first_tag;
    int                         pairs;
    int                         differ;
    macl_seen_t                 a;
    macl_seen_t                 b;

    env.axi.set_bank_mode(1, MODE_IPV6);
    env.axi.wait_idle();
    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    preload(2'b11);
    ports.enable = 1;

    drain();
    first_tag = env.drv.next_tag;
    pairs = 400;
    for (int i = 0; i < pairs; i++) begin
      item = env.kgen.from_rule(env.rs.by_type[i%2][rng.below(env.rs.by_type[i%2].size())],
                                rng.chance(20));
      env.drv.push(item);
      key = item.data;
      key.unused = 24'(rng.next32());
      if (item.ktype == MODE_IPV4) begin
        key.src[ADDR_W-1:V4_ADDR_W] = rng.bits128();
        key.dst[ADDR_W-1:V4_ADDR_W] = rng.bits128();
      end
      item.data = key;
      env.drv.push(item);
    end
    env.drv.valid_percent = 95;
    env.mon.ready_percent = 85;
    drain();
    @(posedge clk_i);

    differ = 0;
    for (int i = 0; i < pairs; i++) begin
      int tag_a = int'(TAG_W'(first_tag + 2 * i));
      int tag_b = int'(TAG_W'(first_tag + 2 * i + 1));

      check(seen_by_tag.exists(tag_a) && seen_by_tag.exists(tag_b), $sformatf(
            "pair %0d: result of tag %0d or %0d missing", i, tag_a, tag_b));
      a = seen_by_tag[tag_a];
      b = seen_by_tag[tag_b];
      if (a !== b) begin
        differ++;
        $display("[%s] pair %0d: hit %0d index %0d action %h, then hit %0d index %0d action %h",
                 test_name, i, a.hit, a.index, a.action, b.hit, b.index, b.action);
      end
    end
    $display("[%s] %0d key pairs that differ only in ignored bits, %0d gave different results",
             test_name, pairs, differ);
    check(differ == 0, "a result depends on ignored key bits");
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

  // ==========================================================================
  // Shadow bound write, then its read and Commit checkers at once
  // ==========================================================================
  // The channels are driven here rather than by the AXI master, so that the
  // read and the doorbell are taken on the first edge after the B handshake
  // of the shadow write.
  localparam int unsigned DirectTimeout = 2000;

  function automatic bit [31:0] merge_strobes(bit [31:0] old_value, bit [31:0] data,
                                              bit [3:0] strb);
    bit [31:0] value;

    value = old_value;
    for (int i = 0; i < 4; i++) if (strb[i]) value[8*i+:8] = data[8*i+:8];
    return value;
  endfunction

  // AW and W offered together from the current cycle, BREADY high throughout.
  // A doorbell passes its timeline number in cmd.
  task automatic direct_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, int cmd,
                              output bit [1:0] resp, output longint aw_edge, output longint w_edge,
                              output longint b_edge);
    int unsigned waited;

    tb_if.s_axi_awvalid_i <= 1'b1;
    tb_if.s_axi_awaddr_i  <= addr;
    tb_if.s_axi_awprot_i  <= 3'(rng.next32());
    tb_if.s_axi_wvalid_i  <= 1'b1;
    tb_if.s_axi_wdata_i   <= data;
    tb_if.s_axi_wstrb_i   <= strb;
    tb_if.s_axi_bready_i  <= 1'b1;
    aw_edge = -1;
    w_edge  = -1;
    waited  = 0;
    while (aw_edge < 0 || w_edge < 0) begin
      @(posedge clk_i);
      if (aw_edge < 0 && tb_if.s_axi_awready_o === 1'b1) begin
        aw_edge = longint'(tb_if.cycle);
        tb_if.s_axi_awvalid_i <= 1'b0;
      end
      if (w_edge < 0 && tb_if.s_axi_wready_o === 1'b1) begin
        w_edge = longint'(tb_if.cycle);
        if (cmd > 0) env.tl.set_w(cmd, w_edge);
        tb_if.s_axi_wvalid_i <= 1'b0;
      end
      if (++waited > DirectTimeout) fail($sformatf("AW or W handshake timeout at %h", addr));
    end
    do begin
      @(posedge clk_i);
      if (++waited > DirectTimeout) fail($sformatf("B timeout at %h", addr));
    end while (tb_if.s_axi_bvalid_o !== 1'b1);
    resp   = tb_if.s_axi_bresp_o;
    b_edge = longint'(tb_if.cycle);
    tb_if.s_axi_bready_i <= 1'b0;
  endtask

  task automatic direct_read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                             output longint ar_edge);
    int unsigned waited;

    tb_if.s_axi_arvalid_i <= 1'b1;
    tb_if.s_axi_araddr_i  <= addr;
    tb_if.s_axi_arprot_i  <= 3'(rng.next32());
    tb_if.s_axi_rready_i  <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      if (++waited > DirectTimeout) fail($sformatf("AR handshake timeout at %h", addr));
    end while (tb_if.s_axi_arready_o !== 1'b1);
    ar_edge = longint'(tb_if.cycle);
    tb_if.s_axi_arvalid_i <= 1'b0;
    do begin
      @(posedge clk_i);
      if (++waited > DirectTimeout) fail($sformatf("R timeout at %h", addr));
    end while (tb_if.s_axi_rvalid_o !== 1'b1);
    data = tb_if.s_axi_rdata_o;
    resp = tb_if.s_axi_rresp_o;
    tb_if.s_axi_rready_i <= 1'b0;
  endtask

  task automatic test_shadow_after_b();
    logic           [ADDR_W-1:0] dst_of      [int];
    macl_rule_t                  r;
    macl_key_item_t              item;
    macl_key_t                   key;
    macl_bounds_t                active;
    macl_bounds_t                shadow;
    macl_mode_e                  mode;
    chandle                      pre;
    chandle                      post;
    logic           [ TAG_W-1:0] first_tag;
    bit             [      31:0] data;
    bit             [      31:0] expected;
    bit             [      31:0] value;
    bit             [      31:0] word;
    bit             [       3:0] strb;
    bit             [      11:0] addr;
    bit             [       1:0] resp;
    bit             [       1:0] commit_resp;
    longint                      aw_edge;
    longint                      w_edge;
    longint                      b_edge;
    longint                      ar_edge;
    longint                      commit_aw;
    longint                      commit_w;
    longint                      commit_b;
    macl_key_item_t              pushed      [$];
    int                          ports       [$];
    int                          index;
    int                          lower;
    int                          dir;
    int                          number;
    int                          kind;
    int                          cmd;
    int                          code;
    int                          reads;
    int                          commits;
    int                          after_b;
    int                          sensitive;

    // one rule per checker and direction in each bank, a catch-all below them
    env.axi.set_bank_mode(1, MODE_IPV6);
    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    for (int b = 0; b < NUM_BANKS; b++) begin
      mode = (b == 0) ? MODE_IPV4 : MODE_IPV6;
      for (int d = 0; d < 2; d++) begin
        for (int c = 0; c < NUM_CHECKERS; c++) begin
          index = b * BankRules + d * NUM_CHECKERS + c;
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
      env.rs.add(b * BankRules + RulesPerModule - 1, env.rgen.match_all());
    end
    frontdoor_load(0, NumRules - 1);
    env.axi.wait_idle();

    env.drv.valid_percent = 100;
    env.mon.ready_percent = 100;
    env.drv.keys_left     = -1;
    env.drv.enable        = 1;
    env.kgen.v6_percent   = 40;
    reads                 = 0;
    commits               = 0;
    after_b               = 0;
    sensitive             = 0;
    repeat (40) @(posedge clk_i);

    for (int n = 0; n < 48; n++) begin
      kind = n % 3;
      dir = rng.below(2);
      number = rng.below(NUM_CHECKERS);
      addr = (dir == 0 ? REG_SRC_SHADOW : REG_DST_SHADOW) + 12'(4 * number);
      lower = rng.below(65536);
      data = {16'(lower + rng.below(65536 - lower)), 16'(lower)};
      strb = rng.chance(50) ? 4'hF : (4'(rng.next32()) | 4'(1 << rng.below(4)));
      expected = merge_strobes(macl_model_shadow_bounds(env.tl.last(), dir, number), data, strb);
      active = macl_bounds_t'(macl_model_active_bounds(env.tl.last(), dir, number));
      shadow = macl_bounds_t'(expected);

      // keys at and next to both bounds of the old and the new range, to the
      // rule of each bank that names the checker
      ports = '{
          active.lower,
          active.upper,
          shadow.lower,
          shadow.upper,
          (active.lower + 65535) % 65536,
          (active.upper + 1) % 65536,
          (shadow.lower + 65535) % 65536,
          (shadow.upper + 1) % 65536
      };
      first_tag = env.drv.next_tag;
      pushed.delete();
      for (int m = 0; m < 3; m++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          index = b * BankRules + dir * NUM_CHECKERS + number;
          foreach (ports[j]) begin
            item = key_to(dst_of[index], env.rs.type_of(index));
            key  = item.data;
            if (dir == 0) key.sport = 16'(ports[j]);
            else key.dport = 16'(ports[j]);
            item.data = key;
            env.drv.push(item);
            pushed.push_back(item);
          end
        end
      end

      // shadow write, then the read and the doorbell offered at once
      direct_write(addr, data, strb, 0, resp, aw_edge, w_edge, b_edge);
      check(resp == RESP_OKAY, $sformatf("round %0d: shadow write of %h refused", n, addr));
      env.tl.set_shadow(dir, number, expected);
      pre = macl_model_copy(env.tl.last());
      fork
        if (kind != 1) begin
          direct_read(addr, value, resp, ar_edge);
          check(ar_edge == b_edge + 1, $sformatf(
                "round %0d: AR taken at edge %0d, B at %0d", n, ar_edge, b_edge));
          check(resp == RESP_OKAY && value === expected, $sformatf(
                "round %0d: %h read %h on the edge after B, the model gives %h",
                n,
                addr,
                value,
                expected
                ));
          reads++;
        end
        if (kind != 0) begin
          word = doorbell_word(OP_COMMIT_CHECKERS, rng.below(4096), 0, 0);
          cmd  = env.tl.push(word, code);
          direct_write(REG_DOORBELL, word, 4'(rng.next32()), cmd, commit_resp, commit_aw, commit_w,
                       commit_b);
          env.tl.set_b(cmd, commit_b, commit_resp != RESP_OKAY);
        end
      join

      if (kind != 0) begin
        check(commit_aw == b_edge + 1 && commit_w == b_edge + 1, $sformatf(
              "round %0d: doorbell AW at edge %0d and W at %0d, B of the shadow write at %0d",
              n,
              commit_aw,
              commit_w,
              b_edge
              ));
        check(commit_resp == RESP_OKAY && code == 0, $sformatf(
              "round %0d: Commit checkers answered %0d, model code %0d", n, commit_resp, code));
        post = macl_model_copy(env.tl.last());
        for (int d = 0; d < 2; d++) begin
          for (int k = 0; k < NUM_CHECKERS; k++) begin
            env.rs.bounds[d][k] = macl_bounds_t'(macl_model_active_bounds(post, d, k));
          end
        end
        env.axi.read_reg((dir == 0 ? REG_SRC_ACTIVE : REG_DST_ACTIVE) + 12'(4 * number), value);
        check(value == macl_model_active_bounds(post, dir, number), $sformatf(
              "round %0d: active bound reads %h after the commit, the model gives %h",
              n,
              value,
              macl_model_active_bounds(
                  post, dir, number
              )
              ));
        commits++;
      end

      // keys of the batch accepted from the commit's B on take the new bound
      while (env.drv.queue.size() > 0) @(posedge clk_i);
      repeat (40 + rng.below(20)) @(posedge clk_i);
      if (kind != 0) begin
        foreach (pushed[j]) begin
          int          tag;
          int          hit_pre;
          int          hit_post;
          int          index_pre;
          int          index_post;
          int unsigned action_pre;
          int unsigned action_post;
          macl_seen_t  got;

          tag = int'(TAG_W'(first_tag + j));
          check(accept_edge_by_tag.exists(tag) && seen_by_tag.exists(tag), $sformatf(
                "round %0d: key with tag %0d has no result", n, tag));
          if (accept_edge_by_tag[tag] < commit_b) continue;
          got = seen_by_tag[tag];
          hit_pre =
              macl_model_lookup(pre, pushed[j].data, int'(pushed[j].ktype), index_pre, action_pre);
          hit_post = macl_model_lookup(post, pushed[j].data, int'(pushed[j].ktype), index_post,
                                       action_post);
          check(
              got.hit === 1'(hit_post) && got.index === RULE_IDX_W'(index_post) &&
                got.action === action_post,
              $sformatf(
              "round %0d: key %0d accepted at edge %0d after the commit B at %0d got hit %0d index %0d, the model gives hit %0d index %0d",
              n,
              tag,
              accept_edge_by_tag[tag],
              commit_b,
              got.hit,
              got.index,
              hit_post,
              index_post
              ));
          after_b++;
          if (hit_pre != hit_post || index_pre != index_post) sensitive++;
        end
        macl_model_free(post);
      end
      macl_model_free(pre);
    end
    stop_keys();
    drain();
    $display(
        "[%s] MEASURED %0d reads and %0d Commit checkers on the edge after a shadow B, %0d keys checked after the commit B, %0d of them changed by it",
        test_name, reads, commits, after_b, sensitive);
    check(after_b >= 20 * commits, "too few keys accepted after a commit");
    check(sensitive >= 40, "too few keys depend on the committed bound");
  endtask

  // ==========================================================================
  // Dispatcher
  // ==========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "empty";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("[%s] seed %0d", test_name, seed);

    env   = new(tb_if, {32'(seed), 32'h4D41434C}, RulesPerModule);
    rng   = new({32'(seed), 32'h0BADCAFE});
    ports = new(tb_if);
    fork
      ports.run();
    join_none
    start_up();

    case (test_name)
      "empty":             test_empty();
      "prefix":            test_prefix();
      "full_range":        test_full_range();
      "multi_checker":     test_multi_checker();
      "all_match":         test_all_match();
      "index_edges":       test_index_edges();
      "mixed":             test_mixed();
      "key_types":         test_key_types();
      "random_full":       test_random_full();
      "latency":           test_latency();
      "throughput":        test_throughput();
      "stall":             test_stall();
      "reset":             test_reset();
      "frontdoor_v4":      test_frontdoor_v4();
      "frontdoor_v6":      test_frontdoor_v6();
      "selfcheck":         test_selfcheck();
      "bank_switch":       test_bank_switch();
      "credits":           test_credits();
      "checker_edges":     test_checker_edges();
      "v6_full":           test_v6_full();
      "mixed_reverse":     test_mixed_reverse();
      "switch_back":       test_switch_back();
      "field_bits":        test_field_bits();
      "override_mix":      test_override_mix();
      "withdraw":          test_withdraw();
      "soak":              test_soak();
      "all_match_v6":      test_all_match_v6();
      "reset_state":       test_reset_state();
      "ignored_bits":      test_ignored_bits();
      "switch_v6":         test_switch_v6();
      "readback_load":     test_readback_load();
      "commit_then_write": test_commit_then_write();
      "shadow_after_b":    test_shadow_after_b();
      default:             fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
