// ============================================================================
// tb_sig_lookup_top.svh
// Shipped and formal builds of a lookup unit harness
// ============================================================================

  // The including top module defines TB_SIG_LOOKUP_HARNESS, the harness module
  // name, before the include.

  localparam int unsigned Harnesses = 2;
  localparam int unsigned BeatWidths[Harnesses] = '{8, 2};
  localparam int unsigned Class0Capacities[Harnesses] = '{1024, 4};
  localparam int unsigned Class1Capacities[Harnesses] = '{2048, 4};
  localparam int unsigned Class2Capacities[Harnesses] = '{1024, 4};
  localparam string Labels[Harnesses] = '{"shipped", "formal"};
  localparam int unsigned MinChecks[Harnesses] = '{1, 1};

  logic                        clk;
  logic        [Harnesses-1:0] done;
  int unsigned                 errors[Harnesses];
  int unsigned                 checks[Harnesses];

  tb_sig_unit_verdict #(
      .Results       (Harnesses),
      .WatchdogCycles(2_000_000)
  ) u_verdict (
      .clk_o       (clk),
      .done_i      (done),
      .errors_i    (errors),
      .checks_i    (checks),
      .min_checks_i(MinChecks)
  );

  for (genvar i = 0; i < Harnesses; i++) begin : g_harness
    `TB_SIG_LOOKUP_HARNESS #(
        .BeatBytes     (BeatWidths[i]),
        .Class0Capacity(Class0Capacities[i]),
        .Class1Capacity(Class1Capacities[i]),
        .Class2Capacity(Class2Capacities[i]),
        .Label         (Labels[i])
    ) u_harness (
        .clk_i   (clk),
        .done_o  (done[i]),
        .errors_o(errors[i]),
        .checks_o(checks[i])
    );
  end
