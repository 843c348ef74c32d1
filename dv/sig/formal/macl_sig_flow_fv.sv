// ============================================================================
// macl_sig_flow_fv.sv
// Proof harness for signature matcher flow control
// ============================================================================

module macl_sig_flow_fv
  import macl_sig_pkg::*;
#(
    parameter int unsigned BeatBytes   = 2,
    parameter int unsigned RecordDepth = 32,
    parameter bit          CheckOrder  = 1'b1,
    parameter bit          CheckCredit = 1'b1,
    parameter bit          CheckFlow   = 1'b1,
    parameter bit          CheckInduct = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Payload and event streams
    input logic                      pay_valid_i,
    input logic [BeatBytes-1:0][7:0] pay_data_i,
    input logic [BeatBytes-1:0]      pay_keep_i,
    input logic                      pay_last_i,
    input logic [    TAG_W-1:0]      pay_tag_i,
    input logic                      enable_i,
    input logic                      evt_ready_i,

    // Lookup results at C2, free on every lane that may match
    input logic [BeatBytes-1:0][NUM_CLASSES-1:0]           hit_i,
    input logic [BeatBytes-1:0][NUM_CLASSES-1:0][ID_W-1:0] id_i,

    // Beat to follow, picked at acceptance
    input logic track_i
);

  localparam int unsigned MidStages = HASH_STAGES + INDEX_STAGES + VERIFY_STAGES;
  localparam int unsigned Stages = FRONTEND_STAGES + MidStages;
  localparam int unsigned NumHits = BeatBytes * NUM_CLASSES;
  localparam int unsigned LaneW = $clog2(BeatBytes);
  localparam int unsigned CountW = LaneW + 1;
  localparam int unsigned PacketW = OFFSET_W + 1;
  localparam int unsigned CreditW = $clog2(RecordDepth + 1);
  localparam int unsigned HeldW = CreditW + 1;
  localparam int unsigned AgeW = $clog2(LATENCY + 1);
  localparam logic [PacketW-1:0] OffsetLimit = PacketW'(MAX_PACKET_BYTES);
  localparam logic [COUNT_W-1:0] CountMax = '1;

  // Record store layout, as built by macl_sig_record_store
  localparam int unsigned CtxW = $bits(macl_sig_ctx_t);
  localparam int unsigned RecordW = NumHits + NumHits * ID_W + CtxW;
  localparam int unsigned StoreDepth = RecordDepth - 1;
  localparam int unsigned StorePtrW = (StoreDepth > 1) ? $clog2(StoreDepth) : 1;
  localparam int unsigned MaxBankBits = 4096;
  localparam int unsigned NumBanks = (RecordW * StoreDepth + MaxBankBits - 1) / MaxBankBits;
  localparam int unsigned BankW = (RecordW + NumBanks - 1) / NumBanks;

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] hits_t;
  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0][ID_W-1:0] ids_t;

  typedef struct packed {
    logic                                  valid;
    macl_sig_ctx_t                         ctx;
    logic [BeatBytes-1:0][NUM_CLASSES-1:0] key_valid;
  } mid_t;

  typedef struct packed {
    logic          valid;
    logic          first;
    macl_sig_ctx_t ctx;
  } beat_t;

  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_PIPE,
    TRACK_WAIT
  } track_e;

  // ==========================================================================
  // Units under proof
  // ==========================================================================
  logic                                                      pay_ready;
  logic                                                      frontend_idle;
  logic            [                     1:0]                credit_ret;
  logic                                                      beat_valid_i1;
  macl_sig_ctx_t                                             ctx_i1;
  logic            [HIST_BYTES+BeatBytes-1:0][          7:0] window_i1;
  logic            [           BeatBytes-1:0][SIG_LEN_W-1:0] avail_i1;
  hits_t                                                     key_valid_i1;
  logic                                                      beat_valid_c2;
  macl_sig_ctx_t                                             ctx_c2;
  hits_t                                                     key_valid_c2;
  hits_t                                                     hit_c2;
  logic                                                      evt_valid;
  macl_sig_event_t                                           evt;
  logic                                                      events_idle;
  macl_sig_stat_t                                            stat;

  macl_sig_frontend #(
      .BeatBytes  (BeatBytes),
      .RecordDepth(RecordDepth)
  ) u_frontend (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pay_valid_i (pay_valid_i),
      .pay_ready_o (pay_ready),
      .pay_data_i  (pay_data_i),
      .pay_keep_i  (pay_keep_i),
      .pay_last_i  (pay_last_i),
      .pay_tag_i   (pay_tag_i),
      .enable_i    (enable_i),
      .credit_ret_i(credit_ret),
      .idle_o      (frontend_idle),
      .beat_valid_o(beat_valid_i1),
      .ctx_o       (ctx_i1),
      .window_o    (window_i1),
      .avail_o     (avail_i1),
      .key_valid_o (key_valid_i1)
  );

  // Hash, index and verify stand-in
  mid_t [MidStages-1:0] mid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q <= '0;
    end else begin
      mid_q[0] <= '{valid: beat_valid_i1, ctx: ctx_i1, key_valid: key_valid_i1};
      for (int unsigned i = 1; i < MidStages; i++) begin
        mid_q[i] <= mid_q[i-1];
      end
    end
  end

  assign beat_valid_c2 = mid_q[MidStages-1].valid;
  assign ctx_c2        = mid_q[MidStages-1].ctx;
  assign key_valid_c2  = mid_q[MidStages-1].key_valid;
  assign hit_c2        = beat_valid_c2 ? (hit_i & key_valid_c2) : '0;

  macl_sig_events #(
      .BeatBytes  (BeatBytes),
      .RecordDepth(RecordDepth)
  ) u_events (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid_c2),
      .ctx_i       (ctx_c2),
      .hit_i       (hit_c2),
      .id_i        (id_i),
      .credit_ret_o(credit_ret),
      .evt_valid_o (evt_valid),
      .evt_ready_i (evt_ready_i),
      .evt_o       (evt),
      .idle_o      (events_idle),
      .stat_o      (stat)
  );

  // Reset in the first cycle, free afterwards. Only the proof relies on an
  // initial value.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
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

  assign accept = pay_valid_i && pay_ready;
  assign first  = !in_packet_q;
  assign base   = first ? '0 : offset_q;

  always_comb begin
    last_count = '0;
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      if (pay_keep_i[j]) last_count = CountW'(j + 1);
    end
  end

  // A last beat keeps a run from byte 0, every other beat keeps all bytes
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
  // Beats in flight and records held
  // ==========================================================================
  // beat_q[i] holds the beat accepted i+1 edges ago, beat_q[Stages-1] is at C2
  beat_t [ Stages-1:0] beat_q;
  logic  [  HeldW-1:0] in_flight;
  logic  [CreditW-1:0] records_q;
  logic  [  HeldW-1:0] held;
  beat_t               c2;
  logic                c2_event;
  logic                record_new;
  logic                eventless;
  logic  [        1:0] record_ret;
  logic                record_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q[0] <= '{valid: accept, first: first, ctx: ctx_new};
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

  // A record's credit comes back with its last event, an eventless beat's at R
  assign c2          = beat_q[Stages-1];
  assign c2_event    = (hit_c2 != '0) || c2.ctx.last;
  assign record_new  = c2.valid && c2_event;
  assign eventless   = c2.valid && !c2_event;
  assign record_ret  = credit_ret - 2'(eventless);
  assign record_done = record_ret[0];
  assign held        = in_flight + HeldW'(records_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_q <= '0;
    end else begin
      records_q <= records_q + CreditW'(record_new) - CreditW'(record_done);
    end
  end

  // ==========================================================================
  // Event port
  // ==========================================================================
  // An event is fresh in the first cycle that it is presented.
  logic                          port_free_q;
  logic                          hold_q;
  macl_sig_event_t               held_evt_q;
  logic                          done_q;
  logic                          had_record_q;
  logic                          want_q;
  logic                          up_q;
  logic                          fresh;
  logic            [COUNT_W-1:0] matches_q;

  assign fresh = evt_valid && port_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_free_q  <= 1'b1;
      hold_q       <= 1'b0;
      done_q       <= 1'b0;
      had_record_q <= 1'b0;
      want_q       <= 1'b0;
      up_q         <= 1'b0;
      matches_q    <= '0;
    end else begin
      port_free_q  <= !evt_valid || evt_ready_i;
      hold_q       <= evt_valid && !evt_ready_i;
      done_q       <= record_done;
      had_record_q <= records_q != '0;
      want_q       <= (records_q != '0) && (!evt_valid || evt_ready_i);
      up_q         <= 1'b1;
      if (fresh && evt.is_end) begin
        matches_q <= '0;
      end else if (fresh && evt.is_match && matches_q != CountMax) begin
        matches_q <= matches_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    held_evt_q <= evt;
  end

  // ==========================================================================
  // Tracked beat
  // ==========================================================================
  track_e                      track_q;
  logic          [   AgeW-1:0] age_q;
  logic          [CreditW-1:0] ahead_q;
  logic                        closed_q;
  logic                        started_q;
  logic                        own_q;
  hits_t                       track_hits_q;
  ids_t                        track_ids_q;
  macl_sig_ctx_t               track_ctx_q;
  hits_t                       left_q;
  logic                        end_left_q;

  logic                        at_c2;
  logic                        own;
  hits_t                       pick;
  logic                        evt_is_pick;
  hits_t                       left_after;
  logic                        end_after;
  logic                        finished;
  logic          [   ID_W-1:0] pick_id;
  logic          [  LaneW-1:0] pick_lane;
  logic          [CLASS_W-1:0] pick_cls;

  assign at_c2 = (track_q == TRACK_PIPE) && (age_q == AgeW'(Stages));
  assign own   = fresh && own_q;
  assign pick  = left_q & hits_t'(~left_q + 1'b1);

  always_comb begin
    pick_id   = '0;
    pick_lane = '0;
    pick_cls  = '0;
    for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        if (pick[lane][cls]) begin
          pick_id   = track_ids_q[lane][cls];
          pick_lane = LaneW'(lane);
          pick_cls  = CLASS_W'(cls);
        end
      end
    end
  end

  assign evt_is_pick = own && evt.is_match && (left_q != '0);
  assign left_after  = evt_is_pick ? (left_q & ~pick) : left_q;
  assign end_after   = end_left_q && !(own && evt.is_end && left_q == '0);
  assign finished    = own && (left_after == '0) && !end_after;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q    <= TRACK_IDLE;
      age_q      <= '0;
      ahead_q    <= '0;
      closed_q   <= 1'b0;
      started_q  <= 1'b0;
      own_q      <= 1'b0;
      left_q     <= '0;
      end_left_q <= 1'b0;
    end else begin
      own_q <= (track_q == TRACK_WAIT) && (ahead_q == '0) && !closed_q;
      if (track_q != TRACK_IDLE && age_q != AgeW'(LATENCY)) age_q <= age_q + 1'b1;
      case (track_q)
        TRACK_IDLE: begin
          if (accept && track_i) begin
            track_q <= TRACK_PIPE;
            age_q   <= AgeW'(1);
          end
        end
        TRACK_PIPE: begin
          if (at_c2) begin
            track_q    <= c2_event ? TRACK_WAIT : TRACK_IDLE;
            ahead_q    <= records_q - CreditW'(record_done);
            closed_q   <= 1'b0;
            started_q  <= 1'b0;
            left_q     <= hit_c2;
            end_left_q <= c2.ctx.last;
          end
        end
        default: begin
          if (record_done && ahead_q != '0) ahead_q <= ahead_q - 1'b1;
          if (record_done && ahead_q == '0) closed_q <= 1'b1;
          if (own) started_q <= 1'b1;
          left_q     <= left_after;
          end_left_q <= end_after;
          if (finished) track_q <= TRACK_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (at_c2) begin
      track_hits_q <= hit_c2;
      track_ids_q  <= id_i;
      track_ctx_q  <= c2.ctx;
    end
  end

  // ==========================================================================
  // Design state named by the invariants
  // ==========================================================================
  logic [  CreditW-1:0] credits;
  logic [    HeldW-1:0] records;
  logic [StorePtrW-1:0] store_rd;
  logic [StorePtrW-1:0] store_wr;
  logic [  CreditW-1:0] store_level;
  logic [  RecordW-1:0] track_record;
  logic [StorePtrW-1:0] track_slot;
  logic [ NumBanks-1:0] bank_agree;

  assign credits     = u_frontend.credits_q;
  assign store_level = CreditW'(u_events.store_level);
  assign records     = HeldW'(store_level) + HeldW'(u_events.head_valid_q);
  assign store_rd    = u_events.u_store.g_bank[0].u_fifo.rd_ptr_q;
  assign store_wr    = u_events.u_store.g_bank[0].u_fifo.wr_ptr_q;

  // Store slot of the tracked record while records are ahead of it
  always_comb begin
    logic [StorePtrW:0] slot;
    slot = (StorePtrW + 1)'(store_rd) + (StorePtrW + 1)'(ahead_q) - 1'b1;
    if (slot >= (StorePtrW + 1)'(StoreDepth)) slot = slot - (StorePtrW + 1)'(StoreDepth);
    track_slot = StorePtrW'(slot);
  end

  logic [StoreDepth-1:0][RecordW-1:0] stored;
  logic [StoreDepth-1:0]              stored_live;
  logic [StoreDepth-1:0]              stored_event;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    localparam int unsigned Low = b * BankW;
    localparam int unsigned ThisW = (b == NumBanks - 1) ? RecordW - Low : BankW;

    for (genvar i = 0; i < StoreDepth; i++) begin : g_entry
      assign stored[i][Low+:ThisW] = u_events.u_store.g_bank[b].u_fifo.mem_q[i];
    end
    assign bank_agree[b] = (u_events.u_store.g_bank[b].u_fifo.rd_ptr_q == store_rd)
        && (u_events.u_store.g_bank[b].u_fifo.wr_ptr_q == store_wr)
        && (u_events.u_store.g_bank[b].u_fifo.level_q == u_events.store_level);
  end

  assign track_record = stored[track_slot];

  // Entries between the read pointer and the level hold records
  always_comb begin
    for (int unsigned i = 0; i < StoreDepth; i++) begin
      logic          [StorePtrW:0] distance;
      macl_sig_ctx_t               entry_ctx;
      entry_ctx = stored[i][CtxW-1:0];
      stored_event[i] = (stored[i][RecordW-1-:NumHits] != '0) || entry_ctx.last;
      distance = (StorePtrW + 1)'(i) + (StorePtrW + 1)'(StoreDepth) - (StorePtrW + 1)'(store_rd);
      if (distance >= (StorePtrW + 1)'(StoreDepth))
        distance = distance - (StorePtrW + 1)'(StoreDepth);
      stored_live[i] = distance < (StorePtrW + 1)'(store_level);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_ni) begin
      // ----------------------------------------------------------------------
      // Event port handshake
      // ----------------------------------------------------------------------
      if (hold_q) assert (evt_valid && evt == held_evt_q);
      if (evt_valid) assert (evt.is_match != evt.is_end);

      // ----------------------------------------------------------------------
      // Order, nothing lost or duplicated
      // ----------------------------------------------------------------------
      if (CheckOrder) begin
        // credits come back one per record, each with an event
        assert (credit_ret >= 2'(eventless));
        assert (record_ret <= 2'd1);
        if (record_done) assert (records_q != '0);
        if (done_q) assert (fresh);
        if (fresh) assert (had_record_q);

        // events of the tracked beat, lanes up, classes up, then the end
        if (own) begin
          assert (left_q != '0 || end_left_q);
          assert (evt.tag == track_ctx_q.tag);
          if (left_q != '0) begin
            assert (evt.is_match);
            assert (evt.cls == pick_cls);
            assert (evt.id == pick_id);
            assert (evt.offset == {track_ctx_q.base[OFFSET_W-1:LaneW], pick_lane});
            assert (evt.length == '0 && evt.count == '0);
            assert (!evt.framing_err && !evt.oversize);
          end else begin
            assert (evt.is_end);
            assert (evt.cls == '0 && evt.id == '0 && evt.offset == '0);
            assert (evt.length == track_ctx_q.length);
            assert (evt.framing_err == track_ctx_q.framing_err);
            assert (evt.oversize == track_ctx_q.oversize);
          end
          // the record's credit returns with its last event only
          assert (done_q == finished);
        end

        // match count of the packet
        if (fresh && evt.is_end) assert (evt.count == matches_q);

        // --------------------------------------------------------------------
        // Latency
        // --------------------------------------------------------------------
        if (own && !started_q) assert (age_q == AgeW'(LATENCY));
        if (track_q == TRACK_WAIT && !started_q && ahead_q == '0 && age_q == AgeW'(LATENCY)) begin
          assert (evt_valid);
        end
      end

      // ----------------------------------------------------------------------
      // Credits and record FIFO
      // ----------------------------------------------------------------------
      if (CheckCredit) begin
        assert (!(u_events.store_push && u_events.store_full));
        assert (!(u_events.store_pop && u_events.store_empty));
        assert (HeldW'(credits) + records + in_flight == HeldW'(RecordDepth));
        assert (held <= HeldW'(RecordDepth));
        assert (HeldW'(records_q) == records);
      end

      // ----------------------------------------------------------------------
      // Progress
      // ----------------------------------------------------------------------
      if (CheckFlow) begin
        // a waiting record presents an event in every cycle the port is free
        if (want_q) assert (evt_valid);
        // the payload port is closed only while every credit is held
        assert (pay_ready == (up_q && (enable_i || in_packet_q) && held != HeldW'(RecordDepth)));
        // both units idle exactly when no packet, beat, record or event is left
        assert ((frontend_idle && events_idle)
                == (!in_packet_q && in_flight == '0 && records_q == '0 && !evt_valid));
      end

      // ----------------------------------------------------------------------
      // Reachability, for the cover run
      // ----------------------------------------------------------------------
      cover (own && !started_q && age_q == AgeW'(LATENCY) && track_hits_q != '0);
      cover (own && finished && started_q && track_ctx_q.last && track_hits_q[1] != '0);
      cover (credits == '0 && pay_valid_i && enable_i);

      // ----------------------------------------------------------------------
      // Induction invariants
      // ----------------------------------------------------------------------
      if (CheckInduct) begin
        // front end and delay line carry the modelled beats
        assert (u_frontend.i0_valid_q == beat_q[0].valid);
        assert (u_frontend.i1_valid_q == beat_q[1].valid);
        for (int unsigned i = 0; i < MidStages; i++) begin
          assert (mid_q[i].valid == beat_q[i+FRONTEND_STAGES].valid);
          if (mid_q[i].valid) assert (mid_q[i].ctx == beat_q[i+FRONTEND_STAGES].ctx);
        end
        if (beat_q[0].valid) begin
          assert (u_frontend.ctx_d == beat_q[0].ctx);
          assert (u_frontend.i0_first_q == beat_q[0].first);
          assert (in_packet_q == !beat_q[0].ctx.last);
        end
        if (beat_q[1].valid) assert (u_frontend.ctx_q == beat_q[1].ctx);
        assert (u_frontend.in_packet_q == in_packet_q);
        if (in_packet_q && beat_q[0].valid) begin
          assert (u_frontend.next_offset == offset_q);
          assert (u_frontend.err_seen == err_q);
          assert (u_frontend.tag == tag_q);
        end
        if (in_packet_q && !beat_q[0].valid) begin
          assert (u_frontend.pkt_offset_q == offset_q);
          assert (u_frontend.pkt_err_q == err_q);
          assert (u_frontend.pkt_tag_q == tag_q);
        end
        assert (u_frontend.credit_free_q == (up_q && credits != '0));

        // records and store pointers
        assert (&bank_agree);
        assert (store_level <= CreditW'(StoreDepth));
        if (store_level != '0) assert (u_events.head_valid_q);
        if (u_events.head_valid_q) begin
          assert (u_events.head_remaining_q != '0 || u_events.head_ctx_q.last);
        end
        for (int unsigned i = 0; i < StoreDepth; i++) begin
          if (stored_live[i]) begin
            assert (stored_event[i]);
          end
        end
        if (store_level == CreditW'(StoreDepth)) begin
          assert (store_wr == store_rd);
        end else begin
          assert (store_wr == StorePtrW'(((StorePtrW + 1)'(store_rd) + (StorePtrW + 1)'(store_level))
                                         % (StorePtrW + 1)'(StoreDepth)));
        end
        assert (store_rd < StorePtrW'(StoreDepth));

        // match count between the serializer and the port
        if (evt_valid && evt.is_end) begin
          assert (u_events.count_q == '0);
          if (!fresh) assert (matches_q == '0);
        end else if (fresh && evt.is_match && matches_q != CountMax) begin
          assert (u_events.count_q == matches_q + 1'b1);
        end else begin
          assert (u_events.count_q == matches_q);
        end

        // tracked beat in the pipeline, in the store, in the head register
        if (track_q == TRACK_PIPE) begin
          assert (age_q != '0 && age_q <= AgeW'(Stages));
          assert (beat_q[age_q-1'b1].valid);
        end
        if (track_q == TRACK_WAIT) begin
          assert (age_q > AgeW'(Stages) && age_q <= AgeW'(LATENCY));
          assert (left_q == (track_hits_q & left_q));
          if (!started_q) assert (left_q == track_hits_q && end_left_q == track_ctx_q.last);
          assert (end_left_q || !track_ctx_q.last || started_q);
          if (closed_q) begin
            assert (ahead_q == '0 && own && done_q);
          end else begin
            assert (HeldW'(ahead_q) < records);
          end
          if (!closed_q && ahead_q != '0) begin
            assert (!started_q);
            assert (track_record == {track_hits_q, track_ids_q, track_ctx_q});
          end
          if (!closed_q && ahead_q == '0) begin
            assert (u_events.head_valid_q);
            assert (u_events.head_remaining_q == left_after);
            assert (u_events.head_ids_q == track_ids_q);
            assert (u_events.head_ctx_q == track_ctx_q);
            assert (end_after == track_ctx_q.last);
          end
          if (own_q) assert (ahead_q == '0);
        end
      end
    end
  end

endmodule
