// ============================================================================
// tb_sig_frontend.sv
// Unit testbench of the front end, shipped and formal widths
// ============================================================================

module tb_sig_frontend;

  localparam int unsigned Harnesses = 2;
  localparam int unsigned BeatWidths[Harnesses] = '{8, 2};
  localparam int unsigned Depths[Harnesses] = '{32, 4};
  localparam int unsigned WatchdogCycles = 1_000_000;

  logic                 clk = 1'b0;
  logic [Harnesses-1:0] done;
  int                   errors     [Harnesses];
  int                   checks     [Harnesses];

  always #5 clk = ~clk;

  for (genvar i = 0; i < Harnesses; i++) begin : g_harness
    tb_sig_frontend_harness #(
        .BeatBytes  (BeatWidths[i]),
        .RecordDepth(Depths[i])
    ) u_harness (
        .clk_i   (clk),
        .done_o  (done[i]),
        .errors_o(errors[i]),
        .checks_o(checks[i])
    );
  end

  // --------------------------------------------------------------------------
  // Verdict and watchdog
  // --------------------------------------------------------------------------
  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles = cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    string test;
    int    total;
    int    checked;

    if (!$value$plusargs("TEST=%s", test)) test = "";
    wait (&done === 1'b1);
    @(posedge clk);

    total   = 0;
    checked = 0;
    foreach (errors[i]) begin
      total += errors[i];
      $display("%0d-byte beats: %0d beats checked, %0d errors", BeatWidths[i], checks[i],
               errors[i]);
      if (checks[i] == 0) begin
        total++;
        $display("ERROR %0d-byte beats: no beat checked", BeatWidths[i]);
      end
    end
    if (total != 0) begin
      $display("TEST FAILED: %0d errors in test %s", total, test);
      $fatal(1, "mismatches");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
