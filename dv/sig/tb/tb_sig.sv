// ============================================================================
// tb_sig.sv
// Signature matcher top-level testbench and test dispatcher
// ============================================================================

module tb_sig;

  import macl_sig_pkg::*;
  import macl_sig_model_pkg::*;
  import macl_sig_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Clock, edge counter, watchdog
  // --------------------------------------------------------------------------
  logic clk_i;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  macl_sig_tb_if tb_if (.clk_i(clk_i));

  initial tb_if.cycle = 0;
  always @(posedge clk_i) tb_if.cycle <= tb_if.cycle + 1;

  longint unsigned watchdog_cycles;

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 3000000;
    wait (tb_if.cycle >= watchdog_cycles);
    fail($sformatf("watchdog after %0d cycles", watchdog_cycles));
  end

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  macl_sig_top dut (
      .clk_i          (clk_i),
      .rst_ni         (tb_if.rst_ni),
      .pay_valid_i    (tb_if.pay_valid_i),
      .pay_ready_o    (tb_if.pay_ready_o),
      .pay_data_i     (tb_if.pay_data_i),
      .pay_keep_i     (tb_if.pay_keep_i),
      .pay_last_i     (tb_if.pay_last_i),
      .pay_tag_i      (tb_if.pay_tag_i),
      .evt_valid_o    (tb_if.evt_valid_o),
      .evt_ready_i    (tb_if.evt_ready_i),
      .evt_o          (tb_if.evt_o),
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

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  macl_sig_rng         rng;
  macl_sig_rng         drv_rng;
  macl_sig_rng         mon_rng;
  macl_sig_rng         axi_rng;
  macl_sig_scoreboard  sb;
  macl_sig_pay_driver  drv;
  macl_sig_evt_monitor mon;
  macl_sig_axi_master  axi;
  macl_sig_regs        regs;
  string               test_name;
  int unsigned         seed;
  int                  port_errors;

  // Signature set as loaded, for building traffic
  byte unsigned        sig_data   [NUM_CLASSES][2048][32];
  int                  sig_len    [NUM_CLASSES][2048];
  int                  sig_count  [NUM_CLASSES];
  int unsigned         next_tag;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  task automatic check(bit condition, string reason);
    if (!condition) fail(reason);
  endtask

  function automatic int errors();
    return sb.errors + drv.errors + mon.errors + axi.errors + regs.errors + port_errors;
  endfunction

  // --------------------------------------------------------------------------
  // Outputs while in reset
  // --------------------------------------------------------------------------
  // in_reset covers the asserted reset and the two synchronizer edges after
  // its release.
  bit     in_reset;
  longint leave_edge;

  always @(negedge clk_i) begin
    if (in_reset) begin
      if (tb_if.pay_ready_o !== 1'b0 || tb_if.evt_valid_o !== 1'b0 || tb_if.irq_o !== 1'b0 ||
          tb_if.s_axi_awready_o !== 1'b0 || tb_if.s_axi_wready_o !== 1'b0 ||
          tb_if.s_axi_bvalid_o !== 1'b0 || tb_if.s_axi_arready_o !== 1'b0 ||
          tb_if.s_axi_rvalid_o !== 1'b0) begin
        port_errors++;
        $display("[%0t] RESET ERROR: output not low in reset: ready %b evt %b irq %b aw %b w %b b %b ar %b r %b",
                 $time, tb_if.pay_ready_o, tb_if.evt_valid_o, tb_if.irq_o, tb_if.s_axi_awready_o,
                 tb_if.s_axi_wready_o, tb_if.s_axi_bvalid_o, tb_if.s_axi_arready_o,
                 tb_if.s_axi_rvalid_o);
      end
    end
  end

  // Last changes of irq_o
  longint irq_rise_edge;
  longint irq_fall_edge;
  bit     irq_level;

  always @(negedge clk_i) begin
    if (tb_if.irq_o === 1'b1 && !irq_level) irq_rise_edge = longint'(tb_if.cycle) + 1;
    if (tb_if.irq_o !== 1'b1 && irq_level) irq_fall_edge = longint'(tb_if.cycle) + 1;
    irq_level = tb_if.irq_o === 1'b1;
  end

  // AXI responses held until taken
  bit        b_wait;
  bit        r_wait;
  bit [ 1:0] b_held;
  bit [ 1:0] r_held;
  bit [31:0] r_data_held;

  always @(negedge clk_i) begin
    if (!in_reset && tb_if.rst_ni === 1'b1) begin
      if (b_wait && (tb_if.s_axi_bvalid_o !== 1'b1 || tb_if.s_axi_bresp_o !== b_held)) begin
        port_errors++;
        $display("[%0t] AXI ERROR: B response changed prior it was taken", $time);
      end
      if (r_wait && (tb_if.s_axi_rvalid_o !== 1'b1 || tb_if.s_axi_rresp_o !== r_held ||
                     tb_if.s_axi_rdata_o !== r_data_held)) begin
        port_errors++;
        $display("[%0t] AXI ERROR: R response changed prior it was taken", $time);
      end
      b_wait      = tb_if.s_axi_bvalid_o === 1'b1 && tb_if.s_axi_bready_i !== 1'b1;
      r_wait      = tb_if.s_axi_rvalid_o === 1'b1 && tb_if.s_axi_rready_i !== 1'b1;
      b_held      = tb_if.s_axi_bresp_o;
      r_held      = tb_if.s_axi_rresp_o;
      r_data_held = tb_if.s_axi_rdata_o;
      if ($isunknown(
              {tb_if.s_axi_awready_o, tb_if.s_axi_wready_o, tb_if.s_axi_bvalid_o,
               tb_if.s_axi_arready_o, tb_if.s_axi_rvalid_o, tb_if.irq_o}
          )) begin
        port_errors++;
        $display("[%0t] AXI ERROR: unknown handshake or interrupt output", $time);
      end
    end else begin
      b_wait = 0;
      r_wait = 0;
    end
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // Asserted a few time units after a rising edge, released between edges,
  // and done at the second rising edge after the release, where the block
  // leaves reset.
  task automatic apply_reset(int unsigned cycles, int unsigned offset = 3);
    #(offset) tb_if.rst_ni = 1'b0;
    in_reset = 1;
    drv.flush();
    sb.on_reset();
    mon.on_reset();
    regs.on_reset();
    repeat (cycles) @(posedge clk_i);
    #4 tb_if.rst_ni = 1'b1;
    @(posedge clk_i);
    @(negedge clk_i);
    leave_edge = longint'(tb_if.cycle) + 1;
    @(posedge clk_i);
    in_reset = 0;
  endtask

  // Reset gets a falling edge at time 1, because a low level from time 0
  // alone would not reach the asynchronous resets of the design.
  task automatic start_up();
    tb_if.rst_ni          = 1'b1;
    tb_if.pay_valid_i     = 1'b0;
    tb_if.evt_ready_i     = 1'b0;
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
    in_reset = 1;
    fork
      drv.run();
      mon.run();
    join_none
    repeat (4) @(posedge clk_i);
    #4 tb_if.rst_ni = 1'b1;
    @(posedge clk_i);
    @(posedge clk_i);
    in_reset = 0;
    drv.check_closed = 1;
  endtask

  // Waits for every offered beat and every expected event, then watches the
  // port for extra events
  task automatic drain(longint limit = 2000000);
    for (longint i = 0; i < limit; i++) begin
      @(posedge clk_i);
      if (drv.idle() && !drv.presenting && sb.outstanding() == 0) begin
        repeat (48) @(posedge clk_i);
        return;
      end
    end
    fail($sformatf("drain: %0d events missing, %0d packets waiting", sb.outstanding(),
                   drv.q.size()));
  endtask

  task automatic check_counters();
    regs.check_reg(REG_PACKETS);
    regs.check_reg(REG_MATCHES);
    regs.check_reg(REG_FRAMING);
    regs.check_reg(REG_ERR_STATUS);
  endtask

  task automatic finish_test();
    drain();
    if (!in_reset && tb_if.rst_ni === 1'b1) check_counters();
    repeat (4) @(posedge clk_i);
    sb.report(test_name);
    $display("[%s] %0d beats accepted, %0d register accesses, %0d cycles simulated", test_name,
             drv.beats_accepted, axi.accesses, tb_if.cycle);
    if (sb.outstanding() > 0) fail($sformatf("%0d expected events missing", sb.outstanding()));
    if (errors() > 0) fail($sformatf("%0d errors", errors()));
    if (sb.checked == 0) fail("no event checked");
    $display("TEST PASSED");
    $finish;
  endtask

  // --------------------------------------------------------------------------
  // Signature sets and table loading
  // --------------------------------------------------------------------------
  function automatic void add_signature(byte unsigned bytes[$], int id);
    int words[32];
    int cls;

    foreach (words[i]) words[i] = (i < bytes.size()) ? int'(bytes[i]) : 0;
    cls = macl_sig_set_add(words, bytes.size(), id);
    if (cls < 0) $display("[%s] signature of length %0d refused by the set (%0d)", test_name,
                          bytes.size(), cls);
  endfunction

  // Fills every class to capacity with one kind
  task automatic generate_full(int kind, longint set_seed);
    int added;

    macl_sig_set_clear();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      added = macl_sig_set_generate(kind, c, -1, set_seed + c);
      check(added >= 0, $sformatf("set generation of class %0d failed (%0d)", c, added));
    end
  endtask

  task automatic fill_classes(int kind, longint set_seed);
    int added;

    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (macl_sig_set_size(c) < CAPACITY[c]) begin
        added = macl_sig_set_generate(kind, c, -1, set_seed + c);
        check(added >= 0, $sformatf("set fill of class %0d failed (%0d)", c, added));
      end
    end
  endtask

  // The builder starts its seed sequence at 0, the reset value of SEEDn. A
  // short pilot search per bucket makes it move on to nonzero seeds, so the
  // seed registers take part; the full search is the fallback.
  task automatic build_tables();
    int result;

    macl_sig_build_pilot_limit(3072);
    result = macl_sig_build_all();
    macl_sig_build_pilot_limit(65536);
    if (result != 0) begin
      $display("[%s] no build with 3,072 pilots per bucket, built with all 65,536", test_name);
      result = macl_sig_build_all();
    end
    check(result == 0, "table build failed");
    for (int c = 0; c < NUM_CLASSES; c++) begin
      $display("[%s] class %0d: %0d signatures, seed %h after %0d tries", test_name, c,
               macl_sig_table_count(c), macl_sig_table_seed(c), macl_sig_build_seeds(c));
    end
  endtask

  function automatic void cache_set();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      sig_count[c] = macl_sig_set_size(c);
      for (int i = 0; i < sig_count[c]; i++) begin
        sig_len[c][i] = macl_sig_set_length(c, i);
        for (int p = 0; p < sig_len[c][i]; p++) sig_data[c][i][p] = 8'(macl_sig_set_byte(c, i, p));
      end
    end
  endfunction

  // Front-door load in the order of the loading sequence. With junk set, the
  // entry bytes past each signature's length carry random values, which the
  // compare must ignore.
  task automatic load_tables(bit junk = 0, bit enable = 1);
    bit   [31:0] words [9];
    longint      s;
    int          n;
    int unsigned length;
    longint      start;

    start = longint'(tb_if.cycle);
    check(regs.state == regs.STATE_STOPPED, "load_tables: matcher not stopped");
    for (int c = 0; c < NUM_CLASSES; c++) begin
      s = macl_sig_table_seed(c);
      regs.write(seed_addr(c, 0), s[31:0]);
      regs.write(seed_addr(c, 1), s[63:32]);
      for (int b = 0; b < CAPACITY[c] / 4; b++) regs.write_pilot(c, b, 16'(macl_sig_table_pilot(c, b)));
      n = macl_sig_table_count(c);
      for (int i = 0; i < n; i++) begin
        for (int k = 0; k < 9; k++) words[k] = macl_sig_table_entry_word(c, i, k);
        if (junk) begin
          length = words[8][21:16];
          for (int p = length; p < 32; p++) words[p/4][8*(p%4)+:8] = 8'(rng.next32());
        end
        regs.write_entry(c, i, words);
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) regs.write(count_addr(c), macl_sig_table_count(c));
    cache_set();
    $display("[%s] tables loaded through the front door in %0d cycles", test_name,
             longint'(tb_if.cycle) - start);
    if (enable) enable_matcher();
  endtask

  // pay_ready_o may rise before the B response of the ENABLE write
  task automatic enable_matcher();
    macl_sig_model_load();
    drv.check_closed = 0;
    regs.start();
  endtask

  task automatic stop_matcher();
    regs.write(REG_CTRL, 32'h0);
    drv.check_closed = 1;
    regs.stop();
  endtask

  // Random sample of every table kind, read back
  task automatic readback_sample(int per_class);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int i = 0; i < per_class; i++) begin
        regs.read_pilot(c, rng.below(CAPACITY[c] / 4));
        if (macl_sig_table_count(c) > 0) regs.read_entry(c, rng.below(macl_sig_table_count(c)));
      end
      regs.read_pilot(c, CAPACITY[c] / 4 - 1);
      if (macl_sig_table_count(c) > 0) regs.read_entry(c, macl_sig_table_count(c) - 1);
    end
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  // Alphabets: 0 any byte, 1 ASCII digits, 2 a few bytes only, 3 printable
  function automatic byte unsigned rand_byte(int alphabet);
    case (alphabet)
      1: return 8'h30 + 8'(rng.below(10));
      2: return 8'h61 + 8'(rng.below(3));
      3: return 8'h20 + 8'(rng.below(95));
      default: return 8'(rng.next32());
    endcase
  endfunction

  function automatic void fill_random(ref byte unsigned bytes[$], input int length, int alphabet);
    bytes.delete();
    for (int i = 0; i < length; i++) bytes.push_back(rand_byte(alphabet));
  endfunction

  function automatic int pick_class(int length);
    int c;

    for (int tries = 0; tries < 16; tries++) begin
      c = rng.below(NUM_CLASSES);
      if (sig_count[c] > 0 && MIN_LEN[c] <= length) return c;
    end
    return -1;
  endfunction

  // Writes signature (cls, index) so that it ends at offset e, with one byte
  // changed at position flip (counted from the end) when flip >= 0
  function automatic void embed(ref byte unsigned bytes[$], input int cls, int index, int e,
                                int flip = -1);
    int length;

    length = sig_len[cls][index];
    for (int p = 0; p < length; p++) begin
      if (e - length + 1 + p >= 0 && e - length + 1 + p < bytes.size())
        bytes[e-length+1+p] = sig_data[cls][index][p];
    end
    if (flip >= 0 && flip < length && e - flip >= 0)
      bytes[e-flip] = bytes[e-flip] ^ 8'(rng.range(1, 255));
  endfunction

  function automatic void embed_random(ref byte unsigned bytes[$], input int hits, int near);
    int c;
    int e;
    int index;

    for (int h = 0; h < hits + near; h++) begin
      c = pick_class(bytes.size());
      if (c < 0) return;
      index = rng.below(sig_count[c]);
      if (sig_len[c][index] > bytes.size()) continue;
      e = rng.range(sig_len[c][index] - 1, bytes.size() - 1);
      embed(bytes, c, index, e, (h < hits) ? -1 : rng.below(sig_len[c][index]));
    end
  endfunction

  function automatic macl_sig_packet make_packet(byte unsigned bytes[$], bit empty_last = 0);
    macl_sig_packet p;

    p = new(16'(next_tag));
    next_tag++;
    p.from_bytes(bytes, empty_last);
    return p;
  endfunction

  function automatic macl_sig_packet random_packet(int min_len, int max_len, int hits, int near,
                                                   int alphabet = 0);
    byte unsigned bytes[$];

    fill_random(bytes, rng.range(min_len, max_len), alphabet);
    embed_random(bytes, hits, near);
    return make_packet(bytes, rng.chance(25));
  endfunction

  task automatic send(macl_sig_packet p);
    drv.push(p);
  endtask

  task automatic random_traffic(int packets, int min_len, int max_len, int alphabet = 0);
    int length;

    for (int i = 0; i < packets; i++) begin
      length = rng.range(min_len, max_len);
      send(random_packet(length, length, rng.below(length / 12 + 2), rng.below(length / 24 + 2),
                         alphabet));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tb_sig_tests.svh"

  // --------------------------------------------------------------------------
  // Dispatcher
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random_full";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng  = new(64'(seed));
    sb   = new();
    drv_rng = new(rng.next64());
    mon_rng = new(rng.next64());
    axi_rng = new(rng.next64());
    drv  = new(tb_if, drv_rng, sb);
    mon  = new(tb_if, mon_rng, sb);
    axi  = new(tb_if, axi_rng);
    regs = new(axi, sb, drv);
    next_tag = rng.below(65536);
    check(macl_sig_config(BEAT_BYTES, CLASS0_CAPACITY, CLASS1_CAPACITY, CLASS2_CAPACITY) == 0,
          "model configuration refused");
    $display("[%s] seed %0d", test_name, seed);

    start_up();
    run_test(test_name);
    finish_test();
  end

endmodule
