// ============================================================================
// macl_sig_csr_bind.sv
// Register block checker bound into macl_sig_csr
// ============================================================================

bind macl_sig_csr macl_sig_csr_sva #(
    .Class0Capacity(Class0Capacity),
    .Class1Capacity(Class1Capacity),
    .Class2Capacity(Class2Capacity)
) u_csr_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .awvalid_i    (s_axi_awvalid_i),
    .awready_i    (s_axi_awready_o),
    .awaddr_i     (s_axi_awaddr_i),
    .awprot_i     (s_axi_awprot_i),
    .wvalid_i     (s_axi_wvalid_i),
    .wready_i     (s_axi_wready_o),
    .wdata_i      (s_axi_wdata_i),
    .wstrb_i      (s_axi_wstrb_i),
    .bvalid_i     (s_axi_bvalid_o),
    .bready_i     (s_axi_bready_i),
    .bresp_i      (s_axi_bresp_o),
    .arvalid_i    (s_axi_arvalid_i),
    .arready_i    (s_axi_arready_o),
    .araddr_i     (s_axi_araddr_i),
    .arprot_i     (s_axi_arprot_i),
    .rvalid_i     (s_axi_rvalid_o),
    .rready_i     (s_axi_rready_i),
    .rdata_i      (s_axi_rdata_o),
    .rresp_i      (s_axi_rresp_o),
    .enable_i     (enable_o),
    .stopped_i    (stopped_i),
    .cfg_i        (cfg_o),
    .table_req_i  (table_req_o),
    .pilot_done_i (pilot_done_i),
    .pilot_rdata_i(pilot_rdata_i),
    .entry_done_i (entry_done_i),
    .entry_rdata_i(entry_rdata_i),
    .stat_i       (stat_i),
    .irq_i        (irq_o)
);
