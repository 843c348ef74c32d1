// ============================================================================
// traffic.svh
// Matcher tests of random and structured traffic
// ============================================================================

// Random sets at capacity, random traffic, light backpressure
task automatic test_random_full();
  load_random_full(1);
  mon.ready_percent = 85;
  drv.inner_idle_percent = 10;
  drv.outer_gap_max = 3;
  random_traffic(300, 1, 400);
  drain();
  stop_matcher();
  readback_sample(16);
endtask

// Structured sets at capacity in every class (design review, finding 1)
task automatic test_structured(int kind);
  int alphabet;
  int length;

  generate_full(kind, 64'(seed) * 1000);
  build_tables();
  load_tables();
  alphabet = (kind == KIND_ASCII) ? 1 : (kind == KIND_PREFIX) ? 3 : 0;
  mon.ready_percent = 90;
  drv.inner_idle_percent = 5;
  for (int i = 0; i < 250; i++) begin
    length = rng.range(4, 300);
    send(random_packet(
         length,
         length,
         rng.below(
             length / 10 + 3
         ),
         rng.below(
             length / 10 + 3
         ),
         (kind == KIND_ASCII && rng.chance(
             50)) ? 1 : (i % 2 ? alphabet : 0)
         ));
  end
  drain();
  stop_matcher();
  readback_sample(8);
endtask

// Signatures of every length ending in every byte lane, spanning beats
task automatic test_lanes();
  byte unsigned bytes [$];
  int           index;
  int           e;

  load_random_full();
  mon.ready_percent = 90;
  for (int c = 0; c < NUM_CLASSES; c++) begin
    for (int length = MIN_LEN[c]; length <= MAX_LEN[c]; length++) begin
      index = find_length(c, length);
      if (index < 0) continue;
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        e = BEAT_BYTES * rng.range((length - 1) / BEAT_BYTES + 1, (length - 1) / BEAT_BYTES + 5) +
            lane;
        fill_random(bytes, e + 1 + rng.below(20), 0);
        embed(bytes, c, index, e);
        send(make_packet(bytes, rng.chance(30)));
      end
    end
  end
  drain();
  check(sb.match_count >= 200, $sformatf("only %0d match_count", sb.match_count));
endtask

// Matches at the first possible offset and at the last byte
task automatic test_edges();
  byte unsigned bytes  [$];
  int           index;
  int           length;

  load_random_full();
  for (int c = 0; c < NUM_CLASSES; c++) begin
    for (length = MIN_LEN[c]; length <= MAX_LEN[c]; length++) begin
      index = find_length(c, length);
      if (index < 0) continue;
      // whole packet, then at the start, then at the end
      fill_random(bytes, length, 0);
      embed(bytes, c, index, length - 1);
      send(make_packet(bytes, rng.chance(50)));
      fill_random(bytes, length + rng.range(1, 40), 0);
      embed(bytes, c, index, length - 1);
      send(make_packet(bytes, rng.chance(50)));
      fill_random(bytes, length + rng.range(1, 40), 0);
      embed(bytes, c, index, bytes.size() - 1);
      send(make_packet(bytes, rng.chance(50)));
      // one byte short at the start
      fill_random(bytes, length - 1, 0);
      for (int p = 1; p < length; p++) bytes[p-1] = sig_data[c][index][p];
      send(make_packet(bytes));
    end
  end
  drain();
  check(sb.match_count >= 3 * 29, $sformatf("only %0d match_count", sb.match_count));
endtask

// Class-0 and class-1 signatures that are suffixes of class-2 ones
task automatic test_suffix();
  byte unsigned long_sig [ $];
  byte unsigned tail     [ $];
  byte unsigned bytes    [ $];
  byte unsigned keep_long[16] [$];
  int           length;

  macl_sig_set_clear();
  for (int k = 0; k < 16; k++) begin
    fill_random(long_sig, rng.range(16, 32), 0);
    add_signature(long_sig, 16'hC200 + k);
    keep_long[k] = long_sig;
    tail = long_sig[long_sig.size()-rng.range(4, 7):$];
    add_signature(tail, 16'hC000 + k);
    if (k % 2 == 0) begin
      tail = long_sig[long_sig.size()-rng.range(8, 15):$];
      add_signature(tail, 16'hC100 + k);
    end
  end
  fill_classes(KIND_RANDOM, 64'(seed) * 1000);
  build_tables();
  load_tables();
  mon.ready_percent = 80;
  for (int i = 0; i < 200; i++) begin
    length = rng.range(32, 200);
    fill_random(bytes, length, 0);
    long_sig = keep_long[rng.below(16)];
    for (int p = 0; p < long_sig.size(); p++) bytes[length-long_sig.size()+p] = long_sig[p];
    if (rng.chance(50)) begin
      length = rng.range(long_sig.size() - 1, bytes.size() - 1);
      for (int p = 0; p < long_sig.size(); p++) bytes[length-long_sig.size()+1+p] = long_sig[p];
    end
    send(make_packet(bytes, rng.chance(25)));
  end
  drain();
  check(sb.match_count >= 400, $sformatf("only %0d match_count", sb.match_count));
endtask

// Near misses: one byte changed inside or outside the key
task automatic test_near_miss();
  byte unsigned bytes  [$];
  int           c;
  int           index;
  int           length;
  int           e;
  int           flip;
  int           key;

  load_random_full();
  mon.ready_percent = 90;
  for (int i = 0; i < 400; i++) begin
    c = rng.below(NUM_CLASSES);
    index = rng.below(sig_count[c]);
    length = sig_len[c][index];
    key = (c == 0) ? 4 : (c == 1) ? 8 : 16;
    flip = (length > key && rng.chance(60)) ? rng.range(key, length - 1) : rng.below(length);
    fill_random(bytes, length + rng.below(60), 0);
    e = rng.range(length - 1, bytes.size() - 1);
    embed(bytes, c, index, e, flip);
    if (rng.chance(30)) begin
      // the exact signature elsewhere in the packet
      fill_random(bytes, bytes.size() + length, 0);
      embed(bytes, c, index, e, flip);
      embed(bytes, c, index, bytes.size() - 1);
    end
    send(make_packet(bytes, rng.chance(25)));
  end
  drain();
endtask

// A signature in every class matching at every offset, with backpressure
task automatic test_every_offset();
  add_run_set();
  mon.ready_percent = 70;
  drv.inner_idle_percent = 10;
  for (int i = 0; i < 40; i++) send(run_packet(rng.range(1, 200)));
  send(run_packet(1000));
  drain();
  mon.ready_percent = 100;
  for (int i = 0; i < 20; i++) send(run_packet(rng.range(1, 200)));
  random_traffic(20, 1, 100, 2);
  drain();
endtask

// Back-to-back packets where a signature would span the boundary
task automatic test_boundary();
  byte unsigned head   [$];
  byte unsigned tail   [$];
  int           c;
  int           index;
  int           length;
  int           split;

  load_random_full();
  drv.outer_gap_max = 0;
  for (int i = 0; i < 200; i++) begin
    c = rng.below(NUM_CLASSES);
    index = rng.below(sig_count[c]);
    length = sig_len[c][index];
    split = rng.range(1, length - 1);
    fill_random(head, rng.below(24), 0);
    for (int p = 0; p < split; p++) head.push_back(sig_data[c][index][p]);
    tail.delete();
    for (int p = split; p < length; p++) tail.push_back(sig_data[c][index][p]);
    for (int p = rng.below(24); p > 0; p--) tail.push_back(8'(rng.next32()));
    send(make_packet(head, rng.chance(30)));
    send(make_packet(tail, rng.chance(30)));
    if (i % 4 == 0) send(make_packet({head, tail}));
  end
  drain();
  check(sb.match_count >= 50, $sformatf("only %0d match_count", sb.match_count));
endtask

// Empty, one-byte and short packets
task automatic test_short_packets();
  byte unsigned bytes [$];
  int           c;
  int           index;

  load_random_full();
  mon.ready_percent = 80;
  for (int i = 0; i < 1500; i++) begin
    case (rng.below(
        6
    ))
      0: bytes.delete();
      1: fill_random(bytes, 1, 0);
      2: fill_random(bytes, rng.range(2, 8), 0);
      3: fill_random(bytes, BEAT_BYTES * rng.range(1, 2), 0);
      default: begin
        c = rng.below(NUM_CLASSES);
        index = rng.below(sig_count[c]);
        fill_random(bytes, sig_len[c][index] + rng.below(3), 0);
        embed(bytes, c, index, bytes.size() - 1);
      end
    endcase
    send(make_packet(bytes, rng.chance(40)));
  end
  drain();
  check(sb.packets == 1500, "packet count");
endtask

// Idle cycles inside packets
task automatic test_idle_gaps();
  macl_sig_packet p;

  load_random_full();
  drv.inner_idle_percent = 40;
  drv.outer_gap_max = 6;
  mon.ready_percent = 90;
  for (int i = 0; i < 200; i++) begin
    p = random_packet(1, 300, rng.range(1, 20), rng.below(5));
    for (int b = 1; b < p.beats(); b++) p.gap[b] = rng.chance(30) ? rng.range(1, 12) : 0;
    send(p);
  end
  drain();
endtask

// Random event backpressure with dense matches
task automatic test_backpressure();
  load_random_full();
  mon.ready_percent = 50;
  mon.stall_percent = 3;
  mon.stall_max = 80;
  for (int i = 0; i < 250; i++) begin
    send(random_packet(1, 300, rng.range(5, 40), rng.below(5)));
  end
  drain();
endtask
