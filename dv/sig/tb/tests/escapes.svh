// ============================================================================
// escapes.svh
// Readback register hold and reset value tests
// ============================================================================

// -----------------------------------------------------------------------------
// Readback expectation
// -----------------------------------------------------------------------------
// Words the readback registers must hold, taken from the builder
bit [31:0] rb_want_bytes[STAGE_WORDS];
bit [31:0] rb_want_meta;
bit [31:0] rb_want_pilot;

function automatic void rb_want_reset();
  foreach (rb_want_bytes[k]) rb_want_bytes[k] = '0;
  rb_want_meta  = '0;
  rb_want_pilot = '0;
endfunction

function automatic void built_entry(int cls, int index, output bit [31:0] words[9]);
  for (int k = 0; k < ENTRY_WORDS; k++) words[k] = macl_sig_table_entry_word(cls, index, k);
endfunction

task automatic rb_read_entry(int cls, int index);
  bit [31:0] words[9];

  regs.write(REG_TBL_CMD, tbl_cmd(cls, 1, index, 1));
  built_entry(cls, index, words);
  for (int k = 0; k < STAGE_WORDS; k++) rb_want_bytes[k] = words[k];
  rb_want_meta = words[ENTRY_WORD_META];
endtask

task automatic rb_read_pilot(int cls, int bucket);
  regs.write(REG_TBL_CMD, tbl_cmd(cls, 0, bucket, 1));
  rb_want_pilot = 32'(macl_sig_table_pilot(cls, bucket));
endtask

// Every readback register, the first one right after the B response
task automatic rb_check(string where);
  bit [31:0] data;
  bit [31:0] want;
  bit [11:0] addr;

  for (int r = 0; r < STAGE_WORDS + 2; r++) begin
    if (r < STAGE_WORDS) begin
      addr = REG_RB_BYTES0 + 12'(4 * r);
      want = rb_want_bytes[r];
    end else if (r == STAGE_WORDS) begin
      addr = REG_RB_META;
      want = rb_want_meta;
    end else begin
      addr = REG_RB_PILOT;
      want = rb_want_pilot;
    end
    regs.read(addr, data, r == 0);
    if (data !== want) begin
      port_errors++;
      $display("[%0t] READBACK ERROR: %s: %h reads %h, expected %h", $time, where, addr, data,
               want);
    end
  end
endtask

// -----------------------------------------------------------------------------
// Table writes around a readback
// -----------------------------------------------------------------------------
// Entries and pilots of every class rewritten with their built words, so
// the loaded set stays as it was
task automatic rb_rewrite(int writes);
  bit [31:0] words  [9];
  int        c;
  int        index;
  int        bucket;

  for (int w = 0; w < writes; w++) begin
    c = rng.below(NUM_CLASSES);
    if (macl_sig_table_count(c) > 0) begin
      index = rng.below(macl_sig_table_count(c));
      built_entry(c, index, words);
      regs.write_entry(c, index, words);
    end
    bucket = rng.below(CAPACITY[c] / 4);
    regs.write_pilot(c, bucket, 16'(macl_sig_table_pilot(c, bucket)));
  end
endtask

// The entry and bucket just read get other words, which the readback
// registers must not take, then their own words back
task automatic rb_overwrite(int cls, int index, int bucket);
  bit [31:0] words[9];

  built_entry(cls, (index + 1) % macl_sig_table_count(cls), words);
  regs.write_entry(cls, index, words);
  rb_check("after a write over the entry read");
  regs.write_pilot(cls, bucket, ~16'(macl_sig_table_pilot(cls, bucket)));
  rb_check("after a write over the bucket read");
  built_entry(cls, index, words);
  regs.write_entry(cls, index, words);
  regs.write_pilot(cls, bucket, 16'(macl_sig_table_pilot(cls, bucket)));
endtask

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
// Readback registers change only at a table read of their own kind: not
// at table writes, lookups or reads of the other kind
task automatic test_readback_hold();
  int index;
  int bucket;

  generate_full(KIND_RANDOM, 64'(seed) * 1000);
  build_tables();
  load_tables(0, 0);
  rb_want_reset();
  rb_check("after the load, before any table read");

  for (int c = 0; c < NUM_CLASSES; c++) begin
    index  = rng.below(macl_sig_table_count(c));
    bucket = rng.below(CAPACITY[c] / 4);
    rb_read_entry(c, index);
    rb_check("after an entry read");
    rb_rewrite(6);
    rb_check("after table writes");
    rb_overwrite(c, index, bucket);
    rb_check("after the entry and bucket were restored");
    rb_read_pilot(c, bucket);
    rb_check("after a pilot read");
    rb_rewrite(6);
    rb_check("after table writes");
    rb_overwrite(c, index, bucket);
    rb_check("after the entry and bucket were restored");
  end

  // lookups read copy 0 of every table while the matcher runs
  enable_matcher();
  mon.ready_percent = 90;
  random_traffic(150, 1, 300);
  wait_cycles(300);
  check(!drv.idle(), "traffic ended before the readback registers were read");
  rb_check("during traffic");
  drain();
  rb_check("after traffic");
  stop_matcher();
  rb_check("after the stop");
  rb_rewrite(4);
  rb_check("after table writes once stopped");
endtask

// The readback registers read 0 after a reset until the first table read,
// though the tables keep their contents
task automatic test_readback_reset();
  int c;
  int index;
  int bucket;

  load_random_full();
  for (int round = 0; round < 3; round++) begin
    mon.ready_percent = 90;
    random_traffic(100, 1, 300);
    if (round == 2) begin
      // stopped, with both kinds read just before the reset
      drain();
      stop_matcher();
      rb_read_entry(rng.below(NUM_CLASSES), 0);
      rb_read_pilot(rng.below(NUM_CLASSES), 0);
    end else begin
      wait_cycles(rng.range(800, 2500));
      check(!drv.idle() || drv.presenting, "traffic ended before the reset");
    end
    @(posedge clk_i);
    apply_reset(rng.range(1, 6), rng.range(1, 4));
    drv.check_closed = 1;
    rb_want_reset();
    rb_check("after reset");
    rb_rewrite(4);
    rb_check("after table writes following the reset");

    // one kind read first, the other still at its reset value
    c      = rng.below(NUM_CLASSES);
    index  = rng.below(macl_sig_table_count(c));
    bucket = rng.below(CAPACITY[c] / 4);
    if (round == 1) begin
      rb_read_entry(c, index);
      rb_check("after the first entry read since reset");
      rb_read_pilot(c, bucket);
    end else begin
      rb_read_pilot(c, bucket);
      rb_check("after the first pilot read since reset");
      rb_read_entry(c, index);
    end
    rb_check("after both reads");
    reload_after_reset();
  end
  random_traffic(60, 1, 300);
  drain();
endtask
