// ============================================================================
// soak.svh
// Soak test traffic, noise, resets and rounds
// ============================================================================

// -----------------------------------------------------------------------------
// Traffic
// -----------------------------------------------------------------------------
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

// -----------------------------------------------------------------------------
// Register traffic
// -----------------------------------------------------------------------------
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
    $display("[%0t] REGISTER ERROR: read %h under traffic: %0d, expected %0d to %0d", $time, addr,
             data, low, high);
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

// Table, count and seed accesses, each refused outside the stopped state
task automatic soak_guarded_noise();
  bit [31:0] data;
  int        c;

  c = rng.below(NUM_CLASSES);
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
  else if (r < 74 && regs.state == regs.STATE_RUNNING) begin
    soak_guarded_noise();
    soak_refused_running++;
  end else if (r < 79) soak_decode_noise();
  else if (r < 82) begin
    if (rng.chance(50)) soak_race(REG_IRQ_ENABLE, rng.next32(), REG_IRQ_ENABLE);
    else soak_race(REG_STAGE_META, rng.next32(), REG_STAGE_META);
  end else wait_cycles(rng.range(1, 60));
endtask

// -----------------------------------------------------------------------------
// Rounds
// -----------------------------------------------------------------------------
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

// Table, count and seed accesses after ENABLE was cleared, while the packet
// is open or its events wait. BUSY is cleared first, so that the read of
// ERR_STATUS after the refusals shows their own bit.
task automatic soak_stopping_noise();
  soak_stopping_windows++;
  regs.write(REG_ERR_STATUS, 32'h1 << ERR_BUSY);
  for (int i = rng.range(1, 3); i > 0; i--) begin
    soak_guarded_noise();
    soak_refused_stopping++;
  end
  regs.check_reg(REG_ERR_STATUS);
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
  // inside a packet until an access has been refused while stopping
  stop_inside = rng.chance(60) || soak_refused_stopping == 0;
  stop_at = rng.below(packets);
  forever begin
    if (stop_inside && drv.in_packet && drv.q.size() <= stop_at) break;
    if (drv.idle() && !drv.presenting && !drv.in_packet && (stop_inside || sb.outstanding() == 0))
      break;
    soak_running_noise();
  end

  if (stop_inside) begin
    // The event port is held from before the write of ENABLE to the end of
    // the accesses, so that an event still outstanding at the response
    // keeps the matcher from stopping until the port is released.
    mon.hold_low = 1;
    regs.write(REG_CTRL, 32'h0, 4'hF, rng.chance(50));
    drv.check_closed = 1;
    if (drv.in_packet) soak_inside_stops++;
    if (regs.known_stopping()) soak_stopping_noise();
    mon.hold_low = 0;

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
  if (macl_sig_table_count(0) == 0 || macl_sig_table_count(1) == 0 || macl_sig_table_count(2) == 0)
    soak_empty_rounds++;
  enable_matcher();
  if (rng.chance(30)) begin
    soak_guarded_noise();
    soak_refused_running++;
  end
  soak_traffic_and_stop();
endtask

// -----------------------------------------------------------------------------
// Resets
// -----------------------------------------------------------------------------
task automatic soak_wait_until_traffic(longint limit);
  while (!(sb.outstanding() > 0 && !drv.idle()) && longint'(tb_if.cycle) < limit) @(posedge clk_i);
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
  // a reset that cut the accesses while stopping leaves the port held
  mon.hold_low = 0;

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

// -----------------------------------------------------------------------------
// Test
// -----------------------------------------------------------------------------
task automatic test_soak(bit with_resets);
  longint budget;

  if (!$value$plusargs("SOAK_CYCLES=%d", budget)) budget = 90000;
  soak_oversize_left = 2;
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
      "[%s] %0d bounded counter reads, %0d table reads, %0d accesses refused while running, %0d while stopping in %0d stops, %0d reads racing a write, irq_o checked in %0d cycles (%0d high)",
      test_name, soak_bounded_reads, soak_readbacks, soak_refused_running, soak_refused_stopping,
      soak_stopping_windows, soak_races, soak_irq_checks, soak_irq_high);
  $display(
      "[%s] %0d count writes refused for bits above 11, %0d runs with every count 0 after a reset",
      test_name, soak_high_counts, soak_unloaded_runs);

  // enough of every kind of stimulus to make the run count
  check(soak_rounds >= 2, "fewer than two rounds");
  check(soak_matches_total >= 200, "fewer than 200 matches");
  check(soak_framing_total >= 5, "fewer than five framing errors");
  check(soak_bounded_reads >= 20, "fewer than 20 counter reads under traffic");
  check(soak_refused_stopping > 0, "no access refused while stopping");
  check(soak_irq_checks >= 2000 && soak_irq_high >= 100, "irq_o too rarely checked");
  check(soak_plan_count[PLAN_NEW] + soak_plan_count[PLAN_REBUILD] >= 3, "too few reloads");
  if (with_resets) check(soak_resets >= 2, "fewer than two resets");
endtask
