// ============================================================================
// DFFASRHQNx1_ASAP7_75t_R.v
// Set-reset flop model for Verilator builds
// ============================================================================

// The platform's UDP model becomes functions per instance in Verilator, which
// do not compile in reasonable time for a whole netlist. This is the same
// function without timing checks. Set wins over reset, as in the UDP table.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule
