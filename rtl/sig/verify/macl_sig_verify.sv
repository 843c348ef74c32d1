// ============================================================================
// macl_sig_verify.sv
// Entry tables and exact compare against the window
// ============================================================================

`include "macl_assert.svh"

module macl_sig_verify
  import macl_sig_pkg::*;
#(
    parameter  int unsigned BeatBytes      = macl_sig_pkg::BEAT_BYTES,
    parameter  int unsigned Class0Capacity = macl_sig_pkg::CLASS0_CAPACITY,
    parameter  int unsigned Class1Capacity = macl_sig_pkg::CLASS1_CAPACITY,
    parameter  int unsigned Class2Capacity = macl_sig_pkg::CLASS2_CAPACITY,
    localparam int unsigned WindowBytes    = HIST_BYTES + BeatBytes
) (
    input logic clk_i,
    input logic rst_ni,

    // Candidates at M2
    input logic [  BeatBytes-1:0][NUM_CLASSES-1:0]              lookup_valid_i,
    input logic [  BeatBytes-1:0][NUM_CLASSES-1:0][INDEX_W-1:0] index_i,
    input logic [WindowBytes-1:0][            7:0]              window_i,
    input logic [  BeatBytes-1:0][  SIG_LEN_W-1:0]              avail_i,

    // Hits at C2
    output logic [BeatBytes-1:0][NUM_CLASSES-1:0]           hit_o,
    output logic [BeatBytes-1:0][NUM_CLASSES-1:0][ID_W-1:0] id_o,

    // Table port
    input  macl_sig_table_req_t table_req_i,
    output logic                table_done_o,
    output macl_sig_entry_t     entry_rdata_o
);

  `MACL_ASSERT_STATIC(FourStages_A, VERIFY_STAGES == 4)

  localparam int unsigned ClassCapacity[NUM_CLASSES] = '{
      Class0Capacity,
      Class1Capacity,
      Class2Capacity
  };

  // ==========================================================================
  // Table requests
  // ==========================================================================
  // A request takes the entry address registers of every lane for one cycle,
  // which is safe because requests come only while nothing is in flight.
  logic                                             entry_req;
  logic            [NUM_CLASSES-1:0]                table_class;
  logic            [NUM_CLASSES-1:0]                table_valid_e0_q;
  logic                                             table_write_e0_q;
  macl_sig_entry_t                                  table_entry_e0_q;
  logic            [    CLASS_W-1:0]                table_cls_e0_q;
  logic                                             table_valid_e1_q;
  logic                                             table_read_e1_q;
  logic            [    CLASS_W-1:0]                table_cls_e1_q;
  logic                                             done_q;
  macl_sig_entry_t                                  rdata_q;
  macl_sig_entry_t [NUM_CLASSES-1:0]                lane0_entry_e1;
  logic            [NUM_CLASSES-1:0][BeatBytes-1:0] busy;

  assign entry_req = table_req_i.valid && (table_req_i.table_sel == SIG_TABLE_ENTRY);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_table_class
    assign table_class[c] = entry_req && (table_req_i.cls == CLASS_W'(c));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_e0_q <= '0;
      table_write_e0_q <= 1'b0;
      table_valid_e1_q <= 1'b0;
      table_read_e1_q  <= 1'b0;
      done_q           <= 1'b0;
    end else begin
      table_valid_e0_q <= table_class;
      table_write_e0_q <= table_req_i.write;
      table_valid_e1_q <= |table_valid_e0_q;
      table_read_e1_q  <= (|table_valid_e0_q) && !table_write_e0_q;
      done_q           <= table_valid_e1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    table_entry_e0_q <= table_req_i.entry;
    table_cls_e0_q   <= table_req_i.cls;
    table_cls_e1_q   <= table_cls_e0_q;
  end

  // Readback from copy 0
  always_ff @(posedge clk_i) begin
    if (table_read_e1_q) begin
      rdata_q <= lane0_entry_e1[table_cls_e1_q];
    end
  end

  assign table_done_o  = done_q;
  assign entry_rdata_o = rdata_q;

  // ==========================================================================
  // Window and valid lengths, E0 and E1
  // ==========================================================================
  logic [WindowBytes-1:0][          7:0] window_e0_q;
  logic [WindowBytes-1:0][          7:0] window_e1_q;
  logic [  BeatBytes-1:0][SIG_LEN_W-1:0] avail_e0_q;
  logic [  BeatBytes-1:0][SIG_LEN_W-1:0] avail_e1_q;

  always_ff @(posedge clk_i) begin
    window_e0_q <= window_i;
    window_e1_q <= window_e0_q;
    avail_e0_q  <= avail_i;
    avail_e1_q  <= avail_e0_q;
  end

  // ==========================================================================
  // Lookup per class
  // ==========================================================================
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    localparam int unsigned Capacity = ClassCapacity[c];
    localparam int unsigned AddrW = $clog2(Capacity);
    localparam int unsigned KeyLen = class_key_len(c);
    localparam int unsigned MaxLen = class_max_len(c);
    localparam int unsigned LenW = class_len_w(c);
    localparam int unsigned EntryW = class_entry_w(c);

    `MACL_ASSERT_STATIC(
        CapacityPowerOfTwo_A,
        Capacity >= 4 && Capacity <= MAX_CAPACITY && (Capacity & (Capacity - 1)) == 0)

    typedef struct packed {
      logic [MaxLen-1:0][7:0] bytes;
      logic [LenW-1:0]        length;
      logic [ID_W-1:0]        id;
    } entry_t;

    logic   [BeatBytes-1:0]             valid_e0_q;
    logic   [BeatBytes-1:0][ AddrW-1:0] addr_e0_q;
    logic   [BeatBytes-1:0]             table_en;
    logic   [BeatBytes-1:0]             table_we_e0_q;
    entry_t                             table_word;
    entry_t [BeatBytes-1:0]             entry_e1;
    logic   [BeatBytes-1:0]             valid_e1_q;
    logic   [BeatBytes-1:0]             valid_c1_q;
    logic   [BeatBytes-1:0][MaxLen-1:0] mismatch_c1_q;
    logic   [BeatBytes-1:0]             length_ok_c1_q;
    logic   [BeatBytes-1:0][  ID_W-1:0] id_c1_q;
    logic   [BeatBytes-1:0]             hit_c2_q;
    logic   [BeatBytes-1:0][  ID_W-1:0] id_c2_q;

    // ------------------------------------------------------------------------
    // Stored word
    // ------------------------------------------------------------------------
    assign table_word.bytes  = table_entry_e0_q.bytes[MaxLen-1:0];
    assign table_word.length = LenW'(table_entry_e0_q.length - SIG_LEN_W'(KeyLen));
    assign table_word.id     = table_entry_e0_q.id;

    if (MaxLen < SIG_MAX_BYTES) begin : g_unused_bytes
      logic unused_table_bytes;

      assign unused_table_bytes = ^table_entry_e0_q.bytes[SIG_MAX_BYTES-1:MaxLen];
    end

    assign lane0_entry_e1[c].bytes  = (SIG_MAX_BYTES * 8)'(entry_e1[0].bytes);
    assign lane0_entry_e1[c].length = SIG_LEN_W'(entry_e1[0].length) + SIG_LEN_W'(KeyLen);
    assign lane0_entry_e1[c].id     = entry_e1[0].id;

    // ------------------------------------------------------------------------
    // E0: entry address
    // ------------------------------------------------------------------------
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_e0_q <= '0;
        valid_e1_q <= '0;
      end else begin
        for (int unsigned j = 0; j < BeatBytes; j++) begin
          valid_e0_q[j] <= lookup_valid_i[j][c];
        end
        valid_e1_q <= valid_e0_q;
      end
    end

    for (genvar j = 0; j < BeatBytes; j++) begin : g_lane
      logic unused_index;

      assign unused_index = ^index_i[j][c];

      always_ff @(posedge clk_i) begin
        addr_e0_q[j] <= table_class[c] ? table_req_i.index[AddrW-1:0] : index_i[j][c][AddrW-1:0];
      end

      // Write enable per copy, so that it loads only the macros of its lane.
      // The lane's lookup valid, never set during a request, makes the copies
      // differ, which keeps synthesis from merging them into one flop.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          table_we_e0_q[j] <= 1'b0;
        end else begin
          table_we_e0_q[j] <= table_class[c] && table_req_i.write && !lookup_valid_i[j][c];
        end
      end

      assign table_en[j] = valid_e0_q[j] || table_valid_e0_q[c];

      // ----------------------------------------------------------------------
      // E1: entry read
      // ----------------------------------------------------------------------
      macl_ram_1rw #(
          .Width(EntryW),
          .Depth(Capacity)
      ) u_entry_ram (
          .clk_i  (clk_i),
          .en_i   (table_en[j]),
          .we_i   (table_we_e0_q[j]),
          .addr_i (addr_e0_q[j]),
          .wdata_i(table_word),
          .rdata_o(entry_e1[j])
      );

      // ----------------------------------------------------------------------
      // C1: byte compare under the length mask, length check
      // ----------------------------------------------------------------------
      // B[i] of the entry lines up with the window byte i places before lane j.
      logic [MaxLen-1:0] mismatch_e1;
      logic [SIG_LEN_W-1:0] length_e1;

      assign length_e1 = SIG_LEN_W'(entry_e1[j].length) + SIG_LEN_W'(KeyLen);

      // Key bytes are always compared, the rest up to the entry length
      for (genvar i = 0; i < MaxLen; i++) begin : g_byte
        logic differ;

        assign differ = (window_e1_q[HIST_BYTES+j-i] != entry_e1[j].bytes[i]);

        if (i < KeyLen) begin : g_key
          assign mismatch_e1[i] = differ;
        end else begin : g_tail
          assign mismatch_e1[i] = differ && (LenW'(i - KeyLen) < entry_e1[j].length);
        end
      end

      always_ff @(posedge clk_i) begin
        mismatch_c1_q[j]  <= mismatch_e1;
        length_ok_c1_q[j] <= (length_e1 <= avail_e1_q[j]);
        id_c1_q[j]        <= entry_e1[j].id;
      end

      // ----------------------------------------------------------------------
      // C2: hit and ID
      // ----------------------------------------------------------------------
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hit_c2_q[j] <= 1'b0;
          id_c2_q[j]  <= '0;
        end else if (valid_c1_q[j] && length_ok_c1_q[j] && !(|mismatch_c1_q[j])) begin
          hit_c2_q[j] <= 1'b1;
          id_c2_q[j]  <= id_c1_q[j];
        end else begin
          hit_c2_q[j] <= 1'b0;
          id_c2_q[j]  <= '0;
        end
      end

      assign hit_o[j][c] = hit_c2_q[j];
      assign id_o[j][c]  = id_c2_q[j];

      `MACL_ASSERT(IndexInRange_A, lookup_valid_i[j][c] |-> (32'(index_i[j][c]) < Capacity))
      `MACL_ASSERT(HitLatency_A, hit_o[j][c] |-> $past(lookup_valid_i[j][c], VERIFY_STAGES))
      `MACL_ASSERT(IdOnlyWithHit_A, !hit_o[j][c] |-> (id_o[j][c] == '0))
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_c1_q <= '0;
      end else begin
        valid_c1_q <= valid_e1_q;
      end
    end

    assign busy[c] = valid_e0_q | valid_e1_q | valid_c1_q;

    // ------------------------------------------------------------------------
    // Assertions
    // ------------------------------------------------------------------------
    `MACL_ASSERT(EntryLengthInRange_A,
                 table_class[c] && table_req_i.write |->
                 (table_req_i.entry.length >= SIG_LEN_W'(KeyLen)) &&
                 (table_req_i.entry.length <= SIG_LEN_W'(MaxLen)))
    `MACL_ASSERT(TableIndexInRange_A, table_class[c] |-> (32'(table_req_i.index) < Capacity))
  end

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  logic unused_table;

  assign unused_table = ^{table_req_i.pilot, table_req_i.index};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `MACL_ASSERT(TableClassInRange_A, entry_req |-> (table_req_i.cls < CLASS_W'(NUM_CLASSES)))
  `MACL_ASSERT(TableOnlyWhenIdle_A, entry_req |-> !(|lookup_valid_i) && !(|busy))
  `MACL_ASSERT(DoneAfterRequest_A, entry_req |-> ##3 table_done_o)
  `MACL_ASSERT(DoneOnePerRequest_A, table_done_o |-> $past(entry_req, 3))
  `MACL_ASSERT_KNOWN(HitKnown_A, hit_o)
  `MACL_ASSERT_KNOWN(TableDoneKnown_A, table_done_o)
  `MACL_ASSERT(ReadDataKnown_A, table_done_o && $past(table_read_e1_q) |-> !$isunknown
                                (entry_rdata_o))

endmodule
