// ============================================================================
// macl_delay.sv
// Register chain with reset to zero
// ============================================================================

`include "macl_assert.svh"

module macl_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  `MACL_ASSERT_STATIC(DepthAtLeastOne_A, Depth >= 1)

  logic [Depth-1:0][Width-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[0] <= d_i;
      for (int unsigned i = 1; i < Depth; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  assign q_o = stage_q[Depth-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT(DelayMatches_A, 1'b1 |-> ##Depth(q_o == $past(d_i, Depth)))

endmodule
