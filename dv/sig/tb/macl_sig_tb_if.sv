// ============================================================================
// macl_sig_tb_if.sv
// Testbench signal bundle around macl_sig_top
// ============================================================================

interface macl_sig_tb_if
  import macl_sig_pkg::*;
(
    input logic clk_i
);

  // Edge counter, incremented on every rising edge and never reset
  longint unsigned                       cycle;

  logic                                  rst_ni;

  // payload stream
  logic                                  pay_valid_i;
  logic                                  pay_ready_o;
  logic            [BEAT_BYTES-1:0][7:0] pay_data_i;
  logic            [BEAT_BYTES-1:0]      pay_keep_i;
  logic                                  pay_last_i;
  logic            [     TAG_W-1:0]      pay_tag_i;

  // event stream
  logic                                  evt_valid_o;
  logic                                  evt_ready_i;
  macl_sig_event_t                       evt_o;

  // AXI4-Lite
  logic                                  s_axi_awvalid_i;
  logic                                  s_axi_awready_o;
  logic            [AXI_ADDR_W-1:0]      s_axi_awaddr_i;
  logic            [           2:0]      s_axi_awprot_i;
  logic                                  s_axi_wvalid_i;
  logic                                  s_axi_wready_o;
  logic            [AXI_DATA_W-1:0]      s_axi_wdata_i;
  logic            [           3:0]      s_axi_wstrb_i;
  logic                                  s_axi_bvalid_o;
  logic                                  s_axi_bready_i;
  logic            [           1:0]      s_axi_bresp_o;
  logic                                  s_axi_arvalid_i;
  logic                                  s_axi_arready_o;
  logic            [AXI_ADDR_W-1:0]      s_axi_araddr_i;
  logic            [           2:0]      s_axi_arprot_i;
  logic                                  s_axi_rvalid_o;
  logic                                  s_axi_rready_i;
  logic            [AXI_DATA_W-1:0]      s_axi_rdata_o;
  logic            [           1:0]      s_axi_rresp_o;

  logic                                  irq_o;

endinterface
