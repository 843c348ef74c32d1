// ============================================================================
// macl_order_sva.sv
// Order, latency and progress checker bound into macl_top
// ============================================================================

`include "macl_assert.svh"

module macl_order_sva
  import macl_pkg::*;
  import macl_update_pkg::*;
  import macl_fv_pkg::*;
#(
    parameter int unsigned V4Strides     = macl_pkg::V4_STRIDES,
    parameter int unsigned V6Strides     = macl_pkg::V6_STRIDES,
    parameter int unsigned BubbleSpacing = macl_pkg::BUBBLE_SPACING,
    parameter int unsigned QueueDepth    = macl_pkg::QUEUE_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    // Streams
    input logic             key_valid_i,
    input logic             key_ready_i,
    input logic [TAG_W-1:0] key_tag_i,
    input logic             key_type_i,
    input logic             key_inner_i,
    input logic             res_valid_i,
    input logic             res_ready_i,
    input logic [TAG_W-1:0] res_tag_i,
    input logic             res_type_i,
    input logic             res_inner_i,

    // Result buffer
    input logic                   push_i,
    input logic       [TAG_W-1:0] push_tag_i,
    input macl_mode_e             push_type_i,
    input logic                   push_inner_i,
    input logic                   full_i,

    // Intake and slots
    input logic intake_en_i,
    input logic init_done_i,
    input logic slot_req_i,
    input logic k2_valid_i,

    // Queue head and readback
    input logic           head_valid_i,
    input macl_entry_op_e head_op_i,
    input logic           release_i,
    input macl_rb_state_e rb_state_i,
    input macl_mode_e     rb_mode_i,
    input logic           probe_i
);

  localparam int unsigned FirstProbe = first_probe(QueueDepth);
  localparam int unsigned V4Probes = probe_count(V4Strides);
  localparam int unsigned V6Probes = probe_count(V6Strides);
  localparam int unsigned SlotWait = slot_wait(BubbleSpacing);
  localparam int unsigned Depth = RESULT_DEPTH;
  localparam int unsigned Pipe = LATENCY - 1;

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned SlotW = 16;
  localparam int unsigned TimeW = 32;

  logic accept;
  logic pop;
  logic slot;
  logic rb_busy;

  assign accept  = key_valid_i && key_ready_i;
  assign pop     = res_valid_i && res_ready_i;
  assign slot    = !k2_valid_i;
  assign rb_busy = rb_state_i == RB_BUSY;

  // ==========================================================================
  // Expected results
  // ==========================================================================
  // Keys in acceptance order with their acceptance time, popped with each
  // result taken.
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             ktype;
    logic             inner;
    logic [TimeW-1:0] stamp;
  } expect_t;

  expect_t              expect_q   [Depth];
  logic    [  PtrW-1:0] wr_ptr_q;
  logic    [  PtrW-1:0] rd_ptr_q;
  logic    [CountW-1:0] owed_q;
  logic    [ TimeW-1:0] now_q;
  expect_t              oldest;
  logic    [ TimeW-1:0] oldest_age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      owed_q   <= '0;
      now_q    <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (accept) wr_ptr_q <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      owed_q <= owed_q + CountW'(accept) - CountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && owed_q < CountW'(Depth)) begin
      expect_q[wr_ptr_q] <= '{
          tag: key_tag_i,
          ktype: key_type_i,
          inner: key_inner_i,
          stamp: now_q
      };
    end
  end

  assign oldest     = expect_q[rd_ptr_q];
  assign oldest_age = now_q - oldest.stamp;

  // Buffer written 15 edges after the handshake, offered from the 16th. The
  // property itself spans the 15 cycles, so the long history is intended.
  /* verilator lint_off TICKCOUNT */
  // verilog_format: off
  property push_after_accept_p;
    accept |-> ##(Pipe) push_i && push_tag_i == $past(key_tag_i, Pipe)
        && push_type_i == macl_mode_e'($past(key_type_i, Pipe))
        && push_inner_i == $past(key_inner_i, Pipe);
  endproperty
  // verilog_format: on

  `MACL_ASSERT(PushAfterAccept_A, push_after_accept_p)
  `MACL_ASSERT(PushHasKey_A, push_i |-> $past(accept, Pipe))
  /* verilator lint_on TICKCOUNT */
  `MACL_ASSERT(PushNotFull_A, push_i |-> !full_i)
  `MACL_ASSERT(ReadyWithinCredits_A, key_ready_i |-> owed_q < CountW'(Depth))

  // Results in acceptance order, each taken once
  `MACL_ASSERT(ResultHasKey_A, pop |-> owed_q != '0)
  `MACL_ASSERT(
      ResultInOrder_A,
      pop |-> res_tag_i == oldest.tag && res_type_i == oldest.ktype && res_inner_i == oldest.inner)
  `MACL_ASSERT(ResultNotEarly_A, pop |-> oldest_age >= TimeW'(LATENCY))
  `MACL_ASSERT(ResultOffered_A, owed_q != '0 && oldest_age >= TimeW'(LATENCY) |-> res_valid_i)

  // ==========================================================================
  // Write-back of the queue head
  // ==========================================================================
  logic [SlotW-1:0] head_slots_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_slots_q <= '0;
    end else if (!head_valid_i || release_i) begin
      head_slots_q <= '0;
    end else if (slot) begin
      head_slots_q <= head_slots_q + 1'b1;
    end
  end

  `MACL_ASSERT(RuleReleased_A,
               head_valid_i && head_op_i == ENTRY_WRITE_RULE |-> head_slots_q < SlotW'(RULE_SLOTS))
  `MACL_ASSERT(OtherReleased_A,
               head_valid_i && head_op_i != ENTRY_WRITE_RULE |-> head_slots_q < SlotW'(OTHER_SLOTS))

  // ==========================================================================
  // Slot supply and intake
  // ==========================================================================
  logic intake_due;
  logic drop;

  assign intake_due = intake_en_i && init_done_i && owed_q < CountW'(Depth);
  assign drop       = intake_due && !key_ready_i;

  `MACL_ASSERT(SlotSupply_A, (slot_req_i && !slot) [* SlotWait] |=> !slot_req_i || slot)
  `MACL_ASSERT(IntakeOnlyWhenDue_A, key_ready_i |-> intake_due)
  `MACL_ASSERT(DropSpacing_A, drop |=> !drop [* BubbleSpacing - 1])
  `MACL_ASSERT(DropForSlots_A, drop |-> slot_req_i)

  // ==========================================================================
  // Readback
  // ==========================================================================
  logic [SlotW-1:0] rb_wait_q;
  logic [SlotW-1:0] probes_q;
  logic [SlotW-1:0] probe_total;
  logic [SlotW-1:0] tail_q;

  assign probe_total = (rb_mode_i == MODE_IPV6) ? SlotW'(V6Probes) : SlotW'(V4Probes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_wait_q <= '0;
      probes_q  <= '0;
      tail_q    <= '0;
    end else if (!rb_busy) begin
      rb_wait_q <= '0;
      probes_q  <= '0;
      tail_q    <= '0;
    end else begin
      if (probe_i) begin
        rb_wait_q <= '0;
        probes_q  <= probes_q + 1'b1;
      end else if (slot) begin
        rb_wait_q <= rb_wait_q + 1'b1;
      end
      if (probes_q == probe_total) tail_q <= tail_q + 1'b1;
    end
  end

  `MACL_ASSERT(ProbeCount_A, rb_busy |-> probes_q <= probe_total)
  `MACL_ASSERT(FirstProbe_A, rb_busy && probes_q == '0 |-> rb_wait_q <= SlotW'(FirstProbe))
  `MACL_ASSERT(
      NextProbe_A,
      rb_busy && probes_q != '0 && probes_q < probe_total |-> rb_wait_q <= SlotW'(NEXT_PROBE))
  `MACL_ASSERT(ReadbackEnds_A, rb_busy |-> tail_q < SlotW'(TAIL_CYCLES))

endmodule

bind macl_top macl_order_sva #(
    .V4Strides    (V4Strides),
    .V6Strides    (V6Strides),
    .BubbleSpacing(BubbleSpacing),
    .QueueDepth   (QueueDepth)
) u_order_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .key_valid_i (key_valid_i),
    .key_ready_i (key_ready_o),
    .key_tag_i   (key_tag_i),
    .key_type_i  (key_type_i),
    .key_inner_i (key_inner_i),
    .res_valid_i (res_valid_o),
    .res_ready_i (res_ready_i),
    .res_tag_i   (res_tag_o),
    .res_type_i  (res_type_o),
    .res_inner_i (res_inner_o),
    .push_i      (u_resolver.u_result_fifo.push_i),
    .push_tag_i  (u_resolver.result_a2.tag),
    .push_type_i (u_resolver.result_a2.ktype),
    .push_inner_i(u_resolver.result_a2.inner),
    .full_i      (u_resolver.u_result_fifo.full_o),
    .intake_en_i (csr_intake_en),
    .init_done_i (init_done),
    .slot_req_i  (slot_req),
    .k2_valid_i  (k2_valid),
    .head_valid_i(u_update_engine.head_valid),
    .head_op_i   (u_update_engine.entry_q[u_update_engine.head_q].op),
    .release_i   (u_update_engine.wb_release),
    .rb_state_i  (readback.state),
    .rb_mode_i   (readback.mode),
    .probe_i     (u_update_engine.rb_go)
);
