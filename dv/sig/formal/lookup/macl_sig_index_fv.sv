// ============================================================================
// macl_sig_index_fv.sv
// Proof harness for the signature index unit
// ============================================================================

module macl_sig_index_fv
  import macl_sig_pkg::*;
  import macl_sig_lookup_ref_pkg::*;
#(
    parameter int unsigned BeatBytes      = 2,
    parameter int unsigned Class0Capacity = 8,
    parameter int unsigned Class1Capacity = 16,
    parameter int unsigned Class2Capacity = 8,
    // Pilot reads cut, index checked against the formula for any pilot
    parameter bit          Formula        = 1'b0,
    // Lane and class checked by the formula proof, -1 for all
    parameter int          OnlyLane       = -1,
    parameter int          OnlyClass      = -1,
    parameter bit          CheckInduct    = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                [NUM_CLASSES-1:0][     SIZE_W-1:0] count_i,
    input logic                [  BeatBytes-1:0][NUM_CLASSES-1:0] key_valid_i,
    input macl_sig_hash_t      [  BeatBytes-1:0][NUM_CLASSES-1:0] hash_i,
    input macl_sig_table_req_t                                    table_req_i,

    // Bucket of each class whose pilot the harness follows, held after reset
    input logic [NUM_CLASSES-1:0][INDEX_W-1:0] track_i
);

  localparam int unsigned ClassCapacity[NUM_CLASSES] = '{
      Class0Capacity,
      Class1Capacity,
      Class2Capacity
  };

  // Pilot tables up to this size are one flip-flop array read by every lane
  localparam int unsigned MaxFlopBits = 4096;

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] lane_class_t;

  typedef struct packed {
    macl_sig_hash_t [BeatBytes-1:0][NUM_CLASSES-1:0] hash;
    logic [NUM_CLASSES-1:0][SIZE_W-1:0]              count;
  } lookup_t;

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0][PILOT_W-1:0] lane_pilot_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  lane_class_t                                               lookup_valid;
  logic        [BeatBytes-1:0][NUM_CLASSES-1:0][INDEX_W-1:0] index;
  logic                                                      table_done;
  logic        [  PILOT_W-1:0]                               pilot_rdata;

  macl_sig_index #(
      .BeatBytes     (BeatBytes),
      .Class0Capacity(Class0Capacity),
      .Class1Capacity(Class1Capacity),
      .Class2Capacity(Class2Capacity)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .count_i       (count_i),
      .key_valid_i   (key_valid_i),
      .hash_i        (hash_i),
      .lookup_valid_o(lookup_valid),
      .index_o       (index),
      .table_req_i   (table_req_i),
      .table_done_o  (table_done),
      .pilot_rdata_o (pilot_rdata)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Reset in the first cycle, free afterwards. Only the proof relies on an
  // initial value.
  logic first_q = 1'b1;
  logic up_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Lookups of the last INDEX_STAGES cycles
  lane_class_t [INDEX_STAGES-1:0]              keys_q;
  logic        [ NUM_CLASSES-1:0][ SIZE_W-1:0] count_q;
  logic        [ NUM_CLASSES-1:0][INDEX_W-1:0] track_q;
  logic        [ NUM_CLASSES-1:0][ SIZE_W-1:0] count_held_q;
  logic                                        quiet;
  logic                                        pilot_req;

  macl_sig_ref_pipe #(
      .Stages(INDEX_STAGES),
      .data_t(lane_class_t),
      .Reset (1'b1)
  ) u_keys (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(key_valid_i),
      .data_o(keys_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_i;
    end
  end

  always_ff @(posedge clk_i) begin
    track_q      <= track_i;
    count_held_q <= count_i;
  end

  assign quiet     = (key_valid_i == '0) && (keys_q == '0);
  assign pilot_req = table_req_i.valid && (table_req_i.table_sel == SIG_TABLE_PILOT);

  // The register block changes counts and sends table commands only while
  // the matcher is stopped, and refuses a class or index out of range. The
  // counts leave reset at 0. The formula proof holds every count for the
  // whole trace instead.
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (!first_q) assume (track_i == track_q);
    if (Formula) begin
      if (!first_q) assume (count_i == count_held_q);
    end else begin
      if (!up_q) assume (count_i == '0);
      if (count_i != count_q) assume (quiet);
    end
    if (pilot_req) assume (quiet && table_req_i.cls < CLASS_W'(NUM_CLASSES));
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      assume (32'(count_i[c]) <= ClassCapacity[c]);
      assume (32'(track_i[c]) < ClassCapacity[c] / 4);
      if (pilot_req && table_req_i.cls == CLASS_W'(c)) begin
        assume (32'(table_req_i.index) < ClassCapacity[c] / 4);
      end
    end
  end

  // ==========================================================================
  // Pilot model
  // ==========================================================================
  // One followed bucket per class, written when the unit writes it
  logic [    PILOT_W-1:0]      model_pilot   [NUM_CLASSES][1];
  logic [NUM_CLASSES-1:0][0:0] model_written;
  logic                        model_done;
  logic                        read_known;
  logic [    PILOT_W-1:0]      read_pilot;

  macl_sig_table_model #(
      .WordW(PILOT_W),
      .Depth(1)
  ) u_model (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (pilot_req),
      .write_i     (table_req_i.write),
      .cls_i       (table_req_i.cls),
      .index_i     (table_req_i.index),
      .word_i      (table_req_i.pilot),
      .track_i     (track_i),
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
  lane_pilot_t [INDEX_STAGES-1:2] pilot_q;
  lane_class_t                    gated;
  lane_pilot_t                    lane_pilot;

  for (genvar j = 0; j < BeatBytes; j++) begin : g_gate_lane
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assign gated[j][c]      = key_valid_i[j][c] && (count_i[c] != '0);
      // pilot read data of every lane, stage P1
      assign lane_pilot[j][c] = u_dut.g_class[c].pilot_p1[j];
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

  // pilot words as each lane reads them
  macl_sig_ref_pipe #(
      .Stages(INDEX_STAGES - 2),
      .data_t(lane_pilot_t)
  ) u_pilot (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(lane_pilot),
      .data_o(pilot_q)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  lookup_t     out;
  lane_pilot_t out_pilot;

  assign out       = lookup_q[INDEX_STAGES-1];
  assign out_pilot = pilot_q[INDEX_STAGES-1];

  // valid lookups and table completions
  always_comb begin
    if (rst_ni && !Formula) begin
      assert (lookup_valid == valid_q[INDEX_STAGES-1]);
      assert (table_done == model_done);
      if (read_known) assert (pilot_rdata == read_pilot);
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    localparam int unsigned Buckets = ClassCapacity[c] / 4;
    localparam bit UseFlops = (Buckets * PILOT_W <= MaxFlopBits);

    for (genvar j = 0; j < BeatBytes; j++) begin : g_lane
      localparam bit Checked = (OnlyLane < 0 || OnlyLane == j) && (OnlyClass < 0 || OnlyClass == c);

      logic [31:0] bucket;
      logic        tracked;
      logic [31:0] expected;

      assign bucket   = ref_bucket(out.hash[j][c].ha, Buckets);
      assign tracked  = model_written[c][0] && bucket == 32'(track_q[c]);
      assign expected = ref_index(out.hash[j][c], out_pilot[j][c], out.count[c]);

      always_comb begin
        if (rst_ni && lookup_valid[j][c]) begin
          if (Formula && Checked) begin
            // the index of the formula for the pilot the lane read, which
            // fits INDEX_W bits for every count up to MAX_CAPACITY
            assert (index[j][c] == expected[INDEX_W-1:0]);
          end else if (!Formula) begin
            // the index never leaves the loaded entries
            assert (SIZE_W'(index[j][c]) < out.count[c]);
            // the lane read the pilot last written to its bucket
            if (tracked) assert (out_pilot[j][c] == model_pilot[c][0]);
          end
        end
      end

      // ----------------------------------------------------------------------
      // Induction invariant: stage registers against the reference
      // ----------------------------------------------------------------------
      // The unit's data registers load in every cycle, as do the reference
      // stages. Both start from the same unknown value, and the unit's must
      // then hold what the reference computes. Stated as equalities they
      // spare the solver from matching the two multipliers anew.
      if (CheckInduct && Formula && Checked) begin : g_stages
        logic [15:0] f1      [3];
        logic [15:0] f2      [3];
        logic [15:0] d0;
        logic [ 3:0] busy;
        logic        counted;
        logic        equal;

        for (genvar s = 0; s < 3; s++) begin : g_stage
          assign f1[s] = lookup_q[s].hash[j][c].ha[15:0];
          assign f2[s] = lookup_q[s].hash[j][c].hb[15:0] | 16'h1;
        end

        assign d0 = {8'h0, pilot_q[2][j][c][7:0]};

        // lookups in flight carry the held count
        assign busy = {
          u_dut.g_class[c].valid_m1_q[j],
          u_dut.g_class[c].valid_m0_q[j],
          u_dut.g_class[c].valid_p1_q[j],
          u_dut.g_class[c].valid_p0_q[j]
        };

        always_comb begin
          counted = (busy == '0) || (u_dut.g_class[c].count_q == count_held_q[c]);
          for (int unsigned s = 0; s < 4; s++) begin
            if (busy[s] && lookup_q[s].count[c] != count_held_q[c]) counted = 1'b0;
          end
        end

        assign equal = (u_dut.g_class[c].f1_p0_q[j] == f1[0])
            && (u_dut.g_class[c].f2_p0_q[j] == f2[0])
            && (u_dut.g_class[c].f1_p1_q[j] == f1[1])
            && (u_dut.g_class[c].f2_p1_q[j] == f2[1])
            && (u_dut.g_class[c].f1_m0_q[j] == f1[2])
            && (u_dut.g_class[c].d1_m0_q[j] == pilot_q[2][j][c][15:8])
            && (u_dut.g_class[c].product_m0_q[j] == d0 * f2[2])
            && (u_dut.g_class[c].v_m1_q[j]
                == ref_index_v(
            lookup_q[3].hash[j][c], pilot_q[3][j][c]
        )) && counted;

        // The assertion holds trivially in the first cycle, and is stated
        // there too so that the induction step takes it without a condition.
        always_comb begin
          if (first_q) assume (equal);
          assert (equal);
        end
      end

      // ----------------------------------------------------------------------
      // Induction invariant: every copy holds the model's pilot
      // ----------------------------------------------------------------------
      if (CheckInduct && !Formula) begin : g_induct
        logic [PILOT_W-1:0] stored;

        if (UseFlops) begin : g_flops
          assign stored = u_dut.g_class[c].g_flops.pilot_mem_q[track_q[c]];
        end else begin : g_ram
          assign stored = u_dut.g_class[c].g_ram.g_copy[j].u_pilot_ram.mem_q[track_q[c]];
        end

        always_comb begin
          if (!first_q && model_written[c][0]) assert (stored == model_pilot[c][0]);
        end
      end
    end
  end

endmodule
