// ============================================================================
// macl_sig_verify_sva.sv
// Verify unit checker against an entry model and the match rule
// ============================================================================

`include "macl_assert.svh"

module macl_sig_verify_sva
  import macl_sig_pkg::*;
  import macl_sig_lookup_ref_pkg::*;
#(
    parameter  int unsigned BeatBytes      = macl_sig_pkg::BEAT_BYTES,
    parameter  int unsigned Class0Capacity = macl_sig_pkg::CLASS0_CAPACITY,
    parameter  int unsigned Class1Capacity = macl_sig_pkg::CLASS1_CAPACITY,
    parameter  int unsigned Class2Capacity = macl_sig_pkg::CLASS2_CAPACITY,
    localparam int unsigned WindowBytes    = HIST_BYTES + BeatBytes
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                [  BeatBytes-1:0][NUM_CLASSES-1:0]              lookup_valid_i,
    input logic                [  BeatBytes-1:0][NUM_CLASSES-1:0][INDEX_W-1:0] index_i,
    input logic                [WindowBytes-1:0][            7:0]              window_i,
    input logic                [  BeatBytes-1:0][  SIG_LEN_W-1:0]              avail_i,
    input logic                [  BeatBytes-1:0][NUM_CLASSES-1:0]              hit_o,
    input logic                [  BeatBytes-1:0][NUM_CLASSES-1:0][   ID_W-1:0] id_o,
    input macl_sig_table_req_t                                                 table_req_i,
    input logic                                                                table_done_o,
    input macl_sig_entry_t                                                     entry_rdata_o
);

  localparam int unsigned RequestStages = 3;

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] lane_class_t;

  typedef struct packed {
    lane_class_t                                        valid;
    logic [BeatBytes-1:0][NUM_CLASSES-1:0][INDEX_W-1:0] index;
    logic [WindowBytes-1:0][7:0]                        window;
    logic [BeatBytes-1:0][SIG_LEN_W-1:0]                avail;
  } lookup_t;

  typedef struct packed {
    logic            read;
    macl_sig_entry_t entry;
    logic            known;
  } request_t;

  // ==========================================================================
  // Entry model
  // ==========================================================================
  // Table contents survive reset, as in the unit. Readback clears the bytes
  // at and above the class's longest signature.
  macl_sig_entry_t                     entry_q         [NUM_CLASSES] [MAX_CAPACITY];
  logic            [ MAX_CAPACITY-1:0] written_q       [NUM_CLASSES];
  logic                                entry_req;
  logic            [RequestStages-1:0] request_valid_q;
  request_t        [RequestStages-1:0] request_q;
  macl_sig_entry_t                     readback;

  initial begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      written_q[c] = '0;
    end
  end

  assign entry_req = table_req_i.valid && (table_req_i.table_sel == SIG_TABLE_ENTRY);

  always_ff @(posedge clk_i) begin
    if (rst_ni && entry_req && table_req_i.write && table_req_i.cls < CLASS_W'(NUM_CLASSES)) begin
      entry_q[table_req_i.cls][table_req_i.index]   <= table_req_i.entry;
      written_q[table_req_i.cls][table_req_i.index] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= '0;
    end else begin
      request_valid_q <= {request_valid_q[RequestStages-2:0], entry_req};
    end
  end

  always_comb begin
    readback = '0;
    if (table_req_i.cls < CLASS_W'(NUM_CLASSES)) begin
      readback = entry_q[table_req_i.cls][table_req_i.index];
      for (int unsigned i = 0; i < SIG_MAX_BYTES; i++) begin
        if (i >= class_max_len(32'(table_req_i.cls))) readback.bytes[i] = 8'h00;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    request_q[0].read <= !table_req_i.write;
    request_q[0].entry <= readback;
    request_q[0].known <= (table_req_i.cls < CLASS_W'(NUM_CLASSES))
        && written_q[table_req_i.cls][table_req_i.index];
    for (int unsigned s = 1; s < RequestStages; s++) begin
      request_q[s] <= request_q[s-1];
    end
  end

  // ==========================================================================
  // Reference pipeline
  // ==========================================================================
  lookup_t [           VERIFY_STAGES-1:0]      lookup_q;
  lookup_t                                     out;
  logic    [HIST_BYTES+SIG_MAX_BYTES-1:0][7:0] window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < VERIFY_STAGES; s++) begin
        lookup_q[s].valid <= '0;
      end
    end else begin
      lookup_q[0].valid <= lookup_valid_i;
      for (int unsigned s = 1; s < VERIFY_STAGES; s++) begin
        lookup_q[s].valid <= lookup_q[s-1].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_q[0].index  <= index_i;
    lookup_q[0].window <= window_i;
    lookup_q[0].avail  <= avail_i;
    for (int unsigned s = 1; s < VERIFY_STAGES; s++) begin
      lookup_q[s].index  <= lookup_q[s-1].index;
      lookup_q[s].window <= lookup_q[s-1].window;
      lookup_q[s].avail  <= lookup_q[s-1].avail;
    end
  end

  assign out    = lookup_q[VERIFY_STAGES-1];
  assign window = (8 * (HIST_BYTES + SIG_MAX_BYTES))'(out.window);

  // ==========================================================================
  // Properties
  // ==========================================================================
  `MACL_ASSERT(DoneAfterRequest_A, table_done_o == request_valid_q[RequestStages-1])
  `MACL_ASSERT(
      EntryReadback_A,
      request_valid_q[RequestStages-1] && request_q[RequestStages-1].read && request_q[RequestStages-1].known |-> entry_rdata_o == request_q[RequestStages-1].entry)

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    for (genvar j = 0; j < BeatBytes; j++) begin : g_lane
      logic            known;
      macl_sig_entry_t entry;
      logic            match;

      assign known = written_q[c][out.index[j][c]];
      assign entry = entry_q[c][out.index[j][c]];
      assign match = ref_match(window, j, entry, out.avail[j]);

      `MACL_ASSERT(HitNeedsLookup_A, hit_o[j][c] |-> out.valid[j][c])
      `MACL_ASSERT(IdOnlyWithHit_A, !hit_o[j][c] |-> id_o[j][c] == '0)
      `MACL_ASSERT(HitOnMatch_A, out.valid[j][c] && known |-> hit_o[j][c] == match)
      `MACL_ASSERT(IdOfEntry_A, hit_o[j][c] && known |-> id_o[j][c] == entry.id)
    end
  end

endmodule
