// ============================================================================
// macl_sig_flow_sva.sv
// Event order, credit and progress checker
// ============================================================================

`include "macl_assert.svh"

module macl_sig_flow_sva
  import macl_sig_pkg::*;
#(
    parameter  int unsigned BeatBytes   = macl_sig_pkg::BEAT_BYTES,
    parameter  int unsigned RecordDepth = macl_sig_pkg::RECORD_DEPTH,
    localparam int unsigned CreditW     = $clog2(RecordDepth + 1),
    localparam int unsigned LevelW      = $clog2(RecordDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Payload stream and intake control
    input logic                 pay_valid_i,
    input logic                 pay_ready_i,
    input logic [BeatBytes-1:0] pay_keep_i,
    input logic                 pay_last_i,
    input logic [    TAG_W-1:0] pay_tag_i,
    input logic                 enable_i,
    input logic                 idle_i,

    // Lookup results at C2 and credits back to the front end
    input logic [BeatBytes-1:0][NUM_CLASSES-1:0]           hit_i,
    input logic [BeatBytes-1:0][NUM_CLASSES-1:0][ID_W-1:0] id_i,
    input logic [          1:0]                            credit_ret_i,

    // Event stream
    input logic            evt_valid_i,
    input logic            evt_ready_i,
    input macl_sig_event_t evt_i,

    // Credit counter and record FIFO
    input logic [CreditW-1:0] credits_i,
    input logic               store_push_i,
    input logic               store_full_i,
    input logic               store_pop_i,
    input logic               store_empty_i,
    input logic [ LevelW-1:0] store_level_i,
    input logic               head_valid_i
);

  localparam int unsigned Stages = FRONTEND_STAGES + HASH_STAGES + INDEX_STAGES + VERIFY_STAGES;
  localparam int unsigned LaneW = $clog2(BeatBytes);
  localparam int unsigned CountW = LaneW + 1;
  localparam int unsigned PacketW = OFFSET_W + 1;
  localparam int unsigned HeldW = CreditW + 1;
  localparam int unsigned PtrW = $clog2(RecordDepth);
  localparam int unsigned TimeW = 32;
  localparam logic [PacketW-1:0] OffsetLimit = PacketW'(MAX_PACKET_BYTES);
  localparam logic [COUNT_W-1:0] CountMax = '1;

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] hits_t;
  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0][ID_W-1:0] ids_t;

  typedef struct packed {
    logic             valid;
    macl_sig_ctx_t    ctx;
    logic [TimeW-1:0] stamp;
  } beat_t;

  typedef struct packed {
    hits_t            hits;
    ids_t             ids;
    macl_sig_ctx_t    ctx;
    logic [TimeW-1:0] stamp;
  } record_t;

  logic [TimeW-1:0] now_q;
  logic             up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      up_q  <= 1'b0;
    end else begin
      now_q <= now_q + 1'b1;
      up_q  <= 1'b1;
    end
  end

  // ==========================================================================
  // Packet model at intake
  // ==========================================================================
  logic                        accept;
  logic                        in_packet_q;
  logic          [PacketW-1:0] offset_q;
  logic                        err_q;
  logic          [  TAG_W-1:0] tag_q;
  logic                        first;
  logic          [PacketW-1:0] base;
  logic          [ CountW-1:0] last_count;
  logic          [PacketW-1:0] length_raw;
  logic                        keep_ok;
  logic                        err;
  macl_sig_ctx_t               ctx_new;

  assign accept = pay_valid_i && pay_ready_i;
  assign first  = !in_packet_q;
  assign base   = first ? '0 : offset_q;

  always_comb begin
    last_count = '0;
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      if (pay_keep_i[j]) last_count = CountW'(j + 1);
    end
  end

  assign keep_ok    = pay_last_i ? (pay_keep_i == BeatBytes'((1 << last_count) - 1)) : &pay_keep_i;
  assign err        = (!first && err_q) || !keep_ok;
  assign length_raw = base + PacketW'(last_count);

  always_comb begin
    ctx_new             = '0;
    ctx_new.tag         = first ? pay_tag_i : tag_q;
    ctx_new.base        = base[OFFSET_W] ? '1 : base[OFFSET_W-1:0];
    ctx_new.last        = pay_last_i;
    ctx_new.framing_err = err;
    if (pay_last_i) begin
      ctx_new.oversize = length_raw > OffsetLimit;
      ctx_new.length   = ctx_new.oversize ? '1 : length_raw[LENGTH_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      offset_q    <= '0;
      err_q       <= 1'b0;
      tag_q       <= '0;
    end else if (accept) begin
      in_packet_q <= !pay_last_i;
      offset_q    <= base[OFFSET_W] ? base : base + PacketW'(BeatBytes);
      err_q       <= err;
      tag_q       <= ctx_new.tag;
    end
  end

  // ==========================================================================
  // Beats in flight
  // ==========================================================================
  beat_t [Stages-1:0] beat_q;
  logic  [ HeldW-1:0] in_flight;
  beat_t              c2;
  logic               c2_event;
  logic               record_new;
  logic               eventless;
  logic  [       1:0] record_ret;
  logic               record_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q[0] <= '{valid: accept, ctx: ctx_new, stamp: now_q};
      for (int unsigned i = 1; i < Stages; i++) begin
        beat_q[i] <= beat_q[i-1];
      end
    end
  end

  always_comb begin
    in_flight = '0;
    for (int unsigned i = 0; i < Stages; i++) begin
      in_flight = in_flight + HeldW'(beat_q[i].valid);
    end
  end

  assign c2          = beat_q[Stages-1];
  assign c2_event    = c2.valid && ((hit_i != '0) || c2.ctx.last);
  assign record_new  = c2_event;
  assign eventless   = c2.valid && !c2_event;
  assign record_ret  = credit_ret_i - 2'(eventless);
  assign record_done = record_ret[0] && (credit_ret_i >= 2'(eventless));

  // ==========================================================================
  // Records owed, oldest first
  // ==========================================================================
  // A record leaves this queue when its last event is presented, and the
  // record count drops when its credit comes back.
  record_t                       record_q    [RecordDepth];
  logic            [   PtrW-1:0] wr_ptr_q;
  logic            [   PtrW-1:0] rd_ptr_q;
  logic            [  HeldW-1:0] owed_q;
  logic            [CreditW-1:0] records_q;
  hits_t                         left_q;
  logic                          started_q;
  record_t                       oldest;
  hits_t                         left;
  hits_t                         pick;
  logic            [   ID_W-1:0] pick_id;
  logic            [  LaneW-1:0] pick_lane;
  logic            [CLASS_W-1:0] pick_cls;
  logic            [  TimeW-1:0] oldest_age;

  logic                          port_free_q;
  logic                          fresh;
  logic                          closes;
  logic            [COUNT_W-1:0] matches_q;
  macl_sig_event_t               expected;

  assign oldest     = record_q[rd_ptr_q];
  assign left       = started_q ? left_q : oldest.hits;
  assign pick       = left & hits_t'(~left + 1'b1);
  assign oldest_age = now_q - oldest.stamp;
  assign fresh      = evt_valid_i && port_free_q;

  always_comb begin
    pick_id   = '0;
    pick_lane = '0;
    pick_cls  = '0;
    for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        if (pick[lane][cls]) begin
          pick_id   = oldest.ids[lane][cls];
          pick_lane = LaneW'(lane);
          pick_cls  = CLASS_W'(cls);
        end
      end
    end
  end

  // Next event of the oldest record
  always_comb begin
    expected     = '0;
    expected.tag = oldest.ctx.tag;
    if (left != '0) begin
      expected.is_match = 1'b1;
      expected.cls      = pick_cls;
      expected.id       = pick_id;
      expected.offset   = {oldest.ctx.base[OFFSET_W-1:LaneW], pick_lane};
    end else begin
      expected.is_end      = 1'b1;
      expected.length      = oldest.ctx.length;
      expected.count       = matches_q;
      expected.framing_err = oldest.ctx.framing_err;
      expected.oversize    = oldest.ctx.oversize;
    end
  end

  assign closes = (left == '0) || ((left & ~pick) == '0 && !oldest.ctx.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      owed_q      <= '0;
      records_q   <= '0;
      left_q      <= '0;
      started_q   <= 1'b0;
      port_free_q <= 1'b1;
      matches_q   <= '0;
    end else begin
      port_free_q <= !evt_valid_i || evt_ready_i;
      records_q   <= records_q + CreditW'(record_new) - CreditW'(record_done);
      if (record_new) begin
        wr_ptr_q <= (wr_ptr_q == PtrW'(RecordDepth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (fresh && owed_q != '0) begin
        if (closes) begin
          rd_ptr_q  <= (rd_ptr_q == PtrW'(RecordDepth - 1)) ? '0 : rd_ptr_q + 1'b1;
          started_q <= 1'b0;
        end else begin
          left_q    <= left & ~pick;
          started_q <= 1'b1;
        end
      end
      owed_q <= owed_q + HeldW'(record_new) - HeldW'(fresh && owed_q != '0 && closes);
      if (fresh && evt_i.is_end) begin
        matches_q <= '0;
      end else if (fresh && evt_i.is_match && matches_q != CountMax) begin
        matches_q <= matches_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_new && owed_q < HeldW'(RecordDepth)) begin
      record_q[wr_ptr_q] <= '{hits: hit_i, ids: id_i, ctx: c2.ctx, stamp: c2.stamp};
    end
  end

  // ==========================================================================
  // Event port handshake
  // ==========================================================================
  `MACL_ASSERT_HANDSHAKE(EventHeld_A, evt_valid_i, evt_ready_i, evt_i)
  `MACL_ASSERT(OneKind_A, evt_valid_i |-> evt_i.is_match != evt_i.is_end)

  // ==========================================================================
  // Order, nothing lost or duplicated
  // ==========================================================================
  `MACL_ASSERT(CreditPerRecord_A, credit_ret_i >= 2'(eventless) && record_ret <= 2'd1)
  `MACL_ASSERT(CreditHasRecord_A, record_done |-> records_q != '0)
  `MACL_ASSERT(CreditWithLastEvent_A, record_done |=> fresh && closes)
  `MACL_ASSERT(EventHasRecord_A, fresh |-> owed_q != '0)
  `MACL_ASSERT(EventInOrder_A, fresh |-> evt_i == expected)

  // ==========================================================================
  // Latency
  // ==========================================================================
  `MACL_ASSERT(EventNotEarly_A, fresh && !started_q |-> oldest_age >= TimeW'(LATENCY))
  `MACL_ASSERT(EventOffered_A,
               owed_q != '0 && !started_q && oldest_age >= TimeW'(LATENCY) |-> evt_valid_i)

  // ==========================================================================
  // Credits and record FIFO
  // ==========================================================================
  logic [HeldW-1:0] held;

  assign held = in_flight + HeldW'(records_q);

  `MACL_ASSERT(StoreNotPushedFull_A, store_push_i |-> !store_full_i)
  `MACL_ASSERT(StoreNotPoppedEmpty_A, store_pop_i |-> !store_empty_i)
  `MACL_ASSERT(
      CreditsConserved_A,
      HeldW'(credits_i) + HeldW'(store_level_i) + HeldW'(head_valid_i) + in_flight == HeldW'(RecordDepth))
  `MACL_ASSERT(RecordsHeld_A, HeldW'(records_q) == HeldW'(store_level_i) + HeldW'(head_valid_i))

  // ==========================================================================
  // Progress
  // ==========================================================================
  `MACL_ASSERT(NoBubble_A, records_q != '0 && (!evt_valid_i || evt_ready_i) |=> evt_valid_i)
  `MACL_ASSERT(ReadyWithCredit_A,
               pay_ready_i == (up_q && (enable_i || in_packet_q) && held != HeldW'(RecordDepth)))
  `MACL_ASSERT(IdleWhenEmpty_A,
               idle_i == (!in_packet_q && in_flight == '0 && records_q == '0 && !evt_valid_i))

endmodule
