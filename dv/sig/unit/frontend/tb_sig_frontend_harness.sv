// ============================================================================
// tb_sig_frontend_harness.sv
// Front end against a packet-level reference at one width
// ============================================================================

module tb_sig_frontend_harness
  import macl_sig_pkg::*;
#(
    parameter int unsigned BeatBytes   = 8,
    parameter int unsigned RecordDepth = 32
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned checks_o
);

  localparam int unsigned WindowBytes = HIST_BYTES + BeatBytes;
  localparam int unsigned MinResetsInside = 20;
  localparam int unsigned NumLongLengths = 5;
  localparam int unsigned LongLengths[NumLongLengths] = '{
      MAX_PACKET_BYTES - 1,
      MAX_PACKET_BYTES,
      MAX_PACKET_BYTES + 1,
      MAX_PACKET_BYTES + 2,
      MAX_PACKET_BYTES + 1 + 2 * BeatBytes
  };

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] lane_class_t;
  typedef logic [BeatBytes-1:0][SIG_LEN_W-1:0] avail_t;

  typedef struct {
    logic [BeatBytes-1:0][7:0] data;
    logic [BeatBytes-1:0]      keep;
    logic                      last;
    logic [TAG_W-1:0]          tag;
  } beat_t;

  typedef struct {
    macl_sig_ctx_t               ctx;
    logic [WindowBytes-1:0][7:0] window;
    avail_t                      avail;
    lane_class_t                 key_valid;
  } expect_t;

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------
  logic                                 rst_n;
  logic                                 pay_valid;
  logic                                 pay_ready;
  beat_t                                beat;
  logic                                 enable;
  logic          [            1:0]      credit_ret;
  logic                                 idle;
  logic                                 beat_valid;
  macl_sig_ctx_t                        ctx;
  logic          [WindowBytes-1:0][7:0] window;
  avail_t                               avail;
  lane_class_t                          key_valid;

  macl_sig_frontend #(
      .BeatBytes  (BeatBytes),
      .RecordDepth(RecordDepth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .pay_valid_i (pay_valid),
      .pay_ready_o (pay_ready),
      .pay_data_i  (beat.data),
      .pay_keep_i  (beat.keep),
      .pay_last_i  (beat.last),
      .pay_tag_i   (beat.tag),
      .enable_i    (enable),
      .credit_ret_i(credit_ret),
      .idle_o      (idle),
      .beat_valid_o(beat_valid),
      .ctx_o       (ctx),
      .window_o    (window),
      .avail_o     (avail),
      .key_valid_o (key_valid)
  );

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  int                      errors = 0;
  int                      checks = 0;
  int                      long_packets = 0;
  int                      oversize_ends = 0;
  int                      framing_ends = 0;
  int                      drained_beats = 0;
  int                      starved_cycles = 0;
  int                      exhausted_cycles = 0;
  int                      resets = 0;
  int                      resets_inside = 0;

  // packet at the intake
  bit                      in_packet;
  int unsigned             packet_bytes;
  bit                      packet_err;
  logic        [TAG_W-1:0] packet_tag;
  logic        [      7:0] history              [$];

  // credits and beats on their way to the outputs
  int                      credits;
  int                      held;
  bit                      first_cycle;
  expect_t                 stage                [2];
  bit                      stage_valid          [2];

  function automatic int unsigned min_int(int unsigned a, int unsigned b);
    return (a < b) ? a : b;
  endfunction

  // Outputs for a beat accepted with the packet state before it
  function automatic expect_t expected_for(beat_t b);
    expect_t     e;
    int unsigned base;
    int unsigned offset;
    int unsigned count;
    bit          beat_err;
    bit          contiguous;
    bit          err_seen;

    base       = in_packet ? packet_bytes : 0;
    contiguous = 1'b1;
    count      = 0;
    for (int j = 0; j < BeatBytes; j++) begin
      if (b.keep[j]) count = j + 1;
      if (j > 0 && b.keep[j] && !b.keep[j-1]) contiguous = 1'b0;
    end
    beat_err          = b.last ? !contiguous : (b.keep != '1);
    err_seen          = (in_packet && packet_err) || beat_err;

    e.ctx             = '0;
    e.ctx.tag         = in_packet ? packet_tag : b.tag;
    e.ctx.base        = 16'(min_int(base, MAX_PACKET_BYTES));
    e.ctx.last        = b.last;
    e.ctx.framing_err = err_seen;
    if (b.last) begin
      e.ctx.length   = 16'(min_int(base + count, MAX_PACKET_BYTES));
      e.ctx.oversize = (base + count > MAX_PACKET_BYTES);
    end

    for (int j = 0; j < BeatBytes; j++) begin
      offset = base + j;
      e.avail[j] = '0;
      if (b.keep[j] && !err_seen && offset < MAX_PACKET_BYTES) begin
        e.avail[j] = SIG_LEN_W'(min_int(offset + 1, SIG_MAX_BYTES));
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        e.key_valid[j][c] = (e.avail[j] != 0) && (offset + 1 >= class_key_len(c));
      end
      e.window[HIST_BYTES+j] = b.data[j];
    end

    // history as the bytes before lane 0 of this packet
    for (int i = 0; i < HIST_BYTES; i++) begin
      if (in_packet && i < history.size()) begin
        e.window[HIST_BYTES-1-i] = history[history.size()-1-i];
      end else begin
        e.window[HIST_BYTES-1-i] = 8'h00;
      end
    end
    return e;
  endfunction

  function automatic void advance_packet(beat_t b, expect_t e);
    if (!in_packet) begin
      history.delete();
      packet_bytes = 0;
      packet_tag   = b.tag;
    end
    packet_err = e.ctx.framing_err;
    packet_bytes += BeatBytes;
    for (int j = 0; j < BeatBytes; j++) history.push_back(b.data[j]);
    while (history.size() > HIST_BYTES) void'(history.pop_front());
    in_packet = !b.last;
  endfunction

  task automatic report(string what);
    errors++;
    if (errors < 20) $display("ERROR %0d-byte beats at %0t: %s", BeatBytes, $time, what);
  endtask

  // Outputs one cycle after a beat left I0
  task automatic check_outputs();
    if (beat_valid !== stage_valid[1]) begin
      report($sformatf("beat_valid_o %b, expected %b", beat_valid, stage_valid[1]));
      return;
    end
    if (!stage_valid[1]) begin
      if (avail !== '0 || key_valid !== '0) report("lanes valid without a beat");
      return;
    end
    checks++;
    if (stage[1].ctx.last && stage[1].ctx.oversize) oversize_ends++;
    if (stage[1].ctx.last && stage[1].ctx.framing_err) framing_ends++;
    if (avail !== stage[1].avail) begin
      report($sformatf("avail_o %h, expected %h", avail, stage[1].avail));
    end
    if (key_valid !== stage[1].key_valid) begin
      report($sformatf("key_valid_o %h, expected %h", key_valid, stage[1].key_valid));
    end
    if (window !== stage[1].window) begin
      report($sformatf("window_o %h, expected %h", window, stage[1].window));
    end
    if (ctx.tag !== stage[1].ctx.tag || ctx.base !== stage[1].ctx.base
        || ctx.last !== stage[1].ctx.last || ctx.framing_err !== stage[1].ctx.framing_err) begin
      report($sformatf("ctx_o %p, expected %p", ctx, stage[1].ctx));
    end
    if (ctx.last && (ctx.length !== stage[1].ctx.length
                     || ctx.oversize !== stage[1].ctx.oversize)) begin
      report($sformatf("end ctx_o %p, expected %p", ctx, stage[1].ctx));
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus knobs
  // --------------------------------------------------------------------------
  int unsigned gap_percent = 20;
  int unsigned error_percent = 5;
  int unsigned empty_percent = 10;
  int unsigned long_percent = 0;
  int unsigned disable_percent = 1;
  int unsigned starve_permille = 3;
  int unsigned reset_percent = 0;
  int unsigned max_beats = 12;

  // --------------------------------------------------------------------------
  // Packet source
  // --------------------------------------------------------------------------
  beat_t source[$];

  function automatic void make_packet();
    int unsigned             beats;
    int unsigned             count;
    int unsigned             err_beat;
    int unsigned             flip;
    int unsigned             total;
    int                      last_count;
    logic        [TAG_W-1:0] tag;
    beat_t                   b;

    tag        = 16'($urandom);
    last_count = -1;
    if ($urandom_range(99) < long_percent) begin
      // lengths around the limit in turn, ending on a partial, full or empty last beat
      total      = LongLengths[long_packets%NumLongLengths];
      beats      = total / BeatBytes + 1;
      last_count = total % BeatBytes;
      if (last_count == 0 && (long_packets / NumLongLengths) % 2 == 0) begin
        beats--;
        last_count = BeatBytes;
      end
      long_packets++;
    end else if ($urandom_range(99) < empty_percent) begin
      beats = 1;
    end else begin
      beats = $urandom_range(1, max_beats);
    end
    err_beat = ($urandom_range(99) < error_percent) ? $urandom_range(0, beats - 1) : beats;

    for (int unsigned n = 0; n < beats; n++) begin
      for (int j = 0; j < BeatBytes; j++) b.data[j] = 8'($urandom);
      b.tag  = (n == 0) ? tag : 16'($urandom);
      b.last = (n == beats - 1);
      if (b.last) begin
        count = ($urandom_range(99) < empty_percent) ? 0 : $urandom_range(0, BeatBytes);
        if (last_count >= 0) count = last_count;
        b.keep = BeatBytes'((1 << count) - 1);
      end else begin
        b.keep = '1;
      end
      if (n == err_beat) begin
        // flip one keep bit, which breaks a full beat and may break a last one
        flip = $urandom_range(0, BeatBytes - 1);
        b.keep[flip] = !b.keep[flip];
      end
      source.push_back(b);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cycle loop
  // --------------------------------------------------------------------------
  // Inputs change at the falling edge. The handshake and the outputs are
  // sampled shortly before the rising edge.
  int unsigned starve_left;
  int unsigned reset_left;
  bit          taken = 1'b0;

  task automatic reset_models();
    in_packet    = 1'b0;
    packet_bytes = 0;
    packet_err   = 1'b0;
    history.delete();
    credits        = RecordDepth;
    held           = 0;
    stage_valid[0] = 1'b0;
    stage_valid[1] = 1'b0;
    first_cycle    = 1'b1;
  endtask

  task automatic cycle();
    bit          accept;
    bit          ready_expected;
    int unsigned returned;
    expect_t     e;

    @(negedge clk_i);
    if (taken) pay_valid = 1'b0;
    taken = 1'b0;

    // reset in mid-traffic
    if (reset_left != 0) begin
      reset_left--;
      if (reset_left == 0) rst_n = 1'b1;
    end else if (reset_percent != 0 && $urandom_range(999) < reset_percent) begin
      rst_n      = 1'b0;
      reset_left = $urandom_range(1, 3);
      resets++;
      if (in_packet) resets_inside++;
      source.delete();
      pay_valid = 1'b0;
    end

    // payload source, held until taken
    if (!pay_valid && source.size() != 0 && $urandom_range(99) >= gap_percent) begin
      beat      = source.pop_front();
      pay_valid = 1'b1;
    end
    if (source.size() == 0 && !pay_valid) make_packet();

    // enable, sometimes cleared inside a packet
    if (!enable && $urandom_range(99) < 20) enable = 1'b1;
    else if (enable && $urandom_range(999) < 10 * disable_percent) enable = 1'b0;

    // credit return, with runs of starvation
    if (starve_left != 0) begin
      starve_left--;
      returned = 0;
      starved_cycles++;
    end else begin
      if ($urandom_range(999) < starve_permille) starve_left = $urandom_range(20, 120);
      returned = min_int(held, $urandom_range(0, 2));
    end
    credit_ret = 2'(returned);

    #4;
    if (!rst_n) begin
      reset_models();
      return;
    end

    // outputs and intake flags of this cycle
    check_outputs();
    ready_expected = !first_cycle && credits > 0 && (enable || in_packet);
    if (pay_ready !== ready_expected) begin
      report($sformatf(
             "pay_ready_o %b, expected %b (credits %0d)", pay_ready, ready_expected, credits));
    end
    if (idle !== (!in_packet && credits == RecordDepth)) begin
      report($sformatf("idle_o %b with %0d credits", idle, credits));
    end

    if (pay_valid && credits == 0) exhausted_cycles++;

    // state after the rising edge
    accept = pay_valid && pay_ready;
    if (stage_valid[1]) held++;
    held -= returned;
    credits += returned;
    stage[1]       = stage[0];
    stage_valid[1] = stage_valid[0];
    stage_valid[0] = accept;
    if (accept) begin
      e = expected_for(beat);
      stage[0] = e;
      advance_packet(beat, e);
      credits--;
      taken = 1'b1;
      if (!enable) drained_beats++;
    end
    first_cycle = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  initial begin
    string       test;
    int unsigned cycles;

    done_o      = 1'b0;
    rst_n       = 1'b0;
    pay_valid   = 1'b0;
    beat        = '{default: '0};
    enable      = 1'b0;
    credit_ret  = '0;
    starve_left = 0;
    reset_left  = 0;
    reset_models();
    if (!$value$plusargs("TEST=%s", test)) test = "";

    cycles = 20000;
    case (test)
      "random": ;
      "framing": begin
        error_percent = 40;
        empty_percent = 30;
        gap_percent   = 40;
      end
      "long": begin
        long_percent    = 50;
        starve_permille = 0;
        gap_percent     = 5;
        cycles          = 3 * NumLongLengths * (MAX_PACKET_BYTES / BeatBytes);
      end
      "drain": begin
        disable_percent = 20;
        max_beats       = 30;
      end
      "starve": begin
        starve_permille = 30;
        gap_percent    = 2;
      end
      "reset":  reset_percent = 5;
      default: begin
        errors++;
        $display("ERROR unknown test '%s'", test);
        cycles = 0;
      end
    endcase

    reset_left = 3;
    repeat (cycles) cycle();

    if (test == "long" && oversize_ends == 0) begin
      errors++;
      $display("ERROR %0d-byte beats: no oversize packet ended", BeatBytes);
    end
    if (test == "framing" && framing_ends == 0) begin
      errors++;
      $display("ERROR %0d-byte beats: no packet ended with a framing error", BeatBytes);
    end
    if (test == "drain" && drained_beats == 0) begin
      errors++;
      $display("ERROR %0d-byte beats: no beat taken after the enable fell", BeatBytes);
    end
    if (test == "starve" && exhausted_cycles == 0) begin
      errors++;
      $display("ERROR %0d-byte beats: credits never ran out", BeatBytes);
    end
    if (test == "reset" && resets_inside < MinResetsInside) begin
      errors++;
      $display("ERROR %0d-byte beats: %0d resets inside a packet, expected at least %0d",
               BeatBytes, resets_inside, MinResetsInside);
    end
    $display("%0d-byte beats: %0d long packets, %0d oversize ends, %0d framing ends", BeatBytes,
             long_packets, oversize_ends, framing_ends);
    $display("%0d-byte beats: %0d beats after disable, %0d starved and %0d exhausted cycles",
             BeatBytes, drained_beats, starved_cycles, exhausted_cycles);
    $display("%0d-byte beats: %0d resets, %0d inside a packet", BeatBytes, resets, resets_inside);
    done_o = 1'b1;
  end

  assign errors_o = errors;
  assign checks_o = checks;

endmodule
