// ============================================================================
// tb_sig_unit_verdict.sv
// Clock, watchdog and verdict of a unit testbench
// ============================================================================

module tb_sig_unit_verdict #(
    parameter int unsigned Results        = 2,
    parameter int unsigned WatchdogCycles = 1_000_000
) (
    output logic                      clk_o,
    input  logic        [Results-1:0] done_i,
    input  int unsigned               errors_i    [Results],
    input  int unsigned               checks_i    [Results],
    input  int unsigned               min_checks_i[Results]
);

  int unsigned cycles = 0;

  initial begin
    clk_o = 1'b0;
    forever #5 clk_o = ~clk_o;
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  always @(posedge clk_o) begin
    cycles = cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
      $fatal(1, "watchdog");
    end
  end

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  // A harness passes with no error and at least its minimum number of checks.
  initial begin
    string       test;
    int unsigned total;

    if (!$value$plusargs("TEST=%s", test)) test = "";
    wait (&done_i === 1'b1);
    @(posedge clk_o);

    total = 0;
    for (int unsigned k = 0; k < Results; k++) begin
      total += errors_i[k];
      $display("harness %0d: %0d checks, %0d errors", k, checks_i[k], errors_i[k]);
      if (checks_i[k] < min_checks_i[k]) begin
        total++;
        $display("ERROR harness %0d: %0d checks, expected at least %0d", k, checks_i[k],
                 min_checks_i[k]);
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
