// ============================================================================
// macl_tb_if.sv
// Testbench signal bundle around macl_top
// ============================================================================

interface macl_tb_if
  import macl_pkg::*;
(
    input logic clk_i
);

  // Edge counter, incremented on every rising edge and never reset
  longint unsigned                  cycle;

  logic                             rst_ni;

  // key stream
  logic                             key_valid_i;
  logic                             key_ready_o;
  logic            [     KEY_W-1:0] key_data_i;
  logic                             key_type_i;
  logic                             key_inner_i;
  logic            [     TAG_W-1:0] key_tag_i;

  // result stream
  logic                             res_valid_o;
  logic                             res_ready_i;
  logic            [     TAG_W-1:0] res_tag_o;
  logic                             res_type_o;
  logic                             res_inner_o;
  logic                             res_hit_o;
  logic            [RULE_IDX_W-1:0] res_index_o;
  logic            [  ACTION_W-1:0] res_action_o;

  // AXI4-Lite
  logic                             s_axi_awvalid_i;
  logic                             s_axi_awready_o;
  logic            [AXI_ADDR_W-1:0] s_axi_awaddr_i;
  logic            [           2:0] s_axi_awprot_i;
  logic                             s_axi_wvalid_i;
  logic                             s_axi_wready_o;
  logic            [AXI_DATA_W-1:0] s_axi_wdata_i;
  logic            [           3:0] s_axi_wstrb_i;
  logic                             s_axi_bvalid_o;
  logic                             s_axi_bready_i;
  logic            [           1:0] s_axi_bresp_o;
  logic                             s_axi_arvalid_i;
  logic                             s_axi_arready_o;
  logic            [AXI_ADDR_W-1:0] s_axi_araddr_i;
  logic            [           2:0] s_axi_arprot_i;
  logic                             s_axi_rvalid_o;
  logic                             s_axi_rready_i;
  logic            [AXI_DATA_W-1:0] s_axi_rdata_o;
  logic            [           1:0] s_axi_rresp_o;

  logic                             irq_o;

endinterface
