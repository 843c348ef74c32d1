// ============================================================================
// registers.svh
// Matcher tests of registers, refusals and the interrupt
// ============================================================================

// Disable in mid-packet, reload another set, enable
task automatic test_disable_reload();
  macl_sig_packet p;
  bit             was_inside;

  load_random_full();
  mon.ready_percent = 90;
  for (int round = 0; round < 2; round++) begin
    send(random_packet(3000, 4000, 60, 10));
    random_traffic(20, 1, 300);
    while (!(drv.in_packet && drv.beat > 40)) @(posedge clk_i);
    @(posedge clk_i);
    regs.write(REG_CTRL, 32'h0);
    was_inside = drv.in_packet;
    drv.check_closed = 1;
    check(was_inside, "ENABLE cleared outside the long packet");
    // the rest of the packet is accepted
    while (drv.in_packet) @(posedge clk_i);
    regs.stop();
    check(drv.q.size() > 0, "no packet left waiting");
    $display("[%s] stopped after the packet, %0d packets waiting", test_name, drv.q.size());
    wait_cycles(100);
    if (round == 0) generate_full(KIND_RANDOM, 64'(seed) * 1000 + 500);
    else generate_full(KIND_ASCII, 64'(seed) * 1000 + 900);
    build_tables();
    load_tables();
    drain();
  end
endtask

// A full set loaded and read back ahead of ENABLE, so that the readback
// registers hold known values when the refused reads meet them
task automatic load_read_back();
  int cls;

  generate_full(KIND_RANDOM, 64'(seed) * 1000);
  build_tables();
  load_tables(0, 0);
  cls = rng.below(NUM_CLASSES);
  regs.read_entry(cls, rng.below(macl_sig_table_count(cls)));
  cls = rng.below(NUM_CLASSES);
  regs.read_pilot(cls, rng.below(CAPACITY[cls] / 4));
  check(regs.rb_entry_known && regs.rb_pilot_known, "readback registers not known at ENABLE");
  enable_matcher();
endtask

// Table, count and seed accesses while enabled, with traffic (finding 3)
task automatic test_busy_traffic();
  longint prior;

  load_read_back();
  mon.ready_percent = 100;
  for (int i = 0; i < 150; i++) send(random_packet(64, 512, 3, 2));
  prior = regs.refused;
  drv.start_measure();
  mon.start_measure();
  sb.start_excess();
  wait_cycles(50);
  guarded_accesses();
  check(!drv.idle(), "traffic ended prior the accesses did");
  measured_run("traffic during refused accesses", 1, 0);
  check_busy_refusals(prior);
  stop_matcher();
  check_unchanged();
  enable_matcher();
  random_traffic(50, 1, 300);
  drain();
endtask

// The same accesses while enabled with no traffic (finding 3)
task automatic test_busy_idle();
  longint prior;

  load_read_back();
  random_traffic(20, 1, 200);
  drain();
  prior = regs.refused;
  guarded_accesses();
  check_busy_refusals(prior);
  // tables, counts and seeds unchanged for the lookups
  random_traffic(100, 1, 300);
  drain();
  stop_matcher();
  check_unchanged();
endtask

// Readback of every pilot and every entry of every class
task automatic test_readback();
  generate_full(KIND_RANDOM, 64'(seed) * 1000);
  build_tables();
  load_tables(1, 0);
  for (int c = 0; c < NUM_CLASSES; c++) begin
    for (int b = 0; b < CAPACITY[c] / 4; b++) regs.read_pilot(c, b);
    for (int i = 0; i < macl_sig_table_count(c); i++) regs.read_entry(c, i);
  end
  $display("[%s] every table read back, %0d register accesses", test_name, axi.accesses);
  enable_matcher();
  random_traffic(100, 1, 300);
  drain();
endtask

// Refused accesses in the stopped state, their order and the strobes
task automatic test_register_errors();
  bit [11:0] unmapped[] = '{
      12'h014,
      12'h018,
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
      12'h200,
      12'h800,
      12'hFFC
  };
  bit [11:0] read_only[] = '{
      REG_ID,
      REG_STATUS,
      REG_PACKETS,
      REG_MATCHES,
      REG_FRAMING,
      REG_CAPACITY0,
      REG_CAPACITY0 + 4,
      REG_CAPACITY0 + 8,
      REG_RB_BYTES0,
      REG_RB_BYTES0 + 28,
      REG_RB_META,
      REG_RB_PILOT
  };
  bit [31:0] data;
  int index;
  int bad_length[3][4] = '{'{3, 8, 0, 63}, '{7, 16, 4, 33}, '{15, 33, 0, 48}};

  load_random_full(0);
  stop_matcher();
  regs.write(REG_IRQ_ENABLE, 32'h7F);
  foreach (unmapped[i]) begin
    regs.read(unmapped[i], data);
    regs.write(unmapped[i], rng.next32());
  end
  foreach (read_only[i]) regs.write(read_only[i], rng.next32());
  regs.read(REG_TBL_CMD, data);
  regs.write(REG_TBL_CMD, tbl_cmd(0, 0, 0, 1), 4'h7);
  regs.write(REG_TBL_CMD, tbl_cmd(0, 0, 0, 1), 4'hE);
  regs.write(REG_TBL_CMD, tbl_cmd(0, 0, 0, 1), 4'h0);
  regs.check_reg(REG_ERR_STATUS);
  check_irq("after decode errors");

  // class and index range
  regs.write(REG_TBL_CMD, tbl_cmd(3, 0, 0, 1));
  regs.write(REG_TBL_CMD, tbl_cmd(3, 1, 0, 0));
  for (int c = 0; c < NUM_CLASSES; c++) begin
    regs.write(REG_TBL_CMD, tbl_cmd(c, 0, CAPACITY[c] / 4, 1));
    regs.write(REG_TBL_CMD, tbl_cmd(c, 0, CAPACITY[c] / 4, 0));
    regs.write(REG_TBL_CMD, tbl_cmd(c, 0, 2047, 0));
    if (CAPACITY[c] < 2048) begin
      regs.write(REG_TBL_CMD, tbl_cmd(c, 1, CAPACITY[c], 1));
      regs.write(REG_TBL_CMD, tbl_cmd(c, 1, 2047, 0));
    end
    regs.read_pilot(c, CAPACITY[c] / 4 - 1);
    regs.read_entry(c, macl_sig_table_count(c) - 1);
  end

  // entry lengths: refused for writes only, and after the index check
  for (int c = 0; c < NUM_CLASSES; c++) begin
    foreach (bad_length[c][j]) begin
      index = rng.below(macl_sig_table_count(c));
      regs.write(REG_STAGE_META, {10'h0, 6'(bad_length[c][j]), 16'(rng.next32())});
      regs.write(REG_TBL_CMD, tbl_cmd(c, 1, index, 0));
      regs.read_entry(c, index);
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, rng.below(CAPACITY[c] / 4), 1));
      regs.write(REG_TBL_CMD, tbl_cmd(3, 1, 0, 0));
    end
  end
  regs.check_reg(REG_ERR_STATUS);

  // count range, also after the strobes
  for (int c = 0; c < NUM_CLASSES; c++) begin
    regs.write(count_addr(c), CAPACITY[c] + 1);
    regs.write(count_addr(c), 32'hFFF);
    regs.write(count_addr(c), CAPACITY[c]);
    regs.write(count_addr(c), 32'h0000_0F00, 4'h2);
    regs.write(count_addr(c), 32'h0000_0003, 4'h1);
    regs.check_reg(count_addr(c));
    regs.write(count_addr(c), 32'h0000_0000, 4'h2);
    regs.check_reg(count_addr(c));
    regs.write(count_addr(c), macl_sig_table_count(c));
  end
  regs.check_reg(REG_ERR_STATUS);

  // strobes on seeds, staging and the error bits
  for (int c = 0; c < NUM_CLASSES; c++) begin
    regs.write(seed_addr(c, 0), rng.next32(), 4'(rng.next32()));
    regs.write(seed_addr(c, 1), rng.next32(), 4'(rng.next32()));
    regs.check_reg(seed_addr(c, 0));
    regs.check_reg(seed_addr(c, 1));
  end
  for (int k = 0; k < STAGE_WORDS; k++) begin
    regs.write(REG_STAGE_BYTES0 + 12'(4 * k), rng.next32(), 4'(rng.next32()));
    regs.check_reg(REG_STAGE_BYTES0 + 12'(4 * k));
  end
  regs.write(REG_STAGE_META, rng.next32(), 4'(rng.next32()));
  regs.check_reg(REG_STAGE_META);
  regs.write(REG_STAGE_PILOT, rng.next32(), 4'(rng.next32()));
  regs.check_reg(REG_STAGE_PILOT);
  regs.write(REG_IRQ_ENABLE, 32'hFFFF_FF00, 4'hE);
  regs.check_reg(REG_IRQ_ENABLE);
  regs.write(REG_ERR_STATUS, 32'hFF, 4'h2);
  regs.check_reg(REG_ERR_STATUS);
  check_irq("error bits kept under other strobes");
  regs.write(REG_ERR_STATUS, 32'h28);
  regs.check_reg(REG_ERR_STATUS);
  regs.write(REG_ERR_STATUS, 32'hFFFF_FFFF);
  regs.check_reg(REG_ERR_STATUS);
  check_irq("error bits cleared");
  for (int c = 0; c < NUM_CLASSES; c++) regs.check_reg(REG_CAPACITY0 + 12'(4 * c));
  regs.check_reg(REG_ID);

  // the set still matches after the refusals
  for (int c = 0; c < NUM_CLASSES; c++) begin
    s_reload_seed(c);
  end
  enable_matcher();
  random_traffic(100, 1, 300);
  drain();
endtask

// Interrupt and counters against the model's events
task automatic test_irq_counters();
  macl_sig_packet        p;
  byte unsigned          bytes[$];
  bit             [31:0] data;

  load_random_full();
  regs.write(REG_IRQ_ENABLE, 32'h7F);
  check_irq("enabled, no error");
  random_traffic(40, 1, 200);
  drain();
  check_counters();
  check_irq("clean traffic");

  // framing, through the end event
  p = random_packet(16, 64, 3, 0);
  p.keep[0] = 8'h7F;
  send(p);
  drain();
  check_irq_edge(1, sb.last_handover, sb.last_handover + 2, "FRAMING end event");
  check_counters();
  regs.write(REG_ERR_STATUS, 32'h1);
  check_irq_edge(0, axi.w_edge, axi.b_edge + 2, "FRAMING cleared");

  // oversize
  fill_random(bytes, 65600, 0);
  embed_random(bytes, 20, 0);
  send(make_packet(bytes));
  drain();
  check_counters();
  check_irq("OVERSIZE");
  regs.write(REG_ERR_STATUS, 32'h2);
  check_irq("OVERSIZE cleared");

  // BUSY under a mask that excludes it, then included
  regs.write(REG_IRQ_ENABLE, 32'h7B);
  regs.read(count_addr(0), data);
  check_irq("BUSY masked");
  regs.write(REG_IRQ_ENABLE, 32'h04, 4'h1);
  check_irq_edge(1, axi.w_edge, axi.b_edge + 2, "BUSY unmasked");
  regs.write(REG_ERR_STATUS, 32'h4);
  check_irq("BUSY cleared");

  // register refusals one by one while stopped
  stop_matcher();
  regs.write(REG_IRQ_ENABLE, 32'h7F);
  regs.write(REG_STAGE_META, 32'h0003_0000);
  regs.write(REG_TBL_CMD, tbl_cmd(0, 1, 0, 0));
  check_irq_edge(1, axi.w_edge, axi.b_edge + 2, "ENTRY_LENGTH refusal");
  regs.write(REG_ERR_STATUS, 32'h8);
  check_irq("ENTRY_LENGTH cleared");
  regs.write(count_addr(1), 32'h801);
  check_irq("COUNT_RANGE");
  regs.write(REG_ERR_STATUS, 32'h10);
  regs.write(REG_TBL_CMD, tbl_cmd(3, 0, 0, 1));
  check_irq("INDEX_RANGE");
  regs.write(REG_ERR_STATUS, 32'h20);
  regs.write(REG_ID, 32'h0);
  check_irq("DECODE");
  regs.write(REG_ERR_STATUS, 32'h40);
  check_irq("all cleared");
  regs.check_reg(REG_ERR_STATUS);
  for (int c = 0; c < NUM_CLASSES; c++) s_reload_seed(c);
  enable_matcher();
  random_traffic(60, 1, 300);
  drain();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Unused TBL_CMD bits (finding 6)
// -----------------------------------------------------------------------------
localparam bit [31:0] TBL_CMD_UNUSED = 32'hFEFE_C800;

task automatic unused_entry_check(int cls, int index, bit [31:0] words[9]);
  bit [31:0] data;

  regs.write_entry(cls, index, words);
  regs.write(REG_TBL_CMD, tbl_cmd(cls, 1, index, 0) | TBL_CMD_UNUSED);
  regs.write(REG_TBL_CMD, tbl_cmd(cls, 1, index, 1) | TBL_CMD_UNUSED);
  for (int k = 0; k < STAGE_WORDS; k++) regs.read(REG_RB_BYTES0 + 12'(4 * k), data);
  regs.read(REG_RB_META, data);
  regs.read(REG_RB_PILOT, data);
endtask

task automatic test_tbl_cmd_unused();
  bit [31:0] words  [9];
  bit [31:0] changed[9];
  bit [31:0] data;
  int        index;
  int        bucket;
  int        length;
  bit [15:0] pilot;

  load_random_full();
  random_traffic(20, 1, 200);
  drain();
  stop_matcher();
  for (int c = 0; c < NUM_CLASSES; c++) begin
    for (int i = 0; i < 6; i++) begin
      // pilot written and read with the bits set, then restored
      bucket = (i == 0) ? CAPACITY[c] / 4 - 1 : rng.below(CAPACITY[c] / 4);
      pilot  = 16'(macl_sig_table_pilot(c, bucket));
      regs.write(REG_STAGE_PILOT, {16'h0, ~pilot});
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, bucket, 0) | TBL_CMD_UNUSED);
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, bucket, 1) | TBL_CMD_UNUSED);
      regs.read(REG_RB_PILOT, data);
      regs.read(REG_RB_META, data);
      regs.write(REG_STAGE_PILOT, {16'h0, pilot});
      regs.write(REG_TBL_CMD, tbl_cmd(c, 0, bucket, 0) | (TBL_CMD_UNUSED & rng.next32()));
      regs.read_pilot(c, bucket);

      // entry changed with the bits set, then restored
      index = (i == 0) ? macl_sig_table_count(c) - 1 : rng.below(macl_sig_table_count(c));
      for (int k = 0; k < 9; k++) words[k] = macl_sig_table_entry_word(c, index, k);
      length = rng.range(MIN_LEN[c], MAX_LEN[c]);
      for (int k = 0; k < 8; k++) changed[k] = rng.next32();
      changed[8] = {10'h0, 6'(length), 16'(rng.next32())};
      unused_entry_check(c, index, changed);
      unused_entry_check(c, index, words);
      regs.read_entry(c, index);
    end

    // refusals as with the bits clear
    regs.write(REG_TBL_CMD, tbl_cmd(3, 0, 0, 1) | TBL_CMD_UNUSED);
    regs.write(REG_TBL_CMD, tbl_cmd(3, 1, 0, 0) | TBL_CMD_UNUSED);
    regs.write(REG_TBL_CMD, tbl_cmd(3, 0, 0, 0) | (TBL_CMD_UNUSED & rng.next32()));
    regs.write(REG_TBL_CMD, tbl_cmd(3, 1, 0, 1) | (TBL_CMD_UNUSED & rng.next32()));
    regs.write(REG_TBL_CMD, tbl_cmd(c, 0, CAPACITY[c] / 4, 1) | TBL_CMD_UNUSED);
    regs.write(REG_TBL_CMD, tbl_cmd(c, 0, CAPACITY[c] / 4, 0) | TBL_CMD_UNUSED);
    regs.write(REG_TBL_CMD, tbl_cmd(c, 0, 2047, 1) | TBL_CMD_UNUSED);
    if (CAPACITY[c] < 2048) begin
      regs.write(REG_TBL_CMD, tbl_cmd(c, 1, CAPACITY[c], 1) | TBL_CMD_UNUSED);
      regs.write(REG_TBL_CMD, tbl_cmd(c, 1, 2047, 0) | TBL_CMD_UNUSED);
    end
    regs.write(REG_STAGE_META, {10'h0, 6'(MAX_LEN[c] + 1), 16'(rng.next32())});
    regs.write(REG_TBL_CMD, tbl_cmd(c, 1, 0, 0) | TBL_CMD_UNUSED);
    regs.write(REG_TBL_CMD, tbl_cmd(c, 1, 0, 1) | TBL_CMD_UNUSED);
    regs.read(REG_TBL_CMD, data);
    regs.write(REG_TBL_CMD, tbl_cmd(c, 1, 0, 1) | TBL_CMD_UNUSED, 4'hB);
    regs.check_reg(REG_ERR_STATUS);
    regs.read_entry(c, 0);
    regs.read_pilot(c, 0);
  end
  regs.write(REG_ERR_STATUS, 32'h7F);
  regs.check_reg(REG_ERR_STATUS);

  // refused while running, as with the bits clear
  enable_matcher();
  regs.write(REG_TBL_CMD, tbl_cmd(0, 1, 0, 1) | TBL_CMD_UNUSED);
  regs.write(REG_TBL_CMD, tbl_cmd(1, 0, 0, 0) | TBL_CMD_UNUSED);
  regs.check_reg(REG_ERR_STATUS);
  random_traffic(80, 1, 300);
  drain();
  check_counters();
endtask
