// ============================================================================
// macl_readback.sv
// Rule readback by probes through the lookup path
// ============================================================================

`include "macl_assert.svh"

module macl_readback
  import macl_pkg::*;
  import macl_update_pkg::*;
#(
    parameter int unsigned RulesPerModule = RULES_PER_MODULE,
    parameter int unsigned V4Strides      = V4_STRIDES,
    parameter int unsigned V6Strides      = V6_STRIDES
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  macl_index_t                  start_index_i,
    input  macl_mode_e                   start_mode_i,
    input  logic                         release_i,
    input  logic                         blocked_i,
    input  logic                         supersede_i,
    input  logic                         wb_pending_i,
    input  logic                         wb_release_i,
    input  logic                         go_i,
    output logic                         req_o,
    output macl_probe_t                  probe_k3_o,
    output macl_probe_t                  probe_r1_o,
    output macl_act_op_t                 act_op_o,
    input  logic         [NUM_BANKS-1:0] tap_valid_r2_i,
    input  logic         [NUM_BANKS-1:0] tap_bit_r2_i,
    input  logic                         act_rvalid_a2_i,
    input  macl_action_t                 act_rdata_a2_i,
    output macl_rb_t                     rb_o
);

  localparam int unsigned RowW = $clog2(RulesPerModule);
  localparam int unsigned StrideCntW = $clog2(V6Strides);
  localparam int unsigned ProbeDepth = STAGE_R2 - STAGE_K3 + 1;
  localparam int unsigned ActDepth = STAGE_A2 - STAGE_K3 + 1;
  localparam int unsigned LastWord = STRIDE_VALUES - 1;

  typedef logic [StrideCntW-1:0] stride_cnt_t;

  // --------------------------------------------------------------------------
  // Readback registers
  // --------------------------------------------------------------------------
  macl_rb_state_e                 state_q;
  macl_index_t                    index_q;
  macl_mode_e                     mode_q;
  logic                           rule_valid_q;
  macl_rule_t                     rule_q;
  macl_action_t                   action_q;
  macl_column_t   [V6Strides-1:0] column_q;

  logic                           busy;
  logic           [   BANK_W-1:0] bank;
  logic                           module_sel;
  stride_cnt_t                    last_stride;

  assign busy = (state_q == RB_BUSY);
  assign bank = index_q[RowW+1];
  assign module_sel = index_q[RowW];
  assign last_stride = (mode_q == MODE_IPV6) ? stride_cnt_t'(V6Strides - 1) :
                                               stride_cnt_t'(V4Strides - 1);

  // --------------------------------------------------------------------------
  // Probe issue
  // --------------------------------------------------------------------------
  // Column words go first, stride by stride, then word 0 of the valid table.
  // The action read rides on the first probe slot.
  stride_cnt_t  issue_stride_q;
  macl_nibble_t issue_word_q;
  logic         issue_valid_q;
  logic         issue_done_q;
  logic         act_issued_q;
  logic         turn_q;
  logic         eligible;
  macl_probe_t  probe_d;

  assign eligible = busy && !issue_done_q && !blocked_i && !supersede_i;
  assign req_o    = eligible && (!wb_pending_i || turn_q);

  always_comb begin
    probe_d            = '0;
    probe_d.valid      = 1'b1;
    probe_d.bank       = bank;
    probe_d.mode       = mode_q;
    probe_d.module_sel = module_sel;
    probe_d.row        = ROW_W'(index_q[RowW-1:0]);
    if (issue_valid_q) begin
      probe_d.tbl  = TABLE_W'(V6Strides) + TABLE_W'(module_sel);
      probe_d.word = '0;
    end else begin
      probe_d.tbl = TABLE_W'(issue_stride_q);
      if (mode_q == MODE_IPV4 && module_sel) probe_d.tbl = probe_d.tbl + TABLE_W'(V4Strides);
      probe_d.word = macl_word_t'(issue_word_q);
    end
  end

  always_comb begin
    act_op_o = '0;
    if (go_i && !act_issued_q) begin
      act_op_o.read  = 1'b1;
      act_op_o.index = index_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_stride_q <= '0;
      issue_word_q   <= '0;
      issue_valid_q  <= 1'b0;
      issue_done_q   <= 1'b0;
      act_issued_q   <= 1'b0;
      turn_q         <= 1'b0;
      probe_k3_o     <= '0;
    end else begin
      probe_k3_o <= go_i ? probe_d : '0;

      if (start_i) begin
        issue_stride_q <= '0;
        issue_word_q   <= '0;
        issue_valid_q  <= 1'b0;
        issue_done_q   <= 1'b0;
        act_issued_q   <= 1'b0;
      end else if (go_i) begin
        act_issued_q <= 1'b1;
        if (issue_valid_q) begin
          issue_done_q <= 1'b1;
        end else if (issue_word_q == macl_nibble_t'(LastWord)) begin
          issue_word_q <= '0;
          if (issue_stride_q == last_stride) begin
            issue_valid_q <= 1'b1;
          end else begin
            issue_stride_q <= issue_stride_q + 1'b1;
          end
        end else begin
          issue_word_q <= issue_word_q + 1'b1;
        end
      end

      // one probe slot after each entry written back
      if (!busy || go_i) begin
        turn_q <= 1'b0;
      end else if (wb_release_i) begin
        turn_q <= 1'b1;
      end
    end
  end

  macl_delay #(
      .Width($bits(macl_probe_t)),
      .Depth(STAGE_R1 - STAGE_K3)
  ) u_probe_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (probe_k3_o),
      .q_o   (probe_r1_o)
  );

  // --------------------------------------------------------------------------
  // Result tracking
  // --------------------------------------------------------------------------
  // Tracking bits are cleared whenever the readback is not busy, so results
  // of an ended readback that are still in flight never reach a new one.
  logic [ProbeDepth-1:0] probe_track_q;
  logic [  ActDepth-1:0] act_track_q;
  logic                  tap_take;
  logic                  act_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_track_q <= '0;
      act_track_q   <= '0;
    end else if (!busy) begin
      probe_track_q <= '0;
      act_track_q   <= '0;
    end else begin
      probe_track_q <= {probe_track_q[ProbeDepth-2:0], go_i};
      act_track_q   <= {act_track_q[ActDepth-2:0], act_op_o.read};
    end
  end

  assign tap_take = busy && probe_track_q[ProbeDepth-1];
  assign act_take = busy && act_track_q[ActDepth-1];

  // --------------------------------------------------------------------------
  // Result capture
  // --------------------------------------------------------------------------
  // Taps return in probe order, so a second counter places each bit.
  stride_cnt_t  take_stride_q;
  macl_nibble_t take_word_q;
  logic         take_valid_q;
  logic         take_done_q;
  logic         act_done_q;
  logic         tap_bit;
  logic         complete;

  assign tap_bit  = tap_bit_r2_i[bank];
  assign complete = take_done_q && act_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_stride_q <= '0;
      take_word_q   <= '0;
      take_valid_q  <= 1'b0;
      take_done_q   <= 1'b0;
      act_done_q    <= 1'b0;
    end else if (start_i) begin
      take_stride_q <= '0;
      take_word_q   <= '0;
      take_valid_q  <= 1'b0;
      take_done_q   <= 1'b0;
      act_done_q    <= 1'b0;
    end else begin
      if (tap_take) begin
        if (take_valid_q) begin
          take_done_q <= 1'b1;
        end else if (take_word_q == macl_nibble_t'(LastWord)) begin
          take_word_q <= '0;
          if (take_stride_q == last_stride) begin
            take_valid_q <= 1'b1;
          end else begin
            take_stride_q <= take_stride_q + 1'b1;
          end
        end else begin
          take_word_q <= take_word_q + 1'b1;
        end
      end
      if (act_take) begin
        act_done_q <= 1'b1;
      end
    end
  end

  // column and action data
  always_ff @(posedge clk_i) begin
    if (tap_take && !take_valid_q) begin
      column_q[take_stride_q][take_word_q] <= tap_bit;
    end
    if (act_take) begin
      action_q <= act_rdata_a2_i;
    end
  end

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  // Strides that this mode does not probe hold stale columns and are read as
  // don't-care.
  macl_tern_t                   tern;
  logic         [V6Strides-1:0] stride_used;
  macl_nibble_t [V6Strides-1:0] stride_value;
  macl_nibble_t [V6Strides-1:0] stride_mask;

  for (genvar s = 0; s < V6Strides; s++) begin : g_decode
    assign stride_used[s]  = (mode_q == MODE_IPV6) || (s < V4Strides);
    assign stride_value[s] = stride_used[s] ? macl_column_value(column_q[s]) : '0;
    assign stride_mask[s]  = stride_used[s] ? macl_column_mask(column_q[s]) : '0;
  end

  assign tern.value = V6_KEY_W'(stride_value);
  assign tern.mask  = V6_KEY_W'(stride_mask);

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= RB_IDLE;
      index_q      <= '0;
      mode_q       <= MODE_IPV4;
      rule_valid_q <= 1'b0;
    end else begin
      unique case (state_q)
        RB_IDLE: begin
          if (start_i) begin
            state_q      <= RB_BUSY;
            index_q      <= start_index_i;
            mode_q       <= start_mode_i;
            rule_valid_q <= 1'b0;
          end
        end

        RB_BUSY: begin
          if (complete) begin
            state_q <= RB_DONE;
          end else if (supersede_i) begin
            state_q <= RB_SUPERSEDED;
          end
          if (tap_take && take_valid_q) begin
            rule_valid_q <= tap_bit;
          end
        end

        default: begin
          if (release_i) begin
            state_q <= RB_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy && complete) begin
      rule_q <= macl_decode_rule(tern, mode_q, action_q);
    end
  end

  assign rb_o.state      = state_q;
  assign rb_o.index      = index_q;
  assign rb_o.mode       = mode_q;
  assign rb_o.rule_valid = rule_valid_q;
  assign rb_o.rule       = rule_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT(StartWhenIdle_A, start_i |-> state_q == RB_IDLE)
  `MACL_ASSERT(ProbeWhenEligible_A, go_i |-> req_o)
  `MACL_ASSERT(TapReturned_A, tap_take |-> tap_valid_r2_i[bank])
  `MACL_ASSERT(ActionReturned_A, act_take |-> act_rvalid_a2_i)
  `MACL_ASSERT(NoExtraTap_A, tap_take |-> !take_done_q)
  `MACL_ASSERT(NoExtraAction_A, act_take |-> !act_done_q)
  `MACL_ASSERT(TakeBehindIssue_A, busy && !issue_done_q |-> !take_done_q)
  `MACL_ASSERT_KNOWN(StateKnown_A, state_q)

endmodule
