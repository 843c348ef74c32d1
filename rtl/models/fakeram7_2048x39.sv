// ============================================================================
// fakeram7_2048x39.sv
// Simulation model of the ASAP7 2048x39 single-port SRAM
// ============================================================================

`include "macl_assert.svh"

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem_q[2048];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  // Read data after a write cycle is undefined
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= we_in ? 'x : mem_q[addr_in];
    end
  end

  // Immediate check, so that gate-level runs in Icarus keep it
`ifdef MACL_ASSERTIONS_ON
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      AddrKnown_A : assert (!$isunknown(addr_in));
    end
  end
`endif

endmodule
