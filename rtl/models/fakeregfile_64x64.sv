// ============================================================================
// fakeregfile_64x64.sv
// Simulation model of the ASAP7 64x64 register file
// ============================================================================

`include "macl_assert.svh"

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem_q[64];

  // Masked overwrite
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Registered read. Both ports share one clock in this design, so the write
  // port is compared on the read edge to flag a collision.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (raddr_in == waddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem_q[raddr_in];
      end
    end
  end

  // Immediate checks, so that gate-level runs in Icarus keep them
`ifdef MACL_ASSERTIONS_ON
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      ReadAddrKnown_A : assert (!$isunknown(raddr_in));
    end
  end

  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      WriteAddrKnown_A : assert (!$isunknown(waddr_in));
    end
  end
`endif

endmodule
