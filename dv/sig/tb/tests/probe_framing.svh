// ============================================================================
// probe_framing.svh
// Framing and event port probes
// ============================================================================

// -----------------------------------------------------------------------------
// Framing errors of every kind
// -----------------------------------------------------------------------------
function automatic logic [BEAT_BYTES-1:0] probe_bad_last_keep();
  logic [BEAT_BYTES-1:0] keep;

  case (rng.below(
      3
  ))
    // a gap above byte 0
    0: do keep = BEAT_BYTES'(rng.next32()) | 1'b1; while (contiguous(keep));
    // a run that does not start at byte 0
    1: begin
      keep = BEAT_BYTES'((1 << rng.range(1, BEAT_BYTES)) - 1);
      keep = keep << rng.range(1, BEAT_BYTES - 1);
      if (keep == '0) keep = 8'h80;
    end
    default: do keep = BEAT_BYTES'(rng.next32()); while (contiguous(keep));
  endcase
  return keep;
endfunction

function automatic logic [BEAT_BYTES-1:0] probe_bad_keep(int kind);
  logic [BEAT_BYTES-1:0] keep;

  case (kind)
    0: keep = '0;
    1: begin
      keep = '1;
      keep[rng.below(BEAT_BYTES)] = 1'b0;
    end
    default: do keep = BEAT_BYTES'(rng.next32()); while (keep == '1);
  endcase
  return keep;
endfunction

task automatic test_probe_framing_kinds();
  byte unsigned   bytes [$];
  probe_plant_t   plants[$];
  macl_sig_packet p;
  int             beats;
  int             kind;
  int             fault;
  int             last;

  probe_build(40, 40, 40);
  probe_load();
  regs.write(REG_IRQ_ENABLE, 32'h1);
  fork
    probe_rule_monitor();
  join_none
  mon.ready_percent = 80;
  for (int i = 0; i < 180; i++) begin
    kind  = i % 9;
    beats = (kind == 8) ? 1 : rng.range(3, 9);
    last  = beats - 1;
    fill_random(bytes, beats * BEAT_BYTES, 0);
    plants.delete();
    probe_plant(bytes, plants, 0, bytes.size(), 6);
    p = make_packet(bytes);
    fault = rng.below(last > 0 ? last : 1);
    case (kind)
      // contiguous last keeps, no error
      0: p.keep[last] = BEAT_BYTES'((1 << rng.below(BEAT_BYTES + 1)) - 1);
      1: p.keep[fault] = probe_bad_keep(0);
      2: p.keep[fault] = probe_bad_keep(1);
      3: p.keep[fault] = probe_bad_keep(2);
      4, 5: p.keep[last] = probe_bad_last_keep();
      6: begin
        p.keep[fault] = probe_bad_keep(rng.below(3));
        p.keep[last]  = probe_bad_last_keep();
      end
      // an error beat followed by an empty last beat
      7: begin
        p.keep[fault] = probe_bad_keep(rng.below(3));
        p.keep[last]  = '0;
      end
      default: p.keep[0] = probe_bad_last_keep();
    endcase
    probe_expect(p, plants);
  end
  drain();
  probe_rule_report();
  check(sb.framing >= 140, $sformatf("only %0d framing end events", sb.framing));
  check_counters();
  check_irq("after the framing kinds");
endtask

// -----------------------------------------------------------------------------
// Framing errors in packets near and past the length limit
// -----------------------------------------------------------------------------
// Each case gives the byte count of the beats, the beat that carries a keep
// error (-1 for none) with its keep, and the keep of the last beat.
task automatic probe_long_case(int bytes_total, int fault_beat, logic [BEAT_BYTES-1:0] fault_keep,
                               logic [BEAT_BYTES-1:0] last_keep);
  byte unsigned   bytes [$];
  probe_plant_t   plants[$];
  macl_sig_packet p;
  int             c;
  int             index;

  fill_random(bytes, bytes_total, 0);
  plants.delete();
  probe_plant(bytes, plants, 0, 65400, 4000);
  probe_plant(bytes, plants, 65440, bytes.size(), 3);
  p = make_packet(bytes);
  if (fault_beat >= 0) p.keep[fault_beat] = fault_keep;
  p.keep[p.beats()-1] = last_keep;
  probe_expect(p, plants);
  fill_random(bytes, rng.range(1, 60), 0);
  plants.delete();
  probe_plant(bytes, plants, 0, bytes.size(), 4);
  probe_expect(make_packet(bytes), plants);
endtask

task automatic test_probe_framing_long();
  int unsigned framing_before;
  int unsigned oversize_before;

  probe_build(60, 60, 60);
  probe_load();
  fork
    probe_rule_monitor();
  join_none
  mon.ready_percent = 90;

  // a last beat whose highest keep bit reaches byte 65,535 or 65,534
  probe_long_case(65536, -1, '1, 8'h80);
  probe_long_case(65536, -1, '1, 8'h40);
  probe_long_case(65536, -1, '1, 8'hC1);
  probe_long_case(65536, -1, '1, 8'hFF);
  // an error beat past the limit and in the first beat
  probe_long_case(70000, 66000 / BEAT_BYTES, 8'hFB, '1);
  probe_long_case(66000, 0, 8'h7F, '1);
  // an empty error beat below the limit, and empty last beats on either side
  probe_long_case(65536, 65520 / BEAT_BYTES, 8'h00, '1);
  probe_long_case(65544, -1, '1, 8'h00);
  probe_long_case(65536, -1, '1, 8'h00);
  drain();
  probe_rule_report();
  check(sb.framing == 6, $sformatf("%0d framing end events, expected 6", sb.framing));
  check(sb.oversize == 7, $sformatf("%0d oversize end events, expected 7", sb.oversize));
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Event port held low
// -----------------------------------------------------------------------------
// A record stays in the FIFO until its last event is presented, and the
// event waiting at the port is held outside it. Once the port has been held
// low long enough for every beat in flight to land, the FIFO must hold
// exactly its 32 records and the payload port must be closed.
function automatic int probe_records_held();
  longint last;
  int     n;

  last = -1;
  n = 0;
  foreach (sb.exp_q[i]) begin
    if (sb.exp_q[i].beat_serial != last) n++;
    last = sb.exp_q[i].beat_serial;
  end
  if (tb_if.evt_valid_o === 1'b1 && sb.exp_q.size() > 0 &&
      (sb.exp_q.size() == 1 || sb.exp_q[1].beat_serial != sb.exp_q[0].beat_serial))
    n--;
  return n;
endfunction

// Beats without events pass while credits are free, so the check waits until
// pay_ready_o has stayed low for longer than a beat takes to land
task automatic probe_hold_check(string what);
  int low;

  low = 0;
  for (int i = 0; i < 20000 && low < 2 * SPEC_LATENCY; i++) begin
    @(negedge clk_i);
    low = (tb_if.pay_ready_o === 1'b0) ? low + 1 : 0;
    @(posedge clk_i);
  end
  if (probe_records_held() != SPEC_RECORD_DEPTH || tb_if.pay_ready_o !== 1'b0 ||
      tb_if.pay_valid_i !== 1'b1) begin
    port_errors++;
    $display(
        "[%0t] CREDIT ERROR: %s: %0d records held with the event port low, expected %0d, pay_ready_o %b pay_valid_i %b",
        $time, what, probe_records_held(), SPEC_RECORD_DEPTH, tb_if.pay_ready_o, tb_if.pay_valid_i);
  end
  $display("[%s] %s: %0d records held, %0d events waiting", test_name, what, probe_records_held(),
           sb.outstanding());
endtask

task automatic test_probe_record_hold();
  byte unsigned s              [$];
  byte unsigned bytes          [$];
  longint       accepted_prior;
  int           added;

  macl_sig_set_clear();
  for (int i = 0; i < 4; i++) s.push_back(8'h61);
  add_signature(s, 16'hA000);
  for (int c = 0; c < NUM_CLASSES; c++) begin
    added = macl_sig_set_generate(KIND_RANDOM, c, 20, 64'(seed) * 1000 + 70 + c);
    check(added == 20, "set not generated");
  end
  build_tables();
  probe_load();
  drv.outer_gap_max = 0;
  drv.inner_idle_percent = 0;

  // one-beat packets from an empty pipeline
  mon.hold_low = 1;
  wait_cycles(20);
  accepted_prior = drv.beats_accepted;
  for (int i = 0; i < 48; i++) begin
    fill_random(bytes, rng.range(1, BEAT_BYTES - 1), 0);
    send(make_packet(bytes));
  end
  probe_hold_check("one-beat packets");
  check(drv.beats_accepted - accepted_prior == SPEC_RECORD_DEPTH + 1, $sformatf(
        "%0d one-beat packets taken with the event port low", drv.beats_accepted - accepted_prior));
  wait_cycles(rng.range(500, 3000));
  mon.hold_low = 0;
  drain();

  // a packet with events in every beat, held in mid-packet
  mon.hold_low = 1;
  wait_cycles(20);
  accepted_prior = drv.beats_accepted;
  send(run_packet(BEAT_BYTES * 120));
  probe_hold_check("every beat with events");
  check(drv.beats_accepted - accepted_prior == SPEC_RECORD_DEPTH && drv.in_packet, $sformatf(
        "%0d beats of a long packet taken with the event port low",
        drv.beats_accepted - accepted_prior
        ));
  wait_cycles(rng.range(2000, 5000));
  mon.hold_low = 0;
  drain();

  // beats with and without events, and a hold that starts in mid-traffic
  for (int round = 0; round < 4; round++) begin
    for (int i = 0; i < 10; i++) send(random_packet(600, 1200, 20, 4));
    wait_cycles(rng.range(0, 150));
    mon.hold_low = 1;
    probe_hold_check($sformatf("hold %0d in mid-traffic", round));
    wait_cycles(rng.range(100, 3000));
    mon.hold_low = 0;
    drain();
  end
  check_counters();
endtask
