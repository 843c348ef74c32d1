// ============================================================================
// reset.svh
// Matcher tests of reset values and reset under traffic
// ============================================================================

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

// Reset in mid-traffic, three times
task automatic test_reset_traffic();
  int unsigned open_resets;
  realtime     delay;

  load_random_full();
  open_resets = 0;
  for (int round = 0; round < 3; round++) begin
    mon.ready_percent = (round == 1) ? 30 : 90;
    random_traffic(200, 1, 300);
    wait_cycles(rng.range(1500, 5000));
    check(!drv.idle() || drv.presenting, "traffic ended prior the reset");

    // The packet state is sampled at the instant the reset is asserted, after
    // the driver has seen the beat taken at that edge. Rounds 0 and 2 wait for
    // an open packet, round 1 resets wherever the traffic stands.
    delay = rng.range(1, 4);
    @(posedge clk_i);
    #(delay);
    for (int n = 0; round != 1 && n < 1000 && !drv.in_packet; n++) begin
      @(posedge clk_i);
      #(delay);
    end
    if (drv.in_packet) open_resets++;
    $display("[%s] reset with %0d events outstanding and %0d packets waiting, %s", test_name,
             sb.outstanding(), drv.q.size(), drv.in_packet ? "inside a packet" : "between packets");
    apply_reset(rng.range(1, 6), 0);

    drv.check_closed = 1;
    check_reset_values();
    reload_after_reset();
  end
  $display("[%s] %0d of 3 resets inside a packet", test_name, open_resets);
  check(open_resets >= 2, "fewer than 2 resets inside a packet");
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
          $display("[%0t] RESET ERROR: write accepted at edges %0d/%0d, ready rises at %0d", $time,
                   axi.aw_edge, axi.w_edge, leave + 2);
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
  check(sb.match_count == 0, "matches with every count 0");
  stop_matcher();
  load_random_full();
  random_traffic(100, 1, 300);
  drain();
endtask
