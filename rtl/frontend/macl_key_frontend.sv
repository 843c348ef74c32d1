// ============================================================================
// macl_key_frontend.sv
// Key intake, credits, forced bubbles and table addressing
// ============================================================================

`include "macl_assert.svh"

module macl_key_frontend
  import macl_pkg::*;
#(
    parameter  int unsigned V4Strides     = macl_pkg::V4_STRIDES,
    parameter  int unsigned V6Strides     = macl_pkg::V6_STRIDES,
    parameter  int unsigned BubbleSpacing = macl_pkg::BUBBLE_SPACING,
    localparam int unsigned NumTables     = V6Strides + MODULES_PER_BANK
) (
    input logic clk_i,
    input logic rst_ni,

    // Key stream
    input  logic                   key_valid_i,
    output logic                   key_ready_o,
    input  macl_key_t              key_i,
    input  macl_mode_e             key_type_i,
    input  logic                   key_inner_i,
    input  logic       [TAG_W-1:0] key_tag_i,

    // Intake control
    input  logic                       intake_en_i,
    input  logic                       init_done_i,
    input  logic                       res_valid_i,
    input  logic                       res_ready_i,
    input  logic                       slot_req_i,
    output logic                       forced_bubble_o,
    input  macl_mode_e [NUM_BANKS-1:0] bank_mode_i,

    // Range checkers at K1
    output logic [      PORT_W-1:0] sport_k1_o,
    output logic [      PORT_W-1:0] dport_k1_o,
    input  logic [NUM_CHECKERS-1:0] src_hit_k1_i,
    input  logic [NUM_CHECKERS-1:0] dst_hit_k1_i,

    // Lookup at K2
    output logic          k2_valid_o,
    output macl_mode_e    k2_type_o,
    output macl_strides_t k2_strides_o,

    // Lookup and table reads at K3
    output macl_ctx_t                                 ctx_k3_o,
    output macl_word_t [NUM_BANKS-1:0][NumTables-1:0] tbl_addr_k3_o,
    output logic       [NUM_BANKS-1:0][NumTables-1:0] tbl_ren_k3_o,

    // Lookup context at R1 and P4
    output macl_ctx_t ctx_r1_o,
    output macl_ctx_t ctx_p4_o
);

  `MACL_ASSERT_STATIC(StrideCounts_A,
                      V4Strides >= 1 && V6Strides >= 2 * V4Strides && V6Strides <= V6_STRIDES)
  `MACL_ASSERT_STATIC(BubbleSpacingAtLeastTwo_A, BubbleSpacing >= 2)

  localparam int unsigned Credits = RESULT_DEPTH;
  localparam int unsigned CreditW = $clog2(Credits + 1);
  localparam int unsigned SpacingW = $clog2(BubbleSpacing);
  localparam int unsigned V4Bits = STRIDE_W * V4Strides;
  localparam int unsigned V6Bits = STRIDE_W * V6Strides;
  localparam int unsigned ValidTable = V6Strides;
  localparam macl_strides_t V4Keep = macl_strides_t'({V4Bits{1'b1}});
  localparam macl_strides_t V6Keep = macl_strides_t'({V6Bits{1'b1}});

  // ==========================================================================
  // Intake
  // ==========================================================================
  logic [ CreditW-1:0] credits_q;
  logic [SpacingW-1:0] spacing_q;
  logic                intake_open;
  logic                forced_bubble;
  logic                accept;
  logic                res_pop;

  // Ready is built from registers and the intake enables only, never from
  // the valid or result handshakes.
  assign intake_open     = intake_en_i && init_done_i && (credits_q != '0);
  assign forced_bubble   = intake_open && slot_req_i && (spacing_q == '0);
  assign key_ready_o     = intake_open && !forced_bubble;
  assign forced_bubble_o = forced_bubble;
  assign accept          = key_valid_i && key_ready_o;
  assign res_pop         = res_valid_i && res_ready_i;

  // Credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CreditW'(Credits);
    end else if (accept && !res_pop) begin
      credits_q <= credits_q - 1'b1;
    end else if (res_pop && !accept) begin
      credits_q <= credits_q + 1'b1;
    end
  end

  // Bubble spacing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= '0;
    end else if (forced_bubble) begin
      spacing_q <= SpacingW'(BubbleSpacing - 1);
    end else if (spacing_q != '0) begin
      spacing_q <= spacing_q - 1'b1;
    end
  end

  // ==========================================================================
  // Intake register and K1
  // ==========================================================================
  // The handshake edge loads the intake register and K1 follows one edge
  // later, as the stage map counts edges after the handshake.
  logic                     k0_valid_q;
  macl_mode_e               k0_type_q;
  logic                     k0_inner_q;
  logic       [  TAG_W-1:0] k0_tag_q;
  logic       [ ADDR_W-1:0] k0_src_q;
  logic       [ ADDR_W-1:0] k0_dst_q;
  logic       [ PORT_W-1:0] k0_sport_q;
  logic       [ PORT_W-1:0] k0_dport_q;
  logic       [PROTO_W-1:0] k0_proto_q;
  logic                     k1_valid_q;
  macl_mode_e               k1_type_q;
  logic                     k1_inner_q;
  logic       [  TAG_W-1:0] k1_tag_q;
  logic       [ ADDR_W-1:0] k1_src_q;
  logic       [ ADDR_W-1:0] k1_dst_q;
  logic       [ PORT_W-1:0] k1_sport_q;
  logic       [ PORT_W-1:0] k1_dport_q;
  logic       [PROTO_W-1:0] k1_proto_q;
  logic                     unused_key_bits;

  assign unused_key_bits = ^key_i.unused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k0_valid_q <= 1'b0;
      k1_valid_q <= 1'b0;
    end else begin
      k0_valid_q <= accept;
      k1_valid_q <= k0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      k0_type_q  <= key_type_i;
      k0_inner_q <= key_inner_i;
      k0_tag_q   <= key_tag_i;
      k0_src_q   <= key_i.src;
      k0_dst_q   <= key_i.dst;
      k0_sport_q <= key_i.sport;
      k0_dport_q <= key_i.dport;
      k0_proto_q <= key_i.proto;
    end
  end

  always_ff @(posedge clk_i) begin
    if (k0_valid_q) begin
      k1_type_q  <= k0_type_q;
      k1_inner_q <= k0_inner_q;
      k1_tag_q   <= k0_tag_q;
      k1_src_q   <= k0_src_q;
      k1_dst_q   <= k0_dst_q;
      k1_sport_q <= k0_sport_q;
      k1_dport_q <= k0_dport_q;
      k1_proto_q <= k0_proto_q;
    end
  end

  assign sport_k1_o = k1_sport_q;
  assign dport_k1_o = k1_dport_q;

  // ==========================================================================
  // K2: checker hits registered, stride vector
  // ==========================================================================
  logic                             k2_valid_q;
  macl_mode_e                       k2_type_q;
  logic                             k2_inner_q;
  logic          [       TAG_W-1:0] k2_tag_q;
  logic          [      ADDR_W-1:0] k2_src_q;
  logic          [      ADDR_W-1:0] k2_dst_q;
  logic          [      PORT_W-1:0] k2_sport_q;
  logic          [      PORT_W-1:0] k2_dport_q;
  logic          [     PROTO_W-1:0] k2_proto_q;
  logic          [NUM_CHECKERS-1:0] k2_src_hit_q;
  logic          [NUM_CHECKERS-1:0] k2_dst_hit_q;
  macl_strides_t                    v4_vector;
  macl_strides_t                    v6_vector;
  macl_strides_t                    k2_strides;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k2_valid_q <= 1'b0;
    end else begin
      k2_valid_q <= k1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (k1_valid_q) begin
      k2_type_q    <= k1_type_q;
      k2_inner_q   <= k1_inner_q;
      k2_tag_q     <= k1_tag_q;
      k2_src_q     <= k1_src_q;
      k2_dst_q     <= k1_dst_q;
      k2_sport_q   <= k1_sport_q;
      k2_dport_q   <= k1_dport_q;
      k2_proto_q   <= k1_proto_q;
      k2_src_hit_q <= src_hit_k1_i;
      k2_dst_hit_q <= dst_hit_k1_i;
    end
  end

  // Field order of the stride vector, source address at stride 0. A reduced
  // build keeps only its own strides and clears the rest.
  assign v6_vector = {
    k2_dst_hit_q, k2_src_hit_q, k2_proto_q, k2_dport_q, k2_sport_q, k2_dst_q, k2_src_q
  };
  assign v4_vector = macl_strides_t'({
    k2_dst_hit_q,
    k2_src_hit_q,
    k2_proto_q,
    k2_dport_q,
    k2_sport_q,
    k2_dst_q[V4_ADDR_W-1:0],
    k2_src_q[V4_ADDR_W-1:0]
  });

  assign k2_strides = (k2_type_q == MODE_IPV6) ? (v6_vector & V6Keep) : (v4_vector & V4Keep);

  assign k2_valid_o = k2_valid_q;
  assign k2_type_o = k2_type_q;
  assign k2_strides_o = k2_strides;

  // ==========================================================================
  // K3: context, table addresses and read enables
  // ==========================================================================
  macl_ctx_t                                 ctx_d;
  macl_ctx_t                                 ctx_q;
  macl_word_t [V6Strides-1:0]                word_d;
  macl_word_t [V6Strides-1:0]                word_q;
  logic       [NUM_BANKS-1:0][NumTables-1:0] ren_d;
  logic       [NUM_BANKS-1:0][NumTables-1:0] ren_q;

  always_comb begin
    ctx_d       = '0;
    ctx_d.valid = k2_valid_q;
    ctx_d.tag   = k2_tag_q;
    ctx_d.ktype = k2_type_q;
    ctx_d.inner = k2_inner_q;
    for (int b = 0; b < NUM_BANKS; b++) begin
      ctx_d.search[b] = k2_valid_q && (k2_type_q == bank_mode_i[b]);
      ctx_d.mode[b]   = bank_mode_i[b];
    end
  end

  // A searched bank has the mode of the key, so the key type can pick the
  // stride of the second IPv4 module and both banks share one address set.
  always_comb begin
    for (int t = 0; t < V6Strides; t++) begin
      if (t >= V4Strides && t < 2 * V4Strides && k2_type_q == MODE_IPV4) begin
        word_d[t] = WORD_W'(k2_strides[(t-V4Strides)*STRIDE_W+:STRIDE_W]);
      end else begin
        word_d[t] = WORD_W'(k2_strides[t*STRIDE_W+:STRIDE_W]);
      end
    end
  end

  // Tables read by each mode
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int t = 0; t < NumTables; t++) begin
        if (bank_mode_i[b] == MODE_IPV6) begin
          ren_d[b][t] = ctx_d.search[b] && (t <= ValidTable);
        end else begin
          ren_d[b][t] = ctx_d.search[b] && (t < 2 * V4Strides || t >= ValidTable);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
      ren_q <= '0;
    end else begin
      ctx_q <= ctx_d;
      ren_q <= ren_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (k2_valid_q) begin
      word_q <= word_d;
    end
  end

  // Valid tables read word 0
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int t = 0; t < NumTables; t++) begin
        tbl_addr_k3_o[b][t] = (t < V6Strides) ? word_q[t] : '0;
      end
    end
  end

  assign ctx_k3_o     = ctx_q;
  assign tbl_ren_k3_o = ren_q;

  // ==========================================================================
  // Context delay to R1 and P4
  // ==========================================================================
  macl_ctx_t ctx_r1;

  macl_delay #(
    .Width ($bits(macl_ctx_t)),
    .Depth (STAGE_R1 - STAGE_K3)
  ) u_ctx_delay_r1 (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .d_i    (ctx_q),
    .q_o    (ctx_r1)
  );

  macl_delay #(
    .Width ($bits(macl_ctx_t)),
    .Depth (STAGE_P4 - STAGE_R1)
  ) u_ctx_delay_p4 (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .d_i    (ctx_r1),
    .q_o    (ctx_p4_o)
  );

  assign ctx_r1_o = ctx_r1;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef MACL_ASSERTIONS_ON
  logic [CreditW-1:0] in_flight;

  assign in_flight = CreditW'(k0_valid_q) + CreditW'(k1_valid_q) + CreditW'(k2_valid_q)
                   + CreditW'(ctx_q.valid);
`endif

  `MACL_ASSERT_KNOWN(KeyReadyKnown_A, key_ready_o)
  `MACL_ASSERT_KNOWN(ContextValidKnown_A, ctx_q.valid)
  `MACL_ASSERT(BubbleSpacing_A, forced_bubble |=> !forced_bubble [* BubbleSpacing - 1])
  `MACL_ASSERT(CreditsInRange_A, credits_q <= CreditW'(Credits))
  `MACL_ASSERT(PopWithKeyOutstanding_A, res_pop |-> credits_q != CreditW'(Credits))
  `MACL_ASSERT(InFlightHoldCredits_A, in_flight <= CreditW'(Credits) - credits_q)
  `MACL_ASSERT(SearchNeedsLookup_A, (ctx_q.search != '0) |-> ctx_q.valid)

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    `MACL_ASSERT(ReadOnlySearched_A, (ren_q[b] != '0) |-> ctx_q.search[b])
  end

  `MACL_COVER(ForcedBubble_C, forced_bubble && key_valid_i)
  `MACL_COVER(CreditsExhausted_C, intake_en_i && init_done_i && credits_q == '0)

endmodule
