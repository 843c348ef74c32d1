// ============================================================================
// macl_range_bank.sv
// Port range checkers with shadow and active bounds
// ============================================================================

`include "macl_assert.svh"

module macl_range_bank
  import macl_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  macl_bounds_wr_t                                      shadow_wr_i,
    input  logic                                                 commit_i,
    input  logic            [      PORT_W-1:0]                   sport_i,
    input  logic            [      PORT_W-1:0]                   dport_i,
    output logic            [NUM_CHECKERS-1:0]                   src_hit_o,
    output logic            [NUM_CHECKERS-1:0]                   dst_hit_o,
    output macl_bounds_t    [             1:0][NUM_CHECKERS-1:0] shadow_o,
    output macl_bounds_t    [             1:0][NUM_CHECKERS-1:0] active_o
);

  macl_bounds_t [1:0][NUM_CHECKERS-1:0] shadow_q;
  macl_bounds_t [1:0][NUM_CHECKERS-1:0] active_q;

  // --------------------------------------------------------------------------
  // Bound sets
  // --------------------------------------------------------------------------
  // A commit copies the shadow set as it stood before this edge, so a shadow
  // write on the same edge waits for the next commit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      active_q <= '0;
    end else begin
      if (shadow_wr_i.valid) begin
        shadow_q[shadow_wr_i.dir][shadow_wr_i.checker_id] <= shadow_wr_i.bounds;
      end
      if (commit_i) begin
        active_q <= shadow_q;
      end
    end
  end

  assign shadow_o = shadow_q;
  assign active_o = active_q;

  // --------------------------------------------------------------------------
  // Compares
  // --------------------------------------------------------------------------
  for (genvar k = 0; k < NUM_CHECKERS; k++) begin : g_checker
    assign src_hit_o[k] = (sport_i >= active_q[DIR_SRC][k].lower)
                       && (sport_i <= active_q[DIR_SRC][k].upper);
    assign dst_hit_o[k] = (dport_i >= active_q[DIR_DST][k].lower)
                       && (dport_i <= active_q[DIR_DST][k].upper);
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT_KNOWN(ShadowWriteKnown_A, shadow_wr_i.valid)
  `MACL_ASSERT_KNOWN(CommitKnown_A, commit_i)
  `MACL_ASSERT(CommitCopiesShadow_A, commit_i |=> active_q == $past(shadow_q))
  `MACL_ASSERT(ActiveOnlyOnCommit_A, !commit_i |=> $stable(active_q))

endmodule
