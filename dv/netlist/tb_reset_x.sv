// ============================================================================
// tb_reset_x.sv
// Gate-level reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module tb_reset_x;

  localparam int ResetCycles = 8;
  localparam int RunCycles = 300;
  localparam int KeyW = 320;
  localparam int TagW = 16;
  localparam int AddrW = 12;
  localparam int DataW = 32;

  // --------------------------------------------------------------------------
  // Clock and stimulus
  // --------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = ~clk_i;

  logic key_ready_o;
  logic res_valid_o;
  logic s_axi_awready_o;
  logic s_axi_wready_o;
  logic s_axi_bvalid_o;
  logic s_axi_arready_o;
  logic s_axi_rvalid_o;
  logic irq_o;

  // Data outputs are left open, only control outputs are checked
  macl_top dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .key_valid_i    (1'b0),
      .key_ready_o    (key_ready_o),
      .key_data_i     ({KeyW{1'b0}}),
      .key_type_i     (1'b0),
      .key_inner_i    (1'b0),
      .key_tag_i      ({TagW{1'b0}}),
      .res_valid_o    (res_valid_o),
      .res_ready_i    (1'b1),
      .res_tag_o      (),
      .res_type_o     (),
      .res_inner_o    (),
      .res_hit_o      (),
      .res_index_o    (),
      .res_action_o   (),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i ({AddrW{1'b0}}),
      .s_axi_awprot_i (3'b000),
      .s_axi_wvalid_i (1'b0),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  ({DataW{1'b0}}),
      .s_axi_wstrb_i  (4'b0000),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (1'b1),
      .s_axi_bresp_o  (),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_araddr_i ({AddrW{1'b0}}),
      .s_axi_arprot_i (3'b000),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (1'b1),
      .s_axi_rdata_o  (),
      .s_axi_rresp_o  (),
      .irq_o          (irq_o)
  );

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  logic [7:0] controls;
  int errors = 0;
  int first_ready = -1;

  assign controls = {
    key_ready_o,
    res_valid_o,
    s_axi_awready_o,
    s_axi_wready_o,
    s_axi_bvalid_o,
    s_axi_arready_o,
    s_axi_rvalid_o,
    irq_o
  };

  task automatic check(input string phase, input int cycle, input bit low);
    if ($isunknown(controls)) begin
      errors++;
      $display("ERROR %s cycle %0d: unknown control output %b", phase, cycle, controls);
    end else if (low && controls != '0) begin
      errors++;
      $display("ERROR %s cycle %0d: control output high in reset %b", phase, cycle, controls);
    end
  endtask

  // Outputs are sampled on the falling edge, away from the active edge
  initial begin
    #0.5;
    check("reset", 0, 1'b1);

    for (int cycle = 1; cycle <= ResetCycles; cycle++) begin
      @(negedge clk_i);
      check("reset", cycle, 1'b1);
    end
    rst_ni = 1'b1;

    for (int cycle = 1; cycle <= RunCycles; cycle++) begin
      @(negedge clk_i);
      check("run", cycle, 1'b0);
      if (first_ready < 0 && key_ready_o === 1'b1) first_ready = cycle;
    end

    if (first_ready < 0) begin
      errors++;
      $display("ERROR key_ready_o still low %0d cycles after reset", RunCycles);
    end else begin
      $display("key_ready_o high %0d cycles after reset", first_ready);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
