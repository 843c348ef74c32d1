// ============================================================================
// macl_top.sv
// Motala-ACL packet classifier top level
// ============================================================================

`include "macl_assert.svh"

module macl_top
  import macl_pkg::*;
#(
  parameter int unsigned RulesPerModule = macl_pkg::RULES_PER_MODULE,
  parameter int unsigned V4Strides      = macl_pkg::V4_STRIDES,
  parameter int unsigned V6Strides      = macl_pkg::V6_STRIDES,
  parameter int unsigned BubbleSpacing  = macl_pkg::BUBBLE_SPACING,
  parameter int unsigned QueueDepth     = macl_pkg::QUEUE_DEPTH
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // Key stream
  input  logic                  key_valid_i,
  output logic                  key_ready_o,
  input  logic [KEY_W-1:0]      key_data_i,
  input  logic                  key_type_i,
  input  logic                  key_inner_i,
  input  logic [TAG_W-1:0]      key_tag_i,

  // Result stream
  output logic                  res_valid_o,
  input  logic                  res_ready_i,
  output logic [TAG_W-1:0]      res_tag_o,
  output logic                  res_type_o,
  output logic                  res_inner_o,
  output logic                  res_hit_o,
  output logic [RULE_IDX_W-1:0] res_index_o,
  output logic [ACTION_W-1:0]   res_action_o,

  // AXI4-Lite slave
  input  logic                  s_axi_awvalid_i,
  output logic                  s_axi_awready_o,
  input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
  input  logic [2:0]            s_axi_awprot_i,
  input  logic                  s_axi_wvalid_i,
  output logic                  s_axi_wready_o,
  input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
  input  logic [3:0]            s_axi_wstrb_i,
  output logic                  s_axi_bvalid_o,
  input  logic                  s_axi_bready_i,
  output logic [1:0]            s_axi_bresp_o,
  input  logic                  s_axi_arvalid_i,
  output logic                  s_axi_arready_o,
  input  logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
  input  logic [2:0]            s_axi_arprot_i,
  output logic                  s_axi_rvalid_o,
  input  logic                  s_axi_rready_i,
  output logic [AXI_DATA_W-1:0] s_axi_rdata_o,
  output logic [1:0]            s_axi_rresp_o,

  // Interrupt
  output logic                  irq_o
);

  localparam int unsigned NumTables = V6Strides + MODULES_PER_BANK;

  `MACL_ASSERT_STATIC(ValidStrideCounts_A, V6Strides >= 2 * V4Strides && V6Strides <= V6_STRIDES)
  `MACL_ASSERT_STATIC(ValidRuleCount_A, RulesPerModule >= 2 && RulesPerModule <= RULES_PER_MODULE)

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  logic rst_n;

  macl_reset_sync u_reset_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // --------------------------------------------------------------------------
  // Internal nets
  // --------------------------------------------------------------------------
  // front end and checkers
  logic                               csr_intake_en;
  logic                               forced_bubble;
  logic [PORT_W-1:0]                  sport_k1;
  logic [PORT_W-1:0]                  dport_k1;
  logic [NUM_CHECKERS-1:0]            src_hit_k1;
  logic [NUM_CHECKERS-1:0]            dst_hit_k1;
  logic                               k2_valid;
  macl_mode_e                         k2_type;
  macl_strides_t                      k2_strides;
  macl_ctx_t                          ctx_k3;
  macl_ctx_t                          ctx_r1;
  macl_ctx_t                          ctx_p4;
  macl_word_t [NUM_BANKS-1:0][NumTables-1:0] tbl_addr_k3;
  logic [NUM_BANKS-1:0][NumTables-1:0] tbl_ren_k3;

  // tables and reduction
  logic [NUM_BANKS-1:0][NumTables-1:0][RulesPerModule-1:0] tbl_rdata_t1;
  logic [NUM_BANKS-1:0]               tap_valid_r2;
  logic [NUM_BANKS-1:0]               tap_bit_r2;
  logic [NUM_BANKS-1:0][MODULES_PER_BANK-1:0] mod_hit_p4;
  logic [NUM_BANKS-1:0][MODULES_PER_BANK-1:0][ROW_W-1:0] mod_row_p4;

  // update engine
  logic                               slot_req;
  logic                               init_done;
  logic                               chk_commit;
  macl_mode_e [NUM_BANKS-1:0]         bank_mode;
  macl_tbl_wr_t [NUM_BANKS-1:0]       tbl_wr_k3;
  macl_probe_t                        probe_k3;
  macl_probe_t                        probe_r1;
  macl_ovr_idx_t [QueueDepth-1:0]     ovr_mask_r1;
  logic [NUM_BANKS-1:0]               flush_r1;
  macl_ovr_idx_t                      ovr_cand_p4;
  macl_ovr_act_t [QueueDepth-1:0]     ovr_act_a1;
  macl_act_op_t                       act_op_g;
  logic                               act_rvalid_a2;
  macl_action_t                       act_rdata_a2;
  logic [QUEUE_W-1:0]                 queue_level;
  logic                               engine_busy;
  macl_rb_t                           readback;
  logic                               rb_release;

  // control
  logic                               cmd_valid;
  logic                               cmd_ready;
  macl_cmd_t                          cmd;
  macl_err_e                          cmd_resp;
  macl_bounds_wr_t                    bounds_wr;
  macl_bounds_t [1:0][NUM_CHECKERS-1:0] bounds_shadow;
  macl_bounds_t [1:0][NUM_CHECKERS-1:0] bounds_active;
  macl_action_t                       default_action;

  // result
  macl_result_t                       result;

  // The top reads only the valid bit at K3 and the bank fields at R1
  logic                               unused_ctx;

  assign unused_ctx = ^{ctx_k3, ctx_r1};

  // --------------------------------------------------------------------------
  // Key front end
  // --------------------------------------------------------------------------
  macl_key_frontend #(
    .V4Strides     (V4Strides),
    .V6Strides     (V6Strides),
    .BubbleSpacing (BubbleSpacing)
  ) u_frontend (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .key_valid_i     (key_valid_i),
    .key_ready_o     (key_ready_o),
    .key_i           (macl_key_t'(key_data_i)),
    .key_type_i      (macl_mode_e'(key_type_i)),
    .key_inner_i     (key_inner_i),
    .key_tag_i       (key_tag_i),
    .intake_en_i     (csr_intake_en),
    .init_done_i     (init_done),
    .res_valid_i     (res_valid_o),
    .res_ready_i     (res_ready_i),
    .slot_req_i      (slot_req),
    .forced_bubble_o (forced_bubble),
    .bank_mode_i     (bank_mode),
    .sport_k1_o      (sport_k1),
    .dport_k1_o      (dport_k1),
    .src_hit_k1_i    (src_hit_k1),
    .dst_hit_k1_i    (dst_hit_k1),
    .k2_valid_o      (k2_valid),
    .k2_type_o       (k2_type),
    .k2_strides_o    (k2_strides),
    .ctx_k3_o        (ctx_k3),
    .tbl_addr_k3_o   (tbl_addr_k3),
    .tbl_ren_k3_o    (tbl_ren_k3),
    .ctx_r1_o        (ctx_r1),
    .ctx_p4_o        (ctx_p4)
  );

  // --------------------------------------------------------------------------
  // Range checkers
  // --------------------------------------------------------------------------
  macl_range_bank u_range_bank (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .shadow_wr_i (bounds_wr),
    .commit_i    (chk_commit),
    .sport_i     (sport_k1),
    .dport_i     (dport_k1),
    .src_hit_o   (src_hit_k1),
    .dst_hit_o   (dst_hit_k1),
    .shadow_o    (bounds_shadow),
    .active_o    (bounds_active)
  );

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    macl_stride_bank #(
      .RulesPerModule (RulesPerModule),
      .V4Strides      (V4Strides),
      .V6Strides      (V6Strides),
      .BankId         (bank)
    ) u_stride_bank (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .addr_k3_i  (tbl_addr_k3[bank]),
      .ren_k3_i   (tbl_ren_k3[bank]),
      .probe_k3_i (probe_k3),
      .wr_k3_i    (tbl_wr_k3[bank]),
      .rdata_t1_o (tbl_rdata_t1[bank])
    );

    macl_match_reduce #(
      .RulesPerModule (RulesPerModule),
      .V4Strides      (V4Strides),
      .V6Strides      (V6Strides),
      .QueueDepth     (QueueDepth),
      .BankId         (bank)
    ) u_match_reduce (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .rdata_t1_i     (tbl_rdata_t1[bank]),
      .search_r1_i    (ctx_r1.search[bank]),
      .mode_r1_i      (ctx_r1.mode[bank]),
      .ovr_mask_r1_i  (ovr_mask_r1),
      .flush_r1_i     (flush_r1[bank]),
      .probe_r1_i     (probe_r1),
      .tap_valid_r2_o (tap_valid_r2[bank]),
      .tap_bit_r2_o   (tap_bit_r2[bank]),
      .hit_p4_o       (mod_hit_p4[bank]),
      .row_p4_o       (mod_row_p4[bank])
    );
  end

  // --------------------------------------------------------------------------
  // Global resolver and action fetch
  // --------------------------------------------------------------------------
  macl_resolver #(
    .RulesPerModule (RulesPerModule),
    .QueueDepth     (QueueDepth)
  ) u_resolver (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .ctx_p4_i         (ctx_p4),
    .hit_p4_i         (mod_hit_p4),
    .row_p4_i         (mod_row_p4),
    .ovr_cand_p4_i    (ovr_cand_p4),
    .act_op_g_i       (act_op_g),
    .ovr_act_a1_i     (ovr_act_a1),
    .default_action_i (default_action),
    .act_rvalid_a2_o  (act_rvalid_a2),
    .act_rdata_a2_o   (act_rdata_a2),
    .res_valid_o      (res_valid_o),
    .res_ready_i      (res_ready_i),
    .res_o            (result)
  );

  assign res_tag_o    = result.tag;
  assign res_type_o   = result.ktype;
  assign res_inner_o  = result.inner;
  assign res_hit_o    = result.hit;
  assign res_index_o  = result.index;
  assign res_action_o = result.action;

  // --------------------------------------------------------------------------
  // Rule update engine
  // --------------------------------------------------------------------------
  macl_update_engine #(
    .RulesPerModule (RulesPerModule),
    .V4Strides      (V4Strides),
    .V6Strides      (V6Strides),
    .QueueDepth     (QueueDepth)
  ) u_update_engine (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cmd_valid_i     (cmd_valid),
    .cmd_i           (cmd),
    .cmd_ready_o     (cmd_ready),
    .cmd_resp_o      (cmd_resp),
    .chk_commit_o    (chk_commit),
    .bank_mode_o     (bank_mode),
    .init_done_o     (init_done),
    .slot_req_o      (slot_req),
    .k2_valid_i      (k2_valid),
    .k2_type_i       (k2_type),
    .k2_strides_i    (k2_strides),
    .tbl_wr_k3_o     (tbl_wr_k3),
    .probe_k3_o      (probe_k3),
    .probe_r1_o      (probe_r1),
    .tap_valid_r2_i  (tap_valid_r2),
    .tap_bit_r2_i    (tap_bit_r2),
    .ovr_mask_r1_o   (ovr_mask_r1),
    .flush_r1_o      (flush_r1),
    .ovr_cand_p4_o   (ovr_cand_p4),
    .ovr_act_a1_o    (ovr_act_a1),
    .act_op_g_o      (act_op_g),
    .act_rvalid_a2_i (act_rvalid_a2),
    .act_rdata_a2_i  (act_rdata_a2),
    .rb_release_i    (rb_release),
    .rb_o            (readback),
    .queue_level_o   (queue_level),
    .busy_o          (engine_busy)
  );

  // --------------------------------------------------------------------------
  // Control and status
  // --------------------------------------------------------------------------
  macl_csr #(
    .RulesPerModule (RulesPerModule),
    .V4Strides      (V4Strides),
    .V6Strides      (V6Strides),
    .BubbleSpacing  (BubbleSpacing),
    .QueueDepth     (QueueDepth)
  ) u_csr (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .s_axi_awvalid_i  (s_axi_awvalid_i),
    .s_axi_awready_o  (s_axi_awready_o),
    .s_axi_awaddr_i   (s_axi_awaddr_i),
    .s_axi_awprot_i   (s_axi_awprot_i),
    .s_axi_wvalid_i   (s_axi_wvalid_i),
    .s_axi_wready_o   (s_axi_wready_o),
    .s_axi_wdata_i    (s_axi_wdata_i),
    .s_axi_wstrb_i    (s_axi_wstrb_i),
    .s_axi_bvalid_o   (s_axi_bvalid_o),
    .s_axi_bready_i   (s_axi_bready_i),
    .s_axi_bresp_o    (s_axi_bresp_o),
    .s_axi_arvalid_i  (s_axi_arvalid_i),
    .s_axi_arready_o  (s_axi_arready_o),
    .s_axi_araddr_i   (s_axi_araddr_i),
    .s_axi_arprot_i   (s_axi_arprot_i),
    .s_axi_rvalid_o   (s_axi_rvalid_o),
    .s_axi_rready_i   (s_axi_rready_i),
    .s_axi_rdata_o    (s_axi_rdata_o),
    .s_axi_rresp_o    (s_axi_rresp_o),
    .cmd_valid_o      (cmd_valid),
    .cmd_o            (cmd),
    .cmd_ready_i      (cmd_ready),
    .cmd_resp_i       (cmd_resp),
    .bounds_wr_o      (bounds_wr),
    .bounds_shadow_i  (bounds_shadow),
    .bounds_active_i  (bounds_active),
    .rb_i             (readback),
    .rb_release_o     (rb_release),
    .queue_level_i    (queue_level),
    .busy_i           (engine_busy),
    .bank_mode_i      (bank_mode),
    .init_done_i      (init_done),
    .default_action_o (default_action),
    .intake_en_o      (csr_intake_en),
    .irq_o            (irq_o)
  );

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  `MACL_ASSERT_KNOWN(KeyReadyKnown_A, key_ready_o)
  `MACL_ASSERT_KNOWN(ResValidKnown_A, res_valid_o)
  `MACL_ASSERT_HANDSHAKE(ResStream_A, res_valid_o, res_ready_i, result)
  `MACL_ASSERT(BubbleSpacing_A, forced_bubble |=> !forced_bubble [* BubbleSpacing - 1])

  // A lookup and a table write never share a slot
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_slot_check
    `MACL_ASSERT(WriteInBubble_A, tbl_wr_k3[bank].valid |-> !ctx_k3.valid)
  end
  `MACL_ASSERT(ProbeInBubble_A, probe_k3.valid |-> !ctx_k3.valid)

endmodule
