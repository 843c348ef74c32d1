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

  // Stops a test that has already failed
  task automatic error_limit();
    forever begin
      repeat (64) @(posedge clk_i);
      if (errors() >= 40) fail($sformatf("%0d errors", errors()));
    end
  endtask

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
  byte unsigned        sig_data    [NUM_CLASSES] [2048] [32];
  int                  sig_len     [NUM_CLASSES] [2048];
  int                  sig_count   [NUM_CLASSES];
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
        $display(
            "[%0t] RESET ERROR: output not low in reset: ready %b evt %b irq %b aw %b w %b b %b ar %b r %b",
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
              {
                tb_if.s_axi_awready_o,
                tb_if.s_axi_wready_o,
                tb_if.s_axi_bvalid_o,
                tb_if.s_axi_arready_o,
                tb_if.s_axi_rvalid_o,
                tb_if.irq_o
              }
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
      error_limit();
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
  // A wrong design can leave expected events that never come. Once every
  // beat is in, 20,000 cycles without an event end the test early, because
  // the whole limit takes longer than the test runner waits.
  task automatic drain(longint limit = 2000000);
    int     checked;
    longint quiet;

    checked = sb.checked;
    quiet   = 0;
    for (longint i = 0; i < limit; i++) begin
      @(posedge clk_i);
      if (drv.idle() && !drv.presenting && sb.outstanding() == 0) begin
        repeat (48) @(posedge clk_i);
        return;
      end
      if (sb.checked != checked || !drv.idle() || drv.presenting) begin
        checked = sb.checked;
        quiet   = 0;
      end else if (++quiet == 20000) begin
        fail($sformatf("drain: no event for %0d cycles, %0d events missing", quiet, sb.outstanding()
             ));
      end
    end
    fail($sformatf("drain: %0d events missing, %0d packets waiting", sb.outstanding(), drv.q.size()
         ));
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
    if (cls < 0)
      $display(
          "[%s] signature of length %0d refused by the set (%0d)", test_name, bytes.size(), cls
      );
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

  // Each build starts every class from its own nonzero seed, drawn from the
  // test seed and the number of builds so far, so that both seed words differ
  // from their reset value of 0.
  int unsigned builds;

  function automatic bit [63:0] seed_base(int cls);
    macl_sig_rng draw;
    bit [63:0] value;

    draw  = new({32'(seed), 16'(builds), 16'(cls)});
    value = draw.next64();
    if (value[31:0] == 0) value[31:0] = 32'h1;
    if (value[63:32] == 0) value[63:32] = 32'h1;
    return value;
  endfunction

  task automatic build_tables();
    int result;

    for (int c = 0; c < NUM_CLASSES; c++) macl_sig_build_seed_base(c, seed_base(c));
    builds++;
    result = macl_sig_build_all();
    check(result == 0, "table build failed");
    for (int c = 0; c < NUM_CLASSES; c++) begin
      $display("[%s] class %0d: %0d signatures, seed %h after %0d tries", test_name, c,
               macl_sig_table_count(c), macl_sig_table_seed(c), macl_sig_build_seeds(c));
      check(macl_sig_table_seed(c) != 0, $sformatf("class %0d built with seed 0", c));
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
    bit          [31:0] words  [9];
    longint             s;
    int                 n;
    int unsigned        length;
    longint             start;

    start = longint'(tb_if.cycle);
    check(regs.state == regs.STATE_STOPPED, "load_tables: matcher not stopped");
    for (int c = 0; c < NUM_CLASSES; c++) begin
      s = macl_sig_table_seed(c);
      regs.write(seed_addr(c, 0), s[31:0]);
      regs.write(seed_addr(c, 1), s[63:32]);
      for (int b = 0; b < CAPACITY[c] / 4; b++)
      regs.write_pilot(c, b, 16'(macl_sig_table_pilot(c, b)));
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
  // Alphabets: 0 any byte, 1 ASCII digits, 2 three letters, 3 printable, 4 two
  // letters
  function automatic byte unsigned rand_byte(int alphabet);
    case (alphabet)
      1: return 8'h30 + 8'(rng.below(10));
      2: return 8'h61 + 8'(rng.below(3));
      3: return 8'h20 + 8'(rng.below(95));
      4: return 8'h61 + 8'(rng.below(2));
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
      send(random_packet(
           length, length, rng.below(length / 12 + 2), rng.below(length / 24 + 2), alphabet));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic int find_length(int cls, int length);
    int start;

    start = rng.below(sig_count[cls] > 0 ? sig_count[cls] : 1);
    for (int k = 0; k < sig_count[cls]; k++) begin
      if (sig_len[cls][(start+k)%sig_count[cls]] == length) return (start + k) % sig_count[cls];
    end
    return -1;
  endfunction

  function automatic bit contiguous(logic [BEAT_BYTES-1:0] keep);
    return ((keep + 1) & keep) == 0;
  endfunction

  task automatic load_random_full(bit junk = 0);
    generate_full(KIND_RANDOM, 64'(seed) * 1000);
    build_tables();
    load_tables(junk);
  endtask

  // Runs the packets already queued with the port open and counts stalls
  task automatic measured_run(string what, bit expect_no_stall, bit restart = 1);
    real rate;

    if (restart) begin
      drv.start_measure();
      mon.start_measure();
      sb.start_excess();
    end
    drain();
    sb.close_beat();
    drv.measure = 0;
    mon.measure = 0;
    sb.excess_track = 0;
    rate = real'(drv.m_beats) / real'(drv.m_last_beat_edge - drv.m_first_beat_edge + 1);
    $display(
        "[%s] %s: %0d beats accepted over %0d cycles (%.3f beats per cycle), %0d intake stall cycles, largest event excess over a run of beats %0d (slack %0d)",
        test_name, what, drv.m_beats, drv.m_last_beat_edge - drv.m_first_beat_edge + 1, rate,
        drv.m_stalls, sb.excess_max, SPEC_SLACK);
    $display("[%s] %s: %0d events in %0d cycles, event port valid %0d cycles", test_name, what,
             mon.m_events, mon.m_cycles, mon.m_valid);
    if (expect_no_stall) begin
      check(sb.excess_max <= SPEC_SLACK, $sformatf(
            "%s: traffic exceeds the throughput bound (excess %0d)", what, sb.excess_max));
      if (drv.m_stalls > 0)
        fail($sformatf(
             "%s: %0d intake stall cycles within the throughput bound, first after %0d beats",
             what,
             drv.m_stalls,
             drv.m_first_stall
             ));
    end
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  // irq_o against ERR_STATUS and IRQ_ENABLE at a quiet point
  task automatic check_irq(string where);
    bit expected;

    wait_cycles(3);
    expected = |(regs.err_expected() & regs.irq_enable);
    if (tb_if.irq_o !== expected) begin
      port_errors++;
      $display("[%0t] IRQ ERROR: %s: irq_o %b, expected %b (ERR_STATUS %h, IRQ_ENABLE %h)", $time,
               where, tb_if.irq_o, expected, regs.err_expected(), regs.irq_enable);
    end
  endtask

  // irq_o changed to level between the edges first and last
  task automatic check_irq_edge(bit level, longint first, longint last, string what);
    longint at_edge;

    wait_cycles(4);
    at_edge = level ? irq_rise_edge : irq_fall_edge;
    $display("[%s] %s: irq_o %s at edge %0d, window %0d to %0d", test_name, what,
             level ? "rose" : "fell", at_edge, first, last);
    if (at_edge < first || at_edge > last || tb_if.irq_o !== level) begin
      port_errors++;
      $display("[%0t] IRQ ERROR: %s: irq_o %b, last change at edge %0d, expected in %0d to %0d",
               $time, what, tb_if.irq_o, at_edge, first, last);
    end
  endtask

  // Every guarded access once for every class, each refused while enabled.
  // Staging registers are changed first, so a refused write that went
  // through would show in readback and in the match_count.
  task automatic guarded_accesses();
    bit [31:0] data;

    for (int c = 0; c < NUM_CLASSES; c++) begin
      regs.write(REG_STAGE_PILOT, rng.next32() & 32'hFFFF);
      for (int k = 0; k < STAGE_WORDS; k++) regs.write(REG_STAGE_BYTES0 + 12'(4 * k), rng.next32());
      regs.write(REG_STAGE_META, {10'h0, 6'(MIN_LEN[c]), 16'(rng.next32())});
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, rng.below(CAPACITY[c] / 4), 0));
      regs.write(REG_TBL_CMD, tbl_cmd(c, 1, rng.below(macl_sig_table_count(c) + 1), 0));
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, rng.below(CAPACITY[c] / 4), 1));
      regs.write(REG_TBL_CMD, tbl_cmd(c, 1, rng.below(CAPACITY[c]), 1));
      regs.write(REG_TBL_CMD, tbl_cmd(3, 1, 0, 0));
      regs.read(count_addr(c), data);
      regs.write(count_addr(c), rng.below(CAPACITY[c]));
      regs.write(count_addr(c), 32'h0, 4'h1);
      regs.read(seed_addr(c, 0), data);
      regs.read(seed_addr(c, 1), data);
      regs.write(seed_addr(c, 0), rng.next32());
      regs.write(seed_addr(c, 1), rng.next32(), 4'h4);
      // readback and decode checks come ahead of the stopped check
      regs.read(REG_RB_PILOT, data);
      regs.read(REG_RB_META, data);
      regs.read(REG_TBL_CMD, data);
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, 0, 1), 4'h7);
    end
  endtask

  task automatic check_busy_refusals(longint prior);
    check(regs.refused > prior, "no access was refused");
    regs.check_reg(REG_ERR_STATUS);
    check(regs.err_status[ERR_BUSY], "BUSY bit not expected after refusals");
    regs.write(REG_ERR_STATUS, 32'h7C);
    regs.check_reg(REG_ERR_STATUS);
  endtask

  // Counts and seeds as loaded, and the tables where refused writes aimed
  task automatic check_unchanged();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      regs.check_reg(count_addr(c));
      regs.check_reg(seed_addr(c, 0));
      regs.check_reg(seed_addr(c, 1));
    end
    readback_sample(6);
  endtask

  // Packet of 'a' bytes, which match_count at every offset for the run set
  function automatic macl_sig_packet run_packet(int length);
    byte unsigned bytes[$];

    for (int i = 0; i < length; i++) bytes.push_back(8'h61);
    return make_packet(bytes, rng.chance(30));
  endfunction

  task automatic add_run_set();
    byte unsigned s[$];

    macl_sig_set_clear();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      s.delete();
      for (int i = 0; i < MIN_LEN[c]; i++) s.push_back(8'h61);
      add_signature(s, 16'hA000 + c);
    end
    fill_classes(KIND_RANDOM, 64'(seed) * 1000 + 7);
    build_tables();
    load_tables();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Random sets at capacity, random traffic, light backpressure
  task automatic test_random_full();
    load_random_full(1);
    mon.ready_percent = 85;
    drv.inner_idle_percent = 10;
    drv.outer_gap_max = 3;
    random_traffic(300, 1, 400);
    drain();
    stop_matcher();
    readback_sample(16);
  endtask

  // Structured sets at capacity in every class (design review, finding 1)
  task automatic test_structured(int kind);
    int alphabet;
    int length;

    generate_full(kind, 64'(seed) * 1000);
    build_tables();
    load_tables();
    alphabet = (kind == KIND_ASCII) ? 1 : (kind == KIND_PREFIX) ? 3 : 0;
    mon.ready_percent = 90;
    drv.inner_idle_percent = 5;
    for (int i = 0; i < 250; i++) begin
      length = rng.range(4, 300);
      send(random_packet(
           length,
           length,
           rng.below(
               length / 10 + 3
           ),
           rng.below(
               length / 10 + 3
           ),
           (kind == KIND_ASCII && rng.chance(
               50)) ? 1 : (i % 2 ? alphabet : 0)
           ));
    end
    drain();
    stop_matcher();
    readback_sample(8);
  endtask

  // Signatures of every length ending in every byte lane, spanning beats
  task automatic test_lanes();
    byte unsigned bytes [$];
    int           index;
    int           e;

    load_random_full();
    mon.ready_percent = 90;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int length = MIN_LEN[c]; length <= MAX_LEN[c]; length++) begin
        index = find_length(c, length);
        if (index < 0) continue;
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          e = BEAT_BYTES * rng.range((length - 1) / BEAT_BYTES + 1, (length - 1) / BEAT_BYTES + 5) +
              lane;
          fill_random(bytes, e + 1 + rng.below(20), 0);
          embed(bytes, c, index, e);
          send(make_packet(bytes, rng.chance(30)));
        end
      end
    end
    drain();
    check(sb.match_count >= 200, $sformatf("only %0d match_count", sb.match_count));
  endtask

  // Matches at the first possible offset and at the last byte
  task automatic test_edges();
    byte unsigned bytes  [$];
    int           index;
    int           length;

    load_random_full();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (length = MIN_LEN[c]; length <= MAX_LEN[c]; length++) begin
        index = find_length(c, length);
        if (index < 0) continue;
        // whole packet, then at the start, then at the end
        fill_random(bytes, length, 0);
        embed(bytes, c, index, length - 1);
        send(make_packet(bytes, rng.chance(50)));
        fill_random(bytes, length + rng.range(1, 40), 0);
        embed(bytes, c, index, length - 1);
        send(make_packet(bytes, rng.chance(50)));
        fill_random(bytes, length + rng.range(1, 40), 0);
        embed(bytes, c, index, bytes.size() - 1);
        send(make_packet(bytes, rng.chance(50)));
        // one byte short at the start
        fill_random(bytes, length - 1, 0);
        for (int p = 1; p < length; p++) bytes[p-1] = sig_data[c][index][p];
        send(make_packet(bytes));
      end
    end
    drain();
    check(sb.match_count >= 3 * 29, $sformatf("only %0d match_count", sb.match_count));
  endtask

  // Class-0 and class-1 signatures that are suffixes of class-2 ones
  task automatic test_suffix();
    byte unsigned long_sig [ $];
    byte unsigned tail     [ $];
    byte unsigned bytes    [ $];
    byte unsigned keep_long[16] [$];
    int           length;

    macl_sig_set_clear();
    for (int k = 0; k < 16; k++) begin
      fill_random(long_sig, rng.range(16, 32), 0);
      add_signature(long_sig, 16'hC200 + k);
      keep_long[k] = long_sig;
      tail = long_sig[long_sig.size()-rng.range(4, 7):$];
      add_signature(tail, 16'hC000 + k);
      if (k % 2 == 0) begin
        tail = long_sig[long_sig.size()-rng.range(8, 15):$];
        add_signature(tail, 16'hC100 + k);
      end
    end
    fill_classes(KIND_RANDOM, 64'(seed) * 1000);
    build_tables();
    load_tables();
    mon.ready_percent = 80;
    for (int i = 0; i < 200; i++) begin
      length = rng.range(32, 200);
      fill_random(bytes, length, 0);
      long_sig = keep_long[rng.below(16)];
      for (int p = 0; p < long_sig.size(); p++) bytes[length-long_sig.size()+p] = long_sig[p];
      if (rng.chance(50)) begin
        length = rng.range(long_sig.size() - 1, bytes.size() - 1);
        for (int p = 0; p < long_sig.size(); p++) bytes[length-long_sig.size()+1+p] = long_sig[p];
      end
      send(make_packet(bytes, rng.chance(25)));
    end
    drain();
    check(sb.match_count >= 400, $sformatf("only %0d match_count", sb.match_count));
  endtask

  // Near misses: one byte changed inside or outside the key
  task automatic test_near_miss();
    byte unsigned bytes  [$];
    int           c;
    int           index;
    int           length;
    int           e;
    int           flip;
    int           key;

    load_random_full();
    mon.ready_percent = 90;
    for (int i = 0; i < 400; i++) begin
      c = rng.below(NUM_CLASSES);
      index = rng.below(sig_count[c]);
      length = sig_len[c][index];
      key = (c == 0) ? 4 : (c == 1) ? 8 : 16;
      flip = (length > key && rng.chance(60)) ? rng.range(key, length - 1) : rng.below(length);
      fill_random(bytes, length + rng.below(60), 0);
      e = rng.range(length - 1, bytes.size() - 1);
      embed(bytes, c, index, e, flip);
      if (rng.chance(30)) begin
        // the exact signature elsewhere in the packet
        fill_random(bytes, bytes.size() + length, 0);
        embed(bytes, c, index, e, flip);
        embed(bytes, c, index, bytes.size() - 1);
      end
      send(make_packet(bytes, rng.chance(25)));
    end
    drain();
  endtask

  // A signature in every class matching at every offset, with backpressure
  task automatic test_every_offset();
    add_run_set();
    mon.ready_percent = 70;
    drv.inner_idle_percent = 10;
    for (int i = 0; i < 40; i++) send(run_packet(rng.range(1, 200)));
    send(run_packet(1000));
    drain();
    mon.ready_percent = 100;
    for (int i = 0; i < 20; i++) send(run_packet(rng.range(1, 200)));
    random_traffic(20, 1, 100, 2);
    drain();
  endtask

  // Back-to-back packets where a signature would span the boundary
  task automatic test_boundary();
    byte unsigned head   [$];
    byte unsigned tail   [$];
    int           c;
    int           index;
    int           length;
    int           split;

    load_random_full();
    drv.outer_gap_max = 0;
    for (int i = 0; i < 200; i++) begin
      c = rng.below(NUM_CLASSES);
      index = rng.below(sig_count[c]);
      length = sig_len[c][index];
      split = rng.range(1, length - 1);
      fill_random(head, rng.below(24), 0);
      for (int p = 0; p < split; p++) head.push_back(sig_data[c][index][p]);
      tail.delete();
      for (int p = split; p < length; p++) tail.push_back(sig_data[c][index][p]);
      for (int p = rng.below(24); p > 0; p--) tail.push_back(8'(rng.next32()));
      send(make_packet(head, rng.chance(30)));
      send(make_packet(tail, rng.chance(30)));
      if (i % 4 == 0) send(make_packet({head, tail}));
    end
    drain();
    check(sb.match_count >= 50, $sformatf("only %0d match_count", sb.match_count));
  endtask

  // Empty, one-byte and short packets
  task automatic test_short_packets();
    byte unsigned bytes [$];
    int           c;
    int           index;

    load_random_full();
    mon.ready_percent = 80;
    for (int i = 0; i < 1500; i++) begin
      case (rng.below(
          6
      ))
        0: bytes.delete();
        1: fill_random(bytes, 1, 0);
        2: fill_random(bytes, rng.range(2, 8), 0);
        3: fill_random(bytes, BEAT_BYTES * rng.range(1, 2), 0);
        default: begin
          c = rng.below(NUM_CLASSES);
          index = rng.below(sig_count[c]);
          fill_random(bytes, sig_len[c][index] + rng.below(3), 0);
          embed(bytes, c, index, bytes.size() - 1);
        end
      endcase
      send(make_packet(bytes, rng.chance(40)));
    end
    drain();
    check(sb.packets == 1500, "packet count");
  endtask

  // Framing errors in non-last and last beats
  task automatic test_framing();
    macl_sig_packet                  p;
    int                              b;
    logic           [BEAT_BYTES-1:0] keep;

    load_random_full();
    regs.write(REG_IRQ_ENABLE, 32'h1);
    mon.ready_percent = 85;
    for (int i = 0; i < 250; i++) begin
      p = random_packet(1, 200, rng.range(2, 12), 0);
      if (rng.chance(70)) begin
        b = rng.below(p.beats());
        if (b < p.beats() - 1) begin
          do keep = BEAT_BYTES'(rng.next32()); while (keep == '1);
        end else begin
          do keep = BEAT_BYTES'(rng.next32()); while (contiguous(keep));
        end
        p.keep[b] = keep;
        for (int k = 0; k < BEAT_BYTES; k++) if (!keep[k]) p.data[b][k] = 8'(rng.next32());
      end
      send(p);
    end
    drain();
    check(sb.framing > 100, $sformatf("only %0d framing errors", sb.framing));
    check_counters();
    check_irq("after framing errors");
    regs.write(REG_ERR_STATUS, 32'h1);
    check_irq("after FRAMING cleared");
  endtask

  // Packets longer than 65,535 bytes
  task automatic test_oversize();
    byte unsigned bytes  [$];
    int           lengths[5] = '{65535, 65536, 65537, 65543, 70001};
    int           c;
    int           index;

    load_random_full();
    foreach (lengths[i]) begin
      fill_random(bytes, lengths[i], 0);
      embed_random(bytes, 40, 0);
      for (int e = 65531; e <= 65536 && e < lengths[i]; e++) begin
        c = rng.below(NUM_CLASSES);
        index = rng.below(sig_count[c]);
        embed(bytes, c, index, e);
      end
      embed(bytes, 0, rng.below(sig_count[0]), 65534);
      send(make_packet(bytes, rng.chance(50)));
      send(random_packet(1, 100, 3, 1));
    end
    drain();
    check(sb.oversize == 4, $sformatf("%0d oversize packets, expected 4", sb.oversize));
    check_counters();
  endtask

  // Idle cycles inside packets
  task automatic test_idle_gaps();
    macl_sig_packet p;

    load_random_full();
    drv.inner_idle_percent = 40;
    drv.outer_gap_max = 6;
    mon.ready_percent = 90;
    for (int i = 0; i < 200; i++) begin
      p = random_packet(1, 300, rng.range(1, 20), rng.below(5));
      for (int b = 1; b < p.beats(); b++) p.gap[b] = rng.chance(30) ? rng.range(1, 12) : 0;
      send(p);
    end
    drain();
  endtask

  // Random event backpressure with dense match_count
  task automatic test_backpressure();
    load_random_full();
    mon.ready_percent = 50;
    mon.stall_percent = 3;
    mon.stall_max = 80;
    for (int i = 0; i < 250; i++) begin
      send(random_packet(1, 300, rng.range(5, 40), rng.below(5)));
    end
    drain();
  endtask

  // Disable in mid-packet, reload another set, enable
  task automatic test_disable_reload();
    macl_sig_packet p;
    bit             was_inside;

    load_random_full();
    mon.ready_percent = 90;
    for (int round = 0; round < 2; round++) begin
      send(random_packet(3000, 4000, 60, 10));
      random_traffic(20, 1, 300);
      while (!(drv.in_packet && drv.beat > 40)) @(posedge clk_i);
      @(posedge clk_i);
      regs.write(REG_CTRL, 32'h0);
      was_inside = drv.in_packet;
      drv.check_closed = 1;
      check(was_inside, "ENABLE cleared outside the long packet");
      // the rest of the packet is accepted
      while (drv.in_packet) @(posedge clk_i);
      regs.stop();
      check(drv.q.size() > 0, "no packet left waiting");
      $display("[%s] stopped after the packet, %0d packets waiting", test_name, drv.q.size());
      wait_cycles(100);
      if (round == 0) generate_full(KIND_RANDOM, 64'(seed) * 1000 + 500);
      else generate_full(KIND_ASCII, 64'(seed) * 1000 + 900);
      build_tables();
      load_tables();
      drain();
    end
  endtask

  // Table, count and seed accesses while enabled, with traffic (finding 3)
  task automatic test_busy_traffic();
    longint prior;

    load_random_full();
    mon.ready_percent = 100;
    for (int i = 0; i < 150; i++) send(random_packet(64, 512, 3, 2));
    prior = regs.refused;
    drv.start_measure();
    mon.start_measure();
    sb.start_excess();
    wait_cycles(50);
    guarded_accesses();
    check(!drv.idle(), "traffic ended prior the accesses did");
    measured_run("traffic during refused accesses", 1, 0);
    check_busy_refusals(prior);
    stop_matcher();
    check_unchanged();
    enable_matcher();
    random_traffic(50, 1, 300);
    drain();
  endtask

  // The same accesses while enabled with no traffic (finding 3)
  task automatic test_busy_idle();
    longint prior;

    load_random_full();
    random_traffic(20, 1, 200);
    drain();
    prior = regs.refused;
    guarded_accesses();
    check_busy_refusals(prior);
    // tables, counts and seeds unchanged for the lookups
    random_traffic(100, 1, 300);
    drain();
    stop_matcher();
    check_unchanged();
  endtask

  // Readback of every pilot and every entry of every class
  task automatic test_readback();
    generate_full(KIND_RANDOM, 64'(seed) * 1000);
    build_tables();
    load_tables(1, 0);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int b = 0; b < CAPACITY[c] / 4; b++) regs.read_pilot(c, b);
      for (int i = 0; i < macl_sig_table_count(c); i++) regs.read_entry(c, i);
    end
    $display("[%s] every table read back, %0d register accesses", test_name, axi.accesses);
    enable_matcher();
    random_traffic(100, 1, 300);
    drain();
  endtask

  // Refused accesses in the stopped state, their order and the strobes
  task automatic test_register_errors();
    bit [11:0] unmapped[] = '{
        12'h014,
        12'h018,
        12'h01C,
        12'h02C,
        12'h03C,
        12'h04C,
        12'h068,
        12'h07C,
        12'h084,
        12'h09C,
        12'h0C8,
        12'h0DC,
        12'h108,
        12'h200,
        12'h800,
        12'hFFC
    };
    bit [11:0] read_only[] = '{
        REG_ID,
        REG_STATUS,
        REG_PACKETS,
        REG_MATCHES,
        REG_FRAMING,
        REG_CAPACITY0,
        REG_CAPACITY0 + 4,
        REG_CAPACITY0 + 8,
        REG_RB_BYTES0,
        REG_RB_BYTES0 + 28,
        REG_RB_META,
        REG_RB_PILOT
    };
    bit [31:0] data;
    int bad_length[3][4] = '{'{3, 8, 0, 63}, '{7, 16, 4, 33}, '{15, 33, 0, 48}};

    load_random_full(0);
    stop_matcher();
    regs.write(REG_IRQ_ENABLE, 32'h7F);
    foreach (unmapped[i]) begin
      regs.read(unmapped[i], data);
      regs.write(unmapped[i], rng.next32());
    end
    foreach (read_only[i]) regs.write(read_only[i], rng.next32());
    regs.read(REG_TBL_CMD, data);
    regs.write(REG_TBL_CMD, tbl_cmd(0, 0, 0, 1), 4'h7);
    regs.write(REG_TBL_CMD, tbl_cmd(0, 0, 0, 1), 4'hE);
    regs.write(REG_TBL_CMD, tbl_cmd(0, 0, 0, 1), 4'h0);
    regs.check_reg(REG_ERR_STATUS);
    check_irq("after decode errors");

    // class and index range
    regs.write(REG_TBL_CMD, tbl_cmd(3, 0, 0, 1));
    regs.write(REG_TBL_CMD, tbl_cmd(3, 1, 0, 0));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, CAPACITY[c] / 4, 1));
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, CAPACITY[c] / 4, 0));
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, 2047, 0));
      if (CAPACITY[c] < 2048) begin
        regs.write(REG_TBL_CMD, tbl_cmd(c, 1, CAPACITY[c], 1));
        regs.write(REG_TBL_CMD, tbl_cmd(c, 1, 2047, 0));
      end
      regs.read_pilot(c, CAPACITY[c] / 4 - 1);
      regs.read_entry(c, macl_sig_table_count(c) - 1);
    end

    // entry lengths: refused for writes only, and after the index check
    for (int c = 0; c < NUM_CLASSES; c++) begin
      foreach (bad_length[c][j]) begin
        regs.write(REG_STAGE_META, {10'h0, 6'(bad_length[c][j]), 16'(rng.next32())});
        regs.write(REG_TBL_CMD, tbl_cmd(c, 1, rng.below(macl_sig_table_count(c)), 0));
        regs.write(REG_TBL_CMD, tbl_cmd(c, 1, rng.below(macl_sig_table_count(c)), 1));
        regs.write(REG_TBL_CMD, tbl_cmd(c, 0, rng.below(CAPACITY[c] / 4), 1));
        regs.write(REG_TBL_CMD, tbl_cmd(3, 1, 0, 0));
      end
      regs.read_entry(c, rng.below(macl_sig_table_count(c)));
    end
    regs.check_reg(REG_ERR_STATUS);

    // count range, also after the strobes
    for (int c = 0; c < NUM_CLASSES; c++) begin
      regs.write(count_addr(c), CAPACITY[c] + 1);
      regs.write(count_addr(c), 32'hFFF);
      regs.write(count_addr(c), CAPACITY[c]);
      regs.write(count_addr(c), 32'h0000_0F00, 4'h2);
      regs.write(count_addr(c), 32'h0000_0003, 4'h1);
      regs.check_reg(count_addr(c));
      regs.write(count_addr(c), 32'h0000_0000, 4'h2);
      regs.check_reg(count_addr(c));
      regs.write(count_addr(c), macl_sig_table_count(c));
    end
    regs.check_reg(REG_ERR_STATUS);

    // strobes on seeds, staging and the error bits
    for (int c = 0; c < NUM_CLASSES; c++) begin
      regs.write(seed_addr(c, 0), rng.next32(), 4'(rng.next32()));
      regs.write(seed_addr(c, 1), rng.next32(), 4'(rng.next32()));
      regs.check_reg(seed_addr(c, 0));
      regs.check_reg(seed_addr(c, 1));
    end
    for (int k = 0; k < STAGE_WORDS; k++) begin
      regs.write(REG_STAGE_BYTES0 + 12'(4 * k), rng.next32(), 4'(rng.next32()));
      regs.check_reg(REG_STAGE_BYTES0 + 12'(4 * k));
    end
    regs.write(REG_STAGE_META, rng.next32(), 4'(rng.next32()));
    regs.check_reg(REG_STAGE_META);
    regs.write(REG_STAGE_PILOT, rng.next32(), 4'(rng.next32()));
    regs.check_reg(REG_STAGE_PILOT);
    regs.write(REG_IRQ_ENABLE, 32'hFFFF_FF00, 4'hE);
    regs.check_reg(REG_IRQ_ENABLE);
    regs.write(REG_ERR_STATUS, 32'hFF, 4'h2);
    regs.check_reg(REG_ERR_STATUS);
    check_irq("error bits kept under other strobes");
    regs.write(REG_ERR_STATUS, 32'h28);
    regs.check_reg(REG_ERR_STATUS);
    regs.write(REG_ERR_STATUS, 32'hFFFF_FFFF);
    regs.check_reg(REG_ERR_STATUS);
    check_irq("error bits cleared");
    for (int c = 0; c < NUM_CLASSES; c++) regs.check_reg(REG_CAPACITY0 + 12'(4 * c));
    regs.check_reg(REG_ID);

    // the set still match_count after the refusals
    for (int c = 0; c < NUM_CLASSES; c++) begin
      s_reload_seed(c);
    end
    enable_matcher();
    random_traffic(100, 1, 300);
    drain();
  endtask

  task automatic s_reload_seed(int c);
    longint s;

    s = macl_sig_table_seed(c);
    regs.write(seed_addr(c, 0), s[31:0]);
    regs.write(seed_addr(c, 1), s[63:32]);
    regs.write(count_addr(c), macl_sig_table_count(c));
  endtask

  // Reset values of every register
  task automatic check_reset_values();
    foreach (regs.count[c]) begin
      regs.check_reg(count_addr(c));
      regs.check_reg(seed_addr(c, 0));
      regs.check_reg(seed_addr(c, 1));
      regs.check_reg(REG_CAPACITY0 + 12'(4 * c));
    end
    regs.check_reg(REG_ID);
    regs.check_reg(REG_CTRL);
    regs.check_reg(REG_STATUS);
    regs.check_reg(REG_ERR_STATUS);
    regs.check_reg(REG_IRQ_ENABLE);
    regs.check_reg(REG_PACKETS);
    regs.check_reg(REG_MATCHES);
    regs.check_reg(REG_FRAMING);
    for (int k = 0; k < STAGE_WORDS; k++) regs.check_reg(REG_STAGE_BYTES0 + 12'(4 * k));
    regs.check_reg(REG_STAGE_META);
    regs.check_reg(REG_STAGE_PILOT);
    check(tb_if.irq_o === 1'b0 && tb_if.evt_valid_o === 1'b0 && tb_if.pay_ready_o === 1'b0,
          "outputs after reset");
  endtask

  // Tables keep their contents over a reset: seeds and counts only
  task automatic reload_after_reset();
    readback_sample(4);
    for (int c = 0; c < NUM_CLASSES; c++) s_reload_seed(c);
    enable_matcher();
  endtask

  // Reset in mid-traffic, twice
  task automatic test_reset_traffic();
    load_random_full();
    for (int round = 0; round < 3; round++) begin
      mon.ready_percent = (round == 1) ? 30 : 90;
      random_traffic(200, 1, 300);
      wait_cycles(rng.range(1500, 5000));
      check(!drv.idle() || drv.presenting, "traffic ended prior the reset");
      $display("[%s] reset with %0d events outstanding and %0d packets waiting", test_name,
               sb.outstanding(), drv.q.size());
      @(posedge clk_i);
      apply_reset(rng.range(1, 6), rng.range(1, 4));
      drv.check_closed = 1;
      check_reset_values();
      reload_after_reset();
    end
    random_traffic(100, 1, 300);
    drain();
  endtask

  // An AXI access and a payload beat in the first cycle after reset ends
  task automatic test_reset_first_cycle();
    longint        leave;
    longint        accepted;
    bit     [31:0] data;
    bit     [31:0] value;

    load_random_full();
    random_traffic(50, 1, 200);
    wait_cycles(800);
    for (int round = 0; round < 3; round++) begin
      @(posedge clk_i);
      fork
        apply_reset(3);
        begin
          // a packet offered while the block is in reset
          wait_cycles(1);
          send(random_packet(20, 80, 3, 0));
        end
      join
      leave = leave_edge;
      accepted = drv.beats_accepted;
      value = rng.next32() & 32'h7F;
      case (round)
        0: begin
          regs.write(REG_IRQ_ENABLE, value, 4'hF, 1);
          // offered in the first cycle, taken when the registered ready rises
          if (axi.aw_edge != leave + 2 || axi.w_edge != leave + 2) begin
            port_errors++;
            $display("[%0t] RESET ERROR: write accepted at edges %0d/%0d, ready rises at %0d",
                     $time, axi.aw_edge, axi.w_edge, leave + 2);
          end
          regs.check_reg(REG_IRQ_ENABLE);
        end
        1: begin
          regs.read(REG_ID, data, 1);
          if (axi.ar_edge != leave + 2) begin
            port_errors++;
            $display("[%0t] RESET ERROR: read accepted at edge %0d, ready rises at %0d", $time,
                     axi.ar_edge, leave + 2);
          end
        end
        default: begin
          // both in the first cycle: the write is served first
          fork
            regs.write(REG_IRQ_ENABLE, value, 4'hF, 1);
            begin
              axi.read(REG_IRQ_ENABLE, data, regs.poll_resp, 1);
              if (data !== value || regs.poll_resp !== RESP_OKAY) begin
                port_errors++;
                $display("[%0t] AXI ERROR: read racing a write returned %h, expected %h", $time,
                         data, value);
              end
            end
          join
        end
      endcase
      drv.check_closed = 1;
      wait_cycles(20);
      check(drv.beats_accepted == accepted && !drv.in_packet,
            "payload beat taken after reset while stopped");
      regs.check_reg(REG_STATUS);
      reload_after_reset();
      drain();
    end
  endtask

  // Random initial state: registers, then counts of 0 over unwritten tables
  task automatic test_random_init();
    check_reset_values();
    enable_matcher();
    random_traffic(150, 1, 300);
    drain();
    check(sb.match_count == 0, "match_count with every count 0");
    stop_matcher();
    load_random_full();
    random_traffic(100, 1, 300);
    drain();
  endtask

  // Interrupt and counters against the model's events
  task automatic test_irq_counters();
    macl_sig_packet        p;
    byte unsigned          bytes[$];
    bit             [31:0] data;

    load_random_full();
    regs.write(REG_IRQ_ENABLE, 32'h7F);
    check_irq("enabled, no error");
    random_traffic(40, 1, 200);
    drain();
    check_counters();
    check_irq("clean traffic");

    // framing, through the end event
    p = random_packet(16, 64, 3, 0);
    p.keep[0] = 8'h7F;
    send(p);
    drain();
    check_irq_edge(1, sb.last_handover, sb.last_handover + 2, "FRAMING end event");
    check_counters();
    regs.write(REG_ERR_STATUS, 32'h1);
    check_irq_edge(0, axi.w_edge, axi.b_edge + 2, "FRAMING cleared");

    // oversize
    fill_random(bytes, 65600, 0);
    embed_random(bytes, 20, 0);
    send(make_packet(bytes));
    drain();
    check_counters();
    check_irq("OVERSIZE");
    regs.write(REG_ERR_STATUS, 32'h2);
    check_irq("OVERSIZE cleared");

    // BUSY under a mask that excludes it, then included
    regs.write(REG_IRQ_ENABLE, 32'h7B);
    regs.read(count_addr(0), data);
    check_irq("BUSY masked");
    regs.write(REG_IRQ_ENABLE, 32'h04, 4'h1);
    check_irq_edge(1, axi.w_edge, axi.b_edge + 2, "BUSY unmasked");
    regs.write(REG_ERR_STATUS, 32'h4);
    check_irq("BUSY cleared");

    // register refusals one by one while stopped
    stop_matcher();
    regs.write(REG_IRQ_ENABLE, 32'h7F);
    regs.write(REG_STAGE_META, 32'h0003_0000);
    regs.write(REG_TBL_CMD, tbl_cmd(0, 1, 0, 0));
    check_irq_edge(1, axi.w_edge, axi.b_edge + 2, "ENTRY_LENGTH refusal");
    regs.write(REG_ERR_STATUS, 32'h8);
    check_irq("ENTRY_LENGTH cleared");
    regs.write(count_addr(1), 32'h801);
    check_irq("COUNT_RANGE");
    regs.write(REG_ERR_STATUS, 32'h10);
    regs.write(REG_TBL_CMD, tbl_cmd(3, 0, 0, 1));
    check_irq("INDEX_RANGE");
    regs.write(REG_ERR_STATUS, 32'h20);
    regs.write(REG_ID, 32'h0);
    check_irq("DECODE");
    regs.write(REG_ERR_STATUS, 32'h40);
    check_irq("all cleared");
    regs.check_reg(REG_ERR_STATUS);
    for (int c = 0; c < NUM_CLASSES; c++) s_reload_seed(c);
    enable_matcher();
    random_traffic(60, 1, 300);
    drain();
    check_counters();
  endtask

  // Fixed latency of every event that finds the port free (finding 2)
  task automatic test_latency();
    load_random_full();
    mon.ready_percent = 100;
    drv.outer_gap_max = 40;
    for (int i = 0; i < 200; i++) send(random_packet(1, 120, rng.range(0, 4), 1));
    drain();
    drv.outer_gap_max = 0;
    for (int i = 0; i < 200; i++) send(random_packet(1, 200, rng.range(0, 6), 1));
    drain();
    check(sb.latency_checked >= 400, $sformatf("only %0d events measured", sb.latency_checked));
    check(sb.latency_min == SPEC_LATENCY && sb.latency_max == SPEC_LATENCY, "latency not fixed");
  endtask

  // One beat per cycle within the throughput bound at full capacity (finding 2)
  task automatic test_throughput();
    load_random_full();
    mon.ready_percent = 100;
    wait_cycles(5);
    for (int i = 0; i < 300; i++) send(random_packet(8, 600, rng.range(0, 6), 2));
    for (int i = 0; i < 200; i++) send(random_packet(1, 24, rng.range(0, 1), 0));
    measured_run("throughput", 1);
  endtask

  // The review's case: three-beat packets with two match_count in the first beat
  // and one two beats later, between packets without a match (finding 2)
  task automatic test_records();
    byte unsigned bytes[$];
    int           a;
    int           b;
    int           m;

    load_random_full();
    mon.ready_percent = 100;
    wait_cycles(5);
    for (int i = 0; i < 400; i++) begin
      fill_random(bytes, 24, 0);
      if (i % 2 == 0) begin
        a = find_length(0, 4);
        b = find_length(0, 4);
        embed(bytes, 0, a, 3);
        embed(bytes, 0, b, 7);
        if (i % 4 == 0) begin
          m = rng.below(sig_count[0]);
          embed(bytes, 0, m, 16 + rng.range(sig_len[0][m], 7));
        end
      end
      send(make_packet(bytes));
    end
    measured_run("three-beat records", 1);
    check(sb.latency_checked >= 600, $sformatf("only %0d events measured", sb.latency_checked));
  endtask

  // A burst beyond the slack throttles intake and loses nothing (finding 2)
  task automatic test_slack_burst();
    add_run_set();
    mon.ready_percent = 100;
    wait_cycles(5);
    send(run_packet(800));
    measured_run("burst of 24 events per beat", 0);
    check(sb.excess_max > SPEC_SLACK, "burst within the slack");
    check(drv.m_stalls > 0, "intake never stalled under a burst beyond the slack");
    $display("[%s] burst: first intake stall after %0d beats, event port busy %0d of %0d cycles",
             test_name, drv.m_first_stall, mon.m_events, mon.m_cycles);
    // intake at full rate again afterwards
    stop_matcher();
    load_random_full();
    mon.ready_percent = 100;
    for (int i = 0; i < 100; i++) send(random_packet(8, 300, rng.range(0, 3), 1));
    measured_run("after the burst", 1);
  endtask

  // Match count saturation in an oversize packet that matches at every offset
  task automatic test_count_saturation();
    add_run_set();
    mon.ready_percent = 100;
    send(run_packet(66000));
    send(run_packet(40));
    drain(4000000);
    check(sb.oversize == 1, "oversize end event");
  endtask

  // Sets below capacity, so the index scales by each class's own count
  task automatic test_partial_sets();
    int sizes[3][NUM_CLASSES] = '{'{1000, 3, 517}, '{1, 2047, 9}, '{777, 130, 1023}};

    for (int round = 0; round < 3; round++) begin
      macl_sig_set_clear();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        check(macl_sig_set_generate(
              KIND_RANDOM, c, sizes[round][c], 64'(seed) * 1000 + 10 * round + c
              ) == sizes[round][c], $sformatf("partial set of class %0d", c));
      end
      build_tables();
      load_tables(round == 1);
      mon.ready_percent = 85;
      drv.inner_idle_percent = 5;
      for (int i = 0; i < 150; i++) begin
        send(random_packet(1, 300, rng.range(1, 12), rng.below(4)));
      end
      drain();
      stop_matcher();
      readback_sample(4);
    end
    check(sb.match_count >= 1000, $sformatf("only %0d matches", sb.match_count));
  endtask

  // --------------------------------------------------------------------------
  // Tables that hold no built set
  // --------------------------------------------------------------------------
  // Random seeds, pilots and entries below random counts. Entries are mostly
  // made of two letters, so that two-letter payload finds some of them.
  task automatic load_garbage(int round);
    bit          [31:0] words    [          9];
    bit          [63:0] s;
    int                 n        [NUM_CLASSES];
    int unsigned        length;
    bit          [15:0] id;
    bit          [15:0] id_step;
    bit          [15:0] id_start;
    bit                 letters;

    check(regs.state == regs.STATE_STOPPED, "load_garbage: matcher not stopped");
    for (int c = 0; c < NUM_CLASSES; c++) begin
      case (rng.below(
          4
      ))
        0: n[c] = CAPACITY[c];
        1: n[c] = rng.range(1, 8);
        default: n[c] = rng.range(1, CAPACITY[c]);
      endcase
      if (round == 2 && c == 1) n[c] = 0;
      s = rng.next64();
      regs.write(seed_addr(c, 0), s[31:0]);
      regs.write(seed_addr(c, 1), s[63:32]);
      for (int b = 0; b < CAPACITY[c] / 4; b++) regs.write_pilot(c, b, 16'(rng.next32()));

      // an odd step makes the IDs of a class distinct
      id_step  = 16'(rng.next32()) | 16'h1;
      id_start = 16'(rng.next32());
      sb.loose_entry[c].delete();
      for (int i = 0; i < n[c]; i++) begin
        length  = rng.range(MIN_LEN[c], MAX_LEN[c]);
        letters = rng.chance(85);
        id      = id_start + 16'(i) * id_step;
        for (int p = 0; p < 32; p++) begin
          words[p/4][8*(p%4)+:8] = (p < length && letters) ? rand_byte(4) : 8'(rng.next32());
        end
        words[8] = {10'h0, 6'(length), id};
        regs.write_entry(c, i, words);
        sb.loose_entry[c][int'(id)] = regs.entry_table[c][i];
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      regs.write(count_addr(c), n[c]);
      sb.loose_count[c] = n[c];
    end
    $display("[%s] round %0d: random tables with counts %0d, %0d, %0d", test_name, round, n[0],
             n[1], n[2]);
  endtask

  function automatic macl_sig_packet garbage_packet();
    byte unsigned                    bytes[$];
    macl_sig_packet                  p;
    int                              b;
    logic           [BEAT_BYTES-1:0] keep;

    fill_random(bytes, rng.chance(10) ? rng.range(0, 9) : rng.range(1, 400), rng.chance(70
                ) ? 4 : rng.chance(50) ? 2 : 0);
    p = make_packet(bytes, rng.chance(25));
    if (rng.chance(15)) begin
      b = rng.below(p.beats());
      if (b < p.beats() - 1) begin
        do keep = BEAT_BYTES'(rng.next32()); while (keep == '1);
      end else begin
        do keep = BEAT_BYTES'(rng.next32()); while (contiguous(keep));
      end
      p.keep[b] = keep;
    end
    for (int k = 1; k < p.beats(); k++) p.gap[k] = rng.chance(10) ? rng.range(1, 5) : 0;
    return p;
  endfunction

  // Framing, order and timing of events from tables that hold no built set
  task automatic test_garbage_tables();
    byte unsigned bytes[$];

    macl_sig_set_clear();
    sb.loose = 1;
    for (int round = 0; round < 3; round++) begin
      load_garbage(round);
      enable_matcher();
      mon.ready_percent = (round == 1) ? 50 : 100;
      mon.stall_percent = (round == 1) ? 3 : 0;
      drv.outer_gap_max = (round == 0) ? 0 : 4;
      for (int i = 0; i < 200; i++) send(garbage_packet());
      if (round == 2) begin
        fill_random(bytes, 65600, 4);
        send(make_packet(bytes));
        send(garbage_packet());
      end
      drain();
      stop_matcher();
    end
    $display("[%s] %0d match events, each naming an entry found in the payload", test_name,
             sb.loose_checked_matches);
    check(sb.loose_checked_matches >= 500, $sformatf("only %0d matches", sb.loose_checked_matches));
    check(
        sb.latency_checked >= 500 && sb.latency_min == SPEC_LATENCY &&
          sb.latency_max == SPEC_LATENCY,
        "latency not fixed");
  endtask

  // --------------------------------------------------------------------------
  // Rise of STATUS.STOPPED
  // --------------------------------------------------------------------------
  // The last event waits at the port with ENABLE clear, is handed over at a
  // chosen edge, and one read samples STATUS or ERR_STATUS near that edge.
  // The sticky FRAMING bit of that end event is set at its handshake, which
  // irq_o confirms at the pins, so it marks the first cycle in which STOPPED
  // may show 1. Both registers go through the one read path, so a read
  // started k edges after the handshake sees STOPPED only where it also sees
  // FRAMING.
  task automatic stopped_trial(bit [11:0] addr, int unsigned read_wait, output int k,
                               output bit value);
    macl_sig_packet        p;
    bit             [31:0] data;
    bit             [ 1:0] resp;
    longint                handover;

    regs.write(REG_ERR_STATUS, 32'h1);
    mon.hold_low = 1;
    enable_matcher();
    p = make_packet('{8'h01, 8'h02, 8'h03});
    p.keep[0] = 8'h05;
    send(p);
    while (tb_if.evt_valid_o !== 1'b1) @(negedge clk_i);
    @(posedge clk_i);
    regs.write(REG_CTRL, 32'h0);
    drv.check_closed = 1;
    wait_cycles(4);
    check(tb_if.evt_valid_o === 1'b1 && sb.outstanding() == 1, "end event not waiting");
    fork
      begin
        repeat (3) @(negedge clk_i);
        mon.force_ready = 1;
      end
      begin
        repeat (read_wait) @(posedge clk_i);
        axi.read(addr, data, resp, 1);
      end
    join
    while (sb.outstanding() > 0) @(posedge clk_i);
    handover = sb.last_handover;
    k = int'(longint'(axi.ar_edge) - handover);
    value = data[0];
    check(resp == RESP_OKAY, "read refused");
    wait_cycles(4);
    if (tb_if.irq_o !== 1'b1 || irq_rise_edge != handover + 2) begin
      port_errors++;
      $display(
          "[%0t] IRQ ERROR: FRAMING end event handed over at edge %0d, irq_o rose at %0d, expected %0d",
          $time, handover, irq_rise_edge, handover + 2);
    end
    mon.hold_low = 0;
    regs.stop();
  endtask

  task automatic test_stopped_rise();
    int k;
    bit value;
    int first_stopped;
    int first_framing;
    int last_clear_stopped;
    int last_clear_framing;

    load_random_full();
    random_traffic(20, 1, 200);
    drain();
    stop_matcher();
    regs.write(REG_IRQ_ENABLE, 32'h1);
    first_stopped = 1000;
    first_framing = 1000;
    last_clear_stopped = -1000;
    last_clear_framing = -1000;
    for (int unsigned w = 0; w <= 9; w++) begin
      stopped_trial(REG_STATUS, w, k, value);
      $display("[%s] STATUS read taken %0d edges after the handshake: STOPPED %0b", test_name, k,
               value);
      if (value && k < first_stopped) first_stopped = k;
      if (!value && k > last_clear_stopped) last_clear_stopped = k;
      stopped_trial(REG_ERR_STATUS, w, k, value);
      $display("[%s] ERR_STATUS read taken %0d edges after the handshake: FRAMING %0b", test_name,
               k, value);
      if (value && k < first_framing) first_framing = k;
      if (!value && k > last_clear_framing) last_clear_framing = k;
    end
    $display(
        "[%s] STOPPED first seen by a read %0d edges after the last handshake, FRAMING by one %0d edges after it",
        test_name, first_stopped, first_framing);
    check(
        first_stopped < 1000 && first_framing < 1000 && last_clear_stopped > -1000 &&
          last_clear_framing > -1000,
        "the reads did not bracket both rises");
    check(last_clear_stopped < first_stopped && last_clear_framing < first_framing,
          "a register read 1 and later 0");
    check(first_stopped >= first_framing, $sformatf(
          "STATUS.STOPPED seen by reads %0d edges earlier than the cycle after the last event left",
          first_framing - first_stopped
          ));
    $display("[%s] STOPPED rises %0d cycles after the earliest cycle that the specification allows",
             test_name, first_stopped - first_framing);
    enable_matcher();
    random_traffic(20, 1, 200);
    drain();
  endtask

  // --------------------------------------------------------------------------
  // Write channels apart (finding 4)
  // --------------------------------------------------------------------------
  // One channel of a write is taken and the other held back while reads run.
  // With race set, the held channel is offered k edges after the handshake of
  // a read, which must still be answered first with the value before the
  // write.
  int split_overlaps;
  int split_high_counts;

  task automatic split_write(bit [11:0] addr, bit [31:0] data, bit addr_first, bit race,
                             int unsigned k);
    bit     [31:0] value;
    bit     [31:0] unused_data;
    bit     [ 1:0] resp;
    int            code;
    longint        at;

    code = regs.check_write(addr, data, 4'hF);
    if (code == ERR_COUNT_RANGE && data > 32'hFFF) split_high_counts++;
    if (addr_first) begin
      tb_if.s_axi_awvalid_i <= 1'b1;
      tb_if.s_axi_awaddr_i  <= addr;
      tb_if.s_axi_awprot_i  <= 3'(rng.next32());
      axi.handshake("AW", addr, at, unused_data, resp);
      tb_if.s_axi_awvalid_i <= 1'b0;
    end else begin
      tb_if.s_axi_wvalid_i <= 1'b1;
      tb_if.s_axi_wdata_i  <= data;
      tb_if.s_axi_wstrb_i  <= 4'hF;
      axi.handshake("W", addr, at, unused_data, resp);
      tb_if.s_axi_wvalid_i <= 1'b0;
    end

    if (race) begin
      fork
        regs.read(addr, value, 1);
        begin
          @(negedge clk_i);
          while (tb_if.s_axi_arvalid_i !== 1'b1 || tb_if.s_axi_arready_o !== 1'b1) @(negedge clk_i);
          @(posedge clk_i);
          repeat (k) @(posedge clk_i);
          split_second(addr, data, addr_first);
        end
      join
      if (at_second(addr_first) < axi.r_edge) split_overlaps++;
    end else begin
      for (int i = 0; i <= int'(k); i++) begin
        regs.read(addr, value);
        regs.read(REG_STAGE_META, value);
        wait_cycles(rng.below(4));
        if (tb_if.s_axi_bvalid_o !== 1'b0) begin
          port_errors++;
          $display("[%0t] AXI ERROR: B response for %h before its %s was taken", $time, addr,
                   addr_first ? "data" : "address");
        end
      end
      split_second(addr, data, addr_first);
    end

    tb_if.s_axi_bready_i <= 1'b1;
    axi.handshake("B", addr, at, unused_data, resp);
    tb_if.s_axi_bready_i <= 1'b0;
    if (code == NO_ERROR) begin
      if (resp !== RESP_OKAY)
        regs.error($sformatf("split write %h data %h: resp %0d, expected OKAY", addr, data, resp));
      regs.apply_write(addr, data, 4'hF);
    end else begin
      regs.refused++;
      if (resp !== RESP_SLVERR)
        regs.error(
            $sformatf(
            "split write %h data %h: resp %0d, expected SLVERR (bit %0d)", addr, data, resp, code));
      regs.err_status[code] = 1'b1;
    end
    regs.read(addr, value);
  endtask

  function automatic longint at_second(bit addr_first);
    return addr_first ? axi.w_edge : axi.aw_edge;
  endfunction

  task automatic split_second(bit [11:0] addr, bit [31:0] data, bit addr_first);
    bit [31:0] unused_data;
    bit [ 1:0] unused_resp;

    if (addr_first) begin
      tb_if.s_axi_wvalid_i <= 1'b1;
      tb_if.s_axi_wdata_i  <= data;
      tb_if.s_axi_wstrb_i  <= 4'hF;
      axi.handshake("W", addr, axi.w_edge, unused_data, unused_resp);
      tb_if.s_axi_wvalid_i <= 1'b0;
      tb_if.s_axi_wdata_i  <= rng.next32();
    end else begin
      tb_if.s_axi_awvalid_i <= 1'b1;
      tb_if.s_axi_awaddr_i  <= addr;
      tb_if.s_axi_awprot_i  <= 3'(rng.next32());
      axi.handshake("AW", addr, axi.aw_edge, unused_data, unused_resp);
      tb_if.s_axi_awvalid_i <= 1'b0;
      tb_if.s_axi_awaddr_i  <= 12'(rng.next32());
    end
  endtask

  task automatic test_split_write();
    bit [11:0] addr;
    bit [31:0] data;
    int        cls;
    int        races;
    int        holds;
    int        pick;

    load_random_full();
    random_traffic(20, 1, 200);
    drain();
    stop_matcher();
    for (int i = 0; i < 64; i++) begin
      pick = rng.below(4);
      case (pick)
        0: begin
          addr = REG_STAGE_BYTES0 + 12'(4 * rng.below(STAGE_WORDS));
          data = rng.next32();
        end
        1: begin
          addr = REG_STAGE_PILOT;
          data = rng.next32();
        end
        2: begin
          addr = seed_addr(rng.below(NUM_CLASSES), rng.chance(50));
          data = rng.next32();
        end
        default: begin
          cls  = rng.below(NUM_CLASSES);
          addr = count_addr(cls);
          data = rng.below(CAPACITY[cls] + 1);
          if (rng.chance(25)) data[12+rng.below(20)] = 1'b1;
        end
      endcase
      if (i % 2 == 0) holds++;
      else races++;
      split_write(addr, data, i % 4 < 2, i % 2 == 1, rng.below(3));
    end
    $display(
        "[%s] %0d split writes with reads held between, %0d with a read racing (%0d taken before its R), %0d count writes with high bits",
        test_name, holds, races, split_overlaps, split_high_counts);
    check(split_overlaps > 0, "no held channel was taken while a read waited for its R");
    check(split_high_counts > 0, "no split count write had a bit set above bit 11");
    regs.check_reg(REG_ERR_STATUS);
    regs.write(REG_ERR_STATUS, 32'h7F);
    for (int c = 0; c < NUM_CLASSES; c++) s_reload_seed(c);
    readback_sample(2);
    enable_matcher();
    random_traffic(60, 1, 300);
    drain();
  endtask

  // --------------------------------------------------------------------------
  // FRAMING set and cleared in one cycle (finding 5)
  // --------------------------------------------------------------------------
  // The write to ERR_STATUS takes effect a fixed number of edges after its
  // handshake. That delay is measured first through the fall of irq_o, which
  // follows the clear by the same cycle as its rise follows a set.
  longint race_latency;

  task automatic race_set_framing();
    macl_sig_packet p;

    if (sb.sticky_framing) return;
    p = make_packet('{8'h01, 8'h02, 8'h03, 8'h04, 8'h05});
    p.keep[0] = 8'h1B;
    send(p);
    drain();
    check(sb.sticky_framing == 1, "FRAMING not expected after a framing packet");
  endtask

  // Raw write of 1 to FRAMING, returns the edge at which both channels were
  // taken
  task automatic race_clear(output longint taken);
    bit [1:0] resp;

    axi.write(REG_ERR_STATUS, 32'h1, 4'hF, resp, 1);
    check(resp == RESP_OKAY, "ERR_STATUS write refused");
    taken = axi.aw_edge > axi.w_edge ? axi.aw_edge : axi.w_edge;
  endtask

  task automatic race_calibrate();
    longint taken;
    longint fall;

    for (int i = 0; i < 3; i++) begin
      race_set_framing();
      check_irq("FRAMING set before the clear");
      fall = irq_fall_edge;
      race_clear(taken);
      sb.sticky_framing = 0;
      wait_cycles(8);
      check(irq_fall_edge != fall && tb_if.irq_o === 1'b0, "irq_o did not fall after the clear");
      if (i == 0) race_latency = irq_fall_edge - taken;
      check(irq_fall_edge - taken == race_latency, $sformatf(
            "irq_o fell %0d edges after the write, earlier %0d", irq_fall_edge - taken, race_latency
            ));
    end
    $display("[%s] irq_o falls %0d edges after the handshake of a FRAMING clear", test_name,
             race_latency);
  endtask

  // The end event waits at the port and is handed over at a fixed edge, the
  // clear starts write_wait edges after the release. Returns the predicted
  // edge of the clear against the edge of the set.
  task automatic race_trial(int unsigned write_wait, output int offset);
    macl_sig_packet p;
    longint         taken;
    longint         fall;
    longint         rise;
    longint         handover;
    bit             enabled;
    bit             expected;
    string          fell;
    string          rose;

    race_set_framing();
    enabled = regs.irq_enable[ERR_FRAMING];
    check_irq("FRAMING set before the trial");
    fall = irq_fall_edge;
    rise = irq_rise_edge;
    mon.hold_low = 1;
    p = make_packet('{8'h01, 8'h02, 8'h03});
    p.keep[0] = 8'h05;
    send(p);
    while (tb_if.evt_valid_o !== 1'b1) @(negedge clk_i);
    @(posedge clk_i);
    wait_cycles(2);
    fork
      begin
        repeat (3) @(negedge clk_i);
        mon.force_ready = 1;
      end
      begin
        repeat (write_wait) @(posedge clk_i);
        race_clear(taken);
      end
    join
    while (sb.outstanding() > 0) @(posedge clk_i);
    handover = sb.last_handover;
    mon.hold_low = 0;
    wait_cycles(8);

    // clear and set edges in the form of irq_o changes
    offset = int'((taken + race_latency) - (handover + 2));
    expected = offset <= 0;
    sb.sticky_framing = expected;
    fell = "never fell";
    rose = "never rose";
    if (irq_fall_edge != fall)
      fell = $sformatf("fell %0d edges after it", irq_fall_edge - handover);
    if (irq_rise_edge != rise)
      rose = $sformatf("rose %0d edges after it", irq_rise_edge - handover);
    $display("[%s] clear %0d edges after the FRAMING end event: irq_o %s, %s", test_name, offset,
             fell, rose);
    if (enabled) begin
      if (offset == 0 && irq_fall_edge != fall) begin
        port_errors++;
        $display("[%0t] IRQ ERROR: clear and FRAMING in one cycle: irq_o fell at edge %0d", $time,
                 irq_fall_edge);
      end
      if (offset != 0 && irq_fall_edge != taken + race_latency) begin
        port_errors++;
        $display("[%0t] IRQ ERROR: clear %0d edges from FRAMING: irq_o fell at %0d, expected %0d",
                 $time, offset, irq_fall_edge, taken + race_latency);
      end
      if (offset < 0 && irq_rise_edge != handover + 2) begin
        port_errors++;
        $display("[%0t] IRQ ERROR: FRAMING after its clear: irq_o rose at %0d, expected %0d",
                 $time, irq_rise_edge, handover + 2);
      end
    end
    check_irq($sformatf("clear %0d edges from FRAMING", offset));
    regs.check_reg(REG_ERR_STATUS);
  endtask

  task automatic test_framing_clear();
    int offset;
    int hits;
    int early;
    int late;
    int hit_wait;

    load_random_full();
    random_traffic(20, 1, 200);
    drain();
    regs.write(REG_ERR_STATUS, 32'h7F);
    regs.write(REG_IRQ_ENABLE, 32'h1);
    race_calibrate();
    hit_wait = -1;
    for (int unsigned w = 0; w <= 12; w++) begin
      race_trial(w, offset);
      if (offset == 0) begin
        hits++;
        hit_wait = w;
      end else if (offset < 0) begin
        early++;
      end else begin
        late++;
      end
    end
    $display("[%s] %0d clears in the cycle of the FRAMING end event, %0d before, %0d after",
             test_name, hits, early, late);
    check(hits > 0, "no clear landed in the cycle of the FRAMING end event");
    check(early > 0 && late > 0, "the scan did not bracket the FRAMING end event");

    // same cycle with the interrupt masked, then enabled again
    regs.write(REG_IRQ_ENABLE, 32'h0);
    race_trial(hit_wait, offset);
    check(offset == 0, "masked trial missed the cycle of the FRAMING end event");
    regs.write(REG_IRQ_ENABLE, 32'h1);
    check_irq("FRAMING unmasked");
    race_trial(hit_wait, offset);
    check(offset == 0, "repeated trial missed the cycle of the FRAMING end event");
    random_traffic(40, 1, 200);
    drain();
    check_counters();
  endtask

  // --------------------------------------------------------------------------
  // Unused TBL_CMD bits (finding 6)
  // --------------------------------------------------------------------------
  localparam bit [31:0] TBL_CMD_UNUSED = 32'hFEFE_C800;

  task automatic unused_entry_check(int cls, int index, bit [31:0] words[9]);
    bit [31:0] data;

    regs.write_entry(cls, index, words);
    regs.write(REG_TBL_CMD, tbl_cmd(cls, 1, index, 0) | TBL_CMD_UNUSED);
    regs.write(REG_TBL_CMD, tbl_cmd(cls, 1, index, 1) | TBL_CMD_UNUSED);
    for (int k = 0; k < STAGE_WORDS; k++) regs.read(REG_RB_BYTES0 + 12'(4 * k), data);
    regs.read(REG_RB_META, data);
    regs.read(REG_RB_PILOT, data);
  endtask

  task automatic test_tbl_cmd_unused();
    bit [31:0] words  [9];
    bit [31:0] changed[9];
    bit [31:0] data;
    int        index;
    int        bucket;
    int        length;
    bit [15:0] pilot;

    load_random_full();
    random_traffic(20, 1, 200);
    drain();
    stop_matcher();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int i = 0; i < 6; i++) begin
        // pilot written and read with the bits set, then restored
        bucket = (i == 0) ? CAPACITY[c] / 4 - 1 : rng.below(CAPACITY[c] / 4);
        pilot  = 16'(macl_sig_table_pilot(c, bucket));
        regs.write(REG_STAGE_PILOT, {16'h0, ~pilot});
        regs.write(REG_TBL_CMD, tbl_cmd(c, 0, bucket, 0) | TBL_CMD_UNUSED);
        regs.write(REG_TBL_CMD, tbl_cmd(c, 0, bucket, 1) | TBL_CMD_UNUSED);
        regs.read(REG_RB_PILOT, data);
        regs.read(REG_RB_META, data);
        regs.write(REG_STAGE_PILOT, {16'h0, pilot});
        regs.write(REG_TBL_CMD, tbl_cmd(c, 0, bucket, 0) | (TBL_CMD_UNUSED & rng.next32()));
        regs.read_pilot(c, bucket);

        // entry changed with the bits set, then restored
        index = (i == 0) ? macl_sig_table_count(c) - 1 : rng.below(macl_sig_table_count(c));
        for (int k = 0; k < 9; k++) words[k] = macl_sig_table_entry_word(c, index, k);
        length = rng.range(MIN_LEN[c], MAX_LEN[c]);
        for (int k = 0; k < 8; k++) changed[k] = rng.next32();
        changed[8] = {10'h0, 6'(length), 16'(rng.next32())};
        unused_entry_check(c, index, changed);
        unused_entry_check(c, index, words);
        regs.read_entry(c, index);
      end

      // refusals as with the bits clear
      regs.write(REG_TBL_CMD, tbl_cmd(3, 0, 0, 1) | TBL_CMD_UNUSED);
      regs.write(REG_TBL_CMD, tbl_cmd(3, 1, 0, 0) | TBL_CMD_UNUSED);
      regs.write(REG_TBL_CMD, tbl_cmd(3, 0, 0, 0) | (TBL_CMD_UNUSED & rng.next32()));
      regs.write(REG_TBL_CMD, tbl_cmd(3, 1, 0, 1) | (TBL_CMD_UNUSED & rng.next32()));
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, CAPACITY[c] / 4, 1) | TBL_CMD_UNUSED);
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, CAPACITY[c] / 4, 0) | TBL_CMD_UNUSED);
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, 2047, 1) | TBL_CMD_UNUSED);
      if (CAPACITY[c] < 2048) begin
        regs.write(REG_TBL_CMD, tbl_cmd(c, 1, CAPACITY[c], 1) | TBL_CMD_UNUSED);
        regs.write(REG_TBL_CMD, tbl_cmd(c, 1, 2047, 0) | TBL_CMD_UNUSED);
      end
      regs.write(REG_STAGE_META, {10'h0, 6'(MAX_LEN[c] + 1), 16'(rng.next32())});
      regs.write(REG_TBL_CMD, tbl_cmd(c, 1, 0, 0) | TBL_CMD_UNUSED);
      regs.write(REG_TBL_CMD, tbl_cmd(c, 1, 0, 1) | TBL_CMD_UNUSED);
      regs.read(REG_TBL_CMD, data);
      regs.write(REG_TBL_CMD, tbl_cmd(c, 1, 0, 1) | TBL_CMD_UNUSED, 4'hB);
      regs.check_reg(REG_ERR_STATUS);
      regs.read_entry(c, 0);
      regs.read_pilot(c, 0);
    end
    regs.write(REG_ERR_STATUS, 32'h7F);
    regs.check_reg(REG_ERR_STATUS);

    // refused while running, as with the bits clear
    enable_matcher();
    regs.write(REG_TBL_CMD, tbl_cmd(0, 1, 0, 1) | TBL_CMD_UNUSED);
    regs.write(REG_TBL_CMD, tbl_cmd(1, 0, 0, 0) | TBL_CMD_UNUSED);
    regs.check_reg(REG_ERR_STATUS);
    random_traffic(80, 1, 300);
    drain();
    check_counters();
  endtask

  // --------------------------------------------------------------------------
  // Soak
  // --------------------------------------------------------------------------
  typedef enum int {
    PLAN_KEEP,
    PLAN_NEW,
    PLAN_REBUILD,
    PLAN_EMPTY
  } soak_plan_e;

  localparam int SOAK_STALE = 64;
  localparam int SOAK_PLANS = 4;

  longint       soak_end;
  bit           soak_fired;
  int unsigned  soak_reset_mode;

  // Hardware tables of a held class match the C tables, and its seed and
  // count registers hold their values when regs_valid is set.
  bit           soak_held            [NUM_CLASSES];
  bit           soak_regs_valid      [NUM_CLASSES];
  bit           soak_loading;

  // table command in flight, which a reset leaves undecided
  bit           soak_cmd_open;
  int           soak_cmd_cls;
  bit           soak_cmd_entry;
  int           soak_cmd_index;

  // signatures of retired sets, planted as strings that must not match
  byte unsigned soak_stale           [ SOAK_STALE] [32];
  int           soak_stale_len       [ SOAK_STALE];
  int           soak_stale_count;
  int           soak_stale_next;

  int unsigned  soak_oversize_left;
  longint       soak_load_cycles;
  bit           soak_closing;

  // statistics
  int unsigned  soak_rounds;
  int unsigned  soak_plan_count      [ SOAK_PLANS];
  int unsigned  soak_full_loads;
  int unsigned  soak_empty_rounds;
  int unsigned  soak_inside_stops;
  int unsigned  soak_quiet_stops;
  int unsigned  soak_reenables;
  int unsigned  soak_races;
  int unsigned  soak_high_counts;
  int unsigned  soak_unloaded_runs;
  int unsigned  soak_resets;
  int unsigned  soak_bounded_reads;
  int unsigned  soak_readbacks;
  int unsigned  soak_refused_running;
  int unsigned  soak_framing_sent;
  int unsigned  soak_oversize_sent;
  int unsigned  soak_stale_planted;
  longint       soak_packets_total;
  longint       soak_matches_total;
  longint       soak_framing_total;

  // irq_o against ERR_STATUS and IRQ_ENABLE, whenever no register access is
  // open and the prediction has held for three cycles
  bit           soak_irq_watch;
  bit           soak_write_open;
  bit           soak_read_open;
  int           soak_irq_settle;
  bit           soak_irq_last;
  longint       soak_irq_checks;
  longint       soak_irq_high;

  always @(negedge clk_i) begin
    bit busy;
    bit expected;

    if (soak_irq_watch) begin
      if (in_reset || tb_if.rst_ni !== 1'b1) begin
        soak_write_open = 0;
        soak_read_open  = 0;
      end
      busy = in_reset || tb_if.rst_ni !== 1'b1 || soak_write_open || soak_read_open ||
          tb_if.s_axi_awvalid_i === 1'b1 || tb_if.s_axi_wvalid_i === 1'b1 ||
          tb_if.s_axi_arvalid_i === 1'b1;
      if (tb_if.s_axi_awvalid_i === 1'b1 || tb_if.s_axi_wvalid_i === 1'b1) soak_write_open = 1;
      if (tb_if.s_axi_bvalid_o === 1'b1 && tb_if.s_axi_bready_i === 1'b1) soak_write_open = 0;
      if (tb_if.s_axi_arvalid_i === 1'b1) soak_read_open = 1;
      if (tb_if.s_axi_rvalid_o === 1'b1 && tb_if.s_axi_rready_i === 1'b1) soak_read_open = 0;
      expected = |(regs.err_expected() & regs.irq_enable);
      if (busy || expected != soak_irq_last) soak_irq_settle = 3;
      else if (soak_irq_settle > 0) soak_irq_settle--;
      soak_irq_last = expected;
      if (soak_irq_settle == 0) begin
        soak_irq_checks++;
        if (expected) soak_irq_high++;
        if (tb_if.irq_o !== expected) begin
          port_errors++;
          $display("[%0t] IRQ ERROR: irq_o %b, expected %b (ERR_STATUS %h, IRQ_ENABLE %h)", $time,
                   tb_if.irq_o, expected, regs.err_expected(), regs.irq_enable);
        end
      end
    end
  end

  function automatic bit [63:0] soak_seed64();
    return rng.chance(5) ? 64'h0 : rng.next64();
  endfunction

  // ------------------------------------------------------------------------
  // Sets
  // ------------------------------------------------------------------------
  // Sets stay small once the cycle budget is nearly spent
  function automatic int soak_size(int cls);
    int r;

    r = rng.below(100);
    if (longint'(tb_if.cycle) > soak_end - 30000) r = r % 60;
    if (r < 25) return rng.range(1, 8);
    if (r < 60) return rng.range(9, CAPACITY[cls] / 16);
    if (r < 82) return rng.range(CAPACITY[cls] / 16 + 1, CAPACITY[cls] / 2);
    if (r < 90) return rng.range(CAPACITY[cls] / 2 + 1, CAPACITY[cls] - 1);
    return CAPACITY[cls];
  endfunction

  function automatic int soak_kind();
    int r;

    r = rng.below(100);
    if (r < 70) return KIND_RANDOM;
    if (r < 80) return KIND_COUNTER;
    if (r < 90) return KIND_ASCII;
    return KIND_PREFIX;
  endfunction

  function automatic void soak_retire(int cls);
    int size;
    int index;

    size = macl_sig_set_size(cls);
    for (int k = 0; k < 8 && size > 0; k++) begin
      index = rng.below(size);
      soak_stale_len[soak_stale_next] = macl_sig_set_length(cls, index);
      for (int p = 0; p < soak_stale_len[soak_stale_next]; p++)
      soak_stale[soak_stale_next][p] = 8'(macl_sig_set_byte(cls, index, p));
      soak_stale_next = (soak_stale_next + 1) % SOAK_STALE;
      if (soak_stale_count < SOAK_STALE) soak_stale_count++;
    end
  endfunction

  // Suffixes of signatures of the longer classes
  function automatic void soak_add_suffixes(int cls);
    int words  [32];
    int longer;
    int index;
    int source;
    int length;

    for (int k = 0; k < 4; k++) begin
      longer = rng.range(cls + 1, NUM_CLASSES - 1);
      if (macl_sig_set_size(longer) == 0) continue;
      index  = rng.below(macl_sig_set_size(longer));
      source = macl_sig_set_length(longer, index);
      length = rng.range(MIN_LEN[cls], MAX_LEN[cls]);
      for (int p = 0; p < 32; p++)
      words[p] = (p < length) ? macl_sig_set_byte(longer, index, source - length + p) : 0;
      void'(macl_sig_set_add(words, length, int'(rng.below(65536))));
    end
  endfunction

  task automatic soak_new_set(int cls);
    int n;
    int added;

    soak_retire(cls);
    macl_sig_set_clear_class(cls);
    n = soak_size(cls);
    if (n >= 2 && rng.chance(20)) begin
      added = macl_sig_set_generate(soak_kind(), cls, n / 2, longint'(rng.below(1 << 20)));
      check(added >= 0, $sformatf("set generation of class %0d failed (%0d)", cls, added));
    end
    added = macl_sig_set_generate(soak_kind(), cls, n - macl_sig_set_size(cls),
                                  longint'(rng.below(1 << 20)));
    check(added >= 0, $sformatf("set generation of class %0d failed (%0d)", cls, added));
    if (cls < NUM_CLASSES - 1 && rng.chance(20) && macl_sig_set_size(cls) < CAPACITY[cls])
      soak_add_suffixes(cls);
  endtask

  function automatic soak_plan_e soak_choose_plan(int cls);
    int r;

    r = rng.below(100);
    if (soak_closing) return soak_held[cls] ? PLAN_KEEP : PLAN_EMPTY;
    if (!soak_held[cls]) begin
      if (r < 15 && macl_sig_set_size(cls) > 0) return PLAN_REBUILD;
      if (r < 27) return PLAN_EMPTY;
      return PLAN_NEW;
    end
    if (r < 45 || (!soak_regs_valid[cls] && r < 70)) return PLAN_KEEP;
    if (r < 80) return PLAN_NEW;
    if (r < 88 && macl_sig_set_size(cls) > 0) return PLAN_REBUILD;
    return PLAN_EMPTY;
  endfunction

  // Classes are changed longest first, so that suffixes come from final sets
  task automatic soak_plan_sets(output soak_plan_e plan[NUM_CLASSES]);
    int result;

    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      plan[c] = soak_choose_plan(c);
      soak_plan_count[plan[c]]++;
      if (plan[c] != PLAN_KEEP) begin
        soak_held[c] = 0;
        soak_regs_valid[c] = 0;
      end
      case (plan[c])
        PLAN_NEW: soak_new_set(c);
        PLAN_EMPTY: begin
          soak_retire(c);
          macl_sig_set_clear_class(c);
        end
        default:  ;
      endcase
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (plan[c] == PLAN_KEEP) continue;
      macl_sig_build_seed_base(c, soak_seed64());
      result = macl_sig_build(c);
      check(result == 0, $sformatf("table build of class %0d failed", c));
      if (macl_sig_table_count(c) == CAPACITY[c]) soak_full_loads++;
    end
    $display("[%s] round %0d at cycle %0d: plans %s %s %s, counts %0d %0d %0d", test_name,
             soak_rounds, tb_if.cycle, plan[0].name(), plan[1].name(), plan[2].name(),
             macl_sig_table_count(0), macl_sig_table_count(1), macl_sig_table_count(2));
  endtask

  // ------------------------------------------------------------------------
  // Loading
  // ------------------------------------------------------------------------
  task automatic soak_write_pilot(int cls, int bucket, bit [15:0] pilot);
    soak_cmd_cls   = cls;
    soak_cmd_entry = 0;
    soak_cmd_index = bucket;
    soak_cmd_open  = 1;
    regs.write_pilot(cls, bucket, pilot);
    soak_cmd_open = 0;
  endtask

  // Staging words above the class's longest signature keep whatever they
  // hold, because the entry does not store them.
  task automatic soak_write_entry(int cls, int index, bit [31:0] words[9]);
    for (int k = 0; k < STAGE_WORDS; k++) begin
      if (4 * k < MAX_LEN[cls] && words[k] != regs.stage_bytes[k])
        regs.write(REG_STAGE_BYTES0 + 12'(4 * k), words[k]);
    end
    if (words[8] != regs.stage_meta) regs.write(REG_STAGE_META, words[8]);
    soak_cmd_cls   = cls;
    soak_cmd_entry = 1;
    soak_cmd_index = index;
    soak_cmd_open  = 1;
    regs.write(REG_TBL_CMD, tbl_cmd(cls, 1, index, 0));
    soak_cmd_open = 0;
  endtask

  function automatic bit soak_entry_held(int cls, int index, bit [31:0] words[9]);
    bit [287:0] stored;

    if (!regs.entry_table[cls].exists(index)) return 0;
    for (int p = 0; p < 32; p++)
    stored[8*p+:8] = (p < MAX_LEN[cls]) ? words[p/4][8*(p%4)+:8] : 8'h00;
    stored[256+:32] = words[8] & 32'h003F_FFFF;
    return stored == regs.entry_table[cls][index];
  endfunction

  // A register word written whole, or byte by byte in random order
  task automatic soak_write_word(bit [11:0] addr, bit [31:0] data);
    int lanes [4];
    int other;
    int swap;

    if (rng.chance(70)) begin
      regs.write(addr, data);
      return;
    end
    foreach (lanes[k]) lanes[k] = k;
    for (int k = 3; k > 0; k--) begin
      other = rng.below(k + 1);
      swap = lanes[k];
      lanes[k] = lanes[other];
      lanes[other] = swap;
    end
    foreach (lanes[k])
      regs.write(addr,
                 rng.next32() & ~(32'hFF << (8 * lanes[k])) | data & (32'hFF << (8 * lanes[k])),
                 4'(1 << lanes[k]));
  endtask

  task automatic soak_write_seed(int cls);
    longint s;

    s = macl_sig_table_seed(cls);
    if (rng.chance(50)) begin
      soak_write_word(seed_addr(cls, 0), s[31:0]);
      soak_write_word(seed_addr(cls, 1), s[63:32]);
    end else begin
      soak_write_word(seed_addr(cls, 1), s[63:32]);
      soak_write_word(seed_addr(cls, 0), s[31:0]);
    end
  endtask

  // A count in byte writes may pass through a value above the capacity,
  // which is refused, so a whole-word write follows where needed.
  task automatic soak_write_count(int cls);
    bit [31:0] n;

    n = macl_sig_table_count(cls);
    soak_write_word(count_addr(cls), n);
    if (regs.count[cls] != n) regs.write(count_addr(cls), n);
  endtask

  // Refused and harmless accesses while stopped
  task automatic soak_stopped_noise();
    bit [31:0] data;
    int        c;
    int        length;

    c = rng.below(NUM_CLASSES);
    case (rng.below(
        9
    ))
      0: regs.write(REG_TBL_CMD, tbl_cmd(3, rng.below(2), rng.below(2048), rng.below(2)));
      1: regs.write(REG_TBL_CMD, tbl_cmd(c, 0, rng.range(CAPACITY[c] / 4, 2047), rng.below(2)));
      2: begin
        if (CAPACITY[c] < 2048)
          regs.write(REG_TBL_CMD, tbl_cmd(c, 1, rng.range(CAPACITY[c], 2047), rng.below(2)));
      end
      3: begin
        do length = rng.below(64); while (length >= MIN_LEN[c] && length <= MAX_LEN[c]);
        regs.write(REG_STAGE_META, {10'h0, 6'(length), 16'(rng.next32())});
        regs.write(REG_TBL_CMD, tbl_cmd(c, 1, rng.below(CAPACITY[c]), 0));
      end
      4: begin
        if (rng.chance(50))
          regs.write(count_addr(c), CAPACITY[c] + 1 + rng.below(32'hFFF - CAPACITY[c]));
        else soak_count_high_write(c);
      end
      5: begin
        if (rng.chance(50)) regs.read_pilot(c, rng.below(CAPACITY[c] / 4));
        else regs.read_entry(c, rng.below(CAPACITY[c]));
      end
      6: soak_decode_noise();
      7: begin
        if (rng.chance(50))
          soak_race(REG_TBL_CMD, tbl_cmd(c, 0, rng.below(CAPACITY[c] / 4), 1), REG_RB_PILOT);
        else
          soak_race(REG_TBL_CMD, tbl_cmd(c, 1, rng.below(CAPACITY[c]), 1), rng.chance(50
                    ) ? REG_RB_META : REG_RB_BYTES0 + 12'(4 * rng.below(STAGE_WORDS)));
      end
      default: begin
        regs.read(count_addr(c), data);
        regs.read(seed_addr(c, rng.below(2)), data);
      end
    endcase
  endtask

  // A write and a read offered in the same cycle. The write is served first,
  // so the read returns what the write left.
  task automatic soak_race(bit [11:0] write_addr, bit [31:0] value, bit [11:0] read_addr);
    bit [31:0] data;
    bit [31:0] expected;
    bit [31:0] care;
    bit [ 1:0] resp;

    fork
      regs.write(write_addr, value, 4'hF, 1);
      axi.read(read_addr, data, resp, 1);
    join
    regs.expect_read(read_addr, regs.quiet(), expected, care);
    soak_races++;
    if (resp !== RESP_OKAY || (data & care) !== (expected & care)) begin
      port_errors++;
      $display(
          "[%0t] REGISTER ERROR: read %h offered with a write of %h to %h: %h resp %0d, expected %h (mask %h)",
          $time, read_addr, value, write_addr, data, resp, expected, care);
    end
  endtask

  // The register predictor compares bits 11:0 of a count write, so a write
  // with a higher bit set is checked here against the whole-word rule.
  task automatic soak_count_high_write(int cls);
    bit [31:0] data;
    bit [ 3:0] strb;
    bit [ 1:0] resp;

    data     = rng.next32();
    data[16] = 1'b1;
    strb     = 4'(rng.next32()) | 4'h4;
    axi.write(count_addr(cls), data, strb, resp);
    regs.refused++;
    soak_high_counts++;
    if (resp !== RESP_SLVERR) begin
      port_errors++;
      $display(
          "[%0t] REGISTER ERROR: write %h data %h strb %h: resp %0d, expected SLVERR (bit %0d)",
          $time, count_addr(cls), data, strb, resp, ERR_COUNT_RANGE);
    end
    regs.err_status[ERR_COUNT_RANGE] = 1'b1;
    regs.check_reg(count_addr(cls));
  endtask

  task automatic soak_load(soak_plan_e plan[NUM_CLASSES]);
    bit     [31:0] words  [          9];
    bit     [15:0] pilot;
    int            order  [NUM_CLASSES];
    int            swap;
    int            other;
    int            c;
    int            n;
    int            length;
    bit            junk;
    longint        start;

    start = longint'(tb_if.cycle);
    check(regs.state == regs.STATE_STOPPED, "soak_load: matcher not stopped");
    soak_loading  = 1;
    axi.max_delay = rng.range(0, 2);
    foreach (order[k]) order[k] = k;
    for (int k = NUM_CLASSES - 1; k > 0; k--) begin
      other = rng.below(k + 1);
      swap = order[k];
      order[k] = order[other];
      order[other] = swap;
    end
    for (int k = 0; k < NUM_CLASSES; k++) begin
      c = order[k];
      if (plan[c] == PLAN_KEEP) continue;
      soak_write_seed(c);
      n = macl_sig_table_count(c);
      junk = rng.chance(40);
      if (n > 0) begin
        for (int b = 0; b < CAPACITY[c] / 4; b++) begin
          pilot = 16'(macl_sig_table_pilot(c, b));
          if (!regs.pilot_table[c].exists(b) || regs.pilot_table[c][b] != {16'h0, pilot})
            soak_write_pilot(c, b, pilot);
          if (rng.chance(1)) soak_stopped_noise();
        end
      end
      for (int i = 0; i < n; i++) begin
        for (int w = 0; w < ENTRY_WORDS; w++) words[w] = macl_sig_table_entry_word(c, i, w);
        if (junk) begin
          length = words[8][21:16];
          for (int p = length; p < 32; p++) words[p/4][8*(p%4)+:8] = 8'(rng.next32());
        end
        if (!soak_entry_held(c, i, words)) soak_write_entry(c, i, words);
        if (rng.chance(1)) soak_stopped_noise();
      end
      soak_held[c] = 1;
    end

    // seeds lost to a reset, then every count
    for (c = 0; c < NUM_CLASSES; c++) begin
      if (plan[c] == PLAN_KEEP && (!soak_regs_valid[c] || rng.chance(25))) soak_write_seed(c);
    end
    for (c = 0; c < NUM_CLASSES; c++) begin
      if (plan[c] != PLAN_KEEP || !soak_regs_valid[c] || rng.chance(25)) soak_write_count(c);
      soak_regs_valid[c] = 1;
    end
    soak_loading = 0;
    soak_load_cycles = longint'(tb_if.cycle) - start;
    $display("[%s] round %0d: load took %0d cycles", test_name, soak_rounds, soak_load_cycles);
  endtask

  // Pilots and entries of every class, counts and seeds, against what was
  // written
  task automatic soak_readback();
    int c;
    int n;
    int reads;

    reads = rng.range(2, 8);
    for (int k = 0; k < reads; k++) begin
      c = rng.below(NUM_CLASSES);
      n = macl_sig_table_count(c);
      if (rng.chance(40)) regs.read_pilot(c, rng.below(CAPACITY[c] / 4));
      else regs.read_entry(c, (n > 0 && rng.chance(80)) ? rng.below(n) : rng.below(CAPACITY[c]));
      soak_readbacks++;
    end
    c = rng.below(NUM_CLASSES);
    regs.check_reg(count_addr(c));
    regs.check_reg(seed_addr(c, 0));
    regs.check_reg(seed_addr(c, 1));
  endtask

  // ------------------------------------------------------------------------
  // Traffic
  // ------------------------------------------------------------------------
  // Signature that ends at a random offset, in a chosen lane, at the first
  // possible offset or at the last byte
  function automatic int soak_end_offset(int length, int size);
    int lane;
    int first;
    int last;
    int r;

    r = rng.below(100);
    if (r < 15) return length - 1;
    if (r < 30) return size - 1;
    if (r < 60) begin
      lane  = rng.below(BEAT_BYTES);
      first = (length - 1 - lane > 0) ? (length - 1 - lane + BEAT_BYTES - 1) / BEAT_BYTES : 0;
      last  = (size - 1 - lane >= 0) ? (size - 1 - lane) / BEAT_BYTES : -1;
      if (first <= last) return BEAT_BYTES * rng.range(first, last) + lane;
    end
    return rng.range(length - 1, size - 1);
  endfunction

  function automatic void soak_plant(ref byte unsigned bytes[$], input int hits, int near);
    int c;
    int s;
    int e;
    int index;
    int length;

    for (int h = 0; h < hits + near; h++) begin
      if (soak_stale_count > 0 && rng.chance(8)) begin
        s = rng.below(soak_stale_count);
        length = soak_stale_len[s];
        if (length > bytes.size()) continue;
        e = soak_end_offset(length, bytes.size());
        for (int p = 0; p < length; p++) bytes[e-length+1+p] = soak_stale[s][p];
        soak_stale_planted++;
        continue;
      end
      c = pick_class(bytes.size());
      if (c < 0) return;
      index  = rng.below(sig_count[c]);
      length = sig_len[c][index];
      if (length > bytes.size()) continue;
      e = soak_end_offset(length, bytes.size());
      embed(bytes, c, index, e, (h < hits) ? -1 : rng.below(length));
    end
  endfunction

  function automatic macl_sig_packet soak_packet();
    byte unsigned                    bytes    [$];
    macl_sig_packet                  p;
    logic           [BEAT_BYTES-1:0] keep;
    int                              length;
    int                              r;
    int                              alphabet;
    int                              b;
    int                              c;

    r = rng.below(1000);
    if (soak_oversize_left > 0 && r < 5) begin
      soak_oversize_left--;
      case (rng.below(
          4
      ))
        0: length = 65535;
        1: length = 65536;
        2: length = 65537;
        default: length = rng.range(65538, 66000);
      endcase
      if (length > 65535) soak_oversize_sent++;
    end else if (r < 50) length = 0;
    else if (r < 150) length = rng.range(1, 8);
    else if (r < 350) length = rng.range(9, 40);
    else if (r < 800) length = rng.range(41, 200);
    else length = rng.range(201, 400);

    r = rng.below(100);
    alphabet = (r < 75) ? 0 : (r < 85) ? 1 : (r < 93) ? 3 : 2;
    fill_random(bytes, length, alphabet);
    if (length > 400) soak_plant(bytes, rng.below(60), rng.below(20));
    else soak_plant(bytes, rng.below(length / 10 + 2), rng.below(length / 20 + 2));
    if (length > 65000) begin
      for (int e = 65530; e < length && e <= 65537; e++) begin
        c = pick_class(length);
        if (c >= 0 && rng.chance(60)) embed(bytes, c, rng.below(sig_count[c]), e);
      end
    end
    p = make_packet(bytes, rng.chance(25));

    // framing errors on one or two beats
    if (rng.chance(7)) begin
      soak_framing_sent++;
      for (int k = 0; k < (rng.chance(25) ? 2 : 1); k++) begin
        b = rng.below(p.beats());
        if (b < p.beats() - 1) begin
          do keep = BEAT_BYTES'(rng.next32()); while (keep == '1);
        end else begin
          do keep = BEAT_BYTES'(rng.next32()); while (contiguous(keep));
        end
        p.keep[b] = keep;
        for (int i = 0; i < BEAT_BYTES; i++) if (!keep[i]) p.data[b][i] = 8'(rng.next32());
      end
    end

    // idle cycles inside the packet
    if (rng.chance(20)) begin
      for (int k = 1; k < p.beats(); k++) p.gap[k] = rng.chance(25) ? rng.range(1, 8) : 0;
    end
    return p;
  endfunction

  // ------------------------------------------------------------------------
  // Register traffic
  // ------------------------------------------------------------------------
  function automatic int unsigned soak_counter(bit [11:0] addr);
    case (addr)
      REG_PACKETS: return sb.packets;
      REG_MATCHES: return sb.match_count;
      default:     return sb.framing;
    endcase
  endfunction

  // A counter or sticky bit read while events flow must lie between its
  // values before and after the read. The lower bound is taken two cycles
  // ahead of the request, so that an event handed over just before it is
  // counted whatever the counter's own delay.
  task automatic soak_bounded_read(bit [11:0] addr);
    bit          [31:0] data;
    int unsigned        low;
    int unsigned        high;
    bit          [ 1:0] sticky_low;
    bit          [ 1:0] sticky_high;

    low = soak_counter(addr);
    sticky_low = {sb.sticky_oversize, sb.sticky_framing};
    wait_cycles(2);
    regs.read(addr, data);
    high = soak_counter(addr);
    sticky_high = {sb.sticky_oversize, sb.sticky_framing};
    soak_bounded_reads++;
    if (addr == REG_ERR_STATUS) begin
      if ((data[1:0] & sticky_low) != sticky_low || (data[1:0] & ~sticky_high) != 0) begin
        port_errors++;
        $display("[%0t] REGISTER ERROR: ERR_STATUS %h under traffic, bits 1:0 between %b and %b",
                 $time, data, sticky_low, sticky_high);
      end
    end else if (data < low || data > high) begin
      port_errors++;
      $display("[%0t] REGISTER ERROR: read %h under traffic: %0d, expected %0d to %0d", $time,
               addr, data, low, high);
    end
  endtask

  task automatic soak_decode_noise();
    bit [11:0] unmapped[] = '{
        12'h014,
        12'h01C,
        12'h02C,
        12'h03C,
        12'h04C,
        12'h068,
        12'h07C,
        12'h084,
        12'h09C,
        12'h0C8,
        12'h0DC,
        12'h108,
        12'h400,
        12'hFFC
    };
    bit [11:0] read_only[] = '{
        REG_ID,
        REG_STATUS,
        REG_PACKETS,
        REG_MATCHES,
        REG_FRAMING,
        REG_CAPACITY0,
        REG_RB_BYTES0 + 12'h8,
        REG_RB_META,
        REG_RB_PILOT
    };
    bit [31:0] data;

    case (rng.below(
        5
    ))
      0: regs.read(unmapped[rng.below(unmapped.size())], data);
      1: regs.write(unmapped[rng.below(unmapped.size())], rng.next32(), 4'(rng.next32()));
      2: regs.write(read_only[rng.below(read_only.size())], rng.next32());
      3: begin
        if (rng.chance(50)) regs.read(REG_TBL_CMD, data);
        else regs.write(REG_TBL_CMD, rng.next32(), 4'(rng.range(0, 14)));
      end
      default: regs.read(12'(4 * rng.below(66)) + 12'(rng.range(1, 3)), data);
    endcase
  endtask

  // Table, count and seed accesses while enabled, each refused
  task automatic soak_guarded_noise();
    bit [31:0] data;
    int        c;

    c = rng.below(NUM_CLASSES);
    soak_refused_running++;
    case (rng.below(
        6
    ))
      0: regs.write(REG_TBL_CMD, tbl_cmd(c, 0, rng.below(CAPACITY[c] / 4), rng.below(2)));
      1: regs.write(REG_TBL_CMD, tbl_cmd(c, 1, rng.below(CAPACITY[c]), rng.below(2)));
      2: regs.read(count_addr(c), data);
      3: regs.write(count_addr(c), rng.below(CAPACITY[c] + 1), 4'(rng.range(1, 15)));
      4: regs.read(seed_addr(c, rng.below(2)), data);
      default: regs.write(seed_addr(c, rng.below(2)), rng.next32(), 4'(rng.range(1, 15)));
    endcase
  endtask

  task automatic soak_running_noise();
    bit [31:0] data;
    bit [11:0] plain[] = '{
        REG_ID,
        REG_CTRL,
        REG_STATUS,
        REG_IRQ_ENABLE,
        REG_CAPACITY0,
        REG_CAPACITY0 + 12'h4,
        REG_CAPACITY0 + 12'h8,
        REG_STAGE_BYTES0 + 12'h4,
        REG_STAGE_BYTES0 + 12'h1C,
        REG_STAGE_META,
        REG_STAGE_PILOT,
        REG_RB_BYTES0,
        REG_RB_BYTES0 + 12'h14,
        REG_RB_META,
        REG_RB_PILOT
    };
    bit [11:0] counters[] = '{REG_PACKETS, REG_MATCHES, REG_FRAMING, REG_ERR_STATUS};
    int r;

    r = rng.below(100);
    if (r < 30) soak_bounded_read(counters[rng.below(counters.size())]);
    else if (r < 42) regs.read(plain[rng.below(plain.size())], data);
    else if (r < 50)
      regs.write(REG_STAGE_BYTES0 + 12'(4 * rng.below(STAGE_WORDS + 2)), rng.next32(),
                 4'(rng.next32()));
    else if (r < 57)
      regs.write(REG_IRQ_ENABLE, rng.next32() & (rng.chance(40) ? ~regs.err_expected() : '1),
                 4'(rng.next32()));
    else if (r < 63) regs.write(REG_ERR_STATUS, rng.next32() & ~32'h3, 4'(rng.next32()));
    else if (r < 66) regs.write(REG_CTRL, rng.next32() | 32'h1, 4'(rng.next32()) | 4'h1);
    else if (r < 74 && regs.state == regs.STATE_RUNNING) soak_guarded_noise();
    else if (r < 79) soak_decode_noise();
    else if (r < 82) begin
      if (rng.chance(50)) soak_race(REG_IRQ_ENABLE, rng.next32(), REG_IRQ_ENABLE);
      else soak_race(REG_STAGE_META, rng.next32(), REG_STAGE_META);
    end else wait_cycles(rng.range(1, 60));
  endtask

  // ------------------------------------------------------------------------
  // Rounds
  // ------------------------------------------------------------------------
  task automatic soak_profile();
    int unsigned ready[] = '{100, 100, 95, 80, 50, 25, 12};
    int unsigned stall[] = '{0, 0, 1, 3, 8};
    int unsigned inner[] = '{0, 0, 3, 15, 40};
    int unsigned outer[] = '{0, 0, 1, 4, 20};

    mon.ready_percent      = ready[rng.below(ready.size())];
    mon.stall_percent      = stall[rng.below(stall.size())];
    mon.stall_max          = rng.chance(50) ? 8 : 150;
    drv.inner_idle_percent = inner[rng.below(inner.size())];
    drv.outer_gap_max      = outer[rng.below(outer.size())];
    axi.max_delay          = rng.range(0, 4);
    $display(
        "[%s] round %0d: event ready %0d%%, stalls %0d%% up to %0d, idle inside %0d%%, gaps up to %0d",
        test_name, soak_rounds, mon.ready_percent, mon.stall_percent, mon.stall_max,
        drv.inner_idle_percent, drv.outer_gap_max);
  endtask

  // Traffic with register accesses, then a stop: either inside a packet, or
  // once every event is out, where the counters are read exactly
  task automatic soak_traffic_and_stop();
    int packets;
    int stop_at;
    bit stop_inside;

    soak_profile();
    // traffic grows with the load before it
    packets = rng.chance(5) ? 0 : rng.range(30, 160) + int'(soak_load_cycles / 150);
    for (int i = 0; i < packets; i++) send(soak_packet());
    stop_inside = rng.chance(60);
    stop_at = rng.below(packets);
    forever begin
      if (stop_inside && drv.in_packet && drv.q.size() <= stop_at) break;
      if (drv.idle() && !drv.presenting && !drv.in_packet && (stop_inside || sb.outstanding() == 0))
        break;
      soak_running_noise();
    end

    if (stop_inside) begin
      regs.write(REG_CTRL, 32'h0, 4'hF, rng.chance(50));
      drv.check_closed = 1;
      if (drv.in_packet) soak_inside_stops++;

      // ENABLE set again before STOPPED rises, and traffic goes on
      if (rng.chance(20)) begin
        wait_cycles(rng.below(30));
        drv.check_closed = 0;
        regs.start();
        soak_reenables++;
        repeat (rng.range(1, 20)) soak_running_noise();
        regs.write(REG_CTRL, 32'h0);
        drv.check_closed = 1;
      end
      regs.stop();
    end else begin
      wait_cycles(rng.range(0, 40));
      check_counters();
      if (rng.chance(50)) regs.write(REG_ERR_STATUS, rng.next32() | 32'h3);
      stop_matcher();
      soak_quiet_stops++;
    end
  endtask

  task automatic soak_round();
    soak_plan_e plan[NUM_CLASSES];

    soak_rounds++;
    soak_plan_sets(plan);
    soak_load(plan);
    cache_set();
    soak_readback();
    if (macl_sig_table_count(
            0
        ) == 0 || macl_sig_table_count(
            1
        ) == 0 || macl_sig_table_count(
            2
        ) == 0)
      soak_empty_rounds++;
    enable_matcher();
    if (rng.chance(30)) soak_guarded_noise();
    soak_traffic_and_stop();
  endtask

  // ------------------------------------------------------------------------
  // Resets
  // ------------------------------------------------------------------------
  task automatic soak_wait_until_traffic(longint limit);
    while (!(sb.outstanding() > 0 && !drv.idle()) && longint'(tb_if.cycle) < limit)
      @(posedge clk_i);
  endtask

  task automatic soak_reset_trigger();
    longint limit;

    soak_reset_mode = rng.below(4);
    limit = longint'(tb_if.cycle) + 80000;
    case (soak_reset_mode)
      0: begin
        soak_wait_until_traffic(limit);
        wait_cycles(rng.below(400));
      end
      1: begin
        while (!soak_loading && longint'(tb_if.cycle) < limit) @(posedge clk_i);
        wait_cycles(rng.below(4000));
      end
      2: begin
        while (regs.state != regs.STATE_UNKNOWN && longint'(tb_if.cycle) < limit) @(posedge clk_i);
        wait_cycles(rng.below(40));
      end
      default: wait_cycles(rng.range(200, 25000));
    endcase
    @(posedge clk_i);
    soak_fired = 1;
  endtask

  // The state after a reset, against the reset values of the specification,
  // with an access in the first cycle out of reset
  task automatic soak_reset();
    bit    [31:0] data;
    string        phase;

    phase = soak_loading ? "table load" : (regs.state == regs.STATE_RUNNING) ? "traffic" :
        (regs.state == regs.STATE_UNKNOWN) ? "stopping" : "stopped";
    $display(
        "[%s] reset %0d at cycle %0d (trigger %0d) during %s: %0d events outstanding, %0d packets waiting, inside a packet %0b",
        test_name, soak_resets + 1, tb_if.cycle, soak_reset_mode, phase, sb.outstanding(),
        drv.q.size(), drv.in_packet);
    if (soak_cmd_open) begin
      if (soak_cmd_entry) regs.entry_table[soak_cmd_cls].delete(soak_cmd_index);
      else regs.pilot_table[soak_cmd_cls].delete(soak_cmd_index);
      soak_cmd_open = 0;
    end
    foreach (soak_regs_valid[c]) soak_regs_valid[c] = 0;
    soak_loading = 0;
    soak_packets_total += sb.packets;
    soak_matches_total += sb.match_count;
    soak_framing_total += sb.framing;
    soak_resets++;

    apply_reset(rng.range(1, 8), rng.range(1, 4));
    drv.check_closed = 1;
    foreach (regs.rb_bytes[k]) regs.rb_bytes[k] = '0;
    regs.rb_meta = '0;
    regs.rb_pilot = '0;
    regs.rb_entry_known = 1;
    regs.rb_pilot_known = 1;

    case (rng.below(
        4
    ))
      0: begin
        regs.read(REG_ID, data, 1);
        if (axi.ar_edge != leave_edge + 2) begin
          port_errors++;
          $display("[%0t] RESET ERROR: read accepted at edge %0d, ready rises at %0d", $time,
                   axi.ar_edge, leave_edge + 2);
        end
      end
      1: begin
        regs.write(REG_IRQ_ENABLE, rng.next32(), 4'hF, 1);
        if (axi.aw_edge != leave_edge + 2 || axi.w_edge != leave_edge + 2) begin
          port_errors++;
          $display("[%0t] RESET ERROR: write accepted at edges %0d/%0d, ready rises at %0d", $time,
                   axi.aw_edge, axi.w_edge, leave_edge + 2);
        end
      end
      2: regs.read(REG_STATUS, data, 1);
      default: ;
    endcase
    if (rng.chance(50)) send(soak_packet());
    check_reset_values();
    for (int k = 0; k < STAGE_WORDS; k++) regs.check_reg(REG_RB_BYTES0 + 12'(4 * k));
    regs.check_reg(REG_RB_META);
    regs.check_reg(REG_RB_PILOT);

    // every count is 0 after a reset, so nothing matches until the next load
    if (rng.chance(40)) begin
      drv.check_closed = 0;
      regs.start();
      for (int i = rng.range(5, 20); i > 0; i--) send(soak_packet());
      drain();
      stop_matcher();
      soak_unloaded_runs++;
    end
  endtask

  // ------------------------------------------------------------------------
  // Test
  // ------------------------------------------------------------------------
  task automatic test_soak(bit with_resets);
    longint budget;

    if (!$value$plusargs("SOAK_CYCLES=%d", budget)) budget = 90000;
    soak_oversize_left = 2;
    foreach (regs.rb_bytes[k]) regs.rb_bytes[k] = '0;
    regs.rb_meta = '0;
    regs.rb_pilot = '0;
    regs.rb_entry_known = 1;
    regs.rb_pilot_known = 1;
    soak_irq_watch = 1;
    regs.write(REG_IRQ_ENABLE, rng.next32());
    soak_end = longint'(tb_if.cycle) + budget;

    if (with_resets) begin
      while (longint'(tb_if.cycle) < soak_end || soak_rounds < 2) begin
        soak_fired = 0;
        fork
          begin
            fork
              while (longint'(tb_if.cycle) < soak_end || soak_rounds < 2) soak_round();
              soak_reset_trigger();
            join_any
            disable fork;
          end
        join

        // The simulator drops the pending nonblocking assignments of a process
        // ended by disable fork, even one that had finished, so the AXI
        // outputs are driven idle again here.
        axi.drive_idle();
        if (soak_fired) soak_reset();
      end
    end else begin
      while (longint'(tb_if.cycle) < soak_end || soak_rounds < 2) soak_round();
    end

    // a reset at the end of the budget leaves counts to restore
    foreach (soak_held[c]) if (!soak_held[c] || !soak_regs_valid[c]) soak_fired = 1;
    soak_closing = 1;
    if (soak_fired) soak_round();

    // last packets with the tables of the last round
    check(regs.state == regs.STATE_STOPPED, "soak did not end stopped");
    cache_set();
    enable_matcher();
    // more packets where resets and loads left little traffic
    for (int i = (soak_matches_total + sb.match_count < 400) ? 150 : 10; i > 0; i--)
      send(soak_packet());
    drain();
    check_counters();
    stop_matcher();
    soak_readback();
    soak_irq_watch = 0;
    check_irq("end of the soak");

    soak_packets_total += sb.packets;
    soak_matches_total += sb.match_count;
    soak_framing_total += sb.framing;
    $display(
        "[%s] %0d rounds, plans keep %0d new %0d rebuild %0d empty %0d, %0d full loads, %0d rounds with an empty class",
        test_name, soak_rounds, soak_plan_count[PLAN_KEEP], soak_plan_count[PLAN_NEW],
        soak_plan_count[PLAN_REBUILD], soak_plan_count[PLAN_EMPTY], soak_full_loads,
        soak_empty_rounds);
    $display(
        "[%s] %0d stops inside a packet, %0d stops when quiet, %0d enables while stopping, %0d resets",
        test_name, soak_inside_stops, soak_quiet_stops, soak_reenables, soak_resets);
    $display(
        "[%s] %0d packets, %0d matches, %0d framing errors handed over (%0d sent), %0d oversize sent, %0d stale signatures planted",
        test_name, soak_packets_total, soak_matches_total, soak_framing_total, soak_framing_sent,
        soak_oversize_sent, soak_stale_planted);
    $display(
        "[%s] %0d bounded counter reads, %0d table reads, %0d accesses refused while running, %0d reads racing a write, irq_o checked in %0d cycles (%0d high)",
        test_name, soak_bounded_reads, soak_readbacks, soak_refused_running, soak_races,
        soak_irq_checks, soak_irq_high);
    $display(
        "[%s] %0d count writes refused for bits above 11, %0d runs with every count 0 after a reset",
        test_name, soak_high_counts, soak_unloaded_runs);

    // enough of every kind of stimulus to make the run count
    check(soak_rounds >= 2, "fewer than two rounds");
    check(soak_matches_total >= 200, "fewer than 200 matches");
    check(soak_framing_total >= 5, "fewer than five framing errors");
    check(soak_bounded_reads >= 20, "fewer than 20 counter reads under traffic");
    check(soak_irq_checks >= 2000 && soak_irq_high >= 100, "irq_o too rarely checked");
    check(soak_plan_count[PLAN_NEW] + soak_plan_count[PLAN_REBUILD] >= 3, "too few reloads");
    if (with_resets) check(soak_resets >= 2, "fewer than two resets");
  endtask

  // --------------------------------------------------------------------------
  // Dispatcher
  // --------------------------------------------------------------------------
  task automatic run_test(string name);
    case (name)
      "random_full":        test_random_full();
      "structured_counter": test_structured(KIND_COUNTER);
      "structured_ascii":   test_structured(KIND_ASCII);
      "structured_prefix":  test_structured(KIND_PREFIX);
      "lanes":              test_lanes();
      "edges":              test_edges();
      "suffix":             test_suffix();
      "near_miss":          test_near_miss();
      "every_offset":       test_every_offset();
      "boundary":           test_boundary();
      "short_packets":      test_short_packets();
      "framing":            test_framing();
      "oversize":           test_oversize();
      "idle_gaps":          test_idle_gaps();
      "backpressure":       test_backpressure();
      "disable_reload":     test_disable_reload();
      "busy_traffic":       test_busy_traffic();
      "busy_idle":          test_busy_idle();
      "readback":           test_readback();
      "register_errors":    test_register_errors();
      "reset_traffic":      test_reset_traffic();
      "reset_first_cycle":  test_reset_first_cycle();
      "random_init":        test_random_init();
      "irq_counters":       test_irq_counters();
      "latency":            test_latency();
      "throughput":         test_throughput();
      "records":            test_records();
      "slack_burst":        test_slack_burst();
      "count_saturation":   test_count_saturation();
      "garbage_tables":     test_garbage_tables();
      "partial_sets":       test_partial_sets();
      "stopped_rise":       test_stopped_rise();
      "split_write":        test_split_write();
      "framing_clear":      test_framing_clear();
      "tbl_cmd_unused":     test_tbl_cmd_unused();
      "soak":               test_soak(0);
      "soak_reset":         test_soak(1);
      default:              fail($sformatf("unknown test %s", name));
    endcase
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random_full";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = new(64'(seed));
    sb = new();
    drv_rng = new(rng.next64());
    mon_rng = new(rng.next64());
    axi_rng = new(rng.next64());
    drv = new(tb_if, drv_rng, sb);
    mon = new(tb_if, mon_rng, sb);
    axi = new(tb_if, axi_rng);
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
