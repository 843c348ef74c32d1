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

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] lane_class_t;

  typedef struct packed {
    logic [BeatBytes-1:0][NUM_CLASSES-1:0][INDEX_W-1:0] index;
    logic [WindowBytes-1:0][7:0]                        window;
    logic [BeatBytes-1:0][SIG_LEN_W-1:0]                avail;
  } lookup_t;

  // ==========================================================================
  // Entry model
  // ==========================================================================
  // Table contents survive reset, as in the unit.
  macl_sig_entry_t                                     model_entry    [NUM_CLASSES][MAX_CAPACITY];
  logic            [NUM_CLASSES-1:0][MAX_CAPACITY-1:0] model_written;
  logic                                                model_done;
  logic                                                read_known;
  logic            [    CLASS_W-1:0]                   read_cls;
  macl_sig_entry_t                                     read_entry;
  macl_sig_entry_t                                     expected_rdata;
  logic                                                entry_req;

  assign entry_req = table_req_i.valid && (table_req_i.table_sel == SIG_TABLE_ENTRY);

  macl_sig_table_model #(
      .WordW($bits(macl_sig_entry_t)),
      .Depth(MAX_CAPACITY)
  ) u_model (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (entry_req),
      .write_i     (table_req_i.write),
      .cls_i       (table_req_i.cls),
      .index_i     (table_req_i.index),
      .word_i      (table_req_i.entry),
      .track_i     ('0),
      .word_o      (model_entry),
      .written_o   (model_written),
      .done_o      (model_done),
      .read_known_o(read_known),
      .read_cls_o  (read_cls),
      .read_word_o (read_entry)
  );

  // ==========================================================================
  // Reference pipeline
  // ==========================================================================
  lane_class_t [           VERIFY_STAGES-1:0]      valid_q;
  lookup_t     [           VERIFY_STAGES-1:0]      lookup_q;
  lane_class_t                                     out_valid;
  lookup_t                                         out;
  logic        [HIST_BYTES+SIG_MAX_BYTES-1:0][7:0] window;

  macl_sig_ref_pipe #(
      .Stages(VERIFY_STAGES),
      .data_t(lane_class_t),
      .Reset (1'b1)
  ) u_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(lookup_valid_i),
      .data_o(valid_q)
  );

  macl_sig_ref_pipe #(
      .Stages(VERIFY_STAGES),
      .data_t(lookup_t)
  ) u_lookup (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({index_i, window_i, avail_i}),
      .data_o(lookup_q)
  );

  assign out_valid      = valid_q[VERIFY_STAGES-1];
  assign out            = lookup_q[VERIFY_STAGES-1];
  assign window         = (8 * (HIST_BYTES + SIG_MAX_BYTES))'(out.window);

  assign expected_rdata = ref_readback(read_entry, 32'(read_cls));

  // ==========================================================================
  // Properties
  // ==========================================================================
  `MACL_ASSERT(DoneAfterRequest_A, table_done_o == model_done)
  `MACL_ASSERT(EntryReadback_A, read_known |-> entry_rdata_o == expected_rdata)

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    for (genvar j = 0; j < BeatBytes; j++) begin : g_lane
      logic            known;
      macl_sig_entry_t entry;
      logic            match;

      assign known = model_written[c][out.index[j][c]];
      assign entry = model_entry[c][out.index[j][c]];
      assign match = ref_match(window, j, entry, out.avail[j]);

      `MACL_ASSERT(HitNeedsLookup_A, hit_o[j][c] |-> out_valid[j][c])
      `MACL_ASSERT(IdOnlyWithHit_A, !hit_o[j][c] |-> id_o[j][c] == '0)
      `MACL_ASSERT(HitOnMatch_A, out_valid[j][c] && known |-> hit_o[j][c] == match)
      `MACL_ASSERT(IdOfEntry_A, hit_o[j][c] && known |-> id_o[j][c] == entry.id)
    end
  end

endmodule
