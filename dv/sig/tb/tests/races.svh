// ============================================================================
// races.svh
// Matcher tests of register accesses racing state changes
// ============================================================================

// -----------------------------------------------------------------------------
// Rise of STATUS.STOPPED
// -----------------------------------------------------------------------------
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
    $display("[%s] ERR_STATUS read taken %0d edges after the handshake: FRAMING %0b", test_name, k,
             value);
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

// -----------------------------------------------------------------------------
// Write channels apart (finding 4)
// -----------------------------------------------------------------------------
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

// -----------------------------------------------------------------------------
// FRAMING set and cleared in one cycle (finding 5)
// -----------------------------------------------------------------------------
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
  if (irq_fall_edge != fall) fell = $sformatf("fell %0d edges after it", irq_fall_edge - handover);
  if (irq_rise_edge != rise) rose = $sformatf("rose %0d edges after it", irq_rise_edge - handover);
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
      $display("[%0t] IRQ ERROR: FRAMING after its clear: irq_o rose at %0d, expected %0d", $time,
               irq_rise_edge, handover + 2);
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
