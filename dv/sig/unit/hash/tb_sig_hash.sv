// ============================================================================
// tb_sig_hash.sv
// Unit testbench of the hash, shipped and formal widths
// ============================================================================

module tb_sig_hash;

  localparam int unsigned Harnesses = 2;
  localparam int unsigned BeatWidths[Harnesses] = '{8, 2};
  localparam int unsigned WatchdogCycles = 200_000;

  logic                 clk = 1'b0;
  logic [Harnesses-1:0] done;
  int                   errors     [Harnesses];
  int                   checks     [Harnesses];

  always #5 clk = ~clk;

  logic sbox_done;
  int   sbox_errors;
  int   sbox_checks;

  tb_sig_sbox_check u_sbox_check (
      .clk_i   (clk),
      .done_o  (sbox_done),
      .errors_o(sbox_errors),
      .checks_o(sbox_checks)
  );

  for (genvar i = 0; i < Harnesses; i++) begin : g_harness
    tb_sig_hash_harness #(
        .BeatBytes(BeatWidths[i])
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
    wait (&done === 1'b1 && sbox_done === 1'b1);
    @(posedge clk);

    total   = 0;
    checked = 0;
    if (test == "sbox") begin
      total += sbox_errors;
      $display("S-box: %0d inputs checked, %0d errors", sbox_checks, sbox_errors);
      if (sbox_checks != 256) begin
        total++;
        $display("ERROR S-box: %0d inputs checked, expected 256", sbox_checks);
      end
    end else begin
      foreach (errors[i]) begin
        total += errors[i];
        $display("%0d-byte beats: %0d hashes checked, %0d errors", BeatWidths[i], checks[i],
                 errors[i]);
        if (checks[i] == 0) begin
          total++;
          $display("ERROR %0d-byte beats: no hash checked", BeatWidths[i]);
        end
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
