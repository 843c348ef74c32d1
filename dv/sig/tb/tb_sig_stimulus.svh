// ============================================================================
// tb_sig_stimulus.svh
// Signature sets, table loading and payload traffic
// ============================================================================

// -----------------------------------------------------------------------------
// Signature sets and table loading
// -----------------------------------------------------------------------------
function automatic void add_signature(byte unsigned bytes[$], int id);
  int words[32];
  int cls;

  foreach (words[i]) words[i] = (i < bytes.size()) ? int'(bytes[i]) : 0;
  cls = macl_sig_set_add(words, bytes.size(), id);
  if (cls < 0)
    $display("[%s] signature of length %0d refused by the set (%0d)", test_name, bytes.size(), cls);
endfunction

// Fills every class to capacity with one kind
task automatic generate_full(int kind, longint set_seed);
  int added;

  macl_sig_set_clear();
  for (int c = 0; c < NUM_CLASSES; c++) begin
    added = macl_sig_set_generate(kind, c, -1, set_seed + c);
    check(added >= 0, $sformatf("set generation of class %0d failed (%0d)", c, added));
  end
endtask

task automatic fill_classes(int kind, longint set_seed);
  int added;

  for (int c = 0; c < NUM_CLASSES; c++) begin
    if (macl_sig_set_size(c) < CAPACITY[c]) begin
      added = macl_sig_set_generate(kind, c, -1, set_seed + c);
      check(added >= 0, $sformatf("set fill of class %0d failed (%0d)", c, added));
    end
  end
endtask

// Each build starts every class from its own nonzero seed, drawn from the
// test seed and the number of builds so far, so that both seed words differ
// from their reset value of 0.
int unsigned builds;

function automatic bit [63:0] seed_base(int cls);
  macl_sig_rng draw;
  bit [63:0] value;

  draw  = new({32'(seed), 16'(builds), 16'(cls)});
  value = draw.next64();
  if (value[31:0] == 0) value[31:0] = 32'h1;
  if (value[63:32] == 0) value[63:32] = 32'h1;
  return value;
endfunction

task automatic build_tables();
  int result;

  for (int c = 0; c < NUM_CLASSES; c++) macl_sig_build_seed_base(c, seed_base(c));
  builds++;
  result = macl_sig_build_all();
  check(result == 0, "table build failed");
  for (int c = 0; c < NUM_CLASSES; c++) begin
    $display("[%s] class %0d: %0d signatures, seed %h after %0d tries", test_name, c,
             macl_sig_table_count(c), macl_sig_table_seed(c), macl_sig_build_seeds(c));
    check(macl_sig_table_seed(c) != 0, $sformatf("class %0d built with seed 0", c));
  end
endtask

function automatic void cache_set();
  for (int c = 0; c < NUM_CLASSES; c++) begin
    sig_count[c] = macl_sig_set_size(c);
    for (int i = 0; i < sig_count[c]; i++) begin
      sig_len[c][i] = macl_sig_set_length(c, i);
      for (int p = 0; p < sig_len[c][i]; p++) sig_data[c][i][p] = 8'(macl_sig_set_byte(c, i, p));
    end
  end
endfunction

// Front-door load in the order of the loading sequence. With junk set, the
// entry bytes past each signature's length carry random values, which the
// compare must ignore.
task automatic load_tables(bit junk = 0, bit enable = 1);
  bit          [31:0] words  [9];
  longint             s;
  int                 n;
  int unsigned        length;
  longint             start;

  start = longint'(tb_if.cycle);
  check(regs.state == regs.STATE_STOPPED, "load_tables: matcher not stopped");
  for (int c = 0; c < NUM_CLASSES; c++) begin
    s = macl_sig_table_seed(c);
    regs.write(seed_addr(c, 0), s[31:0]);
    regs.write(seed_addr(c, 1), s[63:32]);
    for (int b = 0; b < CAPACITY[c] / 4; b++)
    regs.write_pilot(c, b, 16'(macl_sig_table_pilot(c, b)));
    n = macl_sig_table_count(c);
    for (int i = 0; i < n; i++) begin
      for (int k = 0; k < 9; k++) words[k] = macl_sig_table_entry_word(c, i, k);
      if (junk) begin
        length = words[8][21:16];
        for (int p = length; p < 32; p++) words[p/4][8*(p%4)+:8] = 8'(rng.next32());
      end
      regs.write_entry(c, i, words);
    end
  end
  for (int c = 0; c < NUM_CLASSES; c++) regs.write(count_addr(c), macl_sig_table_count(c));
  cache_set();
  $display("[%s] tables loaded through the front door in %0d cycles", test_name,
           longint'(tb_if.cycle) - start);
  if (enable) enable_matcher();
endtask

// pay_ready_o may rise before the B response of the ENABLE write
task automatic enable_matcher();
  macl_sig_model_load();
  drv.check_closed = 0;
  regs.start();
endtask

task automatic stop_matcher();
  regs.write(REG_CTRL, 32'h0);
  drv.check_closed = 1;
  regs.stop();
endtask

// Random sample of every table kind, read back
task automatic readback_sample(int per_class);
  for (int c = 0; c < NUM_CLASSES; c++) begin
    for (int i = 0; i < per_class; i++) begin
      regs.read_pilot(c, rng.below(CAPACITY[c] / 4));
      if (macl_sig_table_count(c) > 0) regs.read_entry(c, rng.below(macl_sig_table_count(c)));
    end
    regs.read_pilot(c, CAPACITY[c] / 4 - 1);
    if (macl_sig_table_count(c) > 0) regs.read_entry(c, macl_sig_table_count(c) - 1);
  end
endtask

// -----------------------------------------------------------------------------
// Traffic
// -----------------------------------------------------------------------------
// Alphabets: 0 any byte, 1 ASCII digits, 2 three letters, 3 printable, 4 two
// letters
function automatic byte unsigned rand_byte(int alphabet);
  case (alphabet)
    1: return 8'h30 + 8'(rng.below(10));
    2: return 8'h61 + 8'(rng.below(3));
    3: return 8'h20 + 8'(rng.below(95));
    4: return 8'h61 + 8'(rng.below(2));
    default: return 8'(rng.next32());
  endcase
endfunction

function automatic void fill_random(ref byte unsigned bytes[$], input int length, int alphabet);
  bytes.delete();
  for (int i = 0; i < length; i++) bytes.push_back(rand_byte(alphabet));
endfunction

function automatic int pick_class(int length);
  int c;

  for (int tries = 0; tries < 16; tries++) begin
    c = rng.below(NUM_CLASSES);
    if (sig_count[c] > 0 && MIN_LEN[c] <= length) return c;
  end
  return -1;
endfunction

// Writes signature (cls, index) so that it ends at offset e, with one byte
// changed at position flip (counted from the end) when flip >= 0
function automatic void embed(ref byte unsigned bytes[$], input int cls, int index, int e,
                              int flip = -1);
  int length;

  length = sig_len[cls][index];
  for (int p = 0; p < length; p++) begin
    if (e - length + 1 + p >= 0 && e - length + 1 + p < bytes.size())
      bytes[e-length+1+p] = sig_data[cls][index][p];
  end
  if (flip >= 0 && flip < length && e - flip >= 0)
    bytes[e-flip] = bytes[e-flip] ^ 8'(rng.range(1, 255));
endfunction

function automatic void embed_random(ref byte unsigned bytes[$], input int hits, int near);
  int c;
  int e;
  int index;

  for (int h = 0; h < hits + near; h++) begin
    c = pick_class(bytes.size());
    if (c < 0) return;
    index = rng.below(sig_count[c]);
    if (sig_len[c][index] > bytes.size()) continue;
    e = rng.range(sig_len[c][index] - 1, bytes.size() - 1);
    embed(bytes, c, index, e, (h < hits) ? -1 : rng.below(sig_len[c][index]));
  end
endfunction

function automatic macl_sig_packet make_packet(byte unsigned bytes[$], bit empty_last = 0);
  macl_sig_packet p;

  p = new(16'(next_tag));
  next_tag++;
  p.from_bytes(bytes, empty_last);
  return p;
endfunction

function automatic macl_sig_packet random_packet(int min_len, int max_len, int hits, int near,
                                                 int alphabet = 0);
  byte unsigned bytes[$];

  fill_random(bytes, rng.range(min_len, max_len), alphabet);
  embed_random(bytes, hits, near);
  return make_packet(bytes, rng.chance(25));
endfunction

task automatic send(macl_sig_packet p);
  drv.push(p);
endtask

task automatic random_traffic(int packets, int min_len, int max_len, int alphabet = 0);
  int length;

  for (int i = 0; i < packets; i++) begin
    length = rng.range(min_len, max_len);
    send(random_packet(
         length, length, rng.below(length / 12 + 2), rng.below(length / 24 + 2), alphabet));
  end
endtask
