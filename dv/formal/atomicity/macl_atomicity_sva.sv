// ============================================================================
// macl_atomicity_sva.sv
// Update atomicity checker bound into macl_top
// ============================================================================

`include "macl_assert.svh"

module macl_atomicity_sva
  import macl_pkg::*;
#(
    parameter int unsigned RulesPerModule = RULES_PER_MODULE,
    parameter int unsigned V4Strides      = V4_STRIDES,
    parameter int unsigned V6Strides      = V6_STRIDES
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  key_valid_i,
    input logic                  key_ready_o,
    input logic [     KEY_W-1:0] key_data_i,
    input logic                  key_type_i,
    input logic                  res_valid_o,
    input logic                  res_ready_i,
    input logic                  res_hit_o,
    input logic [RULE_IDX_W-1:0] res_index_o,
    input logic [  ACTION_W-1:0] res_action_o,
    input logic                  s_axi_awvalid_i,
    input logic                  s_axi_awready_o,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input logic                  s_axi_wvalid_i,
    input logic                  s_axi_wready_o,
    input logic [AXI_DATA_W-1:0] s_axi_wdata_i,
    input logic [           3:0] s_axi_wstrb_i,
    input logic                  s_axi_bvalid_o,
    input logic                  s_axi_bready_i,
    input logic [           1:0] s_axi_bresp_o
);

  logic check;
  logic pass;
  logic racing;
  logic complete;

  // Benches preload tables behind the port, so rules and actions count as
  // unknown until a command writes them and again after Set bank mode.
  macl_atomicity_model #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides),
      .Complete      (1'b0)
  ) u_model (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sample_i    (1'b1),
      .key_valid_i (key_valid_i),
      .key_ready_i (key_ready_o),
      .key_data_i  (key_data_i),
      .key_type_i  (key_type_i),
      .res_valid_i (res_valid_o),
      .res_ready_i (res_ready_i),
      .res_hit_i   (res_hit_o),
      .res_index_i (res_index_o),
      .res_action_i(res_action_o),
      .awvalid_i   (s_axi_awvalid_i),
      .awready_i   (s_axi_awready_o),
      .awaddr_i    (s_axi_awaddr_i),
      .wvalid_i    (s_axi_wvalid_i),
      .wready_i    (s_axi_wready_o),
      .wdata_i     (s_axi_wdata_i),
      .wstrb_i     (s_axi_wstrb_i),
      .bvalid_i    (s_axi_bvalid_o),
      .bready_i    (s_axi_bready_i),
      .bresp_i     (s_axi_bresp_o),
      .check_o     (check),
      .pass_o      (pass),
      .racing_o    (racing),
      .complete_o  (complete)
  );

  `MACL_ASSERT(AtomicResult_A, check |-> pass)

  // --------------------------------------------------------------------------
  // Check counts
  // --------------------------------------------------------------------------
  // Totals over every reset, so they start from their declaration values.
  int unsigned checked_q = 0;
  int unsigned racing_q = 0;
  int unsigned complete_q = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && check) begin
      checked_q  <= checked_q + 1;
      racing_q   <= racing_q + int'(racing);
      complete_q <= complete_q + int'(complete);
    end
  end

  final begin
    $display("%m: %0d results checked, %0d racing a write, %0d with every rule known", checked_q,
             racing_q, complete_q);
  end

endmodule

bind macl_top macl_atomicity_sva #(
    .RulesPerModule(RulesPerModule),
    .V4Strides     (V4Strides),
    .V6Strides     (V6Strides)
) u_atomicity_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .key_valid_i    (key_valid_i),
    .key_ready_o    (key_ready_o),
    .key_data_i     (key_data_i),
    .key_type_i     (key_type_i),
    .res_valid_o    (res_valid_o),
    .res_ready_i    (res_ready_i),
    .res_hit_o      (res_hit_o),
    .res_index_o    (res_index_o),
    .res_action_o   (res_action_o),
    .s_axi_awvalid_i(s_axi_awvalid_i),
    .s_axi_awready_o(s_axi_awready_o),
    .s_axi_awaddr_i (s_axi_awaddr_i),
    .s_axi_wvalid_i (s_axi_wvalid_i),
    .s_axi_wready_o (s_axi_wready_o),
    .s_axi_wdata_i  (s_axi_wdata_i),
    .s_axi_wstrb_i  (s_axi_wstrb_i),
    .s_axi_bvalid_o (s_axi_bvalid_o),
    .s_axi_bready_i (s_axi_bready_i),
    .s_axi_bresp_o  (s_axi_bresp_o)
);
