// ============================================================================
// macl_ram_1r1w.sv
// One-read one-write RAM with bit write mask
// ============================================================================

`include "macl_assert.svh"

module macl_ram_1r1w #(
    parameter  int unsigned Width = 64,
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input logic clk_i,

    // Read port
    input  logic             ren_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,

    // Write port
    input logic             wen_i,
    input logic [AddrW-1:0] waddr_i,
    input logic [Width-1:0] wdata_i,
    input logic [Width-1:0] wmask_i
);

  `MACL_ASSERT_STATIC(DepthAtLeastTwo_A, Depth >= 2)

  // --------------------------------------------------------------------------
  // Implementation choice
  // --------------------------------------------------------------------------
  // The flow refuses memories above MaxFlopBits, so larger arrays go to
  // fakeregfile_64x64 macros in synthesis and in macro-model simulation.
  localparam int unsigned MaxFlopBits = 4096;

`ifdef SYNTHESIS
  localparam bit MacroFlow = 1'b1;
`elsif MACL_MACRO_MODELS
  localparam bit MacroFlow = 1'b1;
`else
  localparam bit MacroFlow = 1'b0;
`endif

  localparam bit UseMacros = MacroFlow && (Width * Depth > MaxFlopBits);

  // Behavioral array, also the simulation backdoor
  logic [Width-1:0] mem_q[Depth];

  if (UseMacros) begin : g_macro
    localparam int unsigned MacroWords = 64;
    localparam int unsigned MacroBits = 64;
    localparam int unsigned MacroAddrW = $clog2(MacroWords);
    localparam int unsigned NumMacros = (Width + MacroBits - 1) / MacroBits;
    localparam int unsigned PadW = NumMacros * MacroBits;

    `MACL_ASSERT_STATIC(DepthFitsMacro_A, Depth <= MacroWords)

    logic [PadW-1:0] wdata_pad;
    logic [PadW-1:0] wmask_pad;
    logic [PadW-1:0] rdata_pad;

    // Padding columns are never written
    assign wdata_pad = PadW'(wdata_i);
    assign wmask_pad = PadW'(wmask_i);

    for (genvar m = 0; m < NumMacros; m++) begin : g_col
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (ren_i),
          .raddr_in (MacroAddrW'(raddr_i)),
          .rdata_out(rdata_pad[m*MacroBits+:MacroBits]),
          .wclk     (clk_i),
          .wen_in   (wen_i),
          .waddr_in (MacroAddrW'(waddr_i)),
          .wdata_in (wdata_pad[m*MacroBits+:MacroBits]),
          .wmask_in (wmask_pad[m*MacroBits+:MacroBits])
      );
    end

    assign rdata_o = rdata_pad[Width-1:0];

  end else begin : g_flops
    logic [Width-1:0] read_word;
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (wen_i) begin
        mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

`ifndef SYNTHESIS
    // Same-address read and write is undefined, as in the macro
    assign read_word = (wen_i && (raddr_i == waddr_i)) ? 'x : mem_q[raddr_i];
`else
    assign read_word = mem_q[raddr_i];
`endif

    always_ff @(posedge clk_i) begin
      if (ren_i) begin
        rdata_q <= read_word;
      end
    end

    assign rdata_o = rdata_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // The wrapper has no reset. Checks skip the first edge, where the drivers
  // may not have seen their own reset yet.
  `MACL_ASSERT_CLK(NoReadDuringWrite_A, ##1 !(ren_i && wen_i && (raddr_i == waddr_i)), clk_i, 1'b1)
  `MACL_ASSERT_CLK(ReadAddrInRange_A, ##1 (ren_i -> (32'(raddr_i) < Depth)), clk_i, 1'b1)
  `MACL_ASSERT_CLK(WriteAddrInRange_A, ##1 (wen_i -> (32'(waddr_i) < Depth)), clk_i, 1'b1)

endmodule
