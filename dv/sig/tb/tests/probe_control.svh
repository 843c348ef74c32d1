// ============================================================================
// probe_control.svh
// ENABLE, CTRL race and strobe probes
// ============================================================================

// -----------------------------------------------------------------------------
// ENABLE set and cleared in adjacent writes
// -----------------------------------------------------------------------------
// Packets wait at the closed port. The packet whose first beat is taken
// between the two B responses must be accepted whole, and no packet may
// start after the clear.
task automatic test_probe_enable_pulse();
  longint started;
  int     pulses_inside;

  pulses_inside = 0;
  probe_build(24, 24, 24);
  probe_load(0, 0);
  macl_sig_model_load();
  drv.check_closed = 1;
  for (int trial = 0; trial < 16; trial++) begin
    mon.ready_percent = (trial % 4 == 3) ? 20 : 100;
    for (int i = 0; i < 3; i++) send(random_packet(16, 240, 3, 1));
    wait_cycles(8);
    check(drv.presenting && !drv.in_packet, "no beat waiting at the closed port");
    started = drv.packets_started;
    if (trial % 4 == 2) mon.hold_low = 1;

    // the pulse
    drv.check_closed = 0;
    regs.write(REG_CTRL, 32'h1, 4'hF, 1);
    repeat (trial % 6) @(posedge clk_i);
    regs.write(REG_CTRL, 32'h0, 4'hF, 1);
    drv.check_closed = 1;
    check(drv.packets_started > started, $sformatf(
          "pulse %0d: no packet started while ENABLE was set", trial));
    if (drv.in_packet) pulses_inside++;
    started = drv.packets_started;

    // the started packet is finished and the port then stays closed
    if (trial % 4 == 2) begin
      while (drv.in_packet) @(posedge clk_i);
      wait_cycles(40);
      check(sb.outstanding() > 0, "no event held at the port");
      probe_read_exact(REG_STATUS, RESP_OKAY, 32'h0, "events held after the pulse");
      probe_read_exact(count_addr(0), RESP_SLVERR, 32'h0, "events held after the pulse");
      mon.hold_low = 0;
    end
    regs.stop();
    check(drv.packets_started == started, "a packet started after ENABLE was cleared");
    regs.check_reg(count_addr(0));
  end
  $display("[%s] %0d of 16 pulses ended inside a packet", test_name, pulses_inside);
  check(pulses_inside >= 8, "too few pulses ended inside a packet");
  regs.check_reg(REG_ERR_STATUS);
  regs.write(REG_ERR_STATUS, 32'h4);

  // cleared and set again inside a long packet, which must not be cut
  drv.check_closed = 0;
  regs.write(REG_CTRL, 32'h1, 4'hF, 1);
  drain();
  for (int trial = 0; trial < 6; trial++) begin
    send(random_packet(2000, 3000, 30, 5));
    random_traffic(4, 1, 200);
    while (!(drv.in_packet && drv.beat > 20)) @(posedge clk_i);
    regs.write(REG_CTRL, 32'h0, 4'hF, 1);
    if (trial % 2 == 1) begin
      probe_read_exact(REG_STATUS, RESP_OKAY, 32'h0, "inside a packet with ENABLE clear");
      probe_read_exact(count_addr(1), RESP_SLVERR, 32'h0, "inside a packet with ENABLE clear");
    end
    check(drv.in_packet, "the long packet ended before ENABLE was set again");
    regs.write(REG_CTRL, 32'h1, 4'hF, 1);
    drain();
  end
  regs.check_reg(REG_ERR_STATUS);
  check_counters();
endtask

// -----------------------------------------------------------------------------
// A CTRL write meeting a read
// -----------------------------------------------------------------------------
// The write and the read are offered on their own channels at chosen cycles.
// Where the write's address and data were both taken no later than the read,
// the write is served first and the read sees its effect. Where the read was
// taken between the write's two channels, the read is served first.
task automatic probe_race(bit [31:0] ctrl_value, bit [11:0] read_addr, int aw_at, int w_at,
                          int ar_at, output longint aw_edge, output longint w_edge,
                          output longint ar_edge, output longint b_edge, output longint r_edge,
                          output bit [1:0] b_resp, output bit [1:0] r_resp,
                          output bit [31:0] r_data);
  bit     [31:0] unused_data;
  bit     [ 1:0] unused_resp;
  bit     [ 9:0] trace       [PROBE_TRACE];
  longint        first;

  // a ready driven in the edge that ended the previous access would race
  // the master's own release of it
  @(posedge clk_i);
  first = longint'(tb_if.cycle) + 1;
  fork
    for (int i = 0; i < PROBE_TRACE; i++) begin
      @(negedge clk_i);
      trace[i] = probe_axi_pins();
      @(posedge clk_i);
    end
    begin
      repeat (aw_at) @(posedge clk_i);
      tb_if.s_axi_awvalid_i <= 1'b1;
      tb_if.s_axi_awaddr_i  <= REG_CTRL;
      axi.handshake("AW", REG_CTRL, aw_edge, unused_data, unused_resp);
      tb_if.s_axi_awvalid_i <= 1'b0;
    end
    begin
      repeat (w_at) @(posedge clk_i);
      tb_if.s_axi_wvalid_i <= 1'b1;
      tb_if.s_axi_wdata_i  <= ctrl_value;
      tb_if.s_axi_wstrb_i  <= 4'hF;
      axi.handshake("W", REG_CTRL, w_edge, unused_data, unused_resp);
      tb_if.s_axi_wvalid_i <= 1'b0;
    end
    begin
      repeat (ar_at) @(posedge clk_i);
      tb_if.s_axi_arvalid_i <= 1'b1;
      tb_if.s_axi_araddr_i  <= read_addr;
      axi.handshake("AR", read_addr, ar_edge, unused_data, unused_resp);
      tb_if.s_axi_arvalid_i <= 1'b0;
    end
    begin
      tb_if.s_axi_bready_i <= 1'b1;
      axi.handshake("B", REG_CTRL, b_edge, unused_data, b_resp);
      tb_if.s_axi_bready_i <= 1'b0;
    end
    begin
      tb_if.s_axi_rready_i <= 1'b1;
      axi.handshake("R", read_addr, r_edge, r_data, r_resp);
      tb_if.s_axi_rready_i <= 1'b0;
    end
  join
  if (b_edge > first + PROBE_TRACE / 2 || r_edge > first + PROBE_TRACE / 2) begin
    $display("[%s] AXI channels from edge %0d (valid and ready of AW W AR B R):", test_name, first);
    foreach (trace[i]) probe_axi_print(first + i, trace[i]);
  end
endtask

// Value of a read served before (old) or after (new) the CTRL write
function automatic bit [32:0] probe_race_value(bit [11:0] addr, bit enable_after, bit write_first,
                                               int unsigned count);
  bit enabled;

  enabled = write_first ? enable_after : !enable_after;
  case (addr)
    REG_CTRL:   return {1'b0, 31'h0, enabled};
    REG_STATUS: return {1'b0, 31'h0, !enabled};
    // a guarded read: bit 32 marks SLVERR
    default:    return enabled ? {1'b1, 32'h0} : {1'b0, count};
  endcase
endfunction

task automatic test_probe_enable_race();
  int offsets[12][3] = '{
      '{0, 0, 1},
      '{0, 0, 2},
      '{1, 1, 0},
      '{0, 4, 1},
      '{4, 0, 1},
      '{0, 6, 2},
      '{6, 0, 3},
      '{2, 2, 0},
      '{0, 1, 0},
      '{0, 3, 3},
      '{3, 0, 3},
      '{0, 0, 0}
  };
  bit [11:0] targets[3] = '{REG_CTRL, REG_STATUS, REG_COUNT0};
  longint aw_edge;
  longint w_edge;
  longint ar_edge;
  longint b_edge;
  longint r_edge;
  longint both;
  bit [1:0] b_resp;
  bit [1:0] r_resp;
  bit [31:0] r_data;
  bit [32:0] got;
  bit [32:0] expected;
  bit enable_after;
  bit write_first;
  bit decided;
  int write_firsts;
  int read_firsts;
  int open_cases;

  write_firsts = 0;
  read_firsts  = 0;
  open_cases   = 0;
  fork
    probe_axi_watch();
  join_none
  probe_build(16, 16, 16);
  probe_load(0, 0);
  macl_sig_model_load();
  drv.check_closed = 0;
  for (int trial = 0; trial < 72; trial++) begin
    enable_after = trial % 2 == 0;
    if (enable_after) begin
      check(regs.state == regs.STATE_STOPPED, "race trial started while not stopped");
    end else begin
      regs.write(REG_CTRL, 32'h1);
      wait_cycles(4);
    end
    probe_race(enable_after, targets[(trial/2)%3], offsets[(trial/6)%12][0],
               offsets[(trial/6)%12][1], offsets[(trial/6)%12][2], aw_edge, w_edge, ar_edge, b_edge,
               r_edge, b_resp, r_resp, r_data);
    check(b_resp == RESP_OKAY, "CTRL write refused");
    regs.apply_write(REG_CTRL, enable_after, 4'hF);
    got = {r_resp == RESP_SLVERR, r_data};
    both = aw_edge > w_edge ? aw_edge : w_edge;

    // order of service
    decided = 1;
    if (both <= ar_edge) begin
      write_first = 1;
      write_firsts++;
      if (b_edge >= r_edge)
        probe_rule_error($sformatf(
                         "trial %0d: write taken at %0d, read at %0d, but R at %0d ahead of B at %0d",
                         trial,
                         both,
                         ar_edge,
                         r_edge,
                         b_edge
                         ));
    end else if ((aw_edge < ar_edge) != (w_edge < ar_edge)) begin
      write_first = 0;
      read_firsts++;
      if (r_edge >= b_edge)
        probe_rule_error($sformatf(
                         "trial %0d: read taken at %0d between AW at %0d and W at %0d, but B at %0d ahead of R at %0d",
                         trial,
                         ar_edge,
                         aw_edge,
                         w_edge,
                         b_edge,
                         r_edge
                         ));
    end else begin
      write_first = b_edge < r_edge;
      decided = 0;
      open_cases++;
    end

    // the read's outcome, where the specification fixes it
    expected =
        probe_race_value(targets[(trial/2)%3], enable_after, write_first, macl_sig_table_count(0));
    if (!enable_after && write_first && targets[(trial/2)%3] != REG_CTRL) begin
      // STOPPED rises at a cycle of the design's choice after the clear
    end else if (decided && got !== expected) begin
      probe_rule_error($sformatf(
                       "trial %0d: read %h served %s the CTRL write of %0d gave %h resp %0d, expected %h (AW %0d W %0d AR %0d B %0d R %0d)",
                       trial,
                       targets[(trial/2)%3],
                       write_first ? "after" : "before",
                       enable_after,
                       r_data,
                       r_resp,
                       expected[31:0],
                       aw_edge,
                       w_edge,
                       ar_edge,
                       b_edge,
                       r_edge
                       ));
    end
    if (r_resp == RESP_SLVERR) begin
      regs.refused++;
      regs.err_status[ERR_BUSY] = 1'b1;
    end
    if (enable_after) begin
      regs.write(REG_COUNT0, 32'h1, 4'hF, 1);
      regs.stop();
    end else begin
      regs.stop();
      regs.check_reg(REG_COUNT0);
    end
  end
  $display("[%s] %0d races served write first, %0d read first, %0d without a fixed order",
           test_name, write_firsts, read_firsts, open_cases);
  check(write_firsts >= 12 && read_firsts >= 12, "too few races of each order");
  regs.check_reg(REG_ERR_STATUS);
  regs.write(REG_ERR_STATUS, 32'h7F);
  enable_matcher();
  random_traffic(20, 1, 200);
  drain();
endtask

// -----------------------------------------------------------------------------
// Strobes on counts, seeds and staging
// -----------------------------------------------------------------------------
// Seeds, counts and the class 0 tables are written byte by byte with random
// data in the lanes that are not strobed. The lookups must then use exactly
// the merged words, which traffic against the model shows.
task automatic test_probe_count_strobes();
  bit [31:0] data;

  probe_build(40, 200, 30);
  probe_load(1, 0);

  // count writes refused for a lane that is strobed, accepted for one that is not
  for (int c = 0; c < NUM_CLASSES; c++) begin
    data = rng.next32();
    data[23:16] = 8'(rng.range(1, 255));
    regs.write(count_addr(c), data, 4'h4);
    data = rng.next32();
    data[31:24] = 8'(rng.range(1, 255));
    regs.write(count_addr(c), data, 4'h8);
    data = rng.next32();
    data[15:8] = 8'h0F;
    regs.write(count_addr(c), data, 4'h2);
    data = 32'hFFFF_FFFF;
    regs.write(count_addr(c), data, 4'h0);
    data = rng.next32();
    data[31:16] = 16'h0;
    regs.write(count_addr(c), data, 4'hC);
    data = (rng.next32() & 32'hFFFF_0000) | 32'(macl_sig_table_count(c));
    regs.write(count_addr(c), data, 4'h3);
    regs.check_reg(count_addr(c));
    regs.check_reg(seed_addr(c, 0));
    regs.check_reg(seed_addr(c, 1));
  end
  regs.check_reg(REG_ERR_STATUS);
  check(regs.err_status[ERR_COUNT_RANGE], "no count write refused for its range");
  regs.write(REG_ERR_STATUS, 32'h10);
  for (int i = 0; i < 6; i++) regs.read_entry(0, rng.below(macl_sig_table_count(0)));
  regs.read_pilot(0, rng.below(CAPACITY[0] / 4));

  enable_matcher();
  mon.ready_percent = 90;
  random_traffic(120, 16, 300);
  drain();
  check(sb.match_count > 200, $sformatf("only %0d matches", sb.match_count));
  check_counters();
endtask
