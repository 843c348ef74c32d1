// ============================================================================
// audit.svh
// Tests of interface rules missed by the other tests
// ============================================================================

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// Random sets of the given sizes, built but not loaded. A class of size 0
// is left empty.
task automatic rule_sets(int n0, int n1, int n2, bit clear = 1);
  int sizes  [NUM_CLASSES];
  int needed;
  int added;

  sizes = '{n0, n1, n2};
  if (clear) macl_sig_set_clear();
  for (int c = 0; c < NUM_CLASSES; c++) begin
    needed = sizes[c] - macl_sig_set_size(c);
    if (needed <= 0) continue;
    added = macl_sig_set_generate(KIND_RANDOM, c, needed, 64'(seed) * 1000 + 40 + c);
    check(added == needed, $sformatf("set of class %0d not generated (%0d)", c, added));
  end
  build_tables();
endtask

// Loading sequence for small sets. A class with count 0 never matches, so
// its pilots are left unwritten to keep the test short.
task automatic rule_load(bit enable = 1);
  bit          [31:0] words [9];
  longint             s;
  int                 n;
  int unsigned        delay;

  check(regs.state == regs.STATE_STOPPED, "rule_load: matcher not stopped");
  delay = axi.max_delay;
  axi.max_delay = 1;
  for (int c = 0; c < NUM_CLASSES; c++) begin
    s = macl_sig_table_seed(c);
    regs.write(seed_addr(c, 0), s[31:0]);
    regs.write(seed_addr(c, 1), s[63:32]);
    n = macl_sig_table_count(c);
    if (n == 0) continue;
    for (int b = 0; b < CAPACITY[c] / 4; b++)
    regs.write_pilot(c, b, 16'(macl_sig_table_pilot(c, b)));
    for (int i = 0; i < n; i++) begin
      for (int k = 0; k < 9; k++) words[k] = macl_sig_table_entry_word(c, i, k);
      regs.write_entry(c, i, words);
    end
  end
  for (int c = 0; c < NUM_CLASSES; c++) regs.write(count_addr(c), macl_sig_table_count(c));
  cache_set();
  axi.max_delay = delay;
  if (enable) enable_matcher();
endtask

function automatic void rule_bytes(ref byte unsigned bytes[$], input byte unsigned value,
                                   int length);
  for (int i = 0; i < length; i++) bytes.push_back(value);
endfunction

// A refused access while the matcher is not stopped, checked here because
// the register predictor does not know the state in that window
task automatic rule_busy_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
  bit [1:0] resp;

  axi.write(addr, data, strb, resp);
  regs.refused++;
  if (resp !== RESP_SLVERR) begin
    port_errors++;
    $display("[%0t] REGISTER ERROR: write %h while stopping: resp %0d, expected SLVERR (BUSY)",
             $time, addr, resp);
  end
  regs.err_status[ERR_BUSY] = 1'b1;
endtask

task automatic rule_busy_read(bit [11:0] addr);
  bit [31:0] data;
  bit [ 1:0] resp;

  axi.read(addr, data, resp);
  regs.refused++;
  if (resp !== RESP_SLVERR || data !== 32'h0) begin
    port_errors++;
    $display("[%0t] REGISTER ERROR: read %h while stopping: %h resp %0d, expected 0 and SLVERR",
             $time, addr, data, resp);
  end
  regs.err_status[ERR_BUSY] = 1'b1;
endtask

// A read whose value is known exactly at this point
task automatic rule_read_exact(bit [11:0] addr, bit [31:0] expected, string what);
  bit [31:0] data;
  bit [ 1:0] resp;

  axi.read(addr, data, resp);
  if (resp !== RESP_OKAY || data !== expected) begin
    port_errors++;
    $display("[%0t] REGISTER ERROR: %s: read %h gave %h resp %0d, expected %h", $time, what, addr,
             data, resp, expected);
  end
endtask

task automatic rule_wait_event(string what);
  for (int i = 0; i < 200 && tb_if.evt_valid_o !== 1'b1; i++) @(negedge clk_i);
  check(tb_if.evt_valid_o === 1'b1, $sformatf("%s: no event presented", what));
  @(posedge clk_i);
endtask

// -----------------------------------------------------------------------------
// Event format (Section 5.1)
// -----------------------------------------------------------------------------
// The scoreboard compares whole events of the package type, which the
// design shares, so the bit positions of the specification are checked
// here on the type and on the pins.
bit rule_watch;
int rule_raw_events;

function automatic bit [85:0] rule_field(int hi, int lo);
  bit [85:0] mask;

  mask = '0;
  for (int b = lo; b <= hi; b++) mask[b] = 1'b1;
  return mask;
endfunction

task automatic rule_layout(string name, macl_sig_event_t e, int hi, int lo);
  bit [85:0] raw;

  raw = e;
  if (raw !== rule_field(hi, lo)) begin
    port_errors++;
    $display("[%0t] EVENT FORMAT ERROR: field %s lies at %h, specified bits %0d:%0d", $time, name,
             raw, hi, lo);
  end
endtask

task automatic rule_raw_monitor();
  logic [85:0] raw;

  while (rule_watch) begin
    @(negedge clk_i);
    if (tb_if.evt_valid_o === 1'b1 && tb_if.evt_ready_i === 1'b1) begin
      raw = tb_if.evt_o;
      rule_raw_events++;
      if (raw[69] === raw[68] || (raw[69] && raw[33:0] !== '0) || (raw[68] && raw[67:34] !== '0))
        begin
        port_errors++;
        $display("[%0t] EVENT FORMAT ERROR: event bits %h", $time, raw);
      end
    end
  end
endtask

task automatic test_event_layout();
  macl_sig_event_t e;

  check($bits(macl_sig_event_t) == 86 && $bits(tb_if.evt_o) == 86, "event is not 86 bits");
  e = '0;
  e.tag = '1;
  rule_layout("tag", e, 85, 70);
  e = '0;
  e.is_match = 1'b1;
  rule_layout("is_match", e, 69, 69);
  e = '0;
  e.is_end = 1'b1;
  rule_layout("is_end", e, 68, 68);
  e = '0;
  e.cls = '1;
  rule_layout("cls", e, 67, 66);
  e = '0;
  e.id = '1;
  rule_layout("id", e, 65, 50);
  e = '0;
  e.offset = '1;
  rule_layout("offset", e, 49, 34);
  e = '0;
  e.length = '1;
  rule_layout("length", e, 33, 18);
  e = '0;
  e.count = '1;
  rule_layout("count", e, 17, 2);
  e = '0;
  e.framing_err = 1'b1;
  rule_layout("framing_err", e, 1, 1);
  e = '0;
  e.oversize = 1'b1;
  rule_layout("oversize", e, 0, 0);

  // events of every kind on the pins
  rule_sets(24, 24, 24);
  rule_load();
  rule_watch = 1;
  fork
    rule_raw_monitor();
  join_none
  mon.ready_percent = 80;
  for (int i = 0; i < 60; i++) send(random_packet(0, 120, rng.range(1, 6), 1));
  drain();
  rule_watch = 0;
  check(rule_raw_events == sb.checked && sb.match_count >= 30, $sformatf(
        "%0d events on the pins, %0d checked, %0d matches",
        rule_raw_events,
        sb.checked,
        sb.match_count
        ));
endtask

// -----------------------------------------------------------------------------
// Keep of the last beat and the length check (Section 5.3)
// -----------------------------------------------------------------------------
// Signatures end in lanes whose keep bit is clear, so their bytes sit on
// the data pins but were never delivered. Others have a prefix of zero or
// all-one bytes and arrive with that prefix cut off at the packet start,
// which only the length check refuses.
int rule_prefix_index[NUM_CLASSES][2];

task automatic rule_prefixed_sets();
  byte unsigned bytes[$];
  int           cls;

  macl_sig_set_clear();
  for (int c = 0; c < NUM_CLASSES; c++) begin
    for (int kind = 0; kind < 2; kind++) begin
      bytes.delete();
      rule_bytes(bytes, kind ? 8'hFF : 8'h00, MAX_LEN[c] - MIN_LEN[c]);
      for (int i = 0; i < MIN_LEN[c]; i++) bytes.push_back(8'(rng.range(1, 254)));
      rule_prefix_index[c][kind] = macl_sig_set_size(c);
      add_signature(bytes, 16'hE000 + 16'(2 * c + kind));
    end
  end
  rule_sets(40, 40, 40, 0);
endtask

task automatic test_keep_lanes();
  byte unsigned   bytes     [$];
  byte unsigned   prefix    [$];
  macl_sig_packet p;
  int             index;
  int             length;
  int             lane;
  int             beats;
  int             kept;
  int             positives;

  rule_prefixed_sets();
  rule_load();
  mon.ready_percent = 85;

  // cut prefixes, after a packet that ends in the prefix bytes
  for (int c = 0; c < NUM_CLASSES; c++) begin
    for (int kind = 0; kind < 2; kind++) begin
      index  = rule_prefix_index[c][kind];
      length = sig_len[c][index];
      for (int cut = 1; cut <= length - int'(MIN_LEN[c]); cut++) begin
        if (rng.chance(50)) begin
          fill_random(prefix, rng.below(12), 0);
          rule_bytes(prefix, kind ? 8'hFF : 8'h00, 32);
          send(make_packet(prefix, rng.chance(30)));
        end
        bytes.delete();
        for (int i = cut; i < length; i++) bytes.push_back(sig_data[c][index][i]);
        for (int i = rng.below(10); i > 0; i--) bytes.push_back(8'(rng.next32()));
        send(make_packet(bytes, rng.chance(30)));
      end
      // the whole signature matches
      fill_random(bytes, length + rng.below(20), 0);
      embed(bytes, c, index, rng.range(length - 1, bytes.size() - 1));
      send(make_packet(bytes));
      positives++;
    end
  end

  // last beats with every keep, signatures ending in lanes above it
  for (int c = 0; c < NUM_CLASSES; c++) begin
    for (kept = 0; kept < int'(BEAT_BYTES); kept++) begin
      for (int trial = 0; trial < 3; trial++) begin
        index  = 2 + rng.below(sig_count[c] - 2);
        length = sig_len[c][index];
        if (trial < 2) lane = rng.range(kept, BEAT_BYTES - 1);
        else if (kept > 0) lane = kept - 1;
        else continue;
        beats = (length - 1 - lane + int'(BEAT_BYTES) - 1) / int'(BEAT_BYTES) + 1;
        if (length - 1 - lane <= 0) beats = 1;
        fill_random(bytes, beats * BEAT_BYTES, 0);
        embed(bytes, c, index, (beats - 1) * BEAT_BYTES + lane);
        p = make_packet(bytes);
        p.keep[beats-1] = BEAT_BYTES'((1 << kept) - 1);
        send(p);
        if (trial == 2) positives++;
      end
    end
  end

  // a whole signature in an empty last beat, alone or after full beats
  for (int i = 0; i < 12; i++) begin
    index = 2 + rng.below(sig_count[0] - 2);
    fill_random(bytes, BEAT_BYTES * (1 + i % 3), 0);
    embed(bytes, 0, index, bytes.size() - 1 - rng.below(BEAT_BYTES - sig_len[0][index] + 1));
    p = make_packet(bytes);
    p.keep[p.beats()-1] = '0;
    send(p);
  end
  drain();
  check(sb.match_count >= positives, $sformatf(
        "%0d matches, at least %0d expected", sb.match_count, positives));
endtask

// -----------------------------------------------------------------------------
// Class count of 0 (Sections 3.2 and 6.3)
// -----------------------------------------------------------------------------
// With one signature in a class, every key is reduced to index 0, which
// holds it. Only the count of 0 keeps it from matching, whatever the seed.
byte unsigned rule_single[NUM_CLASSES][$];

function automatic void rule_model_counts(bit [NUM_CLASSES-1:0] loaded);
  int words[32];

  macl_sig_set_clear();
  for (int c = 0; c < NUM_CLASSES; c++) begin
    if (!loaded[c]) continue;
    foreach (words[i]) words[i] = (i < rule_single[c].size()) ? int'(rule_single[c][i]) : 0;
    void'(macl_sig_set_add(words, rule_single[c].size(), 16'hD000 + c));
  end
endfunction

// Packets holding every class's signature, the first one in the first
// beat, queued before the matcher is enabled
task automatic rule_single_queue(int packets);
  byte unsigned bytes[$];

  for (int i = 0; i < packets; i++) begin
    fill_random(bytes, rng.range(120, 160), 0);
    for (int c = 0; c < NUM_CLASSES; c++) embed(bytes, c, 0, 32 + 40 * c + rng.below(8));
    if (i == 0) embed(bytes, 0, 0, rule_single[0].size() - 1 + rng.below(2));
    send(make_packet(bytes, rng.chance(30)));
  end
endtask

// Counts written just ahead of ENABLE, with the first beat already offered
task automatic rule_count_phase(bit [NUM_CLASSES-1:0] loaded, int packets = 8);
  if (regs.state != regs.STATE_STOPPED) stop_matcher();
  rule_single_queue(packets);
  wait_cycles(6);
  for (int c = 0; c < NUM_CLASSES; c++) begin
    if (regs.count[c] != 32'(loaded[c])) regs.write(count_addr(c), 32'(loaded[c]), 4'hF, 1);
  end
  rule_model_counts(loaded);
  macl_sig_model_load();
  drv.check_closed = 0;
  regs.write(REG_CTRL, 32'h1, 4'hF, 1);
  drain();
endtask

task automatic test_count_zero();
  byte unsigned bytes [$];
  int unsigned  prior;

  macl_sig_set_clear();
  for (int c = 0; c < NUM_CLASSES; c++) begin
    fill_random(bytes, rng.range(MIN_LEN[c], MAX_LEN[c]), 0);
    rule_single[c] = bytes;
    add_signature(rule_single[c], 16'hD000 + c);
  end
  build_tables();
  rule_load();
  rule_single_queue(8);
  drain();
  check(sb.match_count >= 24, "the single signatures do not match");

  // one class and then all at count 0, with the tables still holding them
  rule_count_phase(3'b110);
  prior = sb.match_count;
  rule_count_phase(3'b000);
  check(sb.match_count == prior, "a class with count 0 matched");

  // counts restored
  rule_count_phase(3'b111);

  // after a reset every count is 0, and the tables still hold the set
  wait_cycles(20);
  apply_reset(2);
  drv.check_closed = 1;
  check_reset_values();
  rule_model_counts(3'b000);
  enable_matcher();
  rule_single_queue(8);
  drain();
  check(sb.match_count == 0, "a class matched after reset with count 0");

  // counts alone, with every seed 0: index 0 is still the only candidate
  rule_count_phase(3'b111);
  check(sb.match_count >= 24, "no match with count 1 and seed 0");
endtask

// -----------------------------------------------------------------------------
// Slack of exactly 16 (Sections 5.5, 8.2 and 3.2)
// -----------------------------------------------------------------------------
// Runs of beats whose events exceed the beats by exactly 16, each followed
// by enough event-less beats to empty the record FIFO. Intake must never
// stall, before and after a reset that cut a backlog of records. The
// fullest FIFO comes from a beat of 17 events followed by beats of one
// event each, so that 17 records wait at once.
byte unsigned rule_dense[$];
function automatic macl_sig_packet rule_run(int runs, int tail);
  byte unsigned bytes[$];

  rule_bytes(bytes, 8'h61, runs);
  rule_bytes(bytes, 8'h62, tail);
  return make_packet(bytes);
endfunction

task automatic rule_slack_bursts();
  // 16 one-beat packets of two events each
  for (int i = 0; i < 16; i++) send(rule_run(4, 4));
  send(rule_run(0, 160));

  // 5, 8 and 4 events in three beats, then two packets of two
  send(rule_run(19, 5));
  for (int i = 0; i < 2; i++) send(rule_run(4, 4));
  send(rule_run(0, 160));

  // 5 and 9 events in two beats, then four packets of two
  send(rule_run(16, 0));
  for (int i = 0; i < 4; i++) send(rule_run(4, 4));
  send(rule_run(0, 160));

  // three packets of six events, then one of two
  for (int i = 0; i < 3; i++) send(rule_run(8, 0));
  send(rule_run(4, 4));
  send(rule_run(0, 160));

  // 16 matches and the end in one beat, then one-beat packets of one event
  send(make_packet(rule_dense));
  for (int i = 0; i < 20; i++) send(rule_run(0, 8));
  send(rule_run(0, 160));
endtask

task automatic rule_slack_measure(string what);
  drv.start_measure();
  mon.start_measure();
  sb.start_excess();
  rule_slack_bursts();
  measured_run(what, 1, 0);
  check(sb.excess_max == SPEC_SLACK, $sformatf(
        "%s: largest excess %0d, not the slack", what, sb.excess_max));
endtask

task automatic test_exact_slack();
  byte unsigned bytes[$];

  macl_sig_set_clear();
  rule_bytes(bytes, 8'h61, 4);
  add_signature(bytes, 16'hA000);
  fill_random(rule_dense, 2 * BEAT_BYTES, 3);
  for (int e = BEAT_BYTES; e < 2 * BEAT_BYTES; e++) begin
    for (int c = 0; c < 2; c++) begin
      bytes.delete();
      for (int i = e - (c == 0 ? 3 : 7); i <= e; i++) bytes.push_back(rule_dense[i]);
      add_signature(bytes, 16'hA100 + 16'(16 * c + e));
    end
  end
  check(macl_sig_set_size(0) == 9 && macl_sig_set_size(1) == 8, "dense signatures refused");
  rule_sets(16, 16, 0, 0);
  rule_load();
  mon.ready_percent = 100;
  drv.outer_gap_max = 0;
  drv.inner_idle_percent = 0;
  wait_cycles(4);
  rule_slack_measure("bursts of exactly the slack");

  // records held at the port when the reset comes
  mon.hold_low = 1;
  for (int i = 0; i < 30; i++) send(rule_run(32, 0));
  wait_cycles(300);
  check(!drv.idle() && sb.outstanding() > 16, "no backlog of records before the reset");
  @(posedge clk_i);
  apply_reset(3);
  mon.hold_low = 0;
  for (int c = 0; c < NUM_CLASSES; c++) s_reload_seed(c);
  enable_matcher();
  wait_cycles(4);
  rule_slack_measure("bursts after a reset");
endtask

// -----------------------------------------------------------------------------
// Accesses while stopping and refusal order while running (8.1, 10.2)
// -----------------------------------------------------------------------------
int rule_bucket[NUM_CLASSES];
int rule_bucket2[NUM_CLASSES];
int rule_entry[NUM_CLASSES];
bit [31:0] rule_stage[9];

// Table, count and seed accesses aimed at the chosen pilots and entries
task automatic rule_busy_accesses();
  for (int c = 0; c < NUM_CLASSES; c++) begin
    regs.write(REG_STAGE_PILOT, ~macl_sig_table_pilot(c, rule_bucket[c]) & 32'hFFFF);
    for (int k = 0; k < STAGE_WORDS; k++) rule_stage[k] = rng.next32();
    rule_stage[8] = {10'h0, 6'(MAX_LEN[c]), 16'(rng.next32())};
    regs.stage_entry(rule_stage);
    rule_busy_write(REG_TBL_CMD, tbl_cmd(c, 0, rule_bucket[c], 0));
    rule_busy_write(REG_TBL_CMD, tbl_cmd(c, 1, rule_entry[c], 0));
    rule_busy_write(REG_TBL_CMD, tbl_cmd(c, 0, rule_bucket2[c], 1));
    rule_busy_write(REG_TBL_CMD, tbl_cmd(c, 1, (rule_entry[c] + 1) % 8, 1));
    rule_busy_write(count_addr(c), 32'h3);
    rule_busy_write(seed_addr(c, 0), ~regs.seed[c][31:0]);
    rule_busy_write(seed_addr(c, 1), ~regs.seed[c][63:32], 4'h2);
    rule_busy_read(count_addr(c));
    rule_busy_read(seed_addr(c, 1));
  end
  // readback registers as the last stopped read left them
  regs.check_reg(REG_RB_PILOT);
  regs.check_reg(REG_RB_META);
  regs.check_reg(REG_RB_BYTES0);
endtask

task automatic rule_busy_check_tables();
  for (int c = 0; c < NUM_CLASSES; c++) begin
    regs.check_reg(count_addr(c));
    regs.check_reg(seed_addr(c, 0));
    regs.check_reg(seed_addr(c, 1));
    regs.read_pilot(c, rule_bucket[c]);
    regs.read_entry(c, rule_entry[c]);
  end
endtask

task automatic test_busy_stopping();
  byte unsigned          bytes[$];
  macl_sig_packet        p;
  bit             [31:0] data;
  int                    slot;

  rule_sets(8, 8, 8);
  rule_load(0);
  for (int c = 0; c < NUM_CLASSES; c++) begin
    rule_entry[c]   = rng.below(8);
    rule_bucket[c]  = -1;
    rule_bucket2[c] = -1;
    for (int b = 0; b < CAPACITY[c] / 4; b++) begin
      if (macl_sig_table_pilot(c, b) == 0) continue;
      if (rule_bucket[c] < 0) rule_bucket[c] = b;
      else if (macl_sig_table_pilot(c, b) != macl_sig_table_pilot(c, rule_bucket[c]))
        rule_bucket2[c] = b;
    end
    if (rule_bucket[c] < 0) rule_bucket[c] = 0;
    if (rule_bucket2[c] < 0) rule_bucket2[c] = (rule_bucket[c] + 1) % (CAPACITY[c] / 4);
  end
  regs.read_pilot(2, rule_bucket[2]);
  regs.read_entry(2, rule_entry[2]);

  // while running, BUSY comes ahead of every range and length check
  enable_matcher();
  regs.write(REG_ERR_STATUS, 32'h7F);
  for (int c = 0; c < NUM_CLASSES; c++) begin
    regs.write(count_addr(c), CAPACITY[c] + 1);
    regs.write(count_addr(c), 32'h0001_0000, 4'h4);
    regs.write(REG_STAGE_META, {10'h0, 6'(MAX_LEN[c] + 1), 16'h0});
    regs.write(REG_TBL_CMD, tbl_cmd(c, 1, rule_entry[c], 0));
    regs.write(REG_TBL_CMD, tbl_cmd(c, 0, CAPACITY[c] / 4, 0));
    regs.write(REG_TBL_CMD, tbl_cmd(c, 1, 2047, 1));
    regs.write(REG_TBL_CMD, tbl_cmd(3, 1, 0, 1));
    regs.check_reg(REG_ERR_STATUS);
    check(regs.err_status == 32'h4, "BUSY not the only bit expected");
  end
  regs.write(REG_TBL_CMD, tbl_cmd(0, 0, 0, 1), 4'h7);
  regs.read(REG_TBL_CMD, data);
  regs.check_reg(REG_ERR_STATUS);
  regs.write(REG_ERR_STATUS, 32'h7F);

  // ENABLE clear with the events of a packet held at the port
  mon.hold_low = 1;
  fill_random(bytes, 120, 0);
  for (int c = 0; c < NUM_CLASSES; c++) begin
    slot = macl_sig_table_slot(c, rule_entry[c]);
    embed(bytes, c, slot, 32 + 40 * c);
  end
  send(make_packet(bytes));
  rule_wait_event("held packet");
  regs.write(REG_CTRL, 32'h0);
  drv.check_closed = 1;
  rule_busy_accesses();
  rule_read_exact(REG_STATUS, 32'h0, "STATUS with an event waiting");
  check(tb_if.evt_valid_o === 1'b1 && sb.outstanding() > 0, "held events left early");
  mon.hold_low = 0;
  regs.stop();
  regs.check_reg(REG_ERR_STATUS);
  rule_busy_check_tables();

  // ENABLE clear inside a packet whose later beats are slow to come
  enable_matcher();
  fill_random(bytes, 24, 0);
  embed(bytes, 1, macl_sig_table_slot(1, rule_entry[1]), 20);
  p = make_packet(bytes);
  p.gap[1] = 1500;
  p.gap[2] = 10;
  send(p);
  while (!drv.in_packet) @(posedge clk_i);
  regs.write(REG_CTRL, 32'h0);
  drv.check_closed = 1;
  rule_busy_accesses();
  rule_read_exact(REG_STATUS, 32'h0, "STATUS inside a packet");
  check(drv.in_packet, "packet ended before the accesses did");
  regs.stop();
  regs.write(REG_ERR_STATUS, 32'h4);
  regs.check_reg(REG_ERR_STATUS);
  rule_busy_check_tables();

  // the tables serve as loaded
  enable_matcher();
  for (int i = 0; i < 20; i++) begin
    fill_random(bytes, rng.range(120, 160), 0);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      embed(bytes, c, macl_sig_table_slot(c, rule_entry[c]), 32 + 40 * c + rng.below(8));
    end
    send(make_packet(bytes));
  end
  drain();
  check(sb.match_count >= 64, $sformatf("only %0d matches", sb.match_count));
endtask

// -----------------------------------------------------------------------------
// Counters, sticky bit and ENABLE at the handshake (Sections 9.1 to 9.3)
// -----------------------------------------------------------------------------
task automatic rule_counters_exact(string what);
  rule_read_exact(REG_PACKETS, sb.packets, what);
  rule_read_exact(REG_MATCHES, sb.match_count, what);
  rule_read_exact(REG_FRAMING, sb.framing, what);
  rule_read_exact(REG_ERR_STATUS, regs.err_expected(), what);
  check_irq(what);
endtask

task automatic test_counters_held();
  byte unsigned   bytes[$];
  macl_sig_packet p;

  rule_sets(16, 0, 16);
  rule_load(0);

  // ENABLE takes effect by the B response, and a strobe without byte 0
  // leaves it
  macl_sig_model_load();
  drv.check_closed = 0;
  regs.start();
  @(negedge clk_i);
  if (tb_if.pay_ready_o !== 1'b1) begin
    port_errors++;
    $display("[%0t] PAYLOAD ERROR: pay_ready_o low in the cycle after the ENABLE response", $time);
  end
  @(posedge clk_i);
  regs.write(REG_CTRL, 32'h0, 4'hE);
  @(negedge clk_i);
  check(tb_if.pay_ready_o === 1'b1, "ENABLE cleared by a write without strobe 0");
  @(posedge clk_i);
  regs.check_reg(REG_CTRL);
  regs.check_reg(REG_STATUS);

  regs.write(REG_IRQ_ENABLE, 32'h1);
  for (int i = 0; i < 10; i++) send(random_packet(8, 80, 2, 0));
  drain();
  rule_counters_exact("after the first packets");

  // events held at the port, then handed over one at a time
  mon.hold_low = 1;
  fill_random(bytes, 16, 0);
  embed(bytes, 0, 0, 9);
  send(make_packet(bytes));
  p = random_packet(12, 30, 3, 0);
  p.keep[0] = 8'hEF;
  send(p);
  fill_random(bytes, 40, 0);
  embed(bytes, 2, 0, 35);
  embed(bytes, 0, 1, 38);
  send(make_packet(bytes));
  for (int i = 0; i < 6; i++) send(random_packet(8, 40, 1, 0));
  wait_cycles(200);
  check(sb.outstanding() >= 10, "events not held");
  rule_counters_exact("events held at the port");
  while (sb.outstanding() > 0) begin
    rule_wait_event("single steps");
    mon.force_ready = 1;
    wait_cycles(2);
    rule_counters_exact($sformatf("%0d events still held", sb.outstanding()));
  end
  check(sb.sticky_framing, "no framing end event handed over");
  mon.hold_low = 0;
  drain();
  rule_counters_exact("after the held events");
endtask

// -----------------------------------------------------------------------------
// Address decode over the whole map (Sections 9.1 and 9.2)
// -----------------------------------------------------------------------------
// Every word address is read, every address that is not writable is
// written, and every register is written at its three unaligned
// addresses. Nothing may change but the DECODE bit.
task automatic test_decode_scan();
  bit [31:0] data;
  bit [11:0] addr;
  bit [11:0] mapped[$];

  // readback registers hold 0 from reset until the first table read
  foreach (regs.rb_bytes[k]) regs.rb_bytes[k] = '0;
  regs.rb_meta = '0;
  regs.rb_pilot = '0;
  regs.rb_entry_known = 1;
  regs.rb_pilot_known = 1;
  axi.max_delay = 1;

  for (int a = 0; a < 4096; a += 4) begin
    addr = 12'(a);
    regs.read(addr, data);
    if (regs.decode_read(addr) == NO_ERROR) mapped.push_back(addr);
    if (regs.decode_write(addr, 4'hF) != NO_ERROR) regs.write(addr, rng.next32());
  end
  check(mapped.size() == 40, $sformatf("%0d readable registers, expected 40", mapped.size()));
  regs.check_reg(REG_ERR_STATUS);
  regs.write(REG_ERR_STATUS, 32'h40);

  foreach (mapped[i]) begin
    for (int offset = 1; offset < 4; offset++) begin
      regs.read(mapped[i] + 12'(offset), data);
      regs.write(mapped[i] + 12'(offset), 32'hFFFF_FFFF);
    end
  end
  regs.write(REG_TBL_CMD + 12'h1, tbl_cmd(0, 0, 0, 1));
  regs.write(REG_CTRL + 12'h2, 32'h1, 4'h1);
  foreach (mapped[i]) regs.read(mapped[i], data);
  regs.check_reg(REG_ERR_STATUS);
  check(regs.err_status == 32'h40, "a refusal other than DECODE");

  // traffic with every count still 0
  enable_matcher();
  for (int i = 0; i < 10; i++) send(random_packet(0, 40, 0, 0));
  drain();
endtask

// -----------------------------------------------------------------------------
// AXI transfers cut by a reset (Section 3.2)
// -----------------------------------------------------------------------------
// A write with only one channel taken, or a response or read data not yet
// taken, must leave nothing behind that a later transfer can meet.
task automatic rule_axi_quiet(string what);
  for (int i = 0; i < 24; i++) begin
    @(negedge clk_i);
    if (tb_if.s_axi_bvalid_o !== 1'b0 || tb_if.s_axi_rvalid_o !== 1'b0) begin
      port_errors++;
      $display("[%0t] AXI ERROR: %s: bvalid %b rvalid %b with no request after reset", $time, what,
               tb_if.s_axi_bvalid_o, tb_if.s_axi_rvalid_o);
      break;
    end
  end
  @(posedge clk_i);
endtask

task automatic test_axi_reset();
  bit     [31:0] data;
  bit     [ 1:0] resp;
  longint        at;

  // address taken, data not
  tb_if.s_axi_awvalid_i <= 1'b1;
  tb_if.s_axi_awaddr_i  <= REG_STAGE_PILOT;
  axi.handshake("AW", REG_STAGE_PILOT, at, data, resp);
  tb_if.s_axi_awvalid_i <= 1'b0;
  wait_cycles(2);
  apply_reset(2);
  rule_axi_quiet("address taken");
  regs.write(REG_IRQ_ENABLE, 32'h55);
  regs.check_reg(REG_IRQ_ENABLE);
  regs.check_reg(REG_STAGE_PILOT);

  // data taken, address not
  tb_if.s_axi_wvalid_i <= 1'b1;
  tb_if.s_axi_wdata_i  <= 32'hA5A5_0F0F;
  tb_if.s_axi_wstrb_i  <= 4'hF;
  axi.handshake("W", REG_STAGE_META, at, data, resp);
  tb_if.s_axi_wvalid_i <= 1'b0;
  wait_cycles(2);
  apply_reset(2);
  rule_axi_quiet("data taken");
  regs.write(REG_STAGE_META, 32'h0012_3456);
  regs.check_reg(REG_STAGE_META);
  regs.check_reg(REG_IRQ_ENABLE);

  // write response waiting
  fork
    begin
      tb_if.s_axi_awvalid_i <= 1'b1;
      tb_if.s_axi_awaddr_i  <= REG_STAGE_BYTES0;
      axi.handshake("AW", REG_STAGE_BYTES0, at, data, resp);
      tb_if.s_axi_awvalid_i <= 1'b0;
    end
    begin
      tb_if.s_axi_wvalid_i <= 1'b1;
      tb_if.s_axi_wdata_i  <= 32'h1234_5678;
      tb_if.s_axi_wstrb_i  <= 4'hF;
      axi.handshake("W", REG_STAGE_BYTES0, at, data, resp);
      tb_if.s_axi_wvalid_i <= 1'b0;
    end
  join
  while (tb_if.s_axi_bvalid_o !== 1'b1) @(posedge clk_i);
  wait_cycles(3);
  apply_reset(2);
  rule_axi_quiet("write response waiting");
  regs.check_reg(REG_STAGE_BYTES0);
  regs.check_reg(REG_STAGE_META);

  // read data waiting
  tb_if.s_axi_arvalid_i <= 1'b1;
  tb_if.s_axi_araddr_i  <= REG_ID;
  axi.handshake("AR", REG_ID, at, data, resp);
  tb_if.s_axi_arvalid_i <= 1'b0;
  while (tb_if.s_axi_rvalid_o !== 1'b1) @(posedge clk_i);
  wait_cycles(3);
  apply_reset(2);
  rule_axi_quiet("read data waiting");
  regs.check_reg(REG_ID);
  regs.write(REG_CTRL, 32'h0);
  regs.check_reg(REG_STATUS);

  // the stream side after the resets
  drv.check_closed = 1;
  check_reset_values();
  enable_matcher();
  for (int i = 0; i < 6; i++) send(random_packet(0, 40, 0, 0));
  drain();
endtask

// -----------------------------------------------------------------------------
// Guarded accesses at the rise of STOPPED (Section 8.1)
// -----------------------------------------------------------------------------
// The last event of a stop waits at the port and is handed over at a fixed
// edge. One read, started k edges from there, goes to COUNT0 or STATUS.
// Each trial repeats the same timing, so for every k the count read must be
// accepted exactly where STATUS reads STOPPED, and never while the event
// still waits.
task automatic rule_stop_trial(bit [11:0] addr, int unsigned read_wait, output int k,
                               output bit [1:0] resp, output bit [31:0] data);
  macl_sig_packet p;

  mon.hold_low = 1;
  enable_matcher();
  p = make_packet('{8'h01, 8'h02, 8'h03});
  send(p);
  rule_wait_event("last event of the stop");
  regs.write(REG_CTRL, 32'h0);
  drv.check_closed = 1;
  wait_cycles(4);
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
  k = int'(longint'(axi.ar_edge) - sb.last_handover);
  mon.hold_low = 0;
  regs.stop();
endtask

task automatic test_stopped_window();
  int        k;
  int        k_status;
  bit [ 1:0] resp;
  bit [ 1:0] status_resp;
  bit [31:0] data;
  bit [31:0] status;
  bit        accepted;
  bit        was_accepted;
  int        refusals;

  rule_sets(8, 0, 0);
  rule_load();
  send(random_packet(8, 40, 1, 0));
  drain();
  stop_matcher();
  regs.write(REG_ERR_STATUS, 32'h7F);
  for (int unsigned w = 0; w <= 10; w++) begin
    rule_stop_trial(count_addr(0), w, k, resp, data);
    rule_stop_trial(REG_STATUS, w, k_status, status_resp, status);
    accepted = resp == RESP_OKAY;
    $display("[%s] read %0d edges after the last handover: COUNT0 %0s, STATUS.STOPPED %0b",
             test_name, k, accepted ? "accepted" : "refused", status[0]);
    if (k != k_status || status_resp !== RESP_OKAY) begin
      port_errors++;
      $display("[%0t] STOP ERROR: trials of one timing read at %0d and %0d", $time, k, k_status);
    end
    if (accepted ? data !== 32'd8 : (resp !== RESP_SLVERR || data !== 32'h0)) begin
      port_errors++;
      $display("[%0t] STOP ERROR: COUNT0 read %0d edges after: resp %0d data %h", $time, k, resp,
               data);
    end
    if (accepted !== status[0] || (k < 0 && accepted) || (was_accepted && !accepted)) begin
      port_errors++;
      $display("[%0t] STOP ERROR: COUNT0 %s %0d edges after the last handover, STATUS.STOPPED %0b",
               $time, accepted ? "accepted" : "refused", k, status[0]);
    end
    if (!accepted) begin
      refusals++;
      regs.refused++;
      regs.err_status[ERR_BUSY] = 1'b1;
    end
    was_accepted = accepted;
  end
  check(refusals > 0 && was_accepted, "the reads did not bracket the rise of STOPPED");
  regs.check_reg(REG_ERR_STATUS);
  enable_matcher();
  send(random_packet(8, 40, 1, 0));
  drain();
endtask

// -----------------------------------------------------------------------------
// Packet past twice the length limit (Sections 4.2 and 10.1)
// -----------------------------------------------------------------------------
// Signatures end at the places where a 16-bit or 17-bit byte count wraps.
// Only those up to offset 65,534 may match, and the end event must still
// carry length 65,535 and oversize.
task automatic test_long_packet();
  byte unsigned bytes  [$];
  int           ends   [8];
  int           length;

  ends = '{65526, 65534, 65543, 65551, 131071, 131079, 131087, 131100};
  rule_sets(16, 0, 0);
  rule_load();
  mon.ready_percent = 100;
  length = 131072 + 104;
  fill_random(bytes, length, 0);
  foreach (ends[i]) embed(bytes, 0, rng.below(sig_count[0]), ends[i]);
  for (int e = 7; e < 64; e += 8) embed(bytes, 0, rng.below(sig_count[0]), e);
  send(make_packet(bytes));
  fill_random(bytes, 40, 0);
  embed(bytes, 0, rng.below(sig_count[0]), 20);
  send(make_packet(bytes));
  drain(400000);
  check(sb.oversize == 1 && sb.packets == 2, "end events of the long packet");
  check(sb.match_count >= 11, $sformatf("only %0d matches", sb.match_count));
endtask
