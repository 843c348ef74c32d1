// ============================================================================
// framing.svh
// Matcher tests of framing, oversize and table limits
// ============================================================================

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
      check(macl_sig_set_generate(KIND_RANDOM, c, sizes[round][c], 64'(seed) * 1000 + 10 * round + c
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

// -----------------------------------------------------------------------------
// Tables that hold no built set
// -----------------------------------------------------------------------------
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
  $display("[%s] round %0d: random tables with counts %0d, %0d, %0d", test_name, round, n[0], n[1],
           n[2]);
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
      sb.latency_checked >= 500 && sb.latency_min == SPEC_LATENCY && sb.latency_max == SPEC_LATENCY,
      "latency not fixed");
endtask
