// ============================================================================
// macl_atomicity_fv.sv
// Update atomicity proof harness around macl_top
// ============================================================================

module macl_atomicity_fv
  import macl_pkg::*;
#(
    parameter int unsigned RulesPerModule = 2,
    parameter int unsigned V4Strides      = 3,
    parameter int unsigned V6Strides      = 6,
    parameter int unsigned BubbleSpacing  = 4,
    parameter int unsigned QueueDepth     = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // free stimulus
    input logic                  key_valid_i,
    input logic [          23:0] key_src_i,
    input logic                  key_type_i,
    input logic                  res_ready_i,
    input logic                  sample_i,
    input logic                  wr_start_i,
    input logic [           1:0] wr_target_i,
    input logic [AXI_DATA_W-1:0] wr_data_i,
    input logic [           2:0] db_opcode_i,
    input logic [           3:0] db_index_i,
    input logic                  db_bank_i,
    input logic                  db_mode_i
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  // One reset in the first cycle, then none
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ==========================================================================
  // Command generator
  // ==========================================================================
  // One AXI write at a time, AW and W offered together and held until taken.
  // The next write may start on the edge of the previous B.
  // Only the staging words that reach the formal-size pattern are written.
  localparam logic [AXI_ADDR_W-1:0] AddrSrcValue0 = 12'h100;
  localparam logic [AXI_ADDR_W-1:0] AddrSrcMask0 = 12'h110;
  localparam logic [AXI_ADDR_W-1:0] AddrAction = 12'h150;
  localparam logic [AXI_ADDR_W-1:0] AddrDoorbell = 12'h024;

  // Actions are only moved, never decoded, so two bits tell old from new.
  localparam int unsigned ActionBits = 2;

  logic                          awvalid_q;
  logic                          wvalid_q;
  logic                          busy_q;
  logic         [AXI_ADDR_W-1:0] awaddr_q;
  logic         [AXI_DATA_W-1:0] wdata_q;
  logic                          awready;
  logic                          wready;
  logic                          bvalid;
  logic         [           1:0] bresp;
  logic         [AXI_ADDR_W-1:0] start_addr;
  logic         [AXI_DATA_W-1:0] start_data;
  macl_opcode_e                  opcode;

  // Write rule, Delete rule, Write action, Commit checkers, Set bank mode
  always_comb begin
    unique case (db_opcode_i)
      3'd0:    opcode = OP_WRITE_RULE;
      3'd1:    opcode = OP_DELETE_RULE;
      3'd2:    opcode = OP_WRITE_ACTION;
      3'd3:    opcode = OP_COMMIT_CHECKERS;
      default: opcode = OP_SET_BANK_MODE;
    endcase
  end

  always_comb begin
    unique case (wr_target_i)
      2'd0: begin
        start_addr = AddrSrcValue0;
        start_data = wr_data_i;
      end
      2'd1: begin
        start_addr = AddrSrcMask0;
        start_data = wr_data_i;
      end
      2'd2: begin
        start_addr = AddrAction;
        start_data = AXI_DATA_W'(wr_data_i[ActionBits-1:0]);
      end
      default: begin
        start_addr = AddrDoorbell;
        start_data = {4'd0, opcode, 3'd0, db_mode_i, 3'd0, db_bank_i, 4'd0, 8'd0, db_index_i};
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
      wvalid_q  <= 1'b0;
      busy_q    <= 1'b0;
      awaddr_q  <= '0;
      wdata_q   <= '0;
    end else begin
      if ((!busy_q || bvalid) && wr_start_i) begin
        awvalid_q <= 1'b1;
        wvalid_q  <= 1'b1;
        busy_q    <= 1'b1;
        awaddr_q  <= start_addr;
        wdata_q   <= start_data;
      end
      if (awvalid_q && awready) begin
        awvalid_q <= 1'b0;
      end
      if (wvalid_q && wready) begin
        wvalid_q <= 1'b0;
      end
      if (bvalid && !wr_start_i) begin
        busy_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                  key_ready;
  logic [     KEY_W-1:0] key_data;
  logic                  res_valid;
  logic                  res_hit;
  logic [RULE_IDX_W-1:0] res_index;
  logic [  ACTION_W-1:0] res_action;

  assign key_data = KEY_W'(key_src_i);

  macl_top #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides),
      .BubbleSpacing (BubbleSpacing),
      .QueueDepth    (QueueDepth)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .key_valid_i    (key_valid_i),
      .key_ready_o    (key_ready),
      .key_data_i     (key_data),
      .key_type_i     (key_type_i),
      .key_inner_i    (1'b0),
      .key_tag_i      ('0),
      .res_valid_o    (res_valid),
      .res_ready_i    (res_ready_i),
      .res_tag_o      (),
      .res_type_o     (),
      .res_inner_o    (),
      .res_hit_o      (res_hit),
      .res_index_o    (res_index),
      .res_action_o   (res_action),
      .s_axi_awvalid_i(awvalid_q),
      .s_axi_awready_o(awready),
      .s_axi_awaddr_i (awaddr_q),
      .s_axi_awprot_i ('0),
      .s_axi_wvalid_i (wvalid_q),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (wdata_q),
      .s_axi_wstrb_i  (4'hF),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (1'b1),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(),
      .s_axi_araddr_i ('0),
      .s_axi_arprot_i ('0),
      .s_axi_rvalid_o (),
      .s_axi_rready_i (1'b1),
      .s_axi_rdata_o  (),
      .s_axi_rresp_o  (),
      .irq_o          ()
  );

  // ==========================================================================
  // Abstract rule set
  // ==========================================================================
  logic check;
  logic pass;
  logic racing;

  macl_atomicity_model #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides),
      .Complete      (1'b1)
  ) u_model (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sample_i    (sample_i),
      .key_valid_i (key_valid_i),
      .key_ready_i (key_ready),
      .key_data_i  (key_data),
      .key_type_i  (key_type_i),
      .res_valid_i (res_valid),
      .res_ready_i (res_ready_i),
      .res_hit_i   (res_hit),
      .res_index_i (res_index),
      .res_action_i(res_action),
      .awvalid_i   (awvalid_q),
      .awready_i   (awready),
      .awaddr_i    (awaddr_q),
      .wvalid_i    (wvalid_q),
      .wready_i    (wready),
      .wdata_i     (wdata_q),
      .wstrb_i     (4'hF),
      .bvalid_i    (bvalid),
      .bready_i    (1'b1),
      .bresp_i     (bresp),
      .check_o     (check),
      .pass_o      (pass),
      .racing_o    (racing),
      .complete_o  ()
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (rst_ni && check) begin
      atomic_result : assert (pass);
    end
  end

  // Checked outcomes worth reaching
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      hit_checked : cover (check && pass && res_hit);
      racing_hit_checked : cover (check && pass && res_hit && racing);
      racing_miss_checked : cover (check && pass && !res_hit && racing);
    end
  end

endmodule
