// ============================================================================
// macl_order_fv.sv
// Proof harness for result order and latency
// ============================================================================

module macl_order_fv
  import macl_pkg::*;
  import macl_fv_pkg::*;
#(
    parameter int unsigned RulesPerModule = 2,
    parameter int unsigned V4Strides      = 3,
    parameter int unsigned V6Strides      = 6,
    parameter int unsigned BubbleSpacing  = 4,
    parameter int unsigned QueueDepth     = 4
) (
    input logic           clk_i,
    input logic           rst_ni,
    input macl_fv_drive_t drive_i,
    input logic           track_i
);

  localparam int unsigned Stages = LATENCY - 1;
  localparam int unsigned Depth = RESULT_DEPTH;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned AgeW = $clog2(LATENCY + 1);

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic             ktype;
    logic             inner;
  } sent_t;

  // ==========================================================================
  // Block under proof
  // ==========================================================================
  macl_fv_observe_t observe;

  macl_top_fv #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides),
      .BubbleSpacing (BubbleSpacing),
      .QueueDepth    (QueueDepth)
  ) u_fv (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .drive_i  (drive_i),
      .observe_o(observe)
  );

  // ==========================================================================
  // Observed events
  // ==========================================================================
  logic                rst_n;
  logic                accept;
  logic                pop;
  logic                push;
  macl_result_t        pushed;
  logic                buffer_full;
  logic         [31:0] buffer_level;
  logic         [31:0] buffer_rd;
  logic         [31:0] buffer_wr;
  sent_t               offered;

  assign rst_n        = u_fv.u_dut.rst_n;
  assign accept       = drive_i.key_valid && observe.key_ready;
  assign pop          = observe.res_valid && drive_i.res_ready;
  assign push         = u_fv.u_dut.u_resolver.u_result_fifo.push_i;
  assign pushed       = u_fv.u_dut.u_resolver.u_result_fifo.data_i;
  assign buffer_full  = u_fv.u_dut.u_resolver.u_result_fifo.full_o;
  assign buffer_level = 32'(u_fv.u_dut.u_resolver.u_result_fifo.level_o);
  assign buffer_rd    = 32'(u_fv.u_dut.u_resolver.u_result_fifo.rd_ptr_q);
  assign buffer_wr    = 32'(u_fv.u_dut.u_resolver.u_result_fifo.wr_ptr_q);

  always_comb begin
    offered.valid = drive_i.key_valid;
    offered.tag   = drive_i.key_tag;
    offered.ktype = drive_i.key_type;
    offered.inner = drive_i.key_inner;
  end

  // ==========================================================================
  // Keys in flight
  // ==========================================================================
  // sent_q[i] holds the key accepted i+1 edges ago
  sent_t [Stages-1:0] sent_q;
  logic  [CountW-1:0] owed_q;
  logic  [CountW-1:0] in_flight;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
      owed_q <= '0;
    end else begin
      sent_q[0] <= accept ? offered : '0;
      for (int i = 1; i < Stages; i++) begin
        sent_q[i] <= sent_q[i-1];
      end
      owed_q <= owed_q + CountW'(accept) - CountW'(pop);
    end
  end

  always_comb begin
    in_flight = '0;
    for (int i = 0; i < Stages; i++) begin
      in_flight = in_flight + CountW'(sent_q[i].valid);
    end
  end

  // ==========================================================================
  // Tracked key
  // ==========================================================================
  // One key, picked freely at acceptance, is followed to the result port.
  // ahead_q counts the results still owed before it.
  logic               tracked_q;
  logic  [CountW-1:0] ahead_q;
  logic  [  AgeW-1:0] age_q;
  sent_t              track_key_q;
  logic               track_start;
  logic               track_done;

  assign track_start = accept && track_i && !tracked_q;
  assign track_done  = tracked_q && pop && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      ahead_q   <= '0;
      age_q     <= '0;
    end else if (track_start) begin
      tracked_q <= 1'b1;
      ahead_q   <= owed_q - CountW'(pop);
      age_q     <= AgeW'(1);
    end else if (tracked_q) begin
      if (track_done) tracked_q <= 1'b0;
      if (pop && ahead_q != '0) ahead_q <= ahead_q - 1'b1;
      if (age_q != AgeW'(LATENCY)) age_q <= age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_start) track_key_q <= offered;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic         [  PtrW-1:0] track_slot;
  logic         [CountW-1:0] older_in_flight;
  logic         [  AgeW-1:0] track_stage;
  sent_t                     track_entry;
  macl_result_t              track_word;

  // Result buffer slot of the tracked key once written
  always_comb begin
    track_slot = PtrW'((buffer_rd + 32'(ahead_q)) % Depth);
    track_word = u_fv.u_dut.u_resolver.u_result_fifo.mem_q[track_slot];
    track_stage = (age_q == '0) ? '0 : age_q - 1'b1;
    track_entry = sent_q[track_stage];
    older_in_flight = '0;
    for (int i = 0; i < Stages; i++) begin
      if (32'(i) >= 32'(age_q)) older_in_flight = older_in_flight + CountW'(sent_q[i].valid);
    end
  end

  always_comb begin
    if (rst_n) begin
      // buffer written exactly 15 edges after the handshake, with the key's fields
      assert (push == sent_q[Stages-1].valid);
      if (push) begin
        assert (pushed.tag == sent_q[Stages-1].tag);
        assert (pushed.ktype == macl_mode_e'(sent_q[Stages-1].ktype));
        assert (pushed.inner == sent_q[Stages-1].inner);
      end

      // never more results owed than the buffer holds
      assert (!(push && buffer_full));
      assert (owed_q <= CountW'(Depth));
      if (observe.key_ready) assert (owed_q < CountW'(Depth));

      // credits and buffer pointers, for the induction
      assert (32'(owed_q) == buffer_level + 32'(in_flight));
      assert (u_fv.u_dut.u_frontend.credits_q == CountW'(Depth) - owed_q);
      assert (buffer_rd < Depth);
      assert (buffer_wr == (buffer_rd + buffer_level) % Depth);

      // every result has a key, results leave in acceptance order
      if (pop) assert (owed_q != '0);
      if (track_done) begin
        assert (age_q == AgeW'(LATENCY));
        assert (observe.res_tag == track_key_q.tag);
        assert (observe.res_type == track_key_q.ktype);
        assert (observe.res_inner == track_key_q.inner);
      end

      // offered from 16 cycles after acceptance when nothing is ahead
      if (tracked_q && ahead_q == '0 && age_q == AgeW'(LATENCY)) assert (observe.res_valid);

      // tracked key in the pipeline or in its buffer slot
      if (tracked_q) assert (age_q != '0 && age_q <= AgeW'(LATENCY));
      if (tracked_q && age_q < AgeW'(LATENCY)) begin
        assert (track_entry == track_key_q);
        assert (32'(ahead_q) == buffer_level + 32'(older_in_flight));
      end
      if (tracked_q && age_q == AgeW'(LATENCY)) begin
        assert (32'(ahead_q) < buffer_level);
        assert (track_word.tag == track_key_q.tag);
        assert (track_word.ktype == macl_mode_e'(track_key_q.ktype));
        assert (track_word.inner == track_key_q.inner);
      end
    end
  end

endmodule
