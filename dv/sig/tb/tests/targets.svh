// ============================================================================
// targets.svh
// Matcher tests of the latency and throughput targets
// ============================================================================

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

// Packet of 4-byte class 0 signatures back to back from its start
function automatic macl_sig_packet dense_packet(int length, int hits);
  byte unsigned bytes[$];

  fill_random(bytes, length, 0);
  for (int k = 0; k < hits; k++) embed(bytes, 0, find_length(0, 4), 4 * k + 3);
  return make_packet(bytes);
endfunction

// Runs whose events exceed their beats by exactly the slack: five two-beat
// packets of four matches and a one-beat packet of one, each run after a
// packet without a match long enough to empty the record FIFO
task automatic slack_runs(int runs);
  for (int r = 0; r < runs; r++) begin
    send(random_packet(160, 160, 0, 0));
    for (int i = 0; i < 5; i++) send(dense_packet(2 * BEAT_BYTES, 4));
    send(dense_packet(BEAT_BYTES, 1));
  end
  send(random_packet(160, 160, 0, 0));
endtask

// One beat per cycle within the throughput bound at full capacity (finding 2)
task automatic test_throughput();
  load_random_full();
  check(find_length(0, 4) >= 0, "no class 0 signature of 4 bytes");
  mon.ready_percent = 100;
  wait_cycles(5);
  for (int i = 0; i < 300; i++) send(random_packet(8, 600, rng.range(0, 6), 2));
  for (int i = 0; i < 200; i++) send(random_packet(1, 24, rng.range(0, 1), 0));
  slack_runs(20);
  measured_run("throughput", 1, 1, SPEC_SLACK);
endtask

// The review's case: three-beat packets with two matches in the first beat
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
