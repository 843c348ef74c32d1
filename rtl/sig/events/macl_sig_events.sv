// ============================================================================
// macl_sig_events.sv
// Match records, credit return and event serializer
// ============================================================================

`include "macl_assert.svh"

module macl_sig_events
  import macl_sig_pkg::*;
#(
    parameter  int unsigned BeatBytes   = macl_sig_pkg::BEAT_BYTES,
    parameter  int unsigned RecordDepth = macl_sig_pkg::RECORD_DEPTH,
    localparam int unsigned NumHits     = BeatBytes * NUM_CLASSES
) (
    input logic clk_i,
    input logic rst_ni,

    // Beat at C2
    input logic                                                     beat_valid_i,
    input macl_sig_ctx_t                                            ctx_i,
    input logic          [BeatBytes-1:0][NUM_CLASSES-1:0]           hit_i,
    input logic          [BeatBytes-1:0][NUM_CLASSES-1:0][ID_W-1:0] id_i,

    // Credits back to the front end
    output logic [1:0] credit_ret_o,

    // Event stream
    output logic            evt_valid_o,
    input  logic            evt_ready_i,
    output macl_sig_event_t evt_o,

    // Status
    output logic           idle_o,
    output macl_sig_stat_t stat_o
);

  `MACL_ASSERT_STATIC(TwoStages_A, EVENTS_STAGES == 2)
  `MACL_ASSERT_STATIC(RecordDepthAtLeastTwo_A, RecordDepth >= 2)
  `MACL_ASSERT_STATIC(BeatBytesPowerOfTwo_A, BeatBytes >= 2 && (BeatBytes & (BeatBytes - 1)) == 0)

  localparam int unsigned LaneW = $clog2(BeatBytes);
  localparam int unsigned HitIdxW = $clog2(NumHits);
  localparam int unsigned CtxW = $bits(macl_sig_ctx_t);
  localparam int unsigned IdsW = NumHits * ID_W;
  localparam int unsigned RecordW = NumHits + IdsW + CtxW;
  // The head register holds one record, so the store needs one entry less
  // than the credits.
  localparam int unsigned StoreDepth = RecordDepth - 1;
  localparam int unsigned StoreLevelW = $clog2(StoreDepth + 1);
  localparam int unsigned CreditW = $clog2(RecordDepth + 1);
  localparam logic [COUNT_W-1:0] CountMax = '1;

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] hits_t;
  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0][ID_W-1:0] ids_t;

  // ==========================================================================
  // Stage R: record or credit
  // ==========================================================================
  logic               beat_has_event;
  logic               record_in;
  logic               credit_eventless;
  logic [RecordW-1:0] record_wdata;

  assign beat_has_event   = (|hit_i) || ctx_i.last;
  assign record_in        = beat_valid_i && beat_has_event;
  assign credit_eventless = beat_valid_i && !beat_has_event;
  assign record_wdata     = {hit_i, id_i, ctx_i};

  // ==========================================================================
  // Record store and head register
  // ==========================================================================
  // A record goes straight into the head register when the store is empty and
  // the head is free at this edge. Otherwise it queues behind the store, which
  // refills the head at the edge where its last event leaves.
  logic                            store_push;
  logic                            store_pop;
  logic                            store_full;
  logic                            store_empty;
  logic          [    RecordW-1:0] store_rdata;
  logic          [StoreLevelW-1:0] store_level;

  logic                            head_valid_q;
  hits_t                           head_remaining_q;
  hits_t                           head_remaining_d;
  ids_t                            head_ids_q;
  ids_t                            head_ids_d;
  macl_sig_ctx_t                   head_ctx_q;
  macl_sig_ctx_t                   head_ctx_d;
  logic                            head_free;
  logic                            head_load;
  logic                            load_direct;
  logic                            advance;
  logic                            record_done;
  logic                            send_end;
  hits_t                           remaining_rest;

  assign head_free   = !head_valid_q || (advance && record_done);
  assign load_direct = record_in && store_empty && head_free;
  assign store_push  = record_in && !load_direct;
  assign store_pop   = head_free && !store_empty;
  assign head_load   = store_pop || load_direct;

  macl_sig_record_store #(
      .Width(RecordW),
      .Depth(StoreDepth)
  ) u_store (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (store_push),
      .data_i (record_wdata),
      .full_o (store_full),
      .pop_i  (store_pop),
      .data_o (store_rdata),
      .empty_o(store_empty),
      .level_o(store_level)
  );

  // Head contents
  always_comb begin
    head_ids_d = head_ids_q;
    head_ctx_d = head_ctx_q;
    head_remaining_d = head_remaining_q;
    if (store_pop) begin
      {head_remaining_d, head_ids_d, head_ctx_d} = store_rdata;
    end else if (load_direct) begin
      {head_remaining_d, head_ids_d, head_ctx_d} = record_wdata;
    end else if (advance && !send_end) begin
      head_remaining_d = remaining_rest;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q     <= 1'b0;
      head_remaining_q <= '0;
    end else begin
      head_valid_q     <= head_load || (head_valid_q && !(advance && record_done));
      head_remaining_q <= head_remaining_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_ids_q <= head_ids_d;
      head_ctx_q <= head_ctx_d;
    end
  end

  // ==========================================================================
  // Next event pick
  // ==========================================================================
  // Lowest remaining hit first, so lanes go up and classes go up within a
  // lane. The end event follows once no hit remains.
  hits_t                   pick;
  logic  [       ID_W-1:0] pick_id;
  logic  [      LaneW-1:0] pick_lane;
  logic  [    CLASS_W-1:0] pick_cls;
  logic  [  BeatBytes-1:0] lane_hit;
  logic  [NUM_CLASSES-1:0] cls_hit;

  assign pick           = head_remaining_q & hits_t'(~head_remaining_q + 1'b1);
  assign remaining_rest = head_remaining_q & ~pick;
  assign send_end       = (head_remaining_q == '0);
  assign record_done    = send_end || ((remaining_rest == '0) && !head_ctx_q.last);

  always_comb begin
    pick_id = '0;
    for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
      lane_hit[lane] = |pick[lane];
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        pick_id |= pick[lane][cls] ? head_ids_q[lane][cls] : '0;
      end
    end
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      cls_hit[cls] = 1'b0;
      for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
        cls_hit[cls] |= pick[lane][cls];
      end
    end
  end

  always_comb begin
    pick_lane = '0;
    for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
      pick_lane |= lane_hit[lane] ? LaneW'(lane) : '0;
    end
    pick_cls = '0;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      pick_cls |= cls_hit[cls] ? CLASS_W'(cls) : '0;
    end
  end

  // ==========================================================================
  // Stage O: event register
  // ==========================================================================
  logic                          evt_valid_q;
  macl_sig_event_t               evt_q;
  macl_sig_event_t               evt_d;
  logic            [COUNT_W-1:0] count_q;
  logic                          handshake;

  assign advance   = head_valid_q && (!evt_valid_q || evt_ready_i);
  assign handshake = evt_valid_q && evt_ready_i;

  // Base is a multiple of the beat width, so the lane fills its low bits.
  always_comb begin
    evt_d = '0;
    evt_d.tag = head_ctx_q.tag;
    if (send_end) begin
      evt_d.is_end      = 1'b1;
      evt_d.length      = head_ctx_q.length;
      evt_d.count       = count_q;
      evt_d.framing_err = head_ctx_q.framing_err;
      evt_d.oversize    = head_ctx_q.oversize;
    end else begin
      evt_d.is_match = 1'b1;
      evt_d.cls      = pick_cls;
      evt_d.id       = pick_id;
      evt_d.offset   = {head_ctx_q.base[OFFSET_W-1:LaneW], pick_lane};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q       <= '0;
    end else if (advance) begin
      evt_valid_q <= 1'b1;
      evt_q       <= evt_d;
    end else if (evt_ready_i) begin
      evt_valid_q <= 1'b0;
    end
  end

  // Match count of the packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (advance) begin
      if (send_end) begin
        count_q <= '0;
      end else if (count_q != CountMax) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // A record's credit returns as its last event moves into the event
  // register, which frees its head slot. Waiting for the handshake instead
  // would hold each credit one cycle longer and leave RecordDepth one short
  // of the slack.
  assign credit_ret_o       = 2'(advance && record_done) + 2'(credit_eventless);

  assign evt_valid_o        = evt_valid_q;
  assign evt_o              = evt_q;
  assign idle_o             = store_empty && !head_valid_q && !evt_valid_q;

  assign stat_o.packet      = handshake && evt_q.is_end;
  assign stat_o.match       = handshake && evt_q.is_match;
  assign stat_o.framing_err = handshake && evt_q.is_end && evt_q.framing_err;
  assign stat_o.oversize    = handshake && evt_q.is_end && evt_q.oversize;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef MACL_ASSERTIONS_ON
  logic [CreditW-1:0] held_q;
  logic [  CreditW:0] held_next;
  logic [HitIdxW-1:0] pick_index;
  logic [HitIdxW-1:0] last_pick_q;
  logic               record_started_q;

  // Credits taken by beats at C2 and not yet returned
  assign held_next = (CreditW + 1)'(held_q) + (CreditW + 1)'(beat_valid_i)
                   - (CreditW + 1)'(credit_ret_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= CreditW'(held_next);
    end
  end

  // Flat position of the picked hit, lane times classes plus class
  always_comb begin
    pick_index = '0;
    for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        pick_index |= pick[lane][cls] ? HitIdxW'(lane * NUM_CLASSES + cls) : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pick_q      <= '0;
      record_started_q <= 1'b0;
    end else if (advance) begin
      last_pick_q      <= pick_index;
      record_started_q <= !record_done;
    end
  end
`endif

  `MACL_ASSERT_HANDSHAKE(EventHandshake_A, evt_valid_o, evt_ready_i, evt_o)
  `MACL_ASSERT(OneEventKind_A, evt_valid_o |-> (evt_o.is_match != evt_o.is_end))
  `MACL_ASSERT(StoreNeverPushedFull_A, store_push |-> !store_full)
  `MACL_ASSERT(StoreOnlyBehindHead_A, !store_empty |-> head_valid_q)
  `MACL_ASSERT(CreditsWithinTaken_A, !held_next[CreditW])
  `MACL_ASSERT(CreditsWithinDepth_A, held_next <= (CreditW + 1)'(RecordDepth))
  `MACL_ASSERT(CreditsHeldByRecords_A, held_q == CreditW'(store_level) + CreditW'(head_valid_q))
  `MACL_ASSERT(HeadHasEvent_A, head_valid_q |-> (head_remaining_q != '0) || head_ctx_q.last)
  `MACL_ASSERT(EndClosesRecord_A, advance && send_end |-> record_done)
  `MACL_ASSERT(LastRecordEndsWithEnd_A, advance && record_done |-> send_end == head_ctx_q.last)
  `MACL_ASSERT(MatchesInOrder_A,
               advance && record_started_q && !send_end |-> pick_index > last_pick_q)
  `MACL_ASSERT(HitsOnlyWithBeat_A, !beat_valid_i |-> hit_i == '0)
  `MACL_ASSERT(AlignedBase_A, record_in && (hit_i != '0) |-> ctx_i.base[LaneW-1:0] == '0)
  `MACL_ASSERT_KNOWN(BeatValidKnown_A, beat_valid_i)
  `MACL_ASSERT_KNOWN(EventReadyKnown_A, evt_ready_i)
  `MACL_ASSERT_KNOWN(CreditKnown_A, credit_ret_o)

  `MACL_COVER(StoreFull_C, store_full)
  `MACL_COVER(TwoCredits_C, credit_ret_o == 2'd2)
  `MACL_COVER(HeadHandover_C, load_direct && head_valid_q)
  `MACL_COVER(StoreHandover_C, store_pop && head_valid_q)
  `MACL_COVER(CountSaturated_C, advance && send_end && (count_q == CountMax))

endmodule
