// ============================================================================
// soak_tables.svh
// Soak test state, signature sets and table loading
// ============================================================================

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
typedef enum int {
  PLAN_KEEP,
  PLAN_NEW,
  PLAN_REBUILD,
  PLAN_EMPTY
} soak_plan_e;

localparam int SOAK_STALE = 64;
localparam int SOAK_PLANS = 4;

longint       soak_end;
bit           soak_fired;
int unsigned  soak_reset_mode;

// Hardware tables of a held class match the C tables, and its seed and
// count registers hold their values when regs_valid is set.
bit           soak_held             [NUM_CLASSES];
bit           soak_regs_valid       [NUM_CLASSES];
bit           soak_loading;

// table command in flight, which a reset leaves undecided
bit           soak_cmd_open;
int           soak_cmd_cls;
bit           soak_cmd_entry;
int           soak_cmd_index;

// signatures of retired sets, planted as strings that must not match
byte unsigned soak_stale            [ SOAK_STALE] [32];
int           soak_stale_len        [ SOAK_STALE];
int           soak_stale_count;
int           soak_stale_next;

int unsigned  soak_oversize_left;
longint       soak_load_cycles;
bit           soak_closing;

// statistics
int unsigned  soak_rounds;
int unsigned  soak_plan_count       [ SOAK_PLANS];
int unsigned  soak_full_loads;
int unsigned  soak_empty_rounds;
int unsigned  soak_inside_stops;
int unsigned  soak_quiet_stops;
int unsigned  soak_reenables;
int unsigned  soak_races;
int unsigned  soak_high_counts;
int unsigned  soak_unloaded_runs;
int unsigned  soak_resets;
int unsigned  soak_bounded_reads;
int unsigned  soak_readbacks;
int unsigned  soak_refused_running;
int unsigned  soak_refused_stopping;
int unsigned  soak_stopping_windows;
int unsigned  soak_framing_sent;
int unsigned  soak_oversize_sent;
int unsigned  soak_stale_planted;
longint       soak_packets_total;
longint       soak_matches_total;
longint       soak_framing_total;

// irq_o against ERR_STATUS and IRQ_ENABLE, whenever no register access is
// open and the prediction has held for three cycles
bit           soak_irq_watch;
bit           soak_write_open;
bit           soak_read_open;
int           soak_irq_settle;
bit           soak_irq_last;
longint       soak_irq_checks;
longint       soak_irq_high;

always @(negedge clk_i) begin
  bit busy;
  bit expected;

  if (soak_irq_watch) begin
    if (in_reset || tb_if.rst_ni !== 1'b1) begin
      soak_write_open = 0;
      soak_read_open  = 0;
    end
    busy = in_reset || tb_if.rst_ni !== 1'b1 || soak_write_open || soak_read_open ||
        tb_if.s_axi_awvalid_i === 1'b1 || tb_if.s_axi_wvalid_i === 1'b1 ||
        tb_if.s_axi_arvalid_i === 1'b1;
    if (tb_if.s_axi_awvalid_i === 1'b1 || tb_if.s_axi_wvalid_i === 1'b1) soak_write_open = 1;
    if (tb_if.s_axi_bvalid_o === 1'b1 && tb_if.s_axi_bready_i === 1'b1) soak_write_open = 0;
    if (tb_if.s_axi_arvalid_i === 1'b1) soak_read_open = 1;
    if (tb_if.s_axi_rvalid_o === 1'b1 && tb_if.s_axi_rready_i === 1'b1) soak_read_open = 0;
    expected = |(regs.err_expected() & regs.irq_enable);
    if (busy || expected != soak_irq_last) soak_irq_settle = 3;
    else if (soak_irq_settle > 0) soak_irq_settle--;
    soak_irq_last = expected;
    if (soak_irq_settle == 0) begin
      soak_irq_checks++;
      if (expected) soak_irq_high++;
      if (tb_if.irq_o !== expected) begin
        port_errors++;
        $display("[%0t] IRQ ERROR: irq_o %b, expected %b (ERR_STATUS %h, IRQ_ENABLE %h)", $time,
                 tb_if.irq_o, expected, regs.err_expected(), regs.irq_enable);
      end
    end
  end
end

function automatic bit [63:0] soak_seed64();
  return rng.chance(5) ? 64'h0 : rng.next64();
endfunction

// -----------------------------------------------------------------------------
// Sets
// -----------------------------------------------------------------------------
// Sets stay small once the cycle budget is nearly spent
function automatic int soak_size(int cls);
  int r;

  r = rng.below(100);
  if (longint'(tb_if.cycle) > soak_end - 30000) r = r % 60;
  if (r < 25) return rng.range(1, 8);
  if (r < 60) return rng.range(9, CAPACITY[cls] / 16);
  if (r < 82) return rng.range(CAPACITY[cls] / 16 + 1, CAPACITY[cls] / 2);
  if (r < 90) return rng.range(CAPACITY[cls] / 2 + 1, CAPACITY[cls] - 1);
  return CAPACITY[cls];
endfunction

function automatic int soak_kind();
  int r;

  r = rng.below(100);
  if (r < 70) return KIND_RANDOM;
  if (r < 80) return KIND_COUNTER;
  if (r < 90) return KIND_ASCII;
  return KIND_PREFIX;
endfunction

function automatic void soak_retire(int cls);
  int size;
  int index;

  size = macl_sig_set_size(cls);
  for (int k = 0; k < 8 && size > 0; k++) begin
    index = rng.below(size);
    soak_stale_len[soak_stale_next] = macl_sig_set_length(cls, index);
    for (int p = 0; p < soak_stale_len[soak_stale_next]; p++)
    soak_stale[soak_stale_next][p] = 8'(macl_sig_set_byte(cls, index, p));
    soak_stale_next = (soak_stale_next + 1) % SOAK_STALE;
    if (soak_stale_count < SOAK_STALE) soak_stale_count++;
  end
endfunction

// Suffixes of signatures of the longer classes
function automatic void soak_add_suffixes(int cls);
  int words  [32];
  int longer;
  int index;
  int source;
  int length;

  for (int k = 0; k < 4; k++) begin
    longer = rng.range(cls + 1, NUM_CLASSES - 1);
    if (macl_sig_set_size(longer) == 0) continue;
    index  = rng.below(macl_sig_set_size(longer));
    source = macl_sig_set_length(longer, index);
    length = rng.range(MIN_LEN[cls], MAX_LEN[cls]);
    for (int p = 0; p < 32; p++)
    words[p] = (p < length) ? macl_sig_set_byte(longer, index, source - length + p) : 0;
    void'(macl_sig_set_add(words, length, int'(rng.below(65536))));
  end
endfunction

task automatic soak_new_set(int cls);
  int n;
  int added;

  soak_retire(cls);
  macl_sig_set_clear_class(cls);
  n = soak_size(cls);
  if (n >= 2 && rng.chance(20)) begin
    added = macl_sig_set_generate(soak_kind(), cls, n / 2, longint'(rng.below(1 << 20)));
    check(added >= 0, $sformatf("set generation of class %0d failed (%0d)", cls, added));
  end
  added = macl_sig_set_generate(soak_kind(), cls, n - macl_sig_set_size(cls),
                                longint'(rng.below(1 << 20)));
  check(added >= 0, $sformatf("set generation of class %0d failed (%0d)", cls, added));
  if (cls < NUM_CLASSES - 1 && rng.chance(20) && macl_sig_set_size(cls) < CAPACITY[cls])
    soak_add_suffixes(cls);
endtask

function automatic soak_plan_e soak_choose_plan(int cls);
  int r;

  r = rng.below(100);
  if (soak_closing) return soak_held[cls] ? PLAN_KEEP : PLAN_EMPTY;
  if (!soak_held[cls]) begin
    if (r < 15 && macl_sig_set_size(cls) > 0) return PLAN_REBUILD;
    if (r < 27) return PLAN_EMPTY;
    return PLAN_NEW;
  end
  if (r < 45 || (!soak_regs_valid[cls] && r < 70)) return PLAN_KEEP;
  if (r < 80) return PLAN_NEW;
  if (r < 88 && macl_sig_set_size(cls) > 0) return PLAN_REBUILD;
  return PLAN_EMPTY;
endfunction

// Classes are changed longest first, so that suffixes come from final sets
task automatic soak_plan_sets(output soak_plan_e plan[NUM_CLASSES]);
  int result;

  for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
    plan[c] = soak_choose_plan(c);
    soak_plan_count[plan[c]]++;
    if (plan[c] != PLAN_KEEP) begin
      soak_held[c] = 0;
      soak_regs_valid[c] = 0;
    end
    case (plan[c])
      PLAN_NEW: soak_new_set(c);
      PLAN_EMPTY: begin
        soak_retire(c);
        macl_sig_set_clear_class(c);
      end
      default:  ;
    endcase
  end
  for (int c = 0; c < NUM_CLASSES; c++) begin
    if (plan[c] == PLAN_KEEP) continue;
    macl_sig_build_seed_base(c, soak_seed64());
    result = macl_sig_build(c);
    check(result == 0, $sformatf("table build of class %0d failed", c));
    if (macl_sig_table_count(c) == CAPACITY[c]) soak_full_loads++;
  end
  $display("[%s] round %0d at cycle %0d: plans %s %s %s, counts %0d %0d %0d", test_name,
           soak_rounds, tb_if.cycle, plan[0].name(), plan[1].name(), plan[2].name(),
           macl_sig_table_count(0), macl_sig_table_count(1), macl_sig_table_count(2));
endtask

// -----------------------------------------------------------------------------
// Loading
// -----------------------------------------------------------------------------
task automatic soak_write_pilot(int cls, int bucket, bit [15:0] pilot);
  soak_cmd_cls   = cls;
  soak_cmd_entry = 0;
  soak_cmd_index = bucket;
  soak_cmd_open  = 1;
  regs.write_pilot(cls, bucket, pilot);
  soak_cmd_open = 0;
endtask

// Staging words above the class's longest signature keep whatever they
// hold, because the entry does not store them.
task automatic soak_write_entry(int cls, int index, bit [31:0] words[9]);
  for (int k = 0; k < STAGE_WORDS; k++) begin
    if (4 * k < MAX_LEN[cls] && words[k] != regs.stage_bytes[k])
      regs.write(REG_STAGE_BYTES0 + 12'(4 * k), words[k]);
  end
  if (words[8] != regs.stage_meta) regs.write(REG_STAGE_META, words[8]);
  soak_cmd_cls   = cls;
  soak_cmd_entry = 1;
  soak_cmd_index = index;
  soak_cmd_open  = 1;
  regs.write(REG_TBL_CMD, tbl_cmd(cls, 1, index, 0));
  soak_cmd_open = 0;
endtask

function automatic bit soak_entry_held(int cls, int index, bit [31:0] words[9]);
  bit [287:0] stored;

  if (!regs.entry_table[cls].exists(index)) return 0;
  for (int p = 0; p < 32; p++) stored[8*p+:8] = (p < MAX_LEN[cls]) ? words[p/4][8*(p%4)+:8] : 8'h00;
  stored[256+:32] = words[8] & 32'h003F_FFFF;
  return stored == regs.entry_table[cls][index];
endfunction

// A register word written whole, or byte by byte in random order
task automatic soak_write_word(bit [11:0] addr, bit [31:0] data);
  int lanes [4];
  int other;
  int swap;

  if (rng.chance(70)) begin
    regs.write(addr, data);
    return;
  end
  foreach (lanes[k]) lanes[k] = k;
  for (int k = 3; k > 0; k--) begin
    other = rng.below(k + 1);
    swap = lanes[k];
    lanes[k] = lanes[other];
    lanes[other] = swap;
  end
  foreach (lanes[k])
    regs.write(addr, rng.next32() & ~(32'hFF << (8 * lanes[k])) | data & (32'hFF << (8 * lanes[k])),
               4'(1 << lanes[k]));
endtask

task automatic soak_write_seed(int cls);
  longint s;

  s = macl_sig_table_seed(cls);
  if (rng.chance(50)) begin
    soak_write_word(seed_addr(cls, 0), s[31:0]);
    soak_write_word(seed_addr(cls, 1), s[63:32]);
  end else begin
    soak_write_word(seed_addr(cls, 1), s[63:32]);
    soak_write_word(seed_addr(cls, 0), s[31:0]);
  end
endtask

// A count in byte writes may pass through a value above the capacity,
// which is refused, so a whole-word write follows where needed.
task automatic soak_write_count(int cls);
  bit [31:0] n;

  n = macl_sig_table_count(cls);
  soak_write_word(count_addr(cls), n);
  if (regs.count[cls] != n) regs.write(count_addr(cls), n);
endtask

// Refused and harmless accesses while stopped
task automatic soak_stopped_noise();
  bit [31:0] data;
  int        c;
  int        length;

  c = rng.below(NUM_CLASSES);
  case (rng.below(
      9
  ))
    0: regs.write(REG_TBL_CMD, tbl_cmd(3, rng.below(2), rng.below(2048), rng.below(2)));
    1: regs.write(REG_TBL_CMD, tbl_cmd(c, 0, rng.range(CAPACITY[c] / 4, 2047), rng.below(2)));
    2: begin
      if (CAPACITY[c] < 2048)
        regs.write(REG_TBL_CMD, tbl_cmd(c, 1, rng.range(CAPACITY[c], 2047), rng.below(2)));
    end
    3: begin
      do length = rng.below(64); while (length >= MIN_LEN[c] && length <= MAX_LEN[c]);
      regs.write(REG_STAGE_META, {10'h0, 6'(length), 16'(rng.next32())});
      regs.write(REG_TBL_CMD, tbl_cmd(c, 1, rng.below(CAPACITY[c]), 0));
    end
    4: begin
      if (rng.chance(50))
        regs.write(count_addr(c), CAPACITY[c] + 1 + rng.below(32'hFFF - CAPACITY[c]));
      else soak_count_high_write(c);
    end
    5: begin
      if (rng.chance(50)) regs.read_pilot(c, rng.below(CAPACITY[c] / 4));
      else regs.read_entry(c, rng.below(CAPACITY[c]));
    end
    6: soak_decode_noise();
    7: begin
      if (rng.chance(50))
        soak_race(REG_TBL_CMD, tbl_cmd(c, 0, rng.below(CAPACITY[c] / 4), 1), REG_RB_PILOT);
      else
        soak_race(REG_TBL_CMD, tbl_cmd(c, 1, rng.below(CAPACITY[c]), 1), rng.chance(50
                  ) ? REG_RB_META : REG_RB_BYTES0 + 12'(4 * rng.below(STAGE_WORDS)));
    end
    default: begin
      regs.read(count_addr(c), data);
      regs.read(seed_addr(c, rng.below(2)), data);
    end
  endcase
endtask

// A write and a read offered in the same cycle. The write is served first,
// so the read returns what the write left.
task automatic soak_race(bit [11:0] write_addr, bit [31:0] value, bit [11:0] read_addr);
  bit [31:0] data;
  bit [31:0] expected;
  bit [31:0] care;
  bit [ 1:0] resp;

  fork
    regs.write(write_addr, value, 4'hF, 1);
    axi.read(read_addr, data, resp, 1);
  join
  regs.expect_read(read_addr, regs.quiet(), expected, care);
  soak_races++;
  if (resp !== RESP_OKAY || (data & care) !== (expected & care)) begin
    port_errors++;
    $display(
        "[%0t] REGISTER ERROR: read %h offered with a write of %h to %h: %h resp %0d, expected %h (mask %h)",
        $time, read_addr, value, write_addr, data, resp, expected, care);
  end
endtask

// The register predictor compares bits 11:0 of a count write, so a write
// with a higher bit set is checked here against the whole-word rule.
task automatic soak_count_high_write(int cls);
  bit [31:0] data;
  bit [ 3:0] strb;
  bit [ 1:0] resp;

  data     = rng.next32();
  data[16] = 1'b1;
  strb     = 4'(rng.next32()) | 4'h4;
  axi.write(count_addr(cls), data, strb, resp);
  regs.refused++;
  soak_high_counts++;
  if (resp !== RESP_SLVERR) begin
    port_errors++;
    $display("[%0t] REGISTER ERROR: write %h data %h strb %h: resp %0d, expected SLVERR (bit %0d)",
             $time, count_addr(cls), data, strb, resp, ERR_COUNT_RANGE);
  end
  regs.err_status[ERR_COUNT_RANGE] = 1'b1;
  regs.check_reg(count_addr(cls));
endtask

task automatic soak_load(soak_plan_e plan[NUM_CLASSES]);
  bit     [31:0] words  [          9];
  bit     [15:0] pilot;
  int            order  [NUM_CLASSES];
  int            swap;
  int            other;
  int            c;
  int            n;
  int            length;
  bit            junk;
  longint        start;

  start = longint'(tb_if.cycle);
  check(regs.state == regs.STATE_STOPPED, "soak_load: matcher not stopped");
  soak_loading  = 1;
  axi.max_delay = rng.range(0, 2);
  foreach (order[k]) order[k] = k;
  for (int k = NUM_CLASSES - 1; k > 0; k--) begin
    other = rng.below(k + 1);
    swap = order[k];
    order[k] = order[other];
    order[other] = swap;
  end
  for (int k = 0; k < NUM_CLASSES; k++) begin
    c = order[k];
    if (plan[c] == PLAN_KEEP) continue;
    soak_write_seed(c);
    n = macl_sig_table_count(c);
    junk = rng.chance(40);
    if (n > 0) begin
      for (int b = 0; b < CAPACITY[c] / 4; b++) begin
        pilot = 16'(macl_sig_table_pilot(c, b));
        if (!regs.pilot_table[c].exists(b) || regs.pilot_table[c][b] != {16'h0, pilot})
          soak_write_pilot(c, b, pilot);
        if (rng.chance(1)) soak_stopped_noise();
      end
    end
    for (int i = 0; i < n; i++) begin
      for (int w = 0; w < ENTRY_WORDS; w++) words[w] = macl_sig_table_entry_word(c, i, w);
      if (junk) begin
        length = words[8][21:16];
        for (int p = length; p < 32; p++) words[p/4][8*(p%4)+:8] = 8'(rng.next32());
      end
      if (!soak_entry_held(c, i, words)) soak_write_entry(c, i, words);
      if (rng.chance(1)) soak_stopped_noise();
    end
    soak_held[c] = 1;
  end

  // seeds lost to a reset, then every count
  for (c = 0; c < NUM_CLASSES; c++) begin
    if (plan[c] == PLAN_KEEP && (!soak_regs_valid[c] || rng.chance(25))) soak_write_seed(c);
  end
  for (c = 0; c < NUM_CLASSES; c++) begin
    if (plan[c] != PLAN_KEEP || !soak_regs_valid[c] || rng.chance(25)) soak_write_count(c);
    soak_regs_valid[c] = 1;
  end
  soak_loading = 0;
  soak_load_cycles = longint'(tb_if.cycle) - start;
  $display("[%s] round %0d: load took %0d cycles", test_name, soak_rounds, soak_load_cycles);
endtask

// Pilots and entries of every class, counts and seeds, against what was
// written
task automatic soak_readback();
  int c;
  int n;
  int reads;

  reads = rng.range(2, 8);
  for (int k = 0; k < reads; k++) begin
    c = rng.below(NUM_CLASSES);
    n = macl_sig_table_count(c);
    if (rng.chance(40)) regs.read_pilot(c, rng.below(CAPACITY[c] / 4));
    else regs.read_entry(c, (n > 0 && rng.chance(80)) ? rng.below(n) : rng.below(CAPACITY[c]));
    soak_readbacks++;
  end
  c = rng.below(NUM_CLASSES);
  regs.check_reg(count_addr(c));
  regs.check_reg(seed_addr(c, 0));
  regs.check_reg(seed_addr(c, 1));
endtask
