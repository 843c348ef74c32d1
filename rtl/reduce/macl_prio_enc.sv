// ============================================================================
// macl_prio_enc.sv
// Pipelined degree-4 priority encoder, lowest bit wins
// ============================================================================

`include "macl_assert.svh"

module macl_prio_enc #(
    parameter int unsigned Width  = 1024,
    parameter int unsigned Stages = 4
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [        Width-1:0] bits_i,
    output logic                     hit_o,
    output logic [$clog2(Width)-1:0] index_o
);

  // --------------------------------------------------------------------------
  // Tree shape
  // --------------------------------------------------------------------------
  // The leaf level is 2:1 when log2(Width) is odd, every other level is 4:1.
  // Stages that carry two levels come first, because the leaf level has no
  // index mux. Stages left over after the root are plain registers.
  localparam int unsigned IndexW = $clog2(Width);
  localparam int unsigned NumLevels = (IndexW + 1) / 2;
  localparam int unsigned LeafBits = IndexW - 2 * (NumLevels - 1);
  localparam int unsigned Doubled = (NumLevels > Stages) ? NumLevels - Stages : 0;
  localparam int unsigned UsedStages = NumLevels - Doubled;
  localparam int unsigned PadStages = Stages - UsedStages;

  `MACL_ASSERT_STATIC(WidthPowerOfTwo_A, Width >= 2 && (1 << IndexW) == Width)
  `MACL_ASSERT_STATIC(StagesInRange_A, Stages >= 1 && NumLevels <= 2 * Stages)

  // Position of the lowest set bit of a group, 0 when none is set
  function automatic logic [1:0] first_set(input logic [3:0] group);
    casez (group)
      4'b???1: first_set = 2'd0;
      4'b??10: first_set = 2'd1;
      4'b?100: first_set = 2'd2;
      4'b1000: first_set = 2'd3;
      default: first_set = 2'd0;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Levels
  // --------------------------------------------------------------------------
  for (genvar level = 0; level < NumLevels; level++) begin : g_level
    localparam int unsigned SelW = (level == 0) ? LeafBits : 2;
    localparam int unsigned Radix = 1 << SelW;
    localparam int unsigned OutW = LeafBits + 2 * level;
    localparam int unsigned Nodes = Width >> OutW;
    localparam bit Staged = (level >= 2 * Doubled) || (level % 2 == 1);

    logic [Nodes*Radix-1:0]           in_hit;
    logic [      Nodes-1:0]           hit_d;
    logic [      Nodes-1:0][OutW-1:0] index_d;
    logic [      Nodes-1:0]           hit;
    logic [      Nodes-1:0][OutW-1:0] index;

    // node select and hit
    logic [      Nodes-1:0][SelW-1:0] select;

    always_comb begin
      for (int node = 0; node < Nodes; node++) begin
        hit_d[node]  = |in_hit[node*Radix+:Radix];
        select[node] = SelW'(first_set(4'(in_hit[node*Radix+:Radix])));
      end
    end

    if (level == 0) begin : g_leaf
      assign in_hit  = bits_i;
      assign index_d = select;
    end else begin : g_inner
      localparam int unsigned InW = OutW - SelW;

      logic [Nodes*Radix-1:0][InW-1:0] in_index;

      assign in_hit   = g_level[level-1].hit;
      assign in_index = g_level[level-1].index;

      // A child without a hit carries index 0, so a miss resolves to 0
      always_comb begin
        for (int node = 0; node < Nodes; node++) begin
          index_d[node] = {select[node], in_index[node*Radix+int'(select[node])]};
        end
      end
    end

    // stage register
    if (Staged) begin : g_reg
      logic [Nodes-1:0]           hit_q;
      logic [Nodes-1:0][OutW-1:0] index_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hit_q <= '0;
        end else begin
          hit_q <= hit_d;
        end
      end

      always_ff @(posedge clk_i) begin
        index_q <= index_d;
      end

      assign hit   = hit_q;
      assign index = index_q;
    end else begin : g_comb
      assign hit   = hit_d;
      assign index = index_d;
    end
  end

  // --------------------------------------------------------------------------
  // Padding stages
  // --------------------------------------------------------------------------
  logic              root_hit;
  logic [IndexW-1:0] root_index;

  assign root_hit   = g_level[NumLevels-1].hit[0];
  assign root_index = g_level[NumLevels-1].index[0];

  if (PadStages == 0) begin : g_no_pad
    assign hit_o   = root_hit;
    assign index_o = root_index;
  end else begin : g_pad
    logic [PadStages-1:0]             hit_q;
    logic [PadStages-1:0][IndexW-1:0] index_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hit_q <= '0;
      end else begin
        hit_q[0] <= root_hit;
        for (int stage = 1; stage < PadStages; stage++) begin
          hit_q[stage] <= hit_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      index_q[0] <= root_index;
      for (int stage = 1; stage < PadStages; stage++) begin
        index_q[stage] <= index_q[stage-1];
      end
    end

    assign hit_o   = hit_q[PadStages-1];
    assign index_o = index_q[PadStages-1];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT_KNOWN(HitKnown_A, hit_o)
  `MACL_ASSERT(HitAfterBits_A, |bits_i |-> ##Stages hit_o)
  `MACL_ASSERT(MissAfterNoBits_A, !(|bits_i) |-> ##Stages !hit_o)

endmodule
