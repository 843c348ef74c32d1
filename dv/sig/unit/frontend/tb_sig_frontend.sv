// ============================================================================
// tb_sig_frontend.sv
// Unit testbench of the front end, shipped and formal widths
// ============================================================================

module tb_sig_frontend;

  localparam int unsigned Harnesses = 2;
  localparam int unsigned BeatWidths[Harnesses] = '{8, 2};
  localparam int unsigned Depths[Harnesses] = '{32, 4};
  localparam int unsigned MinChecks[Harnesses] = '{1, 1};

  logic                        clk;
  logic        [Harnesses-1:0] done;
  int unsigned                 errors[Harnesses];
  int unsigned                 checks[Harnesses];

  tb_sig_unit_verdict #(
      .Results       (Harnesses),
      .WatchdogCycles(1_000_000)
  ) u_verdict (
      .clk_o       (clk),
      .done_i      (done),
      .errors_i    (errors),
      .checks_i    (checks),
      .min_checks_i(MinChecks)
  );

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

endmodule
