// ============================================================================
// tb_sig_verify.sv
// Unit testbench of the verify unit, shipped and formal sizes
// ============================================================================

module tb_sig_verify;

  localparam int unsigned Watchdog = 2_000_000;

  logic              clk_i = 1'b0;
  logic        [1:0] done;
  int unsigned       errors       [2];
  int unsigned       checks       [2];
  int unsigned       cycle = 0;

  always #5 clk_i = ~clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // --------------------------------------------------------------------------
  // Builds
  // --------------------------------------------------------------------------
  tb_sig_verify_harness #(
      .BeatBytes     (8),
      .Class0Capacity(1024),
      .Class1Capacity(2048),
      .Class2Capacity(1024),
      .Label         ("shipped")
  ) u_shipped (
      .clk_i   (clk_i),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  tb_sig_verify_harness #(
      .BeatBytes     (2),
      .Class0Capacity(4),
      .Class1Capacity(4),
      .Class2Capacity(4),
      .Label         ("formal")
  ) u_formal (
      .clk_i   (clk_i),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  initial begin
    wait (done === 2'b11);
    if (errors[0] == 0 && errors[1] == 0 && checks[0] > 0 && checks[1] > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d and %0d errors", errors[0], errors[1]);
    end
    $finish;
  end

endmodule
