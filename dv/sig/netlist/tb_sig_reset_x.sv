// ============================================================================
// tb_sig_reset_x.sv
// Matcher netlist reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module tb_sig_reset_x #(
    parameter int BeatBytes      = 8,
    parameter int Class0Capacity = 1024,
    parameter int Class1Capacity = 2048,
    parameter int Class2Capacity = 1024
);

  localparam int ResetCycles = 8;
  localparam int RunCycles = 200;
  localparam int Timeout = 50;
  localparam int TagW = 16;
  localparam int EventW = 86;
  localparam int AddrW = 12;
  localparam int DataW = 32;

  localparam logic [AddrW-1:0] RegId = 12'h000;
  localparam logic [AddrW-1:0] RegCtrl = 12'h004;
  localparam logic [AddrW-1:0] RegStatus = 12'h008;
  localparam logic [AddrW-1:0] RegErrStatus = 12'h00C;
  localparam logic [AddrW-1:0] RegCapacity0 = 12'h030;
  localparam logic [AddrW-1:0] RegCount0 = 12'h040;
  localparam logic [DataW-1:0] IdValue = 32'h4D53_0100;

  // --------------------------------------------------------------------------
  // Clock and design
  // --------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  int   edges = 0;

  always #1 clk_i = ~clk_i;
  always @(posedge clk_i) edges <= edges + 1;

  logic             pay_ready_o;
  logic             evt_valid_o;
  logic             s_axi_awvalid_i = 1'b0;
  logic             s_axi_awready_o;
  logic [AddrW-1:0] s_axi_awaddr_i = '0;
  logic             s_axi_wvalid_i = 1'b0;
  logic             s_axi_wready_o;
  logic [DataW-1:0] s_axi_wdata_i = '0;
  logic             s_axi_bvalid_o;
  logic             s_axi_bready_i = 1'b0;
  logic [      1:0] s_axi_bresp_o;
  logic             s_axi_arvalid_i = 1'b0;
  logic             s_axi_arready_o;
  logic [AddrW-1:0] s_axi_araddr_i = '0;
  logic             s_axi_rvalid_o;
  logic             s_axi_rready_i = 1'b0;
  logic [DataW-1:0] s_axi_rdata_o;
  logic [      1:0] s_axi_rresp_o;
  logic             irq_o;

  // The netlist declares the layout size itself. Event data is left open.
  macl_sig_top dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pay_valid_i    (1'b0),
      .pay_ready_o    (pay_ready_o),
      .pay_data_i     ({(8 * BeatBytes) {1'b0}}),
      .pay_keep_i     ({BeatBytes{1'b0}}),
      .pay_last_i     (1'b0),
      .pay_tag_i      ({TagW{1'b0}}),
      .evt_valid_o    (evt_valid_o),
      .evt_ready_i    (1'b1),
      .evt_o          (),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awprot_i (3'b000),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (4'hF),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arprot_i (3'b000),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .irq_o          (irq_o)
  );

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  logic [7:0] controls;
  int         errors = 0;
  bit         running = 0;

  assign controls = {
    pay_ready_o,
    evt_valid_o,
    s_axi_awready_o,
    s_axi_wready_o,
    s_axi_bvalid_o,
    s_axi_arready_o,
    s_axi_rvalid_o,
    irq_o
  };

  task automatic error(input string msg);
    errors++;
    $display("ERROR edge %0d: %s", edges, msg);
  endtask

  task automatic check_low(input string phase);
    if ($isunknown(controls)) error($sformatf("%s: unknown control output %b", phase, controls));
    else if (controls != '0)
      error($sformatf("%s: control output high in reset %b", phase, controls));
  endtask

  // Out of reset every control output is known, and with no traffic and
  // IRQ_ENABLE clear no event or interrupt appears
  always @(negedge clk_i) begin
    if (running) begin
      if ($isunknown(controls)) error($sformatf("unknown control output %b", controls));
      if (evt_valid_o === 1'b1) error("event without traffic");
      if (irq_o === 1'b1) error("interrupt with IRQ_ENABLE clear");
    end
  end

  // --------------------------------------------------------------------------
  // AXI master
  // --------------------------------------------------------------------------
  // Called and returning at a falling edge. Ready and valid outputs come
  // from registers, so a level seen at the falling edge holds to the next
  // rising edge, where the handshake happens.
  task automatic axi_read(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data,
                          output logic [1:0] resp, output int ar_edge);
    int waited;

    s_axi_araddr_i = addr;
    s_axi_arvalid_i = 1'b1;
    waited = 0;
    while (s_axi_arready_o !== 1'b1 && waited < Timeout) begin
      @(negedge clk_i);
      waited++;
    end
    if (waited == Timeout) error($sformatf("AR of %h not taken", addr));
    ar_edge = edges + 1;
    @(negedge clk_i);
    s_axi_arvalid_i = 1'b0;
    s_axi_rready_i = 1'b1;
    waited = 0;
    while (s_axi_rvalid_o !== 1'b1 && waited < Timeout) begin
      @(negedge clk_i);
      waited++;
    end
    if (waited == Timeout) error($sformatf("no R response to %h", addr));
    data = s_axi_rdata_o;
    resp = s_axi_rresp_o;
    @(negedge clk_i);
    s_axi_rready_i = 1'b0;
  endtask

  task automatic check_read(input logic [AddrW-1:0] addr, input logic [DataW-1:0] expected);
    logic [DataW-1:0] data;
    logic [      1:0] resp;
    int               ar_edge;

    axi_read(addr, data, resp, ar_edge);
    if (resp !== 2'b00 || data !== expected)
      error($sformatf("read %h: %h resp %b, reset value %h", addr, data, resp, expected));
  endtask

  // Returns at the falling edge after the B handshake
  task automatic axi_write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                           output logic [1:0] resp);
    int waited;

    s_axi_awaddr_i = addr;
    s_axi_awvalid_i = 1'b1;
    s_axi_wdata_i = data;
    s_axi_wvalid_i = 1'b1;
    waited = 0;
    while ((s_axi_awvalid_i || s_axi_wvalid_i) && waited < Timeout) begin
      if (s_axi_awready_o === 1'b1 && s_axi_wready_o === 1'b1) begin
        @(negedge clk_i);
        s_axi_awvalid_i = 1'b0;
        s_axi_wvalid_i  = 1'b0;
      end else if (s_axi_awready_o === 1'b1) begin
        @(negedge clk_i);
        s_axi_awvalid_i = 1'b0;
      end else if (s_axi_wready_o === 1'b1) begin
        @(negedge clk_i);
        s_axi_wvalid_i = 1'b0;
      end else begin
        @(negedge clk_i);
      end
      waited++;
    end
    if (waited == Timeout) error($sformatf("write of %h not taken", addr));
    s_axi_bready_i = 1'b1;
    waited = 0;
    while (s_axi_bvalid_o !== 1'b1 && waited < Timeout) begin
      @(negedge clk_i);
      waited++;
    end
    if (waited == Timeout) error($sformatf("no B response to %h", addr));
    resp = s_axi_bresp_o;
    @(negedge clk_i);
    s_axi_bready_i = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  // Reset falls after time 0, so that the asynchronous resets see an edge
  // while every flop and macro word is still unknown.
  int               leave_edge;
  int               ar_edge;
  int               b_edge;
  int               ready_edge;
  logic [DataW-1:0] data;
  logic [      1:0] resp;

  initial begin
    #0.2 rst_ni = 1'b0;
    #0.3 check_low("reset");
    for (int cycle = 1; cycle <= ResetCycles; cycle++) begin
      @(negedge clk_i);
      check_low("reset");
    end

    // released between edges, out of reset at the second rising edge
    #0.5 rst_ni = 1'b1;
    @(posedge clk_i);
    @(negedge clk_i);
    check_low("synchronizer");
    @(posedge clk_i);
    leave_edge = edges + 1;
    @(negedge clk_i);
    running = 1;

    // a read offered in the first cycle after reset, taken a cycle later
    if (s_axi_arready_o !== 1'b0) error("arready high in the first cycle after reset");
    axi_read(RegId, data, resp, ar_edge);
    if (ar_edge != leave_edge + 2)
      error($sformatf(
            "read taken at edge %0d, ready due to rise for edge %0d", ar_edge, leave_edge + 2));
    if (resp !== 2'b00 || data !== IdValue)
      error($sformatf("ID read %h resp %b, expected %h", data, resp, IdValue));
    else
      $display(
          "ID read %h in the first cycle after reset, taken at edge %0d", data, ar_edge - leave_edge
      );

    check_read(RegCtrl, 32'h0);
    check_read(RegStatus, 32'h1);
    check_read(RegErrStatus, 32'h0);
    check_read(RegCapacity0, Class0Capacity);
    check_read(RegCapacity0 + 12'h4, Class1Capacity);
    check_read(RegCapacity0 + 12'h8, Class2Capacity);
    for (int c = 0; c < 3; c++) check_read(RegCount0 + 12'(4 * c), 32'h0);
    if (pay_ready_o !== 1'b0) error("pay_ready_o high with ENABLE clear");

    // ENABLE: intake opens by the cycle after the B handshake
    axi_write(RegCtrl, 32'h1, resp);
    b_edge = edges;
    if (resp !== 2'b00) error($sformatf("CTRL write resp %b", resp));
    ready_edge = -1;
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      if (ready_edge < 0 && pay_ready_o === 1'b1) ready_edge = edges + 1;
      if (ready_edge >= 0 && pay_ready_o !== 1'b1) error("pay_ready_o fell without traffic");
      @(negedge clk_i);
    end
    if (ready_edge < 0)
      error($sformatf("pay_ready_o still low %0d cycles after ENABLE", RunCycles));
    else if (ready_edge > b_edge + 1)
      error($sformatf(
            "pay_ready_o high %0d edges after the B handshake of ENABLE", ready_edge - b_edge));
    else
      $display(
          "pay_ready_o high by edge %0d after reset, the first after the B handshake of ENABLE",
          ready_edge - leave_edge
      );
    check_read(RegCtrl, 32'h1);
    check_read(RegStatus, 32'h0);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
