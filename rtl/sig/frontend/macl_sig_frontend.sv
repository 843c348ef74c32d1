// ============================================================================
// macl_sig_frontend.sv
// Payload intake, credits, packet state and key windows
// ============================================================================

`include "macl_assert.svh"

module macl_sig_frontend
  import macl_sig_pkg::*;
#(
    parameter  int unsigned BeatBytes   = macl_sig_pkg::BEAT_BYTES,
    parameter  int unsigned RecordDepth = macl_sig_pkg::RECORD_DEPTH,
    localparam int unsigned WindowBytes = HIST_BYTES + BeatBytes
) (
    input logic clk_i,
    input logic rst_ni,

    // Payload stream
    input  logic                      pay_valid_i,
    output logic                      pay_ready_o,
    input  logic [BeatBytes-1:0][7:0] pay_data_i,
    input  logic [BeatBytes-1:0]      pay_keep_i,
    input  logic                      pay_last_i,
    input  logic [    TAG_W-1:0]      pay_tag_i,

    // Intake control
    input  logic       enable_i,
    input  logic [1:0] credit_ret_i,
    output logic       idle_o,

    // Beat at I1
    output logic                                             beat_valid_o,
    output macl_sig_ctx_t                                    ctx_o,
    output logic          [WindowBytes-1:0][            7:0] window_o,
    output logic          [  BeatBytes-1:0][  SIG_LEN_W-1:0] avail_o,
    output logic          [  BeatBytes-1:0][NUM_CLASSES-1:0] key_valid_o
);

  `MACL_ASSERT_STATIC(BeatBytesPowerOfTwo_A, BeatBytes >= 2 && (BeatBytes & (BeatBytes - 1)) == 0)
  `MACL_ASSERT_STATIC(RecordDepthAtLeastOne_A, RecordDepth >= 1)

  localparam int unsigned CreditW = $clog2(RecordDepth + 1);
  localparam int unsigned LaneW = $clog2(BeatBytes);
  localparam int unsigned CountW = LaneW + 1;
  // Packet offsets saturate at 2^16, past the last offset that can match
  localparam int unsigned PacketW = OFFSET_W + 1;
  localparam logic [PacketW-1:0] OffsetLimit = PacketW'(MAX_PACKET_BYTES);
  localparam logic [CreditW-1:0] AllCredits = CreditW'(RecordDepth);

  // ==========================================================================
  // Intake and credits
  // ==========================================================================
  logic [CreditW-1:0] credits_q;
  logic [CreditW-1:0] credits_d;
  logic               credit_free_q;
  logic               in_packet_q;
  logic               accept;

  // Credit-free flag resets low, so the port stays closed in reset and for
  // the first cycle after it.
  assign pay_ready_o = credit_free_q && (enable_i || in_packet_q);
  assign accept      = pay_valid_i && pay_ready_o;
  assign credits_d   = credits_q - CreditW'(accept) + CreditW'(credit_ret_i);
  assign idle_o      = !in_packet_q && (credits_q == AllCredits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q     <= AllCredits;
      credit_free_q <= 1'b0;
      in_packet_q   <= 1'b0;
    end else begin
      credits_q     <= credits_d;
      credit_free_q <= (credits_d != '0);
      if (accept) begin
        in_packet_q <= !pay_last_i;
      end
    end
  end

  // ==========================================================================
  // I0: beat registered at the handshake
  // ==========================================================================
  logic                      i0_valid_q;
  logic [BeatBytes-1:0][7:0] i0_data_q;
  logic [BeatBytes-1:0]      i0_keep_q;
  logic                      i0_last_q;
  logic                      i0_first_q;
  logic [    TAG_W-1:0]      i0_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i0_valid_q <= 1'b0;
    end else begin
      i0_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      i0_data_q  <= pay_data_i;
      i0_keep_q  <= pay_keep_i;
      i0_last_q  <= pay_last_i;
      i0_first_q <= !in_packet_q;
      i0_tag_q   <= pay_tag_i;
    end
  end

  // ==========================================================================
  // Packet state and framing check
  // ==========================================================================
  logic [PacketW-1:0] pkt_offset_q;
  logic               pkt_err_q;
  logic [  TAG_W-1:0] pkt_tag_q;
  logic [PacketW-1:0] base;
  logic [PacketW-1:0] next_offset;
  logic               keep_full;
  logic               keep_contiguous;
  logic               beat_err;
  logic               err_seen;
  logic [  TAG_W-1:0] tag;

  assign base            = i0_first_q ? '0 : pkt_offset_q;
  assign next_offset     = base[PacketW-1] ? base : base + PacketW'(BeatBytes);
  assign keep_full       = &i0_keep_q;
  assign keep_contiguous = ((i0_keep_q & (i0_keep_q + 1'b1)) == '0);
  assign beat_err        = i0_last_q ? !keep_contiguous : !keep_full;
  assign err_seen        = (!i0_first_q && pkt_err_q) || beat_err;
  assign tag             = i0_first_q ? i0_tag_q : pkt_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_offset_q <= '0;
      pkt_err_q    <= 1'b0;
      pkt_tag_q    <= '0;
    end else if (i0_valid_q) begin
      pkt_offset_q <= next_offset;
      pkt_err_q    <= err_seen;
      pkt_tag_q    <= tag;
    end
  end

  // ==========================================================================
  // Packet length
  // ==========================================================================
  logic [ CountW-1:0] last_count;
  logic [PacketW-1:0] length_raw;
  logic               oversize;

  // Highest keep bit, which also counts a last beat that breaks framing
  always_comb begin
    last_count = '0;
    for (int j = 0; j < BeatBytes; j++) begin
      if (i0_keep_q[j]) begin
        last_count = CountW'(j + 1);
      end
    end
  end

  assign length_raw = base + PacketW'(last_count);
  assign oversize   = (length_raw > OffsetLimit);

  // ==========================================================================
  // Valid lengths and key flags per lane
  // ==========================================================================
  logic [BeatBytes-1:0][  SIG_LEN_W-1:0] avail_d;
  logic [BeatBytes-1:0][NUM_CLASSES-1:0] key_valid_d;

  // Base is a multiple of BeatBytes, so a lane offset needs no adder
  for (genvar j = 0; j < BeatBytes; j++) begin : g_lane
    logic [PacketW-1:0] offset;
    logic               usable;

    assign offset = {base[PacketW-1:LaneW], LaneW'(j)};
    assign usable = i0_valid_q && i0_keep_q[j] && !err_seen && (offset < OffsetLimit);

    always_comb begin
      avail_d[j] = '0;
      if (usable) begin
        if (offset >= PacketW'(SIG_MAX_BYTES - 1)) begin
          avail_d[j] = SIG_LEN_W'(SIG_MAX_BYTES);
        end else begin
          avail_d[j] = SIG_LEN_W'(offset) + 1'b1;
        end
      end
    end

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assign key_valid_d[j][c] = usable && (offset >= PacketW'(class_key_len(c) - 1));
    end
  end

  // ==========================================================================
  // I1: outputs
  // ==========================================================================
  logic                                             i1_valid_q;
  macl_sig_ctx_t                                    ctx_d;
  macl_sig_ctx_t                                    ctx_q;
  logic          [  BeatBytes-1:0][  SIG_LEN_W-1:0] avail_q;
  logic          [  BeatBytes-1:0][NUM_CLASSES-1:0] key_valid_q;
  logic          [WindowBytes-1:0][            7:0] window_q;

  always_comb begin
    ctx_d             = '0;
    ctx_d.tag         = tag;
    ctx_d.base        = base[PacketW-1] ? '1 : base[OFFSET_W-1:0];
    ctx_d.last        = i0_last_q;
    ctx_d.framing_err = err_seen;
    if (i0_last_q) begin
      ctx_d.length   = oversize ? '1 : length_raw[LENGTH_W-1:0];
      ctx_d.oversize = oversize;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i1_valid_q  <= 1'b0;
      avail_q     <= '0;
      key_valid_q <= '0;
      ctx_q       <= '0;
    end else begin
      i1_valid_q  <= i0_valid_q;
      avail_q     <= avail_d;
      key_valid_q <= key_valid_d;
      if (i0_valid_q) begin
        ctx_q <= ctx_d;
      end
    end
  end

  // The history is the top of the previous window, cleared at a packet start
  always_ff @(posedge clk_i) begin
    if (i0_valid_q) begin
      window_q <= {i0_data_q, i0_first_q ? '0 : window_q[WindowBytes-1-:HIST_BYTES]};
    end
  end

  assign beat_valid_o = i1_valid_q;
  assign ctx_o        = ctx_q;
  assign window_o     = window_q;
  assign avail_o      = avail_q;
  assign key_valid_o  = key_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef MACL_ASSERTIONS_ON
  int unsigned in_flight;

  assign in_flight = 32'(i0_valid_q) + 32'(i1_valid_q);
`endif

  `MACL_ASSERT_HANDSHAKE(PayloadHandshake_A, pay_valid_i, pay_ready_o, {pay_data_i, pay_keep_i,
                                                                        pay_last_i, pay_tag_i})
  `MACL_ASSERT_KNOWN(PayValidKnown_A, pay_valid_i)
  `MACL_ASSERT_KNOWN(PayReadyKnown_A, pay_ready_o)
  `MACL_ASSERT_KNOWN(IdleKnown_A, idle_o)
  `MACL_ASSERT_KNOWN(BeatValidKnown_A, beat_valid_o)
  `MACL_ASSERT_KNOWN(KeyValidKnown_A, key_valid_o)

  `MACL_ASSERT(CreditsInRange_A, credits_q <= AllCredits)
  `MACL_ASSERT(CreditReturnInRange_A, credit_ret_i <= 2'd2)
  `MACL_ASSERT(NoAcceptWithoutCredit_A, accept |-> credits_q != '0)
  `MACL_ASSERT(NoCreditOverflow_A,
               32'(credits_q) + 32'(credit_ret_i) <= 32'(RecordDepth) + 32'(accept))
  `MACL_ASSERT(InFlightHoldCredits_A, in_flight <= 32'(RecordDepth) - 32'(credits_q))
  `MACL_ASSERT(StopAtPacketEnd_A, !enable_i && !in_packet_q |-> !pay_ready_o)
  `MACL_ASSERT(IdleHasNoBeat_A, idle_o |-> !i0_valid_q && !i1_valid_q)

  `MACL_ASSERT(AvailNeedsBeat_A, avail_q != '0 |-> beat_valid_o)
  `MACL_ASSERT(NoLaneAfterFramingError_A, beat_valid_o && ctx_o.framing_err |-> avail_q == '0)
  `MACL_ASSERT(OversizeSaturates_A,
               beat_valid_o && ctx_o.oversize |-> ctx_o.last && ctx_o.length == '1)
  `MACL_ASSERT(LengthOnLastOnly_A, beat_valid_o && !ctx_o.last |-> ctx_o.length == '0)

  for (genvar j = 0; j < BeatBytes; j++) begin : g_lane_check
    `MACL_ASSERT(AvailInRange_A, avail_q[j] <= SIG_LEN_W'(SIG_MAX_BYTES))
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      `MACL_ASSERT(KeyValidNeedsAvail_A,
                   key_valid_o[j][c] |-> avail_q[j] >= SIG_LEN_W'(class_key_len(c)))
    end
  end

  `MACL_COVER(CreditsExhausted_C, pay_valid_i && credits_q == '0)
  `MACL_COVER(DrainAfterDisable_C, accept && !enable_i)
  `MACL_COVER(Oversize_C, beat_valid_o && ctx_o.oversize)
  `MACL_COVER(FramingError_C, beat_valid_o && ctx_o.framing_err && ctx_o.last)
  `MACL_COVER(EmptyLastBeat_C, accept && pay_last_i && pay_keep_i == '0)

endmodule
