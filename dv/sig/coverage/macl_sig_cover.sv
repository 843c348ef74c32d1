// ============================================================================
// macl_sig_cover.sv
// Test plan cover points bound into macl_sig_top
// ============================================================================

module macl_sig_cover
  import macl_sig_pkg::*;
#(
    parameter  int unsigned BeatBytes   = BEAT_BYTES,
    parameter  int unsigned RecordDepth = RECORD_DEPTH,
    localparam int unsigned CreditW     = $clog2(RecordDepth + 1),
    localparam int unsigned LaneW       = $clog2(BeatBytes),
    // ERR_STATUS bits, BUSY among them
    localparam int unsigned ErrBits     = 7,
    localparam int unsigned ErrBusy     = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_ni,

    // Payload and event ports
    input logic                            pay_valid_i,
    input logic                            pay_ready_i,
    input logic            [BeatBytes-1:0] pay_keep_i,
    input logic                            pay_last_i,
    input logic                            evt_valid_i,
    input logic                            evt_ready_i,
    input macl_sig_event_t                 evt_i,

    // Front end and hits
    input logic                                  enable_i,
    input logic [  CreditW-1:0]                  credits_i,
    input logic                                  in_packet_i,
    input logic                                  beat_valid_c2_i,
    input logic [BeatBytes-1:0][NUM_CLASSES-1:0] hit_c2_i,

    // Register block
    input macl_sig_table_req_t               table_req_i,
    input logic                [ErrBits-1:0] refuse_bit_i,
    input logic                              tbl_cmd_sel_i
);

  // Arms the history registers one cycle after the first edge, because
  // they start from random values and reset never reaches them.
  bit armed;

  initial begin
    armed = 1'b0;
    @(posedge clk_i);
    @(negedge clk_i);
    armed = 1'b1;
  end

  logic pay_take;
  logic evt_take;
  logic match_take;
  logic end_take;

  assign pay_take   = pay_valid_i && pay_ready_i;
  assign evt_take   = evt_valid_i && evt_ready_i;
  assign match_take = evt_take && evt_i.is_match;
  assign end_take   = evt_take && evt_i.is_end;

  // --------------------------------------------------------------------------
  // Matches by lane and class
  // --------------------------------------------------------------------------
  logic [LaneW-1:0] match_lane;

  assign match_lane = evt_i.offset[LaneW-1:0];

  covergroup match_cg;
    lane: coverpoint match_lane {bins lane[] = {[0 : BeatBytes - 1]};}
    cls: coverpoint evt_i.cls {bins class0 = {0}; bins class1 = {1}; bins class2 = {2};}
    lane_x_class: cross lane, cls;
  endgroup

  // The first offset at which a class can match, reached by a signature of
  // the class's key length that starts at the first byte of the packet
  covergroup first_offset_cg;
    cls: coverpoint evt_i.cls {bins class0 = {0}; bins class1 = {1}; bins class2 = {2};}
  endgroup

  match_cg        match_cov = new;
  first_offset_cg first_offset_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && match_take) begin
      match_cov.sample();
      if (32'(evt_i.offset) == class_key_len(32'(evt_i.cls)) - 1) first_offset_cov.sample();
    end
  end

  EveryHitInBeat_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_c2_i && &hit_c2_i);

  // --------------------------------------------------------------------------
  // Packet edges
  // --------------------------------------------------------------------------
  // Match events of a packet precede its end event, so the last match offset
  // seen is compared with the length that the end event carries.
  logic                matched_q;
  logic [OFFSET_W-1:0] last_offset_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      matched_q     <= 1'b0;
      last_offset_q <= '0;
    end else if (end_take) begin
      matched_q <= 1'b0;
    end else if (match_take) begin
      matched_q     <= 1'b1;
      last_offset_q <= evt_i.offset;
    end
  end

  MatchAtLastByte_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    end_take && matched_q && !evt_i.oversize && 32'(last_offset_q) + 1 == 32'(evt_i.length));
  EmptyPacket_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) end_take && evt_i.length == '0);
  OneBytePacket_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    end_take && evt_i.length == LENGTH_W'(1) && !evt_i.framing_err);
  FramingNonLastBeat_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pay_take && !pay_last_i && !(&pay_keep_i));
  FramingLastBeat_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pay_take && pay_last_i && ((pay_keep_i & (pay_keep_i + 1'b1)) != '0));
  OversizeEnd_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) end_take && evt_i.oversize);

  // --------------------------------------------------------------------------
  // Flow control
  // --------------------------------------------------------------------------
  CreditStall_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pay_valid_i && !pay_ready_i && enable_i && credits_i == '0);
  EventBackpressure_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_valid_i && !evt_ready_i);

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  TableRefusedRunning_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    refuse_bit_i[ErrBusy] && tbl_cmd_sel_i && enable_i);

  covergroup table_read_cg;
    kind: coverpoint table_req_i.table_sel {
      bins pilot = {SIG_TABLE_PILOT}; bins entry = {SIG_TABLE_ENTRY};
    }
    cls: coverpoint table_req_i.cls {bins class0 = {0}; bins class1 = {1}; bins class2 = {2};}
    kind_x_class: cross kind, cls;
  endgroup

  table_read_cg table_read_cov = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && table_req_i.valid && !table_req_i.write) table_read_cov.sample();
  end

  // --------------------------------------------------------------------------
  // Reset in mid-packet
  // --------------------------------------------------------------------------
  logic port_rst_q;
  logic in_packet_q;

  always_ff @(posedge clk_i) begin
    port_rst_q  <= port_rst_ni;
    in_packet_q <= rst_ni && in_packet_i;
  end

  ResetMidPacket_C :
  cover property (@(posedge clk_i) armed && !port_rst_ni && port_rst_q && in_packet_q);

endmodule

bind macl_sig_top macl_sig_cover #(
    .BeatBytes  (BeatBytes),
    .RecordDepth(RecordDepth)
) u_sig_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .port_rst_ni    (rst_ni),
    .pay_valid_i    (pay_valid_i),
    .pay_ready_i    (pay_ready_o),
    .pay_keep_i     (pay_keep_i),
    .pay_last_i     (pay_last_i),
    .evt_valid_i    (evt_valid_o),
    .evt_ready_i    (evt_ready_i),
    .evt_i          (evt_o),
    .enable_i       (enable),
    .credits_i      (u_frontend.credits_q),
    .in_packet_i    (u_frontend.in_packet_q),
    .beat_valid_c2_i(beat_valid_c2),
    .hit_c2_i       (hit_c2),
    .table_req_i    (table_req),
    .refuse_bit_i   (u_csr.refuse_bit),
    .tbl_cmd_sel_i  (u_csr.sel_tbl_cmd)
);
