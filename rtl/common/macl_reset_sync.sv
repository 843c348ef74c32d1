// ============================================================================
// macl_reset_sync.sv
// Reset synchronizer, asynchronous assert, synchronous release
// ============================================================================

`include "macl_assert.svh"

module macl_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  // Gating with the input holds the output low from power-up, before the
  // first clock edge has cleared the flops.
  assign rst_no = sync_q[Stages-1] && rst_ni;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Checked outside the input reset, which would otherwise disable them.
  `MACL_ASSERT_CLK(HeldAfterAssert_A, !rst_ni |=> !rst_no [* Stages], clk_i, 1'b1)
  `MACL_ASSERT_CLK(ReleaseAfterStages_A, !rst_ni ##1 rst_ni [* Stages + 1] |-> rst_no, clk_i, 1'b1)

endmodule
