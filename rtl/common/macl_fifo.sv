// ============================================================================
// macl_fifo.sv
// First-word fall-through FIFO in flip-flops
// ============================================================================

`include "macl_assert.svh"

module macl_fifo #(
    parameter  int unsigned Width  = 1,
    parameter  int unsigned Depth  = 2,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [ Width-1:0] data_i,
    output logic              full_o,
    input  logic              pop_i,
    output logic [ Width-1:0] data_o,
    output logic              empty_o,
    output logic [LevelW-1:0] level_o
);

  `MACL_ASSERT_STATIC(DepthAtLeastOne_A, Depth >= 1)

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  logic [ Width-1:0] mem_q    [Depth];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [LevelW-1:0] level_q;
  logic              push;
  logic              pop;

  // Refused requests leave the state alone and trip the assertions below
  assign push = push_i && !full_o;
  assign pop  = pop_i && !empty_o;

  // --------------------------------------------------------------------------
  // Pointers and level
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        level_q <= level_q + 1'b1;
      end else if (pop && !push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  assign data_o  = mem_q[rd_ptr_q];
  assign full_o  = (level_q == FullLevel);
  assign empty_o = (level_q == '0);
  assign level_o = level_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifdef MACL_ASSERTIONS_ON
  logic [PtrW:0] ptr_wrap;
  logic [PtrW:0] ptr_distance;

  assign ptr_wrap = (wr_ptr_q < rd_ptr_q) ? (PtrW + 1)'(Depth) : '0;
  assign ptr_distance = {1'b0, wr_ptr_q} + ptr_wrap - {1'b0, rd_ptr_q};
`endif

  `MACL_ASSERT(NoPushWhenFull_A, push_i |-> !full_o)
  `MACL_ASSERT(NoPopWhenEmpty_A, pop_i |-> !empty_o)
  `MACL_ASSERT(LevelInRange_A, level_q <= FullLevel)
  `MACL_ASSERT(LevelMatchesPointers_A,
               full_o ? (wr_ptr_q == rd_ptr_q) : (ptr_distance == (PtrW + 1)'(level_q)))
  `MACL_ASSERT_KNOWN(PushKnown_A, push_i)
  `MACL_ASSERT_KNOWN(PopKnown_A, pop_i)

endmodule
