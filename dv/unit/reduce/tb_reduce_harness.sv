// ============================================================================
// tb_reduce_harness.sv
// Stimulus and reference for the reduction of both banks
// ============================================================================

module tb_reduce_harness
  import macl_pkg::*;
#(
    parameter int unsigned RulesPerModule = 64,
    parameter int unsigned V4Strides      = 3,
    parameter int unsigned V6Strides      = 6,
    parameter int unsigned QueueDepth     = QUEUE_DEPTH
) (
    input  logic clk_i,
    output logic done_o,
    output logic ran_o,
    output int   errors_o
);

  localparam int unsigned NumTables = V6Strides + MODULES_PER_BANK;
  localparam int unsigned ValidTable0 = V6Strides;
  localparam int unsigned ValidTable1 = V6Strides + 1;
  localparam int unsigned Group2Tables = V6Strides - 2 * V4Strides;
  localparam int unsigned BankRules = MODULES_PER_BANK * RulesPerModule;
  localparam int unsigned TapDelay = STAGE_R2 - STAGE_T1;
  localparam int unsigned ResultDelay = STAGE_P4 - STAGE_T1;
  localparam int unsigned History = 16;
  localparam int unsigned RandomWords = (RulesPerModule + 31) / 32;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned MaxErrors = 50;
  localparam bit Small = RulesPerModule <= 64;

  typedef logic [RulesPerModule-1:0] vector_t;
  typedef logic [NumTables-1:0][RulesPerModule-1:0] tables_t;

  // --------------------------------------------------------------------------
  // Devices under test, one per bank
  // --------------------------------------------------------------------------
  logic                                                            rst_n;
  tables_t                                                         rdata;
  logic                                                            search;
  macl_mode_e                                                      mode;
  macl_ovr_idx_t [QueueDepth-1:0]                                  masks;
  logic                                                            flush;
  macl_probe_t                                                     probe;
  logic          [ NUM_BANKS-1:0]                                  tap_valid;
  logic          [ NUM_BANKS-1:0]                                  tap_bit;
  logic          [ NUM_BANKS-1:0][MODULES_PER_BANK-1:0]            hit;
  logic          [ NUM_BANKS-1:0][MODULES_PER_BANK-1:0][ROW_W-1:0] row;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    macl_match_reduce #(
        .RulesPerModule(RulesPerModule),
        .V4Strides     (V4Strides),
        .V6Strides     (V6Strides),
        .QueueDepth    (QueueDepth),
        .BankId        (bank)
    ) u_dut (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .rdata_t1_i    (rdata),
        .search_r1_i   (search),
        .mode_r1_i     (mode),
        .ovr_mask_r1_i (masks),
        .flush_r1_i    (flush),
        .probe_r1_i    (probe),
        .tap_valid_r2_o(tap_valid[bank]),
        .tap_bit_r2_o  (tap_bit[bank]),
        .hit_p4_o      (hit[bank]),
        .row_p4_o      (row[bank])
    );
  end

  // --------------------------------------------------------------------------
  // Random source
  // --------------------------------------------------------------------------
  `include "dv/unit/reduce/tb_reduce_random.svh"

  function automatic vector_t single_bit(int unsigned position);
    return vector_t'(1) << position;
  endfunction

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  typedef struct {
    macl_mode_e                     mode;
    logic                           search;
    logic                           flush;
    macl_ovr_idx_t [QueueDepth-1:0] masks;
    macl_probe_t                    probe;
    vector_t                        v4_module0;
    vector_t                        v4_module1;
    vector_t                        v6_module0;
    logic [NUM_BANKS-1:0]           tap_valid;
    logic [NUM_BANKS-1:0]           tap_bit;
    logic [NUM_BANKS-1:0][1:0]      hit;
    int                             row[NUM_BANKS][MODULES_PER_BANK];
  } lookup_t;

  function automatic int lowest(vector_t v);
    for (int i = 0; i < RulesPerModule; i++) if (v[i]) return i;
    return -1;
  endfunction

  function automatic int popcount(vector_t v);
    int count = 0;
    for (int i = 0; i < RulesPerModule; i++) count += int'(v[i]);
    return count;
  endfunction

  task automatic form_vectors(input tables_t data, output vector_t v4_module0,
                              output vector_t v4_module1, output vector_t v6_module0);
    vector_t group0 = data[ValidTable0];
    vector_t group1 = '1;
    vector_t group2 = '1;
    for (int t = 0; t < V4Strides; t++) group0 &= data[t];
    for (int t = V4Strides; t < 2 * V4Strides; t++) group1 &= data[t];
    for (int t = 2 * V4Strides; t < V6Strides; t++) group2 &= data[t];
    v4_module0 = group0;
    v4_module1 = group1 & data[ValidTable1];
    v6_module0 = group0 & group1 & group2;
  endtask

  function automatic vector_t module_vector(lookup_t lookup, macl_mode_e vector_mode,
                                            int unsigned module_sel);
    if (vector_mode == MODE_IPV4) return module_sel == 0 ? lookup.v4_module0 : lookup.v4_module1;
    return module_sel == 0 ? lookup.v6_module0 : '0;
  endfunction

  task automatic expect_results(inout lookup_t lookup);
    vector_t probed;
    vector_t v;
    int      index;

    probed = module_vector(lookup, lookup.probe.mode, int'(lookup.probe.module_sel));
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      lookup.tap_valid[bank] = lookup.probe.valid && (int'(lookup.probe.bank) == bank);
      lookup.tap_bit[bank]   = probed[lookup.probe.row];

      for (int module_sel = 0; module_sel < MODULES_PER_BANK; module_sel++) begin
        v = '0;
        if (lookup.search && !lookup.flush) v = module_vector(lookup, lookup.mode, module_sel);
        for (int q = 0; q < QueueDepth; q++) begin
          index = int'(lookup.masks[q].index);
          if (lookup.masks[q].valid && index / BankRules == bank &&
              (index % BankRules) / RulesPerModule == module_sel)
            v[index%RulesPerModule] = 1'b0;
        end
        lookup.row[bank][module_sel] = lowest(v);
        lookup.hit[bank][module_sel] = lookup.row[bank][module_sel] >= 0;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Rows outside a keep set are cleared in one or two tables of the group,
  // so the group AND (not the table data) decides which rows survive.
  function automatic int unsigned pick_table(int unsigned group, bit valid_only);
    int unsigned choice;
    case (group)
      0: begin
        choice = valid_only ? V4Strides : below(V4Strides + 1);
        return choice == V4Strides ? ValidTable0 : choice;
      end
      1: begin
        choice = valid_only ? V4Strides : below(V4Strides + 1);
        return choice == V4Strides ? ValidTable1 : V4Strides + choice;
      end
      default: return 2 * V4Strides + below(Group2Tables);
    endcase
  endfunction

  function automatic tables_t build_tables(vector_t keep0, vector_t keep1, vector_t keep2,
                                           bit valid_only);
    tables_t data = '1;
    for (int r = 0; r < RulesPerModule; r++) begin
      if (!keep0[r]) begin
        data[pick_table(0, valid_only)][r] = 1'b0;
        if (chance(20)) data[pick_table(0, valid_only)][r] = 1'b0;
      end
      if (!keep1[r]) begin
        data[pick_table(1, valid_only)][r] = 1'b0;
        if (chance(20)) data[pick_table(1, valid_only)][r] = 1'b0;
      end
      if (Group2Tables > 0 && !keep2[r]) data[pick_table(2, 1'b0)][r] = 1'b0;
    end
    return data;
  endfunction

  // Keep sets by kind
  localparam int unsigned KindEmpty = 0;
  localparam int unsigned KindFull = 1;
  localparam int unsigned KindSingle = 2;
  localparam int unsigned KindLowestMany = 3;
  localparam int unsigned KindHalf = 4;
  localparam int unsigned KindQuarter = 5;
  localparam int unsigned KindSparse = 6;
  localparam int unsigned KindTop = 7;
  localparam int unsigned NumKinds = 8;

  function automatic vector_t keep_set(int unsigned kind);
    vector_t ones = '1;
    vector_t v;
    int unsigned position = below(RulesPerModule);
    case (kind)
      KindEmpty: v = '0;
      KindFull: v = '1;
      KindSingle: v = single_bit(position);
      KindLowestMany: v = (random_bits() & (ones << position)) | single_bit(position);
      KindHalf: v = sparse_bits(1);
      KindQuarter: v = sparse_bits(2);
      KindSparse: v = sparse_bits(5);
      default: v = single_bit(RulesPerModule - 1);
    endcase
    return v;
  endfunction

  function automatic int unsigned pick_kind(logic [NumKinds-1:0] allowed);
    int unsigned kind;
    do kind = below(NumKinds); while (!allowed[kind]);
    return kind;
  endfunction

  // --------------------------------------------------------------------------
  // Test knobs
  // --------------------------------------------------------------------------
  string                      test;
  int unsigned                seed;
  int unsigned                lookups;
  logic        [NumKinds-1:0] kinds;
  int unsigned                ipv6_percent;
  int unsigned                search_percent;
  int unsigned                flush_percent;
  int unsigned                mask_percent;
  int unsigned                mask_target_percent;
  int unsigned                probe_percent;
  int unsigned                noise_percent;
  int unsigned                zero_table_percent;
  int unsigned                reset_permille;
  bit                         directed_single;
  bit                         probe_data;
  bit                         valid_only;
  bit                         need_mask_cover;
  bit                         need_probe_cover;

  function automatic bit configure(string name);
    lookups             = Small ? 4000 : 800;
    kinds               = '1;
    ipv6_percent        = 50;
    search_percent      = 100;
    flush_percent       = 0;
    mask_percent        = 0;
    mask_target_percent = 60;
    probe_percent       = 0;
    noise_percent       = 0;
    zero_table_percent  = 0;
    reset_permille      = 0;
    directed_single     = 1'b0;
    probe_data          = 1'b0;
    valid_only          = 1'b0;
    need_mask_cover     = 1'b0;
    need_probe_cover    = 1'b0;

    case (name)
      "empty": begin
        lookups            = 400;
        kinds              = NumKinds'(1) << KindEmpty;
        zero_table_percent = 30;
        probe_percent      = 30;
      end
      "single": begin
        lookups         = 2 * RulesPerModule;
        directed_single = 1'b1;
      end
      "many": begin
        kinds = (NumKinds'(1) << KindFull) | (NumKinds'(1) << KindLowestMany) |
            (NumKinds'(1) << KindHalf) | (NumKinds'(1) << KindQuarter);
      end
      "modes": ;
      "valid": valid_only = 1'b1;
      "search_flush": begin
        search_percent = 60;
        flush_percent  = 30;
      end
      "masks": begin
        lookups         = Small ? 8000 : 1500;
        mask_percent    = 70;
        need_mask_cover = 1'b1;
      end
      "probe": begin
        lookups          = Small ? 8000 : 2000;
        probe_data       = 1'b1;
        probe_percent    = 85;
        search_percent   = 60;
        flush_percent    = 20;
        mask_percent     = 40;
        need_probe_cover = 1'b1;
      end
      "random", "reset": begin
        lookups        = Small ? 50000 : 10000;
        search_percent = 85;
        flush_percent  = 10;
        mask_percent   = 30;
        probe_percent  = 30;
        noise_percent  = 30;
        reset_permille = name == "reset" ? 8 : 0;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Lookup generation
  // --------------------------------------------------------------------------
  lookup_t history[History];

  task automatic generate_lookup(input int unsigned step, output lookup_t lookup,
                                 output tables_t data);
    vector_t     keep0;
    vector_t     keep1;
    vector_t     keep2;
    vector_t     remaining  [MODULES_PER_BANK];
    int          first;
    int unsigned bank;
    int unsigned module_sel;
    int          mask_row;

    lookup.mode             = chance(ipv6_percent) ? MODE_IPV6 : MODE_IPV4;
    lookup.search           = chance(search_percent);
    lookup.flush            = chance(flush_percent);

    lookup.probe            = '0;
    lookup.probe.valid      = chance(probe_percent);
    lookup.probe.bank       = BANK_W'(below(NUM_BANKS));
    lookup.probe.mode       = chance(50) ? MODE_IPV6 : MODE_IPV4;
    lookup.probe.module_sel = chance(50);
    lookup.probe.tbl        = TABLE_W'(below(NumTables));
    lookup.probe.word       = WORD_W'(below(TABLE_WORDS));
    lookup.probe.row        = ROW_W'(below(RulesPerModule));

    // Table data
    if (directed_single) begin
      lookup.mode = step < RulesPerModule ? MODE_IPV4 : MODE_IPV6;
      if (lookup.mode == MODE_IPV4) begin
        keep0 = single_bit(step % RulesPerModule);
        keep1 = single_bit(RulesPerModule - 1 - step % RulesPerModule);
        keep2 = keep_set(below(NumKinds));
      end else begin
        keep0 = single_bit(step % RulesPerModule);
        keep1 = keep0;
        keep2 = keep0;
      end
      data = build_tables(keep0, keep1, keep2, 1'b0);
    end else if (probe_data) begin
      // Probe slot: the probed table reads a stride word, every other table word 16
      data = '1;
      data[lookup.probe.tbl] = random_bits();
    end else begin
      keep0 = keep_set(pick_kind(kinds));
      keep1 = keep_set(pick_kind(kinds));
      keep2 = keep_set(pick_kind(kinds));
      if (chance(50)) begin
        keep1 |= keep0;
        keep2 |= keep0 & random_bits();
      end
      data = build_tables(keep0, keep1, keep2, valid_only);
    end

    if (chance(noise_percent))
      for (int k = below(8); k >= 0; k--) data[below(NumTables)][below(RulesPerModule)] = 1'b0;
    if (chance(zero_table_percent)) data[below(NumTables)] = '0;

    form_vectors(data, lookup.v4_module0, lookup.v4_module1, lookup.v6_module0);

    // Probe row, often on a set bit
    if (chance(50)) begin
      first = lowest(module_vector(lookup, lookup.probe.mode, int'(lookup.probe.module_sel)));
      if (first >= 0) lookup.probe.row = ROW_W'(first);
    end

    // Override masks, often on the current winners
    for (int m = 0; m < MODULES_PER_BANK; m++) remaining[m] = module_vector(lookup, lookup.mode, m);
    for (int q = 0; q < QueueDepth; q++) begin
      bank       = below(NUM_BANKS);
      module_sel = below(MODULES_PER_BANK);
      mask_row   = int'(below(RulesPerModule));
      if (chance(mask_target_percent)) begin
        first = lowest(remaining[module_sel]);
        if (first >= 0) begin
          mask_row = first;
          remaining[module_sel][first] = 1'b0;
        end
      end
      lookup.masks[q].valid = chance(mask_percent);
      lookup.masks[q].index =
          RULE_IDX_W'(bank * BankRules + module_sel * RulesPerModule + mask_row);
      if (q > 0 && chance(10)) lookup.masks[q] = lookup.masks[q-1];
    end
  endtask

  function automatic string vector_summary(string name, vector_t v);
    return $sformatf(", %s lowest %0d of %0d", name, lowest(v), popcount(v));
  endfunction

  function automatic string describe(lookup_t lookup);
    string text;

    text =
        $sformatf("mode %s search %0d flush %0d", lookup.mode.name(), lookup.search, lookup.flush);
    text = {
      text,
      $sformatf(
          ", probe valid %0d bank %0d mode %s",
          lookup.probe.valid,
          lookup.probe.bank,
          lookup.probe.mode.name()
      )
    };
    text = {
      text,
      $sformatf(
          " module %0d row %0d table %0d",
          lookup.probe.module_sel,
          lookup.probe.row,
          lookup.probe.tbl
      )
    };

    text = {text, ", masks"};
    for (int q = 0; q < QueueDepth; q++) begin
      if (lookup.masks[q].valid) text = {text, $sformatf(" %0d", lookup.masks[q].index)};
      else text = {text, " -"};
    end

    text = {text, vector_summary("IPv4 module 0", lookup.v4_module0)};
    text = {text, vector_summary("IPv4 module 1", lookup.v4_module1)};
    text = {text, vector_summary("IPv6 module 0", lookup.v6_module0)};
    return text;
  endfunction

  // --------------------------------------------------------------------------
  // Coverage of the claimed cases
  // --------------------------------------------------------------------------
  // A mask counts when it names the unmasked winner of a searched module,
  // on the bank that owns it (the winner must move) or on the other bank
  // (it must not). A probe counts per mode, module and whether it reads a
  // valid table.
  int unsigned mask_own   [QueueDepth][MODULES_PER_BANK];
  int unsigned mask_other [QueueDepth][MODULES_PER_BANK];
  int unsigned probe_seen [2][MODULES_PER_BANK][2];

  task automatic sample_cover(lookup_t lookup);
    int winner;
    int index;
    bit valid_table;

    for (int m = 0; m < MODULES_PER_BANK; m++) begin
      winner = lowest(module_vector(lookup, lookup.mode, m));
      if (!lookup.search || lookup.flush || winner < 0) continue;
      for (int q = 0; q < QueueDepth; q++) begin
        index = int'(lookup.masks[q].index);
        if (lookup.masks[q].valid && (index % BankRules) / RulesPerModule == m &&
            index % RulesPerModule == winner)
          for (int bank = 0; bank < NUM_BANKS; bank++) begin
            if (index / BankRules == bank) mask_own[q][m]++;
            else mask_other[q][m]++;
          end
      end
    end

    valid_table = int'(lookup.probe.tbl) >= int'(ValidTable0);
    if (lookup.probe.valid)
      probe_seen[int'(lookup.probe.mode)][int'(lookup.probe.module_sel)][int'(valid_table)]++;
  endtask

  task automatic check_cover();
    if (need_mask_cover) begin
      for (int q = 0; q < QueueDepth; q++) begin
        for (int m = 0; m < MODULES_PER_BANK; m++) begin
          if (mask_own[q][m] == 0)
            report($sformatf("coverage: mask %0d module %0d own bank", q, m));
          if (mask_other[q][m] == 0)
            report($sformatf("coverage: mask %0d module %0d other bank", q, m));
        end
      end
    end

    if (need_probe_cover) begin
      for (int mode_bit = 0; mode_bit < 2; mode_bit++) begin
        for (int m = 0; m < MODULES_PER_BANK; m++) begin
          for (int valid_table = 0; valid_table < 2; valid_table++) begin
            if (probe_seen[mode_bit][m][valid_table] == 0)
              report($sformatf(
                     "coverage: probe mode %0d module %0d valid table %0d", mode_bit, m, valid_table
                     ));
          end
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Edge and reset bookkeeping
  // --------------------------------------------------------------------------
  // Stage alignment. Cycle c follows edge c, and inputs change and outputs
  // are compared on the falling edge. Lookup n drives its T1 table data in
  // cycle n, sampled on edge n+1 (its edge 6), and its R1 controls in cycle
  // n+1. Its tap is compared in cycle n+2 (R2) and its module hits in cycle
  // n+6 (P4). A lookup is dropped when rst_n is low on any edge it uses.
  int unsigned edge_q = 0;
  int unsigned last_low_edge = 0;

  always @(posedge clk_i) begin
    edge_q = edge_q + 1;
    if (!rst_n) last_low_edge = edge_q;
  end

  function automatic bit dropped(int n);
    return (n < 1) || (last_low_edge >= n + 1);
  endfunction

  task automatic report(string what, string detail = "");
    errors_o++;
    if (errors_o > MaxReports) return;
    $display("ERROR reduce R %0d V6 %0d test %s seed %0d %s", RulesPerModule, V6Strides, test,
             seed, what);
    if (detail != "") $display("  %s", detail);
  endtask

  task automatic check_outputs(int unsigned cycle);
    int      n_tap = int'(cycle) - int'(TapDelay);
    int      n_hit = int'(cycle) - int'(ResultDelay);
    bit      tap_killed = dropped(n_tap);
    bit      hit_killed = dropped(n_hit);
    lookup_t tap_lookup;
    lookup_t hit_lookup;
    string   stimulus;
    bit      expect_valid;
    bit      expect_bit;
    bit      expect_hit;
    int      expect_row;

    if (!tap_killed) tap_lookup = history[n_tap%History];
    if (!hit_killed) hit_lookup = history[n_hit%History];

    // Tap at R2
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      expect_valid = tap_killed ? 1'b0 : tap_lookup.tap_valid[bank];
      expect_bit   = expect_valid ? tap_lookup.tap_bit[bank] : 1'b0;
      if (tap_valid[bank] !== expect_valid || (expect_valid && tap_bit[bank] !== expect_bit)) begin
        stimulus = tap_killed ? "dropped by reset" : describe(tap_lookup);
        report($sformatf("lookup %0d bank %0d tap: %s", n_tap, bank, stimulus), $sformatf(
               "expected valid %0d bit %0d, got valid %0d bit %0d",
               expect_valid,
               expect_bit,
               tap_valid[bank],
               tap_bit[bank]
               ));
      end
    end

    // Module hits at P4
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int m = 0; m < MODULES_PER_BANK; m++) begin
        expect_hit = hit_killed ? 1'b0 : hit_lookup.hit[bank][m];
        expect_row = expect_hit ? hit_lookup.row[bank][m] : 0;
        if (hit[bank][m] !== expect_hit || (expect_hit && row[bank][m] !== ROW_W'(expect_row)))
        begin
          stimulus = hit_killed ? "dropped by reset" : describe(hit_lookup);
          report($sformatf("lookup %0d bank %0d module %0d: %s", n_hit, bank, m, stimulus),
                 $sformatf(
                 "expected hit %0d row %0d, got hit %0d row %0d",
                 expect_hit,
                 expect_row,
                 hit[bank][m],
                 row[bank][m]
                 ));
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  int unsigned reset_left;
  int unsigned generated;

  initial begin : main
    lookup_t lookup;
    tables_t data;

    rst_n    = 1'b0;
    rdata    = '0;
    search   = 1'b0;
    mode     = MODE_IPV4;
    masks    = '0;
    flush    = 1'b0;
    probe    = '0;
    done_o   = 1'b0;
    ran_o    = 1'b0;
    errors_o = 0;
    if (!$value$plusargs("TEST=%s", test)) test = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_q = 64'hD1B5_4A32_D192_ED03 ^ (64'(seed) << 20) ^ 64'(V6Strides);

    if (configure(test)) begin
      ran_o      = 1'b1;
      mask_own   = '{default: 0};
      mask_other = '{default: 0};
      probe_seen = '{default: 0};
      reset_left = 4;
      generated  = 0;

      while (generated < lookups + ResultDelay + 2 && errors_o < MaxErrors) begin
        @(negedge clk_i);
        check_outputs(edge_q);

        // Reset schedule, one value per edge
        if (reset_left > 0) begin
          reset_left--;
          if (reset_left == 0) rst_n = 1'b1;
        end else if (reset_permille != 0 && below(1000) < reset_permille) begin
          rst_n = 1'b0;
          reset_left = 1 + below(10);
        end

        // T1 data of lookup edge_q
        generate_lookup(generated, lookup, data);
        if (generated >= lookups) begin
          lookup.search      = 1'b0;
          lookup.probe.valid = 1'b0;
        end
        history[edge_q%History] = lookup;
        rdata = data;
        if (rst_n) generated++;

        // R1 controls of lookup edge_q - 1, idle when its T1 edge was in reset
        lookup = history[(edge_q-1)%History];
        if (dropped(int'(edge_q) - 1)) begin
          lookup.search      = 1'b0;
          lookup.probe.valid = 1'b0;
        end
        expect_results(lookup);
        if (!dropped(int'(edge_q) - 1)) sample_cover(lookup);
        history[(edge_q-1)%History] = lookup;
        search = lookup.search;
        mode = lookup.mode;
        masks = lookup.masks;
        flush = lookup.flush;
        probe = lookup.probe;
      end
      check_cover();
    end

    done_o = 1'b1;
  end

endmodule
