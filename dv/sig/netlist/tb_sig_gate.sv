// ============================================================================
// tb_sig_gate.sv
// Signature matcher traffic test at the layout size
// ============================================================================

`timescale 1ns / 1ps

module tb_sig_gate #(
    parameter int unsigned BeatBytes      = macl_sig_pkg::BEAT_BYTES,
    parameter int unsigned Class0Capacity = macl_sig_pkg::CLASS0_CAPACITY,
    parameter int unsigned Class1Capacity = macl_sig_pkg::CLASS1_CAPACITY,
    parameter int unsigned Class2Capacity = macl_sig_pkg::CLASS2_CAPACITY
);

  import macl_sig_pkg::*;
  import macl_sig_model_pkg::*;
  import macl_sig_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Bench settings
  // --------------------------------------------------------------------------
  localparam int unsigned Capacity[NUM_CLASSES] = '{Class0Capacity, Class1Capacity, Class2Capacity};
  localparam int unsigned PlantTarget = 8;
  localparam int unsigned OversizeLength = MAX_PACKET_BYTES + 1;

  localparam realtime HalfPeriod = 1;
  localparam longint unsigned WatchdogCycles = 600000;
  localparam realtime ResetAssert = 0.5;
  localparam realtime ResetRelease = 0.5;

  `include "macl_sig_bench.svh"

  // --------------------------------------------------------------------------
  // Errors
  // --------------------------------------------------------------------------
  int errors;

  function automatic void error(string msg);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR: %s", $time, msg);
  endfunction

  function automatic int total_errors();
    return errors + sb.errors + drv.errors + mon.errors + axi.errors + regs.errors;
  endfunction

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  // Low while the block is in reset, known once it is out, and irq_o never
  // high, because IRQ_ENABLE stays 0. in_reset covers the two synchronizer
  // edges after the release.
  bit   running;
  logic control [8];

  always @(negedge clk_i) begin
    control = '{
        tb_if.pay_ready_o,
        tb_if.evt_valid_o,
        tb_if.s_axi_awready_o,
        tb_if.s_axi_wready_o,
        tb_if.s_axi_bvalid_o,
        tb_if.s_axi_arready_o,
        tb_if.s_axi_rvalid_o,
        tb_if.irq_o
    };
    foreach (control[k]) begin
      if (in_reset && control[k] !== 1'b0)
        error($sformatf("control output %0d not low in reset", k));
      else if (running && $isunknown(control[k])) error($sformatf("control output %0d unknown", k));
    end
    if ((running || in_reset) && tb_if.irq_o === 1'b1) error("irq_o high with IRQ_ENABLE clear");
    if (total_errors() >= 40) fail($sformatf("%0d errors", total_errors()));
  end

  // Match events handed over, per class and end lane
  int unsigned lane_matches[NUM_CLASSES][BeatBytes];

  always @(negedge clk_i) begin
    if (tb_if.evt_valid_o === 1'b1 && tb_if.evt_ready_i === 1'b1 && tb_if.evt_o.is_match === 1'b1 &&
        tb_if.evt_o.cls < NUM_CLASSES)
      lane_matches[tb_if.evt_o.cls][int'(tb_if.evt_o.offset)%BeatBytes]++;
  end

  // --------------------------------------------------------------------------
  // Signature set and tables
  // --------------------------------------------------------------------------
  byte unsigned sig_data [NUM_CLASSES] [MAX_CAPACITY] [32];
  int           sig_len  [NUM_CLASSES] [MAX_CAPACITY];
  int           sig_count[NUM_CLASSES];
  int unsigned  builds;

  // Every class from its own nonzero seed words, so that a seed input stuck
  // at 0 shows. size -1 fills the class.
  task automatic build_set(int size[NUM_CLASSES]);
    macl_sig_rng        draw;
    bit          [63:0] base;
    int                 added;

    macl_sig_set_clear();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      added = macl_sig_set_generate(KIND_RANDOM, c, size[c], 64'(seed) * 1000 + 100 * builds + c);
      if (added < 0) fail($sformatf("set generation of class %0d failed (%0d)", c, added));
      draw = new({32'(seed), 16'(builds), 16'(c)});
      base = draw.next64();
      if (base[31:0] == 0) base[31:0] = 32'h1;
      if (base[63:32] == 0) base[63:32] = 32'h1;
      macl_sig_build_seed_base(c, base);
    end
    builds++;
    if (macl_sig_build_all() != 0) fail("table build failed");

    for (int c = 0; c < NUM_CLASSES; c++) begin
      sig_count[c] = macl_sig_set_size(c);
      for (int i = 0; i < sig_count[c]; i++) begin
        sig_len[c][i] = macl_sig_set_length(c, i);
        for (int p = 0; p < sig_len[c][i]; p++) sig_data[c][i][p] = 8'(macl_sig_set_byte(c, i, p));
      end
      $display("[%s] class %0d: %0d signatures, seed %h after %0d tries", test_name, c,
               macl_sig_table_count(c), macl_sig_table_seed(c), macl_sig_build_seeds(c));
    end
  endtask

  // Loading sequence of the interface specification. Reset keeps the
  // tables, so after a reset only the seeds and counts need writing.
  task automatic load_tables(bit whole);
    bit     [31:0] words      [ENTRY_WORDS];
    longint        table_seed;
    longint        start;
    string         what;

    start = longint'(tb_if.cycle);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      table_seed = macl_sig_table_seed(c);
      regs.write(seed_addr(c, 0), table_seed[31:0]);
      regs.write(seed_addr(c, 1), table_seed[63:32]);
    end
    for (int c = 0; c < NUM_CLASSES && whole; c++) begin
      for (int b = 0; b < int'(Capacity[c] / 4); b++)
      regs.write_pilot(c, b, 16'(macl_sig_table_pilot(c, b)));
      for (int i = 0; i < macl_sig_table_count(c); i++) begin
        foreach (words[k]) words[k] = macl_sig_table_entry_word(c, i, k);
        regs.write_entry(c, i, words);
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) regs.write(count_addr(c), macl_sig_table_count(c));
    what = "seeds and counts";
    if (whole) what = "tables";
    $display("[%s] %s loaded through AXI in %0d cycles", test_name, what,
             longint'(tb_if.cycle) - start);
  endtask

  // Last pilot and entry of every class and a random sample, against what
  // was written
  task automatic readback(int per_class);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int n = 0; n < per_class; n++) begin
        regs.read_pilot(c, (n == 0) ? Capacity[c] / 4 - 1 : rng.below(Capacity[c] / 4));
        if (sig_count[c] > 0)
          regs.read_entry(c, (n == 0) ? sig_count[c] - 1 : rng.below(sig_count[c]));
      end
    end
  endtask

  // The capacity registers give the layout size, which the register
  // predictor does not know
  task automatic check_capacities();
    bit [31:0] data;
    bit [ 1:0] resp;

    for (int c = 0; c < NUM_CLASSES; c++) begin
      axi.read(REG_CAPACITY0 + 12'(4 * c), data, resp);
      if (resp !== RESP_OKAY || data !== Capacity[c])
        error($sformatf("CAPACITY%0d: %h resp %b, expected %0d", c, data, resp, Capacity[c]));
    end
  endtask

  // pay_ready_o must be high once the B response of the ENABLE write is in
  task automatic enable();
    macl_sig_model_load();
    if (tb_if.pay_ready_o !== 1'b0) error("pay_ready_o high while stopped");
    drv.check_closed = 0;
    regs.start();
    @(negedge clk_i);
    if (tb_if.pay_ready_o !== 1'b1)
      error("pay_ready_o low after the B response of the ENABLE write");
  endtask

  task automatic stop();
    regs.write(REG_CTRL, 32'h0);
    drv.check_closed = 1;
    regs.stop();
  endtask

  // --------------------------------------------------------------------------
  // Packets
  // --------------------------------------------------------------------------
  int unsigned plant_turn;
  int unsigned framing_packets;

  // Places signature (cls, index) so that it ends at offset e
  function automatic void embed(ref byte unsigned bytes[$], input int cls, int index, int e);
    int first;

    first = e - sig_len[cls][index] + 1;
    for (int p = 0; p < sig_len[cls][index]; p++) bytes[first+p] = sig_data[cls][index][p];
  endfunction

  // Classes and end lanes are taken in turn, so every pair gets plants
  function automatic void plant(ref byte unsigned bytes[$]);
    int cls;
    int lane;
    int index;
    int low;
    int e;

    cls   = plant_turn % NUM_CLASSES;
    lane  = (plant_turn / NUM_CLASSES) % BeatBytes;
    index = rng.below(sig_count[cls]);
    if (sig_count[cls] == 0 || sig_len[cls][index] > bytes.size()) return;
    plant_turn++;
    low = sig_len[cls][index] - 1;
    e   = low + rng.below(bytes.size() - low);
    e   = e - e % BeatBytes + lane;
    if (e < low) e += BeatBytes;
    if (e >= bytes.size()) e -= BeatBytes;
    if (e < low) return;
    embed(bytes, cls, index, e);
  endfunction

  // Beats of BeatBytes lanes. With framing set, a keep bit is cleared in a
  // beat before the last when there is one. A length that fills its last
  // beat gets an empty last beat with empty_last set.
  function automatic macl_sig_packet make_packet(byte unsigned bytes[$], bit empty_last,
                                                 bit framing);
    macl_sig_packet                       p;
    logic           [BEAT_BYTES-1:0][7:0] data;
    logic           [BEAT_BYTES-1:0]      keep;
    int                                   beats;
    int                                   hole;
    int                                   at;

    p = new(TAG_W'(next_tag));
    next_tag++;
    beats = (bytes.size() + BeatBytes - 1) / BeatBytes;
    if (beats == 0 || (empty_last && bytes.size() % BeatBytes == 0)) beats++;
    hole = (framing && beats > 1) ? rng.below(beats - 1) : -1;
    if (hole >= 0) framing_packets++;
    for (int n = 0; n < beats; n++) begin
      data = '0;
      keep = '0;
      for (int i = 0; i < int'(BeatBytes); i++) begin
        at      = n * BeatBytes + i;
        data[i] = (at < bytes.size()) ? bytes[at] : 8'(rng.next32());
        keep[i] = at < bytes.size();
      end
      if (n == hole) keep[rng.below(BeatBytes)] = 1'b0;
      p.add_beat(data, keep);
    end
    return p;
  endfunction

  // About one packet in 20 is empty, one in 30 has a framing error
  task automatic send_random(int max_length, int density);
    byte unsigned bytes  [$];
    int           length;

    length = rng.chance(5) ? 0 : int'(rng.range(1, max_length));
    for (int i = 0; i < length; i++) bytes.push_back(8'(rng.next32()));
    repeat (rng.below(length / density + 3)) plant(bytes);
    drv.push(make_packet(bytes, rng.chance(20), rng.chance(3)));
  endtask

  task automatic wait_queue(int packets);
    while (drv.q.size() > packets) @(posedge clk_i);
  endtask

  // Every queued beat and every expected event out, and nothing more
  task automatic drain();
    longint checked;
    longint accepted;
    longint quiet;

    quiet = 0;
    forever begin
      checked  = sb.checked;
      accepted = drv.beats_accepted;
      @(posedge clk_i);
      if (drv.idle() && !drv.presenting && sb.outstanding() == 0) break;
      if (sb.checked != checked || drv.beats_accepted != accepted) quiet = 0;
      else if (++quiet == 5000)
        fail($sformatf(
             "no beat or event for %0d cycles, %0d events missing", quiet, sb.outstanding()));
    end
    repeat (48) @(posedge clk_i);
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // The scoreboard's counts restart with the block's, so their totals before
  // each reset are kept here.
  int unsigned resets;
  int unsigned packets_before;
  int unsigned matches_before;

  task automatic counted_reset(int unsigned cycles);
    resets++;
    packets_before += sb.packets;
    matches_before += sb.match_count;
    drv.check_closed = 1;
    apply_reset(cycles);
  endtask

  // Reset gets a falling edge after time 0, which the asynchronous resets of
  // the design need.
  task automatic start_up();
    tb_if.rst_ni = 1'b1;
    tb_if.pay_valid_i = 1'b0;
    tb_if.evt_ready_i = 1'b0;
    axi.drive_idle();
    #0.5 tb_if.rst_ni = 1'b0;
    in_reset = 1;
    fork
      drv.run();
      mon.run();
    join_none
    repeat (4) @(posedge clk_i);
    #0.5 tb_if.rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);
    in_reset = 0;
    running = 1;
    drv.check_closed = 1;
  endtask

  task automatic check_reset_values();
    regs.check_reg(REG_ID);
    regs.check_reg(REG_CTRL);
    regs.check_reg(REG_STATUS);
    regs.check_reg(REG_IRQ_ENABLE);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      regs.check_reg(count_addr(c));
      regs.check_reg(seed_addr(c, 0));
      regs.check_reg(seed_addr(c, 1));
    end
    check_capacities();
    check_counters();
  endtask

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  // First half with the event port always ready, so that latency is measured
  // on many events, then random backpressure with stall runs, and last a
  // port so slow that intake must stop
  task automatic phase_traffic(int packets);
    mon.ready_percent = 100;
    for (int i = 0; i < packets; i++) begin
      if (i == packets / 2) begin
        wait_queue(2);
        mon.ready_percent = 60;
        mon.stall_percent = 3;
        mon.stall_max     = 24;
        drv.start_measure();
      end
      if (i == packets * 3 / 4) begin
        wait_queue(2);
        mon.ready_percent = 10;
      end
      send_random(160, i < packets / 2 ? 16 : 4);
    end
    drain();
    drv.measure = 0;
    mon.ready_percent = 100;
    mon.stall_percent = 0;
    $display("[%s] %0d stall cycles under backpressure", test_name, drv.m_stalls);
    if (drv.m_stalls == 0) error("event backpressure never stopped intake");
    check_counters();
  endtask

  // Table, count and seed accesses while traffic flows. Staging registers
  // change first, so a refused write that went through would show in the
  // events or in readback. Two accesses fail the address check first.
  int unsigned aimed_bucket[NUM_CLASSES];
  int unsigned aimed_entry [NUM_CLASSES];

  task automatic refused_accesses();
    bit [31:0] data;

    for (int c = 0; c < NUM_CLASSES; c++) begin
      aimed_bucket[c] = rng.below(Capacity[c] / 4);
      aimed_entry[c]  = rng.below(sig_count[c]);
      regs.write(REG_STAGE_PILOT, rng.next32() & 32'hFFFF);
      for (int k = 0; k < STAGE_WORDS; k++) regs.write(REG_STAGE_BYTES0 + 12'(4 * k), rng.next32());
      regs.write(REG_STAGE_META, {10'h0, 6'(MIN_LEN[c]), 16'(rng.next32())});
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, aimed_bucket[c], 0));
      regs.write(REG_TBL_CMD, tbl_cmd(c, 1, aimed_entry[c], 0));
      regs.write(REG_TBL_CMD, tbl_cmd(c, rng.chance(50), rng.below(Capacity[c] / 4), 1));
      regs.write(count_addr(c), rng.below(Capacity[c] + 1), 4'(rng.range(1, 15)));
      regs.write(seed_addr(c, rng.chance(50)), rng.next32(), 4'(rng.range(1, 15)));
      regs.read(count_addr(c), data);
      regs.read(seed_addr(c, rng.chance(50)), data);
    end
    regs.read(REG_TBL_CMD, data);
    regs.write(REG_TBL_CMD, tbl_cmd(0, 0, 0, 1), 4'h7);
  endtask

  task automatic phase_refused(int packets);
    longint refused;

    for (int i = 0; i < packets; i++) send_random(300, 64);
    wait_queue(packets - 2);
    refused = regs.refused;
    drv.start_measure();
    sb.start_excess();
    refused_accesses();
    if (drv.idle()) error("traffic ended before the refused accesses did");
    drain();
    sb.close_beat();
    sb.excess_track = 0;
    drv.measure = 0;
    refused = regs.refused - refused;
    $display("[%s] %0d accesses refused while enabled, %0d beats alongside, %0d stall cycles",
             test_name, refused, drv.m_beats, drv.m_stalls);
    if (refused != 7 * NUM_CLASSES + 2) error($sformatf("%0d accesses refused", refused));
    if (sb.excess_max <= SPEC_SLACK && drv.m_stalls > 0)
      error($sformatf("%0d intake stall cycles beside refused accesses", drv.m_stalls));

    regs.check_reg(REG_ERR_STATUS);
    if (!regs.err_status[ERR_BUSY] || !regs.err_status[ERR_DECODE])
      error("BUSY or DECODE not expected after the refusals");
    regs.write(REG_ERR_STATUS, 32'h7C);
    regs.check_reg(REG_ERR_STATUS);

    // tables, counts and seeds as loaded
    stop();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      regs.check_reg(count_addr(c));
      regs.check_reg(seed_addr(c, 0));
      regs.check_reg(seed_addr(c, 1));
      regs.read_pilot(c, aimed_bucket[c]);
      regs.read_entry(c, aimed_entry[c]);
    end
    enable();
  endtask

  // Packets of 65,535 bytes and longer. The signature planted last ends at
  // the last offset that matching covers in the first two packets, and just
  // past it in the third.
  task automatic phase_oversize();
    byte unsigned bytes    [$];
    int           lengths  [3];
    int           last_end [3];
    int           c;
    int unsigned  oversize;

    lengths = '{MAX_PACKET_BYTES, OversizeLength, OversizeLength + rng.range(1, 3 * BeatBytes)};
    last_end = '{MAX_PACKET_BYTES - 1, MAX_PACKET_BYTES - 1, MAX_PACKET_BYTES};
    oversize = sb.oversize;
    mon.ready_percent = 80;
    foreach (lengths[n]) begin
      bytes.delete();
      for (int i = 0; i < lengths[n]; i++) bytes.push_back(8'(rng.next32()));
      repeat (24) plant(bytes);
      c = rng.below(NUM_CLASSES);
      embed(bytes, c, rng.below(sig_count[c]), last_end[n]);
      drv.push(make_packet(bytes, rng.chance(50), 0));
      send_random(100, 16);
    end
    drain();
    mon.ready_percent = 100;
    $display("[%s] %0d oversize packets", test_name, sb.oversize - oversize);
    if (sb.oversize - oversize != 2)
      error($sformatf("%0d oversize packets, expected 2", sb.oversize - oversize));
    check_counters();
  endtask

  // Reset with traffic in flight. In the first round the port is mostly
  // ready, the tables are kept and only seeds and counts are written again.
  // In the second an event waits at a stalled port, and a smaller set is
  // loaded whole. A packet is offered during reset, and an ID read in the
  // first cycle after it.
  task automatic phase_reset(int round, int packets);
    int            size     [NUM_CLASSES];
    bit     [31:0] data;
    longint        accepted;

    mon.ready_percent = (round == 0) ? 90 : 10;
    mon.stall_percent = (round == 0) ? 0 : 5;
    drv.inner_idle_percent = 5;
    drv.outer_gap_max = 3;
    for (int i = 0; i < packets; i++) send_random(300, 12);
    repeat (rng.range(1000, 3000)) @(posedge clk_i);
    while (!drv.idle() && !(round == 0 ? drv.in_packet : tb_if.evt_valid_o === 1'b1))
      @(posedge clk_i);
    if (drv.idle()) error("traffic ended before the reset");
    $display("[%s] reset inside a packet %0b, %0d events outstanding, %0d packets waiting",
             test_name, drv.in_packet, sb.outstanding(), drv.q.size());
    fork
      counted_reset(rng.range(1, 6));
      begin
        @(posedge clk_i);
        send_random(80, 16);
      end
    join
    accepted = drv.beats_accepted;
    regs.read(REG_ID, data, 1);
    if (axi.ar_edge != leave_edge + 2)
      error($sformatf(
            "ID read offered after reset taken at edge %0d, ready rises at %0d",
            axi.ar_edge,
            leave_edge + 2
            ));
    mon.ready_percent = 100;
    mon.stall_percent = 0;
    check_reset_values();
    if (drv.beats_accepted != accepted) error("beat taken after reset while stopped");

    if (round == 0) begin
      readback(2);
      load_tables(0);
    end else begin
      foreach (size[c]) size[c] = rng.range(1, Capacity[c] / 3);
      build_set(size);
      load_tables(1);
      readback(2);
    end
    enable();
    for (int i = 0; i < packets / 2; i++) send_random(200, 12);
    drain();
    drv.inner_idle_percent = 0;
    drv.outer_gap_max = 0;
    check_counters();
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  task automatic test_traffic();
    int full[NUM_CLASSES] = '{-1, -1, -1};

    build_set(full);
    check_reset_values();
    load_tables(1);
    readback(4);
    enable();

    phase_traffic(400);
    phase_refused(24);
    phase_oversize();
    phase_reset(0, 120);
    phase_reset(1, 120);
    stop();

    sb.report(test_name);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int lane = 0; lane < int'(BeatBytes); lane++) begin
        $display("[%s] class %0d lane %0d: %0d match events", test_name, c, lane,
                 lane_matches[c][lane]);
        if (lane_matches[c][lane] < PlantTarget)
          error($sformatf(
                "class %0d lane %0d: %0d match events, at least %0d wanted",
                c,
                lane,
                lane_matches[c][lane],
                PlantTarget
                ));
      end
    end
    $display("[%s] %0d events over the test (%0d packets, %0d matches), %0d resets", test_name,
             sb.checked, packets_before + sb.packets, matches_before + sb.match_count, resets);
    $display("[%s] %0d beats accepted, %0d packets with a framing error", test_name,
             drv.beats_accepted, framing_packets);
    if (sb.latency_checked < 200) error($sformatf("only %0d latencies", sb.latency_checked));
  endtask

  initial begin
    new_environment("traffic");
    axi.max_delay = 2;
    if (macl_sig_config(BeatBytes, Class0Capacity, Class1Capacity, Class2Capacity) != 0)
      fail("model configuration refused");
    $display("[%s] seed %0d, %0d bytes per beat, capacities %0d/%0d/%0d", test_name, seed,
             BeatBytes, Class0Capacity, Class1Capacity, Class2Capacity);

    start_up();
    case (test_name)
      "traffic": test_traffic();
      default:   fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (4) @(posedge clk_i);
    if (sb.outstanding() > 0) fail($sformatf("%0d expected events missing", sb.outstanding()));
    if (sb.checked == 0) fail("no event checked");
    if (total_errors() > 0) fail($sformatf("%0d errors", total_errors()));
    $display("[%s] %0d cycles simulated", test_name, tb_if.cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
