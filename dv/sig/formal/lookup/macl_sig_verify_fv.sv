// ============================================================================
// macl_sig_verify_fv.sv
// Proof harness for the signature verify unit
// ============================================================================

module macl_sig_verify_fv
  import macl_sig_pkg::*;
  import macl_sig_lookup_ref_pkg::*;
#(
    parameter  int unsigned BeatBytes      = 2,
    parameter  int unsigned Class0Capacity = 8,
    parameter  int unsigned Class1Capacity = 16,
    parameter  int unsigned Class2Capacity = 8,
    parameter  bit          CheckInduct    = 1'b1,
    localparam int unsigned WindowBytes    = HIST_BYTES + BeatBytes
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                [  BeatBytes-1:0][NUM_CLASSES-1:0]              lookup_valid_i,
    input logic                [  BeatBytes-1:0][NUM_CLASSES-1:0][INDEX_W-1:0] index_i,
    input logic                [WindowBytes-1:0][            7:0]              window_i,
    input logic                [  BeatBytes-1:0][  SIG_LEN_W-1:0]              avail_i,
    input macl_sig_table_req_t                                                 table_req_i,

    // Entry of each class that the harness follows, held after reset
    input logic [NUM_CLASSES-1:0][INDEX_W-1:0] track_i
);

  localparam int unsigned ClassCapacity[NUM_CLASSES] = '{
      Class0Capacity,
      Class1Capacity,
      Class2Capacity
  };

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] lane_class_t;

  typedef struct packed {
    logic [BeatBytes-1:0][NUM_CLASSES-1:0][INDEX_W-1:0] index;
    logic [WindowBytes-1:0][7:0]                        window;
    logic [BeatBytes-1:0][SIG_LEN_W-1:0]                avail;
  } lookup_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  lane_class_t                                                hit;
  logic            [BeatBytes-1:0][NUM_CLASSES-1:0][ID_W-1:0] id;
  logic                                                       table_done;
  macl_sig_entry_t                                            entry_rdata;

  macl_sig_verify #(
      .BeatBytes     (BeatBytes),
      .Class0Capacity(Class0Capacity),
      .Class1Capacity(Class1Capacity),
      .Class2Capacity(Class2Capacity)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_valid_i(lookup_valid_i),
      .index_i       (index_i),
      .window_i      (window_i),
      .avail_i       (avail_i),
      .hit_o         (hit),
      .id_o          (id),
      .table_req_i   (table_req_i),
      .table_done_o  (table_done),
      .entry_rdata_o (entry_rdata)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Reset in the first cycle, free afterwards. Only the proof relies on an
  // initial value.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Lookups of the last VERIFY_STAGES cycles, and what the reference keeps
  // of them
  lane_class_t [VERIFY_STAGES-1:0]              valid_q;
  lookup_t     [VERIFY_STAGES-1:0]              lookup_q;
  logic        [  NUM_CLASSES-1:0][INDEX_W-1:0] track_q;
  logic                                         quiet;
  logic                                         entry_req;

  always_ff @(posedge clk_i) begin
    track_q <= track_i;
  end

  // no lookup at the input or in the first VERIFY_STAGES - 1 stages
  assign quiet     = (lookup_valid_i == '0) && (valid_q[VERIFY_STAGES-2:0] == '0);
  assign entry_req = table_req_i.valid && (table_req_i.table_sel == SIG_TABLE_ENTRY);

  // The register block sends table commands only while the matcher is
  // stopped, and refuses a class, index or length out of range. The index
  // unit names only entries below the count.
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (!first_q) assume (track_i == track_q);
    if (entry_req) assume (quiet && table_req_i.cls < CLASS_W'(NUM_CLASSES));
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      assume (32'(track_i[c]) < ClassCapacity[c]);
      if (entry_req && table_req_i.cls == CLASS_W'(c)) begin
        assume (32'(table_req_i.index) < ClassCapacity[c]);
        if (table_req_i.write) begin
          assume (32'(table_req_i.entry.length) >= class_key_len(c));
          assume (32'(table_req_i.entry.length) <= class_max_len(c));
        end
      end
      for (int unsigned j = 0; j < BeatBytes; j++) begin
        if (lookup_valid_i[j][c]) assume (32'(index_i[j][c]) < ClassCapacity[c]);
      end
    end
  end

  // ==========================================================================
  // Entry model
  // ==========================================================================
  // One followed entry per class, written when the unit writes it
  macl_sig_entry_t                        model_entry   [NUM_CLASSES][1];
  logic            [NUM_CLASSES-1:0][0:0] model_written;
  logic                                   model_done;
  logic                                   read_known;
  logic            [    CLASS_W-1:0]      read_cls;
  macl_sig_entry_t                        read_entry;

  macl_sig_table_model #(
      .WordW($bits(macl_sig_entry_t)),
      .Depth(1)
  ) u_model (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (entry_req),
      .write_i     (table_req_i.write),
      .cls_i       (table_req_i.cls),
      .index_i     (table_req_i.index),
      .word_i      (table_req_i.entry),
      .track_i     (track_i),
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

  // ==========================================================================
  // Properties
  // ==========================================================================
  lane_class_t                                     out_valid;
  lookup_t                                         out;
  logic        [HIST_BYTES+SIG_MAX_BYTES-1:0][7:0] window;

  assign out_valid = valid_q[VERIFY_STAGES-1];
  assign out       = lookup_q[VERIFY_STAGES-1];
  assign window    = (8 * (HIST_BYTES + SIG_MAX_BYTES))'(out.window);

  always_comb begin
    if (rst_ni) begin
      assert (table_done == model_done);
      if (read_known) assert (entry_rdata == ref_readback(read_entry, 32'(read_cls)));
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    localparam int unsigned KeyLen = class_key_len(c);
    localparam int unsigned MaxLen = class_max_len(c);
    localparam int unsigned LenW = class_len_w(c);

    for (genvar j = 0; j < BeatBytes; j++) begin : g_lane
      logic tracked;
      logic match;

      assign tracked = model_written[c][0] && out.index[j][c] == track_q[c];
      assign match   = ref_match(window, j, model_entry[c][0], out.avail[j]);

      always_comb begin
        if (rst_ni) begin
          // no hit and no ID without a lookup
          if (!out_valid[j][c]) assert (!hit[j][c]);
          if (!hit[j][c]) assert (id[j][c] == '0);
          // the tracked entry hits exactly on a match, with its ID
          if (out_valid[j][c] && tracked) begin
            assert (hit[j][c] == match);
            if (match) assert (id[j][c] == model_entry[c][0].id);
          end
        end
      end

      // ----------------------------------------------------------------------
      // Induction invariant: every copy holds the model's entry
      // ----------------------------------------------------------------------
      if (CheckInduct) begin : g_induct
        logic [class_entry_w(c)-1:0] stored;

        assign stored = u_dut.g_class[c].g_lane[j].u_entry_ram.mem_q[track_q[c]];

        always_comb begin
          if (!first_q && model_written[c][0]) begin
            assert (stored[ID_W-1:0] == model_entry[c][0].id);
            assert (32'(stored[ID_W+:LenW]) + KeyLen == 32'(model_entry[c][0].length));
            assert (stored[class_entry_w(c)-1-:8*MaxLen] == model_entry[c][0].bytes[MaxLen-1:0]);
          end
        end
      end
    end
  end

endmodule
