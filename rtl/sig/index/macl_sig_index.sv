// ============================================================================
// macl_sig_index.sv
// Pilot tables, displacement and range reduction
// ============================================================================

`include "macl_assert.svh"

module macl_sig_index
  import macl_sig_pkg::*;
#(
    parameter int unsigned BeatBytes      = macl_sig_pkg::BEAT_BYTES,
    parameter int unsigned Class0Capacity = macl_sig_pkg::CLASS0_CAPACITY,
    parameter int unsigned Class1Capacity = macl_sig_pkg::CLASS1_CAPACITY,
    parameter int unsigned Class2Capacity = macl_sig_pkg::CLASS2_CAPACITY
) (
    input logic clk_i,
    input logic rst_ni,

    // Class counts, changed only while stopped
    input logic [NUM_CLASSES-1:0][SIZE_W-1:0] count_i,

    // Hashes at H3
    input logic           [BeatBytes-1:0][NUM_CLASSES-1:0] key_valid_i,
    input macl_sig_hash_t [BeatBytes-1:0][NUM_CLASSES-1:0] hash_i,

    // Candidate entries at M2
    output logic [BeatBytes-1:0][NUM_CLASSES-1:0]              lookup_valid_o,
    output logic [BeatBytes-1:0][NUM_CLASSES-1:0][INDEX_W-1:0] index_o,

    // Table port
    input  macl_sig_table_req_t               table_req_i,
    output logic                              table_done_o,
    output logic                [PILOT_W-1:0] pilot_rdata_o
);

  `MACL_ASSERT_STATIC(FiveStages_A, INDEX_STAGES == 5)

  // Tables up to this size stay in flip-flops with a read port per lane
  localparam int unsigned MaxFlopBits = 4096;

  localparam int unsigned ClassCapacity[NUM_CLASSES] = '{
      Class0Capacity,
      Class1Capacity,
      Class2Capacity
  };

  // ==========================================================================
  // Table requests
  // ==========================================================================
  // A request takes the pilot address registers of every lane for one cycle,
  // which is safe because requests come only while nothing is in flight.
  logic                                  pilot_req;
  logic [NUM_CLASSES-1:0]                table_class;
  logic [NUM_CLASSES-1:0]                table_valid_p0_q;
  logic                                  table_write_p0_q;
  logic [    PILOT_W-1:0]                table_pilot_p0_q;
  logic [    CLASS_W-1:0]                table_cls_p0_q;
  logic                                  table_valid_p1_q;
  logic                                  table_read_p1_q;
  logic [    CLASS_W-1:0]                table_cls_p1_q;
  logic                                  done_q;
  logic [    PILOT_W-1:0]                rdata_q;
  logic [NUM_CLASSES-1:0][  PILOT_W-1:0] lane0_pilot_p1;
  logic [NUM_CLASSES-1:0][BeatBytes-1:0] busy;

  assign pilot_req = table_req_i.valid && (table_req_i.table_sel == SIG_TABLE_PILOT);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_table_class
    assign table_class[c] = pilot_req && (table_req_i.cls == CLASS_W'(c));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_p0_q <= '0;
      table_write_p0_q <= 1'b0;
      table_valid_p1_q <= 1'b0;
      table_read_p1_q  <= 1'b0;
      done_q           <= 1'b0;
    end else begin
      table_valid_p0_q <= table_class;
      table_write_p0_q <= table_req_i.write;
      table_valid_p1_q <= |table_valid_p0_q;
      table_read_p1_q  <= (|table_valid_p0_q) && !table_write_p0_q;
      done_q           <= table_valid_p1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    table_pilot_p0_q <= table_req_i.pilot;
    table_cls_p0_q   <= table_req_i.cls;
    table_cls_p1_q   <= table_cls_p0_q;
  end

  // Readback from copy 0
  always_ff @(posedge clk_i) begin
    if (table_read_p1_q) begin
      rdata_q <= lane0_pilot_p1[table_cls_p1_q];
    end
  end

  assign table_done_o  = done_q;
  assign pilot_rdata_o = rdata_q;

  // ==========================================================================
  // Lookup per class
  // ==========================================================================
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    localparam int unsigned Capacity = ClassCapacity[c];
    localparam int unsigned Buckets = Capacity / 4;
    localparam int unsigned BucketW = $clog2(Buckets);
    localparam int unsigned AddrW = (BucketW > 0) ? BucketW : 1;
    localparam bit UseFlops = (Buckets * PILOT_W <= MaxFlopBits);

    `MACL_ASSERT_STATIC(
        CapacityPowerOfTwo_A,
        Capacity >= 4 && Capacity <= MAX_CAPACITY && (Capacity & (Capacity - 1)) == 0)

    logic [   SIZE_W-1:0]                    count_q;
    logic [BeatBytes-1:0]                    valid_p0_q;
    logic [BeatBytes-1:0][        AddrW-1:0] addr_p0_q;
    logic [BeatBytes-1:0][       FOLD_W-1:0] f1_p0_q;
    logic [BeatBytes-1:0][       FOLD_W-1:0] f2_p0_q;
    logic [BeatBytes-1:0]                    table_en;
    logic [BeatBytes-1:0][      PILOT_W-1:0] pilot_p1;
    logic [BeatBytes-1:0]                    valid_p1_q;
    logic [BeatBytes-1:0][       FOLD_W-1:0] f1_p1_q;
    logic [BeatBytes-1:0][       FOLD_W-1:0] f2_p1_q;
    logic [BeatBytes-1:0]                    valid_m0_q;
    logic [BeatBytes-1:0][       FOLD_W-1:0] f1_m0_q;
    logic [BeatBytes-1:0][       DISP_W-1:0] d1_m0_q;
    logic [BeatBytes-1:0][       FOLD_W-1:0] product_m0_q;
    logic [BeatBytes-1:0]                    valid_m1_q;
    logic [BeatBytes-1:0][       FOLD_W-1:0] v_m1_q;
    logic [BeatBytes-1:0][FOLD_W+SIZE_W-1:0] scaled_m1;
    logic [BeatBytes-1:0]                    valid_m2_q;
    logic [BeatBytes-1:0][      INDEX_W-1:0] index_m2_q;

    // Count copy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= count_i[c];
      end
    end

    // ------------------------------------------------------------------------
    // P0: bucket address and hash folds
    // ------------------------------------------------------------------------
    for (genvar j = 0; j < BeatBytes; j++) begin : g_p0
      macl_sig_hash_t             hash;
      logic           [AddrW-1:0] bucket;
      logic                       unused_hash;

      assign hash = hash_i[j][c];

      if (BucketW > 0) begin : g_bucket
        assign bucket = hash.ha[HASH_W-1-:AddrW];
      end else begin : g_one_bucket
        assign bucket = '0;
      end

      assign unused_hash = ^{hash.ha[HASH_W-1-BucketW:FOLD_W], hash.hb[HASH_W-1:FOLD_W]};

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_p0_q[j] <= 1'b0;
        end else begin
          valid_p0_q[j] <= key_valid_i[j][c] && (count_q != '0);
        end
      end

      always_ff @(posedge clk_i) begin
        addr_p0_q[j] <= table_class[c] ? table_req_i.index[AddrW-1:0] : bucket;
        f1_p0_q[j]   <= hash.ha[FOLD_W-1:0];
        f2_p0_q[j]   <= hash.hb[FOLD_W-1:0] | FOLD_W'(1);
      end

      assign table_en[j] = valid_p0_q[j] || table_valid_p0_q[c];
    end

    // ------------------------------------------------------------------------
    // P1: pilot read
    // ------------------------------------------------------------------------
    if (UseFlops) begin : g_flops
      logic [BeatBytes-1:0][PILOT_W-1:0] pilot_p1_q;
      logic [  PILOT_W-1:0]              pilot_mem_q[Buckets];

      always_ff @(posedge clk_i) begin
        if (table_valid_p0_q[c] && table_write_p0_q) begin
          pilot_mem_q[addr_p0_q[0]] <= table_pilot_p0_q;
        end
      end

      for (genvar j = 0; j < BeatBytes; j++) begin : g_read
        always_ff @(posedge clk_i) begin
          if (table_en[j]) begin
            pilot_p1_q[j] <= pilot_mem_q[addr_p0_q[j]];
          end
        end
      end

      assign pilot_p1 = pilot_p1_q;

    end else begin : g_ram
      for (genvar j = 0; j < BeatBytes; j++) begin : g_copy
        macl_ram_1rw #(
            .Width(PILOT_W),
            .Depth(Buckets)
        ) u_pilot_ram (
            .clk_i  (clk_i),
            .en_i   (table_en[j]),
            .we_i   (table_valid_p0_q[c] && table_write_p0_q),
            .addr_i (addr_p0_q[j]),
            .wdata_i(table_pilot_p0_q),
            .rdata_o(pilot_p1[j])
        );
      end
    end

    assign lane0_pilot_p1[c] = pilot_p1[0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_p1_q <= '0;
        valid_m0_q <= '0;
        valid_m1_q <= '0;
        valid_m2_q <= '0;
      end else begin
        valid_p1_q <= valid_p0_q;
        valid_m0_q <= valid_p1_q;
        valid_m1_q <= valid_m0_q;
        valid_m2_q <= valid_m1_q;
      end
    end

    for (genvar j = 0; j < BeatBytes; j++) begin : g_lane
      logic unused_scaled;

      // ----------------------------------------------------------------------
      // P1 and M0: displacement product
      // ----------------------------------------------------------------------
      always_ff @(posedge clk_i) begin
        f1_p1_q[j]      <= f1_p0_q[j];
        f2_p1_q[j]      <= f2_p0_q[j];
        f1_m0_q[j]      <= f1_p1_q[j];
        d1_m0_q[j]      <= pilot_p1[j][PILOT_W-1:DISP_W];
        product_m0_q[j] <= FOLD_W'(pilot_p1[j][DISP_W-1:0] * f2_p1_q[j]);
      end

      // ----------------------------------------------------------------------
      // M1: displaced value
      // ----------------------------------------------------------------------
      always_ff @(posedge clk_i) begin
        v_m1_q[j] <= f1_m0_q[j] + product_m0_q[j] + {d1_m0_q[j], DISP_W'(0)};
      end

      // ----------------------------------------------------------------------
      // M2: range reduction
      // ----------------------------------------------------------------------
      // The product is below count x 2^16, so its upper bit is always zero.
      assign scaled_m1[j]  = v_m1_q[j] * count_q;
      assign unused_scaled = ^{scaled_m1[j][FOLD_W+SIZE_W-1], scaled_m1[j][FOLD_W-1:0]};

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          index_m2_q[j] <= '0;
        end else if (valid_m1_q[j]) begin
          index_m2_q[j] <= scaled_m1[j][FOLD_W+:INDEX_W];
        end else begin
          index_m2_q[j] <= '0;
        end
      end

      assign lookup_valid_o[j][c] = valid_m2_q[j];
      assign index_o[j][c]        = index_m2_q[j];

      `MACL_ASSERT(IndexBelowCount_A, lookup_valid_o[j][c] |-> (SIZE_W'(index_o[j][c]) < count_q))
      `MACL_ASSERT(LookupLatency_A, lookup_valid_o[j][c] |-> $past(key_valid_i[j][c], INDEX_STAGES))
      `MACL_ASSERT(LookupGated_A,
                   key_valid_i[j][c] && (count_i[c] != '0) |-> ##INDEX_STAGES lookup_valid_o[j][c])
    end

    assign busy[c] = valid_p0_q | valid_p1_q | valid_m0_q | valid_m1_q | valid_m2_q;

    // ------------------------------------------------------------------------
    // Assertions
    // ------------------------------------------------------------------------
    `MACL_ASSERT(CountInRange_A, count_i[c] <= SIZE_W'(Capacity))
    `MACL_ASSERT(TableIndexInRange_A, table_class[c] |-> (32'(table_req_i.index) < Buckets))
  end

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  logic unused_table;

  assign unused_table = ^{table_req_i.entry, table_req_i.index};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `MACL_ASSERT(TableClassInRange_A, pilot_req |-> (table_req_i.cls < CLASS_W'(NUM_CLASSES)))
  `MACL_ASSERT(TableOnlyWhenIdle_A, pilot_req |-> !(|key_valid_i) && !(|busy))
  `MACL_ASSERT(CountOnlyWhenIdle_A, !$stable(count_i) |-> !(|key_valid_i) && !(|busy))
  `MACL_ASSERT(DoneAfterRequest_A, pilot_req |-> ##3 table_done_o)
  `MACL_ASSERT(DoneOnePerRequest_A, table_done_o |-> $past(pilot_req, 3))
  `MACL_ASSERT_KNOWN(LookupValidKnown_A, lookup_valid_o)
  `MACL_ASSERT_KNOWN(TableDoneKnown_A, table_done_o)
  `MACL_ASSERT(ReadDataKnown_A, table_done_o && $past(table_read_p1_q) |-> !$isunknown
                                (pilot_rdata_o))

endmodule
