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
