// ============================================================================
// DFFHQx4_ASAP7_75t_R.v
// Flop model for Verilator builds
// ============================================================================

// Replaces the platform's UDP model in the gate bench only
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
