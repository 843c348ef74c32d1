// ============================================================================
// tb_sig_hash.sv
// Unit testbench of the hash, shipped and formal widths
// ============================================================================

module tb_sig_hash;

  localparam int unsigned Harnesses = 2;
  localparam int unsigned BeatWidths[Harnesses] = '{8, 2};

  // Results of the two harnesses, then of the S-box check
  localparam int unsigned Results = Harnesses + 1;
  localparam int unsigned SboxResult = Harnesses;

  logic                      clk;
  logic        [Results-1:0] done;
  int unsigned               errors    [Results];
  int unsigned               checks    [Results];
  int unsigned               min_checks[Results];

  tb_sig_unit_verdict #(
      .Results       (Results),
      .WatchdogCycles(200_000)
  ) u_verdict (
      .clk_o       (clk),
      .done_i      (done),
      .errors_i    (errors),
      .checks_i    (checks),
      .min_checks_i(min_checks)
  );

  tb_sig_sbox_check u_sbox_check (
      .clk_i   (clk),
      .done_o  (done[SboxResult]),
      .errors_o(errors[SboxResult]),
      .checks_o(checks[SboxResult])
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

  // The sbox test checks every one of the 256 S-box inputs and no hash, and
  // the other tests check hashes only.
  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "";
    for (int unsigned k = 0; k < Harnesses; k++) min_checks[k] = (test == "sbox") ? 0 : 1;
    min_checks[SboxResult] = (test == "sbox") ? 256 : 0;
  end

endmodule
