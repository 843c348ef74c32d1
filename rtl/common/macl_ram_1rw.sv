// ============================================================================
// macl_ram_1rw.sv
// Single-port RAM, whole-word write
// ============================================================================

`include "macl_assert.svh"

module macl_ram_1rw #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  `MACL_ASSERT_STATIC(DepthAtLeastTwo_A, Depth >= 2)

  // --------------------------------------------------------------------------
  // Implementation choice
  // --------------------------------------------------------------------------
  // The flow refuses memories above MaxFlopBits, so larger arrays go to
  // fakeram7_2048x39 macros in synthesis and in macro-model simulation.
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
    localparam int unsigned MacroWords = 2048;
    localparam int unsigned MacroBits = 39;
    localparam int unsigned MacroAddrW = $clog2(MacroWords);
    localparam int unsigned NumRows = (Depth + MacroWords - 1) / MacroWords;
    localparam int unsigned NumCols = (Width + MacroBits - 1) / MacroBits;
    localparam int unsigned PadW = NumCols * MacroBits;
    localparam int unsigned SelW = (NumRows > 1) ? $clog2(NumRows) : 1;

    `MACL_ASSERT_STATIC(DepthFitsMacros_A, (Depth % MacroWords == 0) || (NumRows == 1))

    logic [NumRows-1:0][PadW-1:0] rdata_row;
    logic [PadW-1:0] wdata_pad;
    logic [SelW-1:0] sel;
    logic [SelW-1:0] sel_q;
    logic [MacroAddrW-1:0] macro_addr;

    // A memory shallower than one macro leaves the upper macro words unused
    assign macro_addr = MacroAddrW'(addr_i);

    // Unused data bits of the last column are written as zero
    assign wdata_pad  = PadW'(wdata_i);

    if (NumRows > 1) begin : g_sel
      assign sel = addr_i[AddrW-1:MacroAddrW];
    end else begin : g_one
      assign sel = '0;
    end

    // Read mux select, registered with the macro read
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        sel_q <= sel;
      end
    end

    // Rows share the address, columns of a row share the enables
    for (genvar m = 0; m < NumRows; m++) begin : g_row
      for (genvar k = 0; k < NumCols; k++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && (sel == SelW'(m))),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[k*MacroBits+:MacroBits]),
            .rd_out (rdata_row[m][k*MacroBits+:MacroBits])
        );
      end
    end

    assign rdata_o = rdata_row[sel_q][Width-1:0];

  end else begin : g_flops
    logic [Width-1:0] read_word;
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

`ifndef SYNTHESIS
    // Read data after a write is undefined, as in the macro
    assign read_word = we_i ? 'x : mem_q[addr_i];
`else
    assign read_word = mem_q[addr_i];
`endif

    always_ff @(posedge clk_i) begin
      if (en_i) begin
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
  `MACL_ASSERT_CLK(AddrInRange_A, ##1 (en_i -> (32'(addr_i) < Depth)), clk_i, 1'b1)

endmodule
