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
  localparam int unsigned RequestStages = 3;

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] lane_class_t;

  typedef struct packed {
    lane_class_t                                     valid;
    macl_sig_hash_t [BeatBytes-1:0][NUM_CLASSES-1:0] hash;
    logic [NUM_CLASSES-1:0][SIZE_W-1:0]              count;
  } lookup_t;

  typedef struct packed {
    logic               read;
    logic [PILOT_W-1:0] pilot;
    logic               known;
  } request_t;

  // ==========================================================================
  // Pilot model
  // ==========================================================================
  // Table contents survive reset, as in the unit.
  logic     [      PILOT_W-1:0] pilot_q         [NUM_CLASSES] [MaxBuckets];
  logic     [   MaxBuckets-1:0] written_q       [NUM_CLASSES];
  logic                         pilot_req;
  logic     [RequestStages-1:0] request_valid_q;
  request_t [RequestStages-1:0] request_q;

  initial begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      written_q[c] = '0;
    end
  end

  assign pilot_req = table_req_i.valid && (table_req_i.table_sel == SIG_TABLE_PILOT);

  always_ff @(posedge clk_i) begin
    if (rst_ni && pilot_req && table_req_i.write && table_req_i.cls < CLASS_W'(NUM_CLASSES)) begin
      pilot_q[table_req_i.cls][table_req_i.index]   <= table_req_i.pilot;
      written_q[table_req_i.cls][table_req_i.index] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= '0;
    end else begin
      request_valid_q <= {request_valid_q[RequestStages-2:0], pilot_req};
    end
  end

  // Readback as the model holds it before the request's own write
  always_ff @(posedge clk_i) begin
    request_q[0].read <= !table_req_i.write;
    if (table_req_i.cls < CLASS_W'(NUM_CLASSES)) begin
      request_q[0].pilot <= pilot_q[table_req_i.cls][table_req_i.index];
      request_q[0].known <= written_q[table_req_i.cls][table_req_i.index];
    end else begin
      request_q[0].known <= 1'b0;
    end
    for (int unsigned s = 1; s < RequestStages; s++) begin
      request_q[s] <= request_q[s-1];
    end
  end

  // ==========================================================================
  // Reference pipeline
  // ==========================================================================
  lookup_t     [INDEX_STAGES-1:0] lookup_q;
  lookup_t                        out;
  lane_class_t                    gated;

  for (genvar j = 0; j < BeatBytes; j++) begin : g_gate_lane
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assign gated[j][c] = key_valid_i[j][c] && (count_i[c] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < INDEX_STAGES; s++) begin
        lookup_q[s].valid <= '0;
      end
    end else begin
      lookup_q[0].valid <= gated;
      for (int unsigned s = 1; s < INDEX_STAGES; s++) begin
        lookup_q[s].valid <= lookup_q[s-1].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_q[0].hash  <= hash_i;
    lookup_q[0].count <= count_i;
    for (int unsigned s = 1; s < INDEX_STAGES; s++) begin
      lookup_q[s].hash  <= lookup_q[s-1].hash;
      lookup_q[s].count <= lookup_q[s-1].count;
    end
  end

  assign out = lookup_q[INDEX_STAGES-1];

  // ==========================================================================
  // Properties
  // ==========================================================================
  `MACL_ASSERT(LookupValidDelayed_A, lookup_valid_o == out.valid)
  `MACL_ASSERT(DoneAfterRequest_A, table_done_o == request_valid_q[RequestStages-1])
  `MACL_ASSERT(
      PilotReadback_A,
      request_valid_q[RequestStages-1] && request_q[RequestStages-1].read && request_q[RequestStages-1].known |-> pilot_rdata_o == request_q[RequestStages-1].pilot)

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    localparam int unsigned Buckets = ClassCapacity[c] / 4;

    for (genvar j = 0; j < BeatBytes; j++) begin : g_lane
      logic [       31:0] bucket;
      logic               known;
      logic [PILOT_W-1:0] pilot;
      logic [       31:0] expected;

      assign bucket   = ref_bucket(out.hash[j][c].ha, Buckets);
      assign known    = written_q[c][bucket];
      assign pilot    = pilot_q[c][bucket];
      assign expected = ref_index(out.hash[j][c], pilot, out.count[c]);

      `MACL_ASSERT(IndexBelowCount_A,
                   lookup_valid_o[j][c] |-> SIZE_W'(index_o[j][c]) < out.count[c])
      `MACL_ASSERT(IndexOfFormula_A,
                   lookup_valid_o[j][c] && known |-> 32'(index_o[j][c]) == expected)
    end
  end

endmodule
