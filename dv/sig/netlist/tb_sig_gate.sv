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

  localparam int unsigned Capacity[NUM_CLASSES] = '{Class0Capacity, Class1Capacity, Class2Capacity};
  localparam int unsigned MaxCapacity = 2048;
  localparam int unsigned PlantTarget = 8;

  // --------------------------------------------------------------------------
  // Clock, edge counter, watchdog
  // --------------------------------------------------------------------------
  logic clk_i;

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  macl_sig_tb_if tb_if (.clk_i(clk_i));

  initial tb_if.cycle = 0;
  always @(posedge clk_i) tb_if.cycle <= tb_if.cycle + 1;

  longint unsigned watchdog_cycles;

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 400000;
    wait (tb_if.cycle >= watchdog_cycles);
    fail($sformatf("watchdog after %0d cycles", watchdog_cycles));
  end

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  // The payload port is BeatBytes wide here, so it is driven by the bench
  // itself. The interface serves reset, events and AXI.
  logic                      pay_valid;
  logic                      pay_ready;
  logic [BeatBytes-1:0][7:0] pay_data;
  logic [BeatBytes-1:0]      pay_keep;
  logic                      pay_last;
  logic [    TAG_W-1:0]      pay_tag;

  macl_sig_top #(
      .BeatBytes     (BeatBytes),
      .Class0Capacity(Class0Capacity),
      .Class1Capacity(Class1Capacity),
      .Class2Capacity(Class2Capacity)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (tb_if.rst_ni),
      .pay_valid_i    (pay_valid),
      .pay_ready_o    (pay_ready),
      .pay_data_i     (pay_data),
      .pay_keep_i     (pay_keep),
      .pay_last_i     (pay_last),
      .pay_tag_i      (pay_tag),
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
  macl_sig_rng         mon_rng;
  macl_sig_rng         axi_rng;
  macl_sig_scoreboard  sb;
  macl_sig_evt_monitor mon;
  macl_sig_axi_master  axi;
  string               test_name;
  int unsigned         seed;
  int                  errors;
  bit                  running;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  function automatic void error(string msg);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR: %s", $time, msg);
  endfunction

  function automatic int total_errors();
    return errors + sb.errors + mon.errors + axi.errors;
  endfunction

  // Control outputs known once the block is out of reset, and no interrupt,
  // because IRQ_ENABLE stays 0
  always @(negedge clk_i) begin
    if (running) begin
      if ($isunknown(
              {
                pay_ready,
                tb_if.evt_valid_o,
                tb_if.s_axi_awready_o,
                tb_if.s_axi_wready_o,
                tb_if.s_axi_bvalid_o,
                tb_if.s_axi_arready_o,
                tb_if.s_axi_rvalid_o,
                tb_if.irq_o
              }
          ))
        error("unknown control output");
      if (tb_if.irq_o === 1'b1) error("irq_o high with IRQ_ENABLE clear");
    end
    if (total_errors() >= 40) fail($sformatf("%0d errors", total_errors()));
  end

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  task automatic write_reg(bit [11:0] addr, bit [31:0] data);
    bit [1:0] resp;

    axi.write(addr, data, 4'hF, resp);
    if (resp !== RESP_OKAY) error($sformatf("write %h data %h: resp %b", addr, data, resp));
  endtask

  task automatic check_reg(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    bit [ 1:0] resp;

    axi.read(addr, data, resp);
    if (resp !== RESP_OKAY || data !== expected)
      error($sformatf("%s read %h: %h resp %b, expected %h", what, addr, data, resp, expected));
  endtask

  // --------------------------------------------------------------------------
  // Payload driver
  // --------------------------------------------------------------------------
  // Beats are presented back to back. Later beats of a packet carry a random
  // tag, which the block must ignore.
  typedef struct {
    logic [BeatBytes-1:0][7:0] data;
    logic [BeatBytes-1:0]      keep;
    bit                        last;
    bit [TAG_W-1:0]            tag;
  } beat_t;

  beat_t       beat_q          [          $];
  longint      beats_accepted;
  longint      first_beat_edge;
  longint      last_beat_edge;
  bit          stall_count;
  longint      stalls;
  int unsigned planted         [NUM_CLASSES] [BeatBytes];

  // Match events per class and end lane, from the expected events
  function automatic void tally(int from);
    for (int k = from; k < sb.exp_q.size(); k++) begin
      if (sb.exp_q[k].evt.is_match)
        planted[sb.exp_q[k].evt.cls][int'(sb.exp_q[k].evt.offset)%BeatBytes]++;
    end
  endfunction

  task automatic drive();
    logic   [BEAT_BYTES-1:0][7:0] wide_data;
    logic   [BEAT_BYTES-1:0]      wide_keep;
    bit                           fire;
    longint                       at_edge;
    int                           queued;

    pay_valid = 1'b0;
    forever begin
      @(negedge clk_i);
      at_edge = longint'(tb_if.cycle) + 1;
      fire = pay_valid === 1'b1 && pay_ready === 1'b1;
      if (stall_count && pay_valid === 1'b1 && !fire) stalls++;

      @(posedge clk_i);
      if (fire) begin
        wide_data = '0;
        wide_keep = '0;
        wide_data[BeatBytes-1:0] = beat_q[0].data;
        wide_keep[BeatBytes-1:0] = beat_q[0].keep;
        queued = sb.exp_q.size();
        sb.beat_accepted(wide_data, wide_keep, beat_q[0].last, beat_q[0].tag, at_edge);
        tally(queued);
        void'(beat_q.pop_front());
        beats_accepted++;
        if (first_beat_edge < 0) first_beat_edge = at_edge;
        last_beat_edge = at_edge;
      end
      if (beat_q.size() > 0) begin
        pay_valid <= 1'b1;
        pay_data  <= beat_q[0].data;
        pay_keep  <= beat_q[0].keep;
        pay_last  <= beat_q[0].last;
        pay_tag   <= beat_q[0].tag;
      end else begin
        pay_valid <= 1'b0;
        pay_data  <= (BeatBytes * 8)'(rng.next64());
        pay_keep  <= BeatBytes'(rng.next32());
        pay_last  <= rng.chance(50);
        pay_tag   <= TAG_W'(rng.next32());
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Signature set and tables
  // --------------------------------------------------------------------------
  byte unsigned sig_data [NUM_CLASSES] [MaxCapacity] [32];
  int           sig_len  [NUM_CLASSES] [MaxCapacity];
  int           sig_count[NUM_CLASSES];

  task automatic build_set();
    macl_sig_rng        draw;
    bit          [63:0] base;
    int                 added;

    macl_sig_set_clear();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      added = macl_sig_set_generate(KIND_RANDOM, c, -1, 64'(seed) * 1000 + c);
      if (added < 0) fail($sformatf("set generation of class %0d failed (%0d)", c, added));

      // seed words nonzero, so that a seed input stuck at 0 shows
      draw = new({32'(seed), 32'(c)});
      base = draw.next64();
      if (base[31:0] == 0) base[31:0] = 32'h1;
      if (base[63:32] == 0) base[63:32] = 32'h1;
      macl_sig_build_seed_base(c, base);
    end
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

  // Loading sequence of the interface specification. Entry words above the
  // class's longest signature are not stored, so they are not staged.
  task automatic load_tables();
    longint        start;
    longint        table_seed;
    bit     [31:0] stage      [ENTRY_WORDS];
    bit     [31:0] word;
    int            words;

    start = longint'(tb_if.cycle);
    foreach (stage[k]) stage[k] = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      table_seed = macl_sig_table_seed(c);
      write_reg(seed_addr(c, 0), table_seed[31:0]);
      write_reg(seed_addr(c, 1), table_seed[63:32]);
      for (int b = 0; b < int'(Capacity[c] / 4); b++) begin
        write_reg(REG_STAGE_PILOT, 32'(macl_sig_table_pilot(c, b)));
        write_reg(REG_TBL_CMD, tbl_cmd(c, 0, b, 0));
      end
      words = (macl_sig_max_length(c) + 3) / 4;
      for (int i = 0; i < macl_sig_table_count(c); i++) begin
        for (int k = 0; k < ENTRY_WORDS; k++) begin
          if (k < words || k == ENTRY_WORD_META) begin
            word = macl_sig_table_entry_word(c, i, k);
            if (word != stage[k]) write_reg(REG_STAGE_BYTES0 + 12'(4 * k), word);
            stage[k] = word;
          end
        end
        write_reg(REG_TBL_CMD, tbl_cmd(c, 1, i, 0));
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) write_reg(count_addr(c), macl_sig_table_count(c));
    $display("[%s] tables loaded through AXI in %0d cycles", test_name,
             longint'(tb_if.cycle) - start);
  endtask

  // Readback of sampled entries and pilots against the builder's words
  task automatic readback(int per_class);
    int    index;
    string what;

    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int n = 0; n < per_class; n++) begin
        index = (n == 0) ? macl_sig_table_count(c) - 1 : rng.below(macl_sig_table_count(c));
        write_reg(REG_TBL_CMD, tbl_cmd(c, 1, index, 1));
        for (int k = 0; k < ENTRY_WORDS; k++) begin
          what = $sformatf("class %0d entry %0d word %0d", c, index, k);
          check_reg(REG_RB_BYTES0 + 12'(4 * k), macl_sig_table_entry_word(c, index, k), what);
        end
        index = (n == 0) ? Capacity[c] / 4 - 1 : rng.below(Capacity[c] / 4);
        write_reg(REG_TBL_CMD, tbl_cmd(c, 0, index, 1));
        what = $sformatf("class %0d pilot %0d", c, index);
        check_reg(REG_RB_PILOT, 32'(macl_sig_table_pilot(c, index)), what);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  int unsigned next_tag;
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

  // A few packets get a keep hole in an early beat (framing error)
  task automatic send_packet(int length, int hits);
    byte unsigned bytes [$];
    beat_t        b;
    int           beats;
    int           hole;

    for (int i = 0; i < length; i++) bytes.push_back(8'(rng.next32()));
    for (int h = 0; h < hits; h++) plant(bytes);

    beats = (length + BeatBytes - 1) / BeatBytes;
    if (beats == 0 || (length % BeatBytes == 0 && rng.chance(20))) beats++;
    hole = (beats > 1 && rng.chance(3)) ? rng.below(beats - 1) : -1;
    if (hole >= 0) framing_packets++;
    for (int n = 0; n < beats; n++) begin
      for (int i = 0; i < BeatBytes; i++) begin
        b.data[i] = (n * BeatBytes + i < length) ? bytes[n*BeatBytes+i] : 8'(rng.next32());
        b.keep[i] = n * BeatBytes + i < length;
      end
      if (n == hole) b.keep[rng.below(BeatBytes)] = 1'b0;
      b.last = n == beats - 1;
      b.tag  = (n == 0) ? TAG_W'(next_tag) : TAG_W'(rng.next32());
      beat_q.push_back(b);
    end
    next_tag++;
  endtask

  // Every expected event out and nothing more
  task automatic drain();
    int     checked;
    longint quiet;

    checked = sb.checked;
    quiet   = 0;
    forever begin
      @(posedge clk_i);
      if (beat_q.size() == 0 && sb.outstanding() == 0) break;
      if (sb.checked != checked || beat_q.size() > 0) begin
        checked = sb.checked;
        quiet   = 0;
      end else if (++quiet == 5000) begin
        fail($sformatf("no event for %0d cycles, %0d events missing", quiet, sb.outstanding()));
      end
    end
    repeat (48) @(posedge clk_i);
  endtask

  // Clears ENABLE and polls STATUS.STOPPED
  task automatic stop();
    bit [31:0] status;
    bit [ 1:0] resp;

    write_reg(REG_CTRL, 32'h0);
    for (int i = 0; i < 100; i++) begin
      axi.read(REG_STATUS, status, resp);
      if (status[0]) return;
    end
    error("STATUS.STOPPED never rose");
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  // Reset gets a falling edge after time 0, which the asynchronous resets of
  // the design need, and ends at the second rising edge after its release.
  task automatic start_up();
    tb_if.rst_ni = 1'b1;
    tb_if.evt_ready_i = 1'b0;
    axi.drive_idle();
    #0.5 tb_if.rst_ni = 1'b0;
    fork
      drive();
      mon.run();
    join_none
    repeat (4) @(posedge clk_i);
    #0.5 tb_if.rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);
    running = 1;
  endtask

  // pay_ready_o must be high once the B response of the ENABLE write is in
  task automatic enable();
    macl_sig_model_load();
    if (pay_ready !== 1'b0) error("pay_ready_o high while stopped");
    write_reg(REG_CTRL, 32'h1);
    @(negedge clk_i);
    if (pay_ready !== 1'b1) error("pay_ready_o low after the B response of the ENABLE write");
  endtask

  task automatic test_traffic(int packets);
    int     length;
    longint cycles;
    longint span;

    build_set();
    check_reg(REG_ID, ID_VALUE, "ID");
    for (int c = 0; c < NUM_CLASSES; c++)
      check_reg(REG_CAPACITY0 + 12'(4 * c), Capacity[c], "capacity");
    check_reg(REG_STATUS, 32'h1, "STATUS after reset");
    load_tables();
    readback(4);
    enable();

    // First half with the event port always ready, so that latency is
    // measured on many events, then random backpressure with stall runs,
    // and last a port so slow that intake must stop
    mon.ready_percent = 100;
    first_beat_edge   = -1;
    for (int i = 0; i < packets; i++) begin
      if (i == packets / 2) begin
        while (beat_q.size() >= 64) @(posedge clk_i);
        mon.ready_percent = 60;
        mon.stall_percent = 3;
        mon.stall_max     = 24;
        stall_count       = 1;
      end
      if (i == packets * 3 / 4) begin
        while (beat_q.size() >= 64) @(posedge clk_i);
        mon.ready_percent = 10;
      end
      length = rng.chance(5) ? 0 : int'(rng.range(1, 160));
      send_packet(length, rng.below(length / (i < packets / 2 ? 16 : 4) + 3));
    end
    drain();
    span = last_beat_edge - first_beat_edge + 1;

    check_reg(REG_PACKETS, sb.packets, "PACKETS");
    check_reg(REG_MATCHES, sb.match_count, "MATCHES");
    check_reg(REG_FRAMING, sb.framing, "FRAMING");
    check_reg(REG_ERR_STATUS, {31'h0, sb.sticky_framing}, "ERR_STATUS");
    stop();

    sb.report(test_name);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int lane = 0; lane < int'(BeatBytes); lane++) begin
        $display("[%s] class %0d lane %0d: %0d match events", test_name, c, lane, planted[c][lane]);
        if (planted[c][lane] < PlantTarget)
          error($sformatf(
                "class %0d lane %0d: %0d match events, at least %0d wanted",
                c,
                lane,
                planted[c][lane],
                PlantTarget
                ));
      end
    end
    $display("[%s] %0d beats in %0d cycles, %0d stall cycles under backpressure", test_name,
             beats_accepted, span, stalls);
    $display("[%s] %0d packets with a framing error", test_name, framing_packets);
    if (stalls == 0) error("event backpressure never stopped intake");
    if (sb.latency_checked < 200) error($sformatf("only %0d latencies", sb.latency_checked));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "traffic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = new(64'(seed));
    sb = new();
    mon_rng = new(rng.next64());
    axi_rng = new(rng.next64());
    mon = new(tb_if, mon_rng, sb);
    axi = new(tb_if, axi_rng);
    axi.max_delay = 2;
    next_tag = rng.below(65536);
    if (macl_sig_config(BeatBytes, Class0Capacity, Class1Capacity, Class2Capacity) != 0)
      fail("model configuration refused");
    $display("[%s] seed %0d, %0d bytes per beat, capacities %0d/%0d/%0d", test_name, seed,
             BeatBytes, Class0Capacity, Class1Capacity, Class2Capacity);

    start_up();
    case (test_name)
      "traffic": test_traffic(400);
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
