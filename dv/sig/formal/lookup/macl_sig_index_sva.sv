// ============================================================================
// macl_sig_index_sva.sv
// Index unit checker against a pilot model and the formula
// ============================================================================

`include "macl_assert.svh"

module macl_sig_index_sva
  import macl_sig_pkg::*;
  import macl_sig_lookup_ref_pkg::*;
#(
    parameter int unsigned BeatBytes      = macl_sig_pkg::BEAT_BYTES,
    parameter int unsigned Class0Capacity = macl_sig_pkg::CLASS0_CAPACITY,
    parameter int unsigned Class1Capacity = macl_sig_pkg::CLASS1_CAPACITY,
    parameter int unsigned Class2Capacity = macl_sig_pkg::CLASS2_CAPACITY
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                [NUM_CLASSES-1:0][     SIZE_W-1:0]              count_i,
    input logic                [  BeatBytes-1:0][NUM_CLASSES-1:0]              key_valid_i,
    input macl_sig_hash_t      [  BeatBytes-1:0][NUM_CLASSES-1:0]              hash_i,
    input logic                [  BeatBytes-1:0][NUM_CLASSES-1:0]              lookup_valid_o,
    input logic                [  BeatBytes-1:0][NUM_CLASSES-1:0][INDEX_W-1:0] index_o,
    input macl_sig_table_req_t                                                 table_req_i,
    input logic                                                                table_done_o,
    input logic                [    PILOT_W-1:0]                               pilot_rdata_o
);

  localparam int unsigned ClassCapacity[NUM_CLASSES] = '{
      Class0Capacity,
      Class1Capacity,
      Class2Capacity
  };
  localparam int unsigned MaxBuckets = MAX_CAPACITY / 4;

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] lane_class_t;

  typedef struct packed {
    macl_sig_hash_t [BeatBytes-1:0][NUM_CLASSES-1:0] hash;
    logic [NUM_CLASSES-1:0][SIZE_W-1:0]              count;
  } lookup_t;

  // ==========================================================================
  // Pilot model
  // ==========================================================================
  // Table contents survive reset, as in the unit.
  logic [    PILOT_W-1:0]                 model_pilot   [NUM_CLASSES][MaxBuckets];
  logic [NUM_CLASSES-1:0][MaxBuckets-1:0] model_written;
  logic                                   model_done;
  logic                                   read_known;
  logic [    PILOT_W-1:0]                 read_pilot;
  logic                                   pilot_req;

  assign pilot_req = table_req_i.valid && (table_req_i.table_sel == SIG_TABLE_PILOT);

  macl_sig_table_model #(
      .WordW(PILOT_W),
      .Depth(MaxBuckets)
  ) u_model (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (pilot_req),
      .write_i     (table_req_i.write),
      .cls_i       (table_req_i.cls),
      .index_i     (table_req_i.index),
      .word_i      (table_req_i.pilot),
      .track_i     ('0),
      .word_o      (model_pilot),
      .written_o   (model_written),
      .done_o      (model_done),
      .read_known_o(read_known),
      .read_cls_o  (),
      .read_word_o (read_pilot)
  );

  // ==========================================================================
  // Reference pipeline
  // ==========================================================================
  lane_class_t [INDEX_STAGES-1:0] valid_q;
  lookup_t     [INDEX_STAGES-1:0] lookup_q;
  lookup_t                        out;
  lane_class_t                    gated;

  for (genvar j = 0; j < BeatBytes; j++) begin : g_gate_lane
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assign gated[j][c] = key_valid_i[j][c] && (count_i[c] != '0);
    end
  end

  macl_sig_ref_pipe #(
      .Stages(INDEX_STAGES),
      .data_t(lane_class_t),
      .Reset (1'b1)
  ) u_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(gated),
      .data_o(valid_q)
  );

  macl_sig_ref_pipe #(
      .Stages(INDEX_STAGES),
      .data_t(lookup_t)
  ) u_lookup (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({hash_i, count_i}),
      .data_o(lookup_q)
  );

  assign out = lookup_q[INDEX_STAGES-1];

  // ==========================================================================
  // Properties
  // ==========================================================================
  `MACL_ASSERT(LookupValidDelayed_A, lookup_valid_o == valid_q[INDEX_STAGES-1])
  `MACL_ASSERT(DoneAfterRequest_A, table_done_o == model_done)
  `MACL_ASSERT(PilotReadback_A, read_known |-> pilot_rdata_o == read_pilot)

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    localparam int unsigned Buckets = ClassCapacity[c] / 4;

    for (genvar j = 0; j < BeatBytes; j++) begin : g_lane
      logic [       31:0] bucket;
      logic               known;
      logic [PILOT_W-1:0] pilot;
      logic [       31:0] expected;

      assign bucket   = ref_bucket(out.hash[j][c].ha, Buckets);
      assign known    = model_written[c][bucket];
      assign pilot    = model_pilot[c][bucket];
      assign expected = ref_index(out.hash[j][c], pilot, out.count[c]);

      `MACL_ASSERT(IndexBelowCount_A,
                   lookup_valid_o[j][c] |-> SIZE_W'(index_o[j][c]) < out.count[c])
      `MACL_ASSERT(IndexOfFormula_A,
                   lookup_valid_o[j][c] && known |-> 32'(index_o[j][c]) == expected)
    end
  end

endmodule
