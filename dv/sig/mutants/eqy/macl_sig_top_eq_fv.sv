// ============================================================================
// macl_sig_top_eq_fv.sv
// Matcher top with reset taken in the first cycle
// ============================================================================

module macl_sig_top_eq_fv
  import macl_sig_pkg::*;
#(
    parameter int unsigned BeatBytes      = 2,
    parameter int unsigned Class0Capacity = 8,
    parameter int unsigned Class1Capacity = 16,
    parameter int unsigned Class2Capacity = 8,
    parameter int unsigned RecordDepth    = macl_sig_pkg::RECORD_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    // Payload stream
    input  logic                      pay_valid_i,
    output logic                      pay_ready_o,
    input  logic [BeatBytes-1:0][7:0] pay_data_i,
    input  logic [BeatBytes-1:0]      pay_keep_i,
    input  logic                      pay_last_i,
    input  logic [    TAG_W-1:0]      pay_tag_i,

    // Event stream
    output logic            evt_valid_o,
    input  logic            evt_ready_i,
    output macl_sig_event_t evt_o,

    // AXI4-Lite slave
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [           2:0] s_axi_awprot_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [           3:0] s_axi_wstrb_i,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [           1:0] s_axi_bresp_o,
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [           2:0] s_axi_arprot_i,
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [           1:0] s_axi_rresp_o,

    // Interrupt
    output logic irq_o
);

  macl_sig_top #(
      .BeatBytes     (BeatBytes),
      .Class0Capacity(Class0Capacity),
      .Class1Capacity(Class1Capacity),
      .Class2Capacity(Class2Capacity),
      .RecordDepth   (RecordDepth)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pay_valid_i    (pay_valid_i),
      .pay_ready_o    (pay_ready_o),
      .pay_data_i     (pay_data_i),
      .pay_keep_i     (pay_keep_i),
      .pay_last_i     (pay_last_i),
      .pay_tag_i      (pay_tag_i),
      .evt_valid_o    (evt_valid_o),
      .evt_ready_i    (evt_ready_i),
      .evt_o          (evt_o),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awprot_i (s_axi_awprot_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arprot_i (s_axi_arprot_i),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .irq_o          (irq_o)
  );

  // Reset in the first cycle, free afterwards. Only the proof relies on an
  // initial value.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

endmodule
