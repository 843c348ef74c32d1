// ============================================================================
// macl_top_fv.sv
// Block under proof for the order and progress harnesses
// ============================================================================

module macl_top_fv
  import macl_pkg::*;
  import macl_fv_pkg::*;
#(
    parameter int unsigned RulesPerModule = 2,
    parameter int unsigned V4Strides      = 3,
    parameter int unsigned V6Strides      = 6,
    parameter int unsigned BubbleSpacing  = 4,
    parameter int unsigned QueueDepth     = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  macl_fv_drive_t   drive_i,
    output macl_fv_observe_t observe_o
);

  macl_top #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides),
      .BubbleSpacing (BubbleSpacing),
      .QueueDepth    (QueueDepth)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .key_valid_i    (drive_i.key_valid),
      .key_ready_o    (observe_o.key_ready),
      .key_data_i     (drive_i.key_data),
      .key_type_i     (drive_i.key_type),
      .key_inner_i    (drive_i.key_inner),
      .key_tag_i      (drive_i.key_tag),
      .res_valid_o    (observe_o.res_valid),
      .res_ready_i    (drive_i.res_ready),
      .res_tag_o      (observe_o.res_tag),
      .res_type_o     (observe_o.res_type),
      .res_inner_o    (observe_o.res_inner),
      .res_hit_o      (observe_o.res_hit),
      .res_index_o    (observe_o.res_index),
      .res_action_o   (observe_o.res_action),
      .s_axi_awvalid_i(drive_i.awvalid),
      .s_axi_awready_o(observe_o.awready),
      .s_axi_awaddr_i (drive_i.awaddr),
      .s_axi_awprot_i (drive_i.awprot),
      .s_axi_wvalid_i (drive_i.wvalid),
      .s_axi_wready_o (observe_o.wready),
      .s_axi_wdata_i  (drive_i.wdata),
      .s_axi_wstrb_i  (drive_i.wstrb),
      .s_axi_bvalid_o (observe_o.bvalid),
      .s_axi_bready_i (drive_i.bready),
      .s_axi_bresp_o  (observe_o.bresp),
      .s_axi_arvalid_i(drive_i.arvalid),
      .s_axi_arready_o(observe_o.arready),
      .s_axi_araddr_i (drive_i.araddr),
      .s_axi_arprot_i (drive_i.arprot),
      .s_axi_rvalid_o (observe_o.rvalid),
      .s_axi_rready_i (drive_i.rready),
      .s_axi_rdata_o  (observe_o.rdata),
      .s_axi_rresp_o  (observe_o.rresp),
      .irq_o          (observe_o.irq)
  );

  // Reset in the first cycle, free afterwards. Only the proof relies on an
  // initial value.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

endmodule
