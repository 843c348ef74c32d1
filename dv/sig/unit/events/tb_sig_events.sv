// ============================================================================
// tb_sig_events.sv
// Unit testbench of the signature event serializer
// ============================================================================

module tb_sig_events
  import macl_sig_pkg::*;
#(
    parameter int unsigned BeatBytes   = macl_sig_pkg::BEAT_BYTES,
    parameter int unsigned RecordDepth = macl_sig_pkg::RECORD_DEPTH
);

  localparam int unsigned NumHits = BeatBytes * NUM_CLASSES;
  // Registers from the accepting edge up to and including C2
  localparam int unsigned PipeDepth = LATENCY - EVENTS_STAGES;
  localparam int Slack = 16;
  localparam int unsigned CountMax = 65535;
  localparam int unsigned Watchdog = 3_000_000;

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] hits_t;
  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0][ID_W-1:0] ids_t;

  typedef struct packed {
    logic          valid;
    macl_sig_ctx_t ctx;
    hits_t         hits;
    ids_t          ids;
  } beat_t;

  typedef struct {
    macl_sig_event_t evt;
    int unsigned     c2_cycle;
    bit              closes_record;
    bit              presented;
  } expect_t;

  // --------------------------------------------------------------------------
  // Clock and device under test
  // --------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = ~clk_i;

  beat_t                 pipe_q     [PipeDepth];
  logic                  evt_ready;
  logic            [1:0] credit_ret;
  logic                  evt_valid;
  macl_sig_event_t       evt;
  logic                  idle;
  macl_sig_stat_t        stat;
  beat_t                 beat_c2;

  assign beat_c2 = pipe_q[PipeDepth-1];

  macl_sig_events #(
      .BeatBytes  (BeatBytes),
      .RecordDepth(RecordDepth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_c2.valid),
      .ctx_i       (beat_c2.ctx),
      .hit_i       (beat_c2.hits),
      .id_i        (beat_c2.ids),
      .credit_ret_o(credit_ret),
      .evt_valid_o (evt_valid),
      .evt_ready_i (evt_ready),
      .evt_o       (evt),
      .idle_o      (idle),
      .stat_o      (stat)
  );

  // --------------------------------------------------------------------------
  // Test knobs
  // --------------------------------------------------------------------------
  string              test_name;
  int unsigned        seed;
  int unsigned        num_beats = 20_000;
  int unsigned        offer_permille = 1000;
  int unsigned        hit_permille = 50;
  int unsigned        dense_permille = 0;
  int unsigned        eventless_permille = 0;
  int unsigned        eventless_run_max = 0;
  int unsigned        ready_permille = 1000;
  int unsigned        stall_burst_permille = 0;
  int unsigned        stall_burst_max = 0;
  int unsigned        packet_beats_max = 8;
  int unsigned        reset_permille = 0;
  bit                 slack_bound = 1'b0;
  bit                 expect_no_stall = 1'b0;
  bit                 expect_stall = 1'b0;
  bit                 expect_saturation = 1'b0;
  int unsigned        match_targets            [$];
  bit                 expect_prompt = 1'b0;

  // --------------------------------------------------------------------------
  // Bench state
  // --------------------------------------------------------------------------
  int unsigned        cycle = 0;
  int unsigned        credits = RecordDepth;
  int unsigned        reset_left = 0;
  bit                 draining = 1'b0;
  bit                 done = 1'b0;
  beat_t              pend;
  bit                 pend_valid = 1'b0;
  bit                 in_packet = 1'b0;
  int unsigned        packet_beat = 0;
  int unsigned        packet_len = 1;
  bit                 target_packet = 1'b0;
  int unsigned        target_left = 0;
  logic        [15:0] packet_tag = '0;
  int                 backlog = 0;
  int unsigned        eventless_left = 0;
  int unsigned        stall_left = 0;
  int unsigned        count_ref = 0;
  expect_t            expected                 [$];

  // Credit bound bookkeeping since the last reset
  longint             returned_cum = 0;
  longint             eventless_cum = 0;
  longint             closed_cum = 0;

  // Statistics over the whole test
  longint             accepted_total = 0;
  longint             events_total = 0;
  longint             ends_total = 0;
  longint             saturated_ends = 0;
  longint             credit_stalls = 0;
  longint             prompt_events = 0;
  longint             resets_done = 0;
  longint             max_backlog = 0;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic void fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endfunction

  function automatic string show(input macl_sig_event_t evt_show);
    return $sformatf(
        "{tag %h match %0b end %0b cls %0d id %h offset %0d length %0d count %0d flags %b%b}",
        evt_show.tag,
        evt_show.is_match,
        evt_show.is_end,
        evt_show.cls,
        evt_show.id,
        evt_show.offset,
        evt_show.length,
        evt_show.count,
        evt_show.framing_err,
        evt_show.oversize
    );
  endfunction

  function automatic bit chance(input int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  function automatic int unsigned popcount(input hits_t hits);
    int unsigned n = 0;
    for (int unsigned i = 0; i < NumHits; i++) begin
      n += hits[i/NUM_CLASSES][i%NUM_CLASSES];
    end
    return n;
  endfunction

  // Clears hits at random positions until at most limit remain
  function automatic hits_t trim_hits(input hits_t hits, input int unsigned limit);
    hits_t trimmed = hits;
    while (popcount(
        trimmed
    ) > limit) begin
      int unsigned pos = $urandom_range(NumHits - 1);
      trimmed[pos/NUM_CLASSES][pos%NUM_CLASSES] = 1'b0;
    end
    return trimmed;
  endfunction

  function automatic hits_t random_hits(input int unsigned count);
    return trim_hits('1, count);
  endfunction

  // Next beat of the source, with its packet context
  function automatic beat_t make_beat();
    beat_t       beat;
    int unsigned limit;
    int unsigned pick;

    if (!in_packet) begin
      in_packet = 1'b1;
      packet_beat = 0;
      packet_len = 1 + $urandom_range(packet_beats_max - 1);
      packet_tag = 16'($urandom);

      // Packets with a set number of matches, dense up to the last beat
      target_packet = (match_targets.size() != 0);
      if (target_packet) begin
        target_left = match_targets.pop_front();
        packet_len  = (target_left == 0) ? 1 : (target_left + NumHits - 1) / NumHits;
      end
    end

    beat.valid           = 1'b1;
    beat.ctx.tag         = packet_tag;
    beat.ctx.base        = OFFSET_W'(BeatBytes * packet_beat);
    beat.ctx.last        = (packet_beat + 1 == packet_len);
    beat.ctx.length      = LENGTH_W'($urandom);
    beat.ctx.framing_err = 1'($urandom);
    beat.ctx.oversize    = 1'($urandom);
    for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        beat.ids[lane][cls]  = ID_W'($urandom);
        beat.hits[lane][cls] = chance(hit_permille);
      end
    end

    if (eventless_left != 0) begin
      eventless_left--;
      beat.hits = '0;
    end else if (chance(eventless_permille)) begin
      eventless_left = $urandom_range(eventless_run_max);
      beat.hits = '0;
    end else if (chance(dense_permille)) begin
      beat.hits = '1;
    end

    if (target_packet) begin
      beat.hits = random_hits((target_left < NumHits) ? target_left : NumHits);
      target_left -= popcount(beat.hits);
    end

    // Keep every run of beats within the slack, and often right at it
    if (slack_bound) begin
      limit = Slack + 1 - ((backlog > 0) ? backlog : 0) - beat.ctx.last;
      pick  = $urandom_range(9);
      if (pick < 3) begin
        beat.hits = random_hits((limit < NumHits) ? limit : NumHits);
      end else if (pick < 7) begin
        beat.hits = random_hits((limit != 0 && !beat.ctx.last) ? 1 : 0);
      end
      beat.hits = trim_hits(beat.hits, limit);
      backlog   = ((backlog > 0) ? backlog : 0) + popcount(beat.hits) + beat.ctx.last - 1;
      if (backlog > Slack) begin
        fail("stimulus left the slack");
      end
      if (longint'(backlog) > max_backlog) begin
        max_backlog = backlog;
      end
    end

    packet_beat++;
    if (beat.ctx.last) begin
      in_packet = 1'b0;
    end
    return beat;
  endfunction

  // Events of a beat at C2, in port order
  task automatic expect_beat(input beat_t beat);
    macl_sig_event_t evt_ref;
    int unsigned     first = expected.size();

    for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        if (beat.hits[lane][cls]) begin
          evt_ref          = '0;
          evt_ref.tag      = beat.ctx.tag;
          evt_ref.is_match = 1'b1;
          evt_ref.cls      = CLASS_W'(cls);
          evt_ref.id       = beat.ids[lane][cls];
          evt_ref.offset   = beat.ctx.base + OFFSET_W'(lane);
          expected.push_back('{evt_ref, cycle, 1'b0, 1'b0});
          count_ref++;
        end
      end
    end

    if (beat.ctx.last) begin
      evt_ref             = '0;
      evt_ref.tag         = beat.ctx.tag;
      evt_ref.is_end      = 1'b1;
      evt_ref.length      = beat.ctx.length;
      evt_ref.count       = COUNT_W'((count_ref > CountMax) ? CountMax : count_ref);
      evt_ref.framing_err = beat.ctx.framing_err;
      evt_ref.oversize    = beat.ctx.oversize;
      if (count_ref > CountMax) begin
        saturated_ends++;
      end
      count_ref = 0;
      expected.push_back('{evt_ref, cycle, 1'b0, 1'b0});
    end

    if (expected.size() == first) begin
      eventless_cum++;
    end else begin
      expected[expected.size()-1].closes_record = 1'b1;
    end
  endtask

  task automatic clear_state();
    expected.delete();
    for (int unsigned i = 0; i < PipeDepth; i++) begin
      pipe_q[i] <= '0;
    end
    credits        = RecordDepth;
    pend_valid     = 1'b0;
    in_packet      = 1'b0;
    backlog        = 0;
    eventless_left = 0;
    count_ref      = 0;
    returned_cum   = 0;
    eventless_cum  = 0;
    closed_cum     = 0;
  endtask

  // --------------------------------------------------------------------------
  // Cycle model: front end, reference and checks
  // --------------------------------------------------------------------------
  // Everything is sampled at the rising edge before the design updates, and
  // every input of the design is driven with nonblocking assignments.
  always @(posedge clk_i) begin
    bit accepted;
    bit handshake;
    bit expect_valid;

    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      fail("watchdog");
    end

    if (!rst_ni) begin
      // In reset: nothing offered, nothing presented
      if (evt_valid || credit_ret != 2'd0) begin
        fail("event or credit while in reset");
      end
      if (reset_left != 0) begin
        reset_left--;
      end
      if (reset_left == 0) begin
        rst_ni <= 1'b1;
        if (!draining) begin
          pend       = make_beat();
          pend_valid = 1'b1;
        end
      end
    end else begin
      // Event port against the reference queue
      expect_valid = (expected.size() != 0) && (cycle >= expected[0].c2_cycle + 2);
      if (evt_valid !== expect_valid) begin
        fail($sformatf(
             "event valid %0b, expected %0b (queue %0d)", evt_valid, expect_valid, expected.size()
             ));
      end
      handshake = evt_valid && evt_ready;
      if (evt_valid) begin
        if (evt !== expected[0].evt) begin
          fail({"event ", show(evt), ", expected ", show(expected[0].evt)});
        end
        if (!expected[0].presented) begin
          expected[0].presented = 1'b1;
          closed_cum += expected[0].closes_record;
          if (cycle == expected[0].c2_cycle + 2) begin
            prompt_events++;
          end
        end
      end

      // Credits returned up to the last cycle: an event-less beat's at C2, a
      // record's no earlier than the cycle before its last event shows
      if (returned_cum > eventless_cum + closed_cum) begin
        fail("credit returned before its record left");
      end
      if (stat.packet !== (handshake && evt.is_end) || stat.match !== (handshake && evt.is_match)
          || stat.framing_err !== (handshake && evt.is_end && evt.framing_err)
          || stat.oversize !== (handshake && evt.is_end && evt.oversize)) begin
        fail($sformatf("stat %b at handshake %0b", stat, handshake));
      end
      if (idle !== (expected.size() == 0)) begin
        fail($sformatf("idle %0b with %0d events outstanding", idle, expected.size()));
      end
      if (handshake) begin
        events_total++;
        ends_total += evt.is_end;
        void'(expected.pop_front());
      end

      // Front end credit counter, one credit per accepted beat
      accepted = pend_valid && (credits != 0);
      if (pend_valid && credits == 0) begin
        credit_stalls++;
        if (expect_no_stall) begin
          fail("credit stall within the slack");
        end
      end
      credits = credits - accepted + credit_ret;
      returned_cum += credit_ret;
      if (credits > RecordDepth) begin
        fail("more credits returned than taken");
      end

      // Beat leaving C2
      if (beat_c2.valid) begin
        expect_beat(beat_c2);
      end

      // Pipeline from the accepting edge to C2
      pipe_q[0] <= accepted ? pend : '0;
      for (int unsigned i = 1; i < PipeDepth; i++) begin
        pipe_q[i] <= pipe_q[i-1];
      end
      if (accepted) begin
        accepted_total++;
        pend_valid = 1'b0;
      end

      // Source
      if (accepted_total >= num_beats && match_targets.size() == 0 && !in_packet
          && !pend_valid) begin
        draining = 1'b1;
      end
      if (!pend_valid && !draining && chance(offer_permille)) begin
        pend       = make_beat();
        pend_valid = 1'b1;
      end

      // Event port backpressure
      if (stall_left != 0) begin
        stall_left--;
        evt_ready <= 1'b0;
      end else if (chance(stall_burst_permille)) begin
        stall_left = $urandom_range(stall_burst_max);
        evt_ready <= 1'b0;
      end else begin
        evt_ready <= chance(ready_permille);
      end

      // Reset in mid-traffic
      if (!draining && chance(reset_permille)) begin
        resets_done++;
        clear_state();
        reset_left = 1 + $urandom_range(3);
        rst_ni <= 1'b0;
      end

      if (draining && expected.size() == 0 && idle && !pend_valid) begin
        done = 1'b1;
        for (int unsigned i = 0; i < PipeDepth; i++) begin
          done &= !pipe_q[i].valid;
        end
        done &= (credits == RecordDepth);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "basic";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    case (test_name)
      // Light random traffic, port always ready
      "basic": begin
        num_beats    = 20_000;
        hit_permille = 30;
      end
      // Random hits and random backpressure with stall bursts
      "random": begin
        num_beats            = 40_000;
        offer_permille       = 800;
        hit_permille         = 80;
        eventless_permille   = 50;
        eventless_run_max    = 40;
        dense_permille       = 20;
        ready_permille       = 700;
        stall_burst_permille = 5;
        stall_burst_max      = 60;
        packet_beats_max     = 20;
      end
      // Every hit set for long stretches, under backpressure
      "dense": begin
        num_beats            = 10_000;
        dense_permille       = 700;
        hit_permille         = 300;
        ready_permille       = 800;
        stall_burst_permille = 3;
        stall_burst_max      = 100;
        expect_stall         = 1'b1;
      end
      // Long event-less runs between single records, port ready: no stall
      // and every record at its fixed latency
      "eventless": begin
        num_beats          = 40_000;
        hit_permille       = 10;
        eventless_permille = 100;
        eventless_run_max  = 200;
        packet_beats_max   = 64;
        expect_no_stall    = 1'b1;
      end
      // Sparse events: each is presented two cycles after C2
      "latency": begin
        num_beats        = 20_000;
        offer_permille   = 300;
        hit_permille     = 5;
        packet_beats_max = 30;
        expect_no_stall  = 1'b1;
        expect_prompt    = 1'b1;
      end
      // Beats every cycle whose events stay within the slack: no stall
      "throughput": begin
        num_beats        = 60_000;
        packet_beats_max = 12;
        slack_bound      = 1'b1;
        expect_no_stall  = 1'b1;
      end
      // Bursts beyond the slack with the port ready: intake throttles
      "overslack": begin
        num_beats        = 20_000;
        dense_permille   = 150;
        hit_permille     = 30;
        packet_beats_max = 16;
        expect_stall     = 1'b1;
      end
      // One long packet of dense hits saturates the match count
      "saturate": begin
        num_beats         = 1;
        match_targets     = '{CountMax + 1 + $urandom_range(5000)};
        ready_permille    = 950;
        expect_saturation = 1'b1;
      end
      // Match counts on either side of saturation
      "count_edge": begin
        num_beats         = 1;
        match_targets     = '{CountMax - 1, CountMax, CountMax + 1, 0, 1};
        expect_saturation = 1'b1;
      end
      // Resets in mid-traffic, then traffic from the first cycle after
      "reset": begin
        num_beats            = 30_000;
        offer_permille       = 900;
        hit_permille         = 100;
        dense_permille       = 50;
        ready_permille       = 750;
        stall_burst_permille = 5;
        stall_burst_max      = 30;
        packet_beats_max     = 10;
        reset_permille       = 2;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1);
      end
    endcase

    evt_ready = 1'b0;
    for (int unsigned i = 0; i < PipeDepth; i++) begin
      pipe_q[i] = '0;
    end
    // Reset starts with an edge, as the flops hold random values before it
    reset_left = 3;
    #1 rst_ni = 1'b0;

    wait (done);
    @(posedge clk_i);

    $display("beats %0d, events %0d, end events %0d, credit stalls %0d, prompt events %0d",
             accepted_total, events_total, ends_total, credit_stalls, prompt_events);
    $display("resets %0d, saturated end events %0d, largest backlog %0d", resets_done,
             saturated_ends, max_backlog);
    if (events_total == 0 || ends_total == 0) begin
      fail("no events checked");
    end
    if (expect_stall && credit_stalls == 0) begin
      fail("stimulus never went beyond the slack");
    end
    if (expect_saturation && saturated_ends == 0) begin
      fail("match count never saturated");
    end
    if (expect_prompt && prompt_events == 0) begin
      fail("no event at the fixed latency");
    end
    if (slack_bound && max_backlog != Slack) begin
      fail("stimulus never reached the slack");
    end
    if (reset_permille != 0 && resets_done == 0) begin
      fail("no reset in traffic");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
