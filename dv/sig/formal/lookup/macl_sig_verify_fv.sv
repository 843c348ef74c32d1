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
    lane_class_t                                        valid;
    logic [BeatBytes-1:0][NUM_CLASSES-1:0][INDEX_W-1:0] index;
    logic [WindowBytes-1:0][7:0]                        window;
    logic [BeatBytes-1:0][SIG_LEN_W-1:0]                avail;
  } lookup_t;

  typedef struct packed {
    logic               write;
    logic [CLASS_W-1:0] cls;
    logic [INDEX_W-1:0] index;
    macl_sig_entry_t    entry;
    logic               known;
  } request_t;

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

  // Lookups of the last VERIFY_STAGES - 1 cycles
  lane_class_t [VERIFY_STAGES-2:0]              lookups_q;
  logic        [  NUM_CLASSES-1:0][INDEX_W-1:0] track_q;
  logic                                         quiet;
  logic                                         entry_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_q <= '0;
    end else begin
      lookups_q <= {lookups_q[VERIFY_STAGES-3:0], lookup_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    track_q <= track_i;
  end

  assign quiet     = (lookup_valid_i == '0) && (lookups_q == '0);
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
  // One tracked entry per class, written one cycle after its request as in
  // the unit. The tables are not reset, so neither is the model.
  request_t                          request;
  logic            [            2:0] request_valid_q;
  request_t        [            2:0] request_q;
  logic            [NUM_CLASSES-1:0] written_q = '0;
  macl_sig_entry_t [NUM_CLASSES-1:0] entry_q;

  assign request = '{
          write: table_req_i.write,
          cls: table_req_i.cls,
          index: table_req_i.index,
          entry: table_req_i.entry,
          known: 1'b0
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= '0;
    end else begin
      request_valid_q <= {request_valid_q[1:0], entry_req};
    end
  end

  always_ff @(posedge clk_i) begin
    request_q[0] <= request;
    for (int unsigned s = 1; s < 3; s++) begin
      request_q[s] <= request_q[s-1];
    end

    // readback as the table holds it when the read passes
    request_q[1].entry <= entry_q[request_q[0].cls];
    request_q[1].known <= written_q[request_q[0].cls] && request_q[0].index == track_q[request_q[0].cls];
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (request_valid_q[0] && request_q[0].write && request_q[0].cls == CLASS_W'(c)
          && request_q[0].index == track_q[c]) begin
        written_q[c] <= 1'b1;
        entry_q[c]   <= request_q[0].entry;
      end
    end
  end

  // ==========================================================================
  // Reference pipeline
  // ==========================================================================
  lookup_t [VERIFY_STAGES-1:0] lookup_q;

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

  // ==========================================================================
  // Properties
  // ==========================================================================
  lookup_t                                             out;
  macl_sig_entry_t                                     expected_rdata;
  logic            [HIST_BYTES+SIG_MAX_BYTES-1:0][7:0] window;

  assign out    = lookup_q[VERIFY_STAGES-1];
  assign window = (8 * (HIST_BYTES + SIG_MAX_BYTES))'(out.window);

  // Bytes at and above the class's longest signature read 0
  always_comb begin
    expected_rdata = request_q[2].entry;
    for (int unsigned i = 0; i < SIG_MAX_BYTES; i++) begin
      if (i >= class_max_len(32'(request_q[2].cls))) expected_rdata.bytes[i] = 8'h00;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (table_done == request_valid_q[2]);
      if (request_valid_q[2] && !request_q[2].write && request_q[2].known) begin
        assert (entry_rdata == expected_rdata);
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    localparam int unsigned KeyLen = class_key_len(c);
    localparam int unsigned MaxLen = class_max_len(c);
    localparam int unsigned LenW = class_len_w(c);

    for (genvar j = 0; j < BeatBytes; j++) begin : g_lane
      logic tracked;
      logic match;

      assign tracked = written_q[c] && out.index[j][c] == track_q[c];
      assign match   = ref_match(window, j, entry_q[c], out.avail[j]);

      always_comb begin
        if (rst_ni) begin
          // no hit and no ID without a lookup
          if (!out.valid[j][c]) assert (!hit[j][c]);
          if (!hit[j][c]) assert (id[j][c] == '0);
          // the tracked entry hits exactly on a match, with its ID
          if (out.valid[j][c] && tracked) begin
            assert (hit[j][c] == match);
            if (match) assert (id[j][c] == entry_q[c].id);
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
          if (!first_q && written_q[c]) begin
            assert (stored[ID_W-1:0] == entry_q[c].id);
            assert (32'(stored[ID_W+:LenW]) + KeyLen == 32'(entry_q[c].length));
            assert (stored[class_entry_w(c)-1-:8*MaxLen] == entry_q[c].bytes[MaxLen-1:0]);
          end
        end
      end
    end
  end

endmodule
