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
  // Tests
  // ==========================================================================
  // Directed lookups at the corner cases
  `include "dv/tb/tests/macl_top_lookup_tests.svh"

  // Every key bit and the unused bits
  `include "dv/tb/tests/macl_top_key_bits_tests.svh"

  // Random traffic, performance and self-checks
  `include "dv/tb/tests/macl_top_traffic_tests.svh"

  // Reset in mid-traffic and state after reset
  `include "dv/tb/tests/macl_top_reset_tests.svh"

  // Bank mode pairs and bank switches
  `include "dv/tb/tests/macl_top_mode_tests.svh"

  // Key and result ports, range checkers
  `include "dv/tb/tests/macl_top_port_tests.svh"

  // Commands and readback under traffic
  `include "dv/tb/tests/macl_top_update_tests.svh"

  // Shadow bound write, then its read and commit
  `include "dv/tb/tests/macl_top_shadow_tests.svh"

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
      "bubble_reset":      test_bubble_reset();
      default:             fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
