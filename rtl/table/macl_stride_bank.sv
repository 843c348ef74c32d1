// ============================================================================
// macl_stride_bank.sv
// Stride and valid tables of one bank
// ============================================================================

`include "macl_assert.svh"

module macl_stride_bank
  import macl_pkg::*;
#(
    parameter  int unsigned RulesPerModule = macl_pkg::RULES_PER_MODULE,
    parameter  int unsigned V4Strides      = macl_pkg::V4_STRIDES,
    parameter  int unsigned V6Strides      = macl_pkg::V6_STRIDES,
    parameter  int unsigned BankId         = 0,
    localparam int unsigned NumTables      = V6Strides + MODULES_PER_BANK
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  macl_word_t   [NumTables-1:0]                     addr_k3_i,
    input  logic         [NumTables-1:0]                     ren_k3_i,
    input  macl_probe_t                                      probe_k3_i,
    input  macl_tbl_wr_t                                     wr_k3_i,
    output logic         [NumTables-1:0][RulesPerModule-1:0] rdata_t1_o
);

  localparam int unsigned RowBits = $clog2(RulesPerModule);

  `MACL_ASSERT_STATIC(
      RulesPowerOfTwo_A,
      RulesPerModule >= 2 && RulesPerModule <= RULES_PER_MODULE && (1 << RowBits) == RulesPerModule)
  `MACL_ASSERT_STATIC(StrideCounts_A,
                      V4Strides >= 1 && V6Strides >= 2 * V4Strides && V6Strides <= V6_STRIDES)
  `MACL_ASSERT_STATIC(BankIdInRange_A, BankId < NUM_BANKS)

  // --------------------------------------------------------------------------
  // T0 write decode
  // --------------------------------------------------------------------------
  // Write data is replicated once per macro-wide slice, and each copy loads
  // only when its slice is written. The distinct enables keep synthesis from
  // merging the copies back into one flop with a fan-out of R pins.
  localparam int unsigned SliceRules = (RulesPerModule < SLICE_RULES) ? RulesPerModule : SLICE_RULES;
  localparam int unsigned NumSlices = RulesPerModule / SliceRules;
  localparam int unsigned SliceBits = $clog2(NumSlices) > 0 ? $clog2(NumSlices) : 1;
  localparam int unsigned ColumnBits = $clog2(SliceRules);

  logic [     NumTables-1:0] wen_d;
  logic [     NumTables-1:0] wen_q;
  logic [     NumSlices-1:0] slice_load;
  logic [RulesPerModule-1:0] wmask_d;
  logic [RulesPerModule-1:0] wmask_q;

  assign wen_d = wr_k3_i.valid ? wr_k3_i.table_en[NumTables-1:0] : '0;

  // column decode
  always_comb begin
    wmask_d = '0;
    if (wr_k3_i.all_columns) begin
      wmask_d = '1;
    end else begin
      wmask_d[wr_k3_i.column[RowBits-1:0]] = 1'b1;
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice_load
    if (NumSlices == 1) begin : g_single
      assign slice_load[s] = wr_k3_i.valid;
    end else begin : g_multi
      assign slice_load[s] = wr_k3_i.valid && (wr_k3_i.all_columns ||
          wr_k3_i.column[RowBits-1:ColumnBits] == SliceBits'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wen_q <= '0;
    end else begin
      wen_q <= wen_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_k3_i.valid) begin
      wmask_q <= wmask_d;
    end
  end

  // --------------------------------------------------------------------------
  // T0 address registers
  // --------------------------------------------------------------------------
  // Reads and writes share one address register per table, because a slot
  // never reads and writes the same table. This keeps the fan-out of every
  // address flop to the macros of its own table.
  logic                       probe_hit;
  logic       [NumTables-1:0] ren_d;
  logic       [NumTables-1:0] ren_q;
  macl_word_t [NumTables-1:0] addr_d;
  macl_word_t [NumTables-1:0] addr_q;

  assign probe_hit = probe_k3_i.valid && (probe_k3_i.bank == BANK_W'(BankId));

  // A probe reads every table of the bank. Only the probed table reads the
  // requested word, the others read the all-ones word to pass the bit through.
  always_comb begin
    for (int t = 0; t < NumTables; t++) begin
      if (probe_hit) begin
        ren_d[t]  = 1'b1;
        addr_d[t] = (probe_k3_i.tbl == TABLE_W'(t)) ? probe_k3_i.word : WORD_W'(PROBE_WORD);
      end else if (wen_d[t]) begin
        ren_d[t]  = 1'b0;
        addr_d[t] = (t < V6Strides) ? wr_k3_i.stride_word : wr_k3_i.valid_word;
      end else begin
        ren_d[t]  = ren_k3_i[t];
        addr_d[t] = addr_k3_i[t];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ren_q <= '0;
    end else begin
      ren_q <= ren_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumTables; t++) begin
      if (ren_d[t] || wen_d[t]) begin
        addr_q[t] <= addr_d[t];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  // Tables 0 to V6Strides-1 hold strides, the last two hold the valid bits of
  // modules 0 and 1.
  for (genvar t = 0; t < NumTables; t++) begin : g_table
    logic [     NumSlices-1:0] wbit_q;
    logic [RulesPerModule-1:0] wdata;

    for (genvar s = 0; s < NumSlices; s++) begin : g_slice
      always_ff @(posedge clk_i) begin
        if (slice_load[s]) begin
          wbit_q[s] <= wr_k3_i.table_bit[t];
        end
      end

      assign wdata[s*SliceRules+:SliceRules] = {SliceRules{wbit_q[s]}};
    end

    macl_ram_1r1w #(
        .Width(RulesPerModule),
        .Depth(TABLE_WORDS)
    ) u_ram (
        .clk_i  (clk_i),
        .ren_i  (ren_q[t]),
        .raddr_i(addr_q[t]),
        .rdata_o(rdata_t1_o[t]),
        .wen_i  (wen_q[t]),
        .waddr_i(addr_q[t]),
        .wdata_i(wdata),
        .wmask_i(wmask_q)
    );
  end

  // --------------------------------------------------------------------------
  // Unused fields
  // --------------------------------------------------------------------------
  logic unused_probe;

  assign unused_probe = ^{probe_k3_i.mode, probe_k3_i.module_sel, probe_k3_i.row};

  if (NumTables < MAX_TABLES) begin : g_unused_tables
    logic unused_tables;

    assign unused_tables = ^{wr_k3_i.table_en[MAX_TABLES-1:NumTables],
                             wr_k3_i.table_bit[MAX_TABLES-1:NumTables]};
  end

  // A reduced build decodes the low column bits only
  if (RowBits < ROW_W) begin : g_narrow_column
    logic unused_column;

    assign unused_column = ^wr_k3_i.column[ROW_W-1:RowBits];

    `MACL_ASSERT(WriteColumnInRange_A,
                 wr_k3_i.valid && !wr_k3_i.all_columns |-> wr_k3_i.column[ROW_W-1:RowBits] == '0)
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT_KNOWN(RenKnown_A, ren_q)
  `MACL_ASSERT_KNOWN(WenKnown_A, wen_q)
  `MACL_ASSERT(NoReadAndWrite_A, (ren_q & wen_q) == '0)
  `MACL_ASSERT(ProbeTableInRange_A, probe_hit |-> probe_k3_i.tbl < TABLE_W'(NumTables))
  `MACL_ASSERT(ProbeWordInRange_A, probe_hit |-> probe_k3_i.word < WORD_W'(PROBE_WORD))
  `MACL_ASSERT(
      WriteWordsInRange_A,
      wr_k3_i.valid |-> wr_k3_i.stride_word < WORD_W'(TABLE_WORDS) && wr_k3_i.valid_word < WORD_W'(TABLE_WORDS))

  for (genvar t = 0; t < NumTables; t++) begin : g_addr_check
    `MACL_ASSERT(ReadWordInRange_A, ren_k3_i[t] |-> addr_k3_i[t] < WORD_W'(TABLE_WORDS))
  end

endmodule
