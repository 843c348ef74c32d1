// ============================================================================
// tb_sig.sv
// Signature matcher top-level testbench and test dispatcher
// ============================================================================

module tb_sig;

  import macl_sig_pkg::*;
  import macl_sig_model_pkg::*;
  import macl_sig_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Bench settings
  // --------------------------------------------------------------------------
  localparam int unsigned BeatBytes = BEAT_BYTES;
  localparam int unsigned Class0Capacity = CLASS0_CAPACITY;
  localparam int unsigned Class1Capacity = CLASS1_CAPACITY;
  localparam int unsigned Class2Capacity = CLASS2_CAPACITY;
  localparam realtime HalfPeriod = 5;
  localparam longint unsigned WatchdogCycles = 3000000;
  localparam realtime ResetAssert = 3;
  localparam realtime ResetRelease = 4;

  `include "macl_sig_bench.svh"

  // --------------------------------------------------------------------------
  // Test state and checks
  // --------------------------------------------------------------------------
  int           port_errors;

  // Signature set as loaded, for building traffic
  byte unsigned sig_data    [NUM_CLASSES] [2048] [32];
  int           sig_len     [NUM_CLASSES] [2048];
  int           sig_count   [NUM_CLASSES];

  task automatic check(bit condition, string reason);
    if (!condition) fail(reason);
  endtask

  function automatic int errors();
    return sb.errors + drv.errors + mon.errors + axi.errors + regs.errors + port_errors;
  endfunction

  // Stops a test that has already failed
  task automatic error_limit();
    forever begin
      repeat (64) @(posedge clk_i);
      if (errors() >= 40) fail($sformatf("%0d errors", errors()));
    end
  endtask

  // --------------------------------------------------------------------------
  // Outputs while in reset
  // --------------------------------------------------------------------------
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
  // Progress watchdog
  // --------------------------------------------------------------------------
  // Fails a test once neither a beat nor an event has moved for STALL_LIMIT
  // cycles while events are expected or beats wait with the matcher enabled.
  // Passing tests stall for at most a few hundred cycles (soak under heavy
  // event backpressure), so the limit leaves a wide margin.
  localparam longint STALL_LIMIT = 20000;

  longint stall_cycles;
  longint stall_longest;
  longint stall_longest_edge;

  task automatic progress_watch();
    longint beats;
    int     events;
    bit     waiting;

    forever begin
      @(posedge clk_i);
      waiting = sb.outstanding() > 0 || (regs.state == regs.STATE_RUNNING && !drv.idle());
      if (in_reset || tb_if.rst_ni !== 1'b1 || !waiting || drv.beats_accepted != beats ||
          sb.checked != events)
        stall_cycles = 0;
      else stall_cycles++;
      beats  = drv.beats_accepted;
      events = sb.checked;
      if (stall_cycles > stall_longest) begin
        stall_longest      = stall_cycles;
        stall_longest_edge = longint'(tb_if.cycle);
      end
      if (stall_cycles == STALL_LIMIT)
        fail($sformatf(
             "stalled: no beat accepted and no event handed over for %0d cycles, %0d packets waiting, %0d events missing",
             STALL_LIMIT,
             drv.q.size() + (drv.cur != null),
             sb.outstanding()
             ));
    end
  endtask

  // --------------------------------------------------------------------------
  // Start-up
  // --------------------------------------------------------------------------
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
      progress_watch();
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

  task automatic finish_test();
    drain();
    if (!in_reset && tb_if.rst_ni === 1'b1) check_counters();
    repeat (4) @(posedge clk_i);
    sb.report(test_name);
    $display("[%s] %0d beats accepted, %0d register accesses, %0d cycles simulated", test_name,
             drv.beats_accepted, axi.accesses, tb_if.cycle);
    $display("[%s] longest stall with work outstanding %0d cycles, ending at edge %0d (limit %0d)",
             test_name, stall_longest, stall_longest_edge, STALL_LIMIT);
    if (sb.outstanding() > 0) fail($sformatf("%0d expected events missing", sb.outstanding()));
    if (errors() > 0) fail($sformatf("%0d errors", errors()));
    if (sb.checked == 0) fail("no event checked");
    $display("TEST PASSED");
    $finish;
  endtask

  `include "tb_sig_stimulus.svh"

  // --------------------------------------------------------------------------
  // Test helpers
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

  // Runs the packets already queued with the port open and counts stalls.
  // min_excess is the largest event excess over a run of beats that the
  // traffic must reach.
  task automatic measured_run(string what, bit expect_no_stall, bit restart = 1,
                              int min_excess = 0);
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
    check(sb.excess_max >= min_excess, $sformatf(
          "%s: largest event excess over a run of beats %0d, below the %0d required",
          what,
          sb.excess_max,
          min_excess
          ));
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
  // through would show in readback and in the matches.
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

  // Packet of 'a' bytes, which matches at every offset for the run set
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

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  `include "tests/traffic.svh"
  `include "tests/framing.svh"
  `include "tests/registers.svh"
  `include "tests/reset.svh"
  `include "tests/targets.svh"
  `include "tests/races.svh"
  `include "tests/soak_tables.svh"
  `include "tests/soak.svh"
  `include "tests/escapes.svh"
  `include "tests/audit.svh"
  `include "tests/probe.svh"
  `include "tests/dispatch.svh"

  // --------------------------------------------------------------------------
  // Start
  // --------------------------------------------------------------------------
  initial begin
    new_environment("random_full");
    check(macl_sig_config(BEAT_BYTES, CLASS0_CAPACITY, CLASS1_CAPACITY, CLASS2_CAPACITY) == 0,
          "model configuration refused");
    $display("[%s] seed %0d", test_name, seed);

    start_up();
    run_test(test_name);
    finish_test();
  end

endmodule
