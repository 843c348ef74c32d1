// ============================================================================
// tb_match_reduce.sv
// Unit testbench of the reduction and priority encoders
// ============================================================================

module tb_match_reduce
  import macl_pkg::*;
#(
    parameter int unsigned RulesPerModule = 64,
    parameter int unsigned V4Strides      = 3,
    parameter int unsigned V6Strides      = 6,
    parameter int unsigned QueueDepth     = QUEUE_DEPTH,
    parameter int unsigned WideV6Strides  = 0,
    parameter bit          WithPrioEnc    = 1'b1
);

  localparam int unsigned Harnesses = 6;
  localparam int unsigned WatchdogCycles = 400_000;

  logic                 clk = 1'b0;
  logic [Harnesses-1:0] done;
  logic [Harnesses-1:0] ran;
  int                   errors     [Harnesses];

  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Reduction at the bench size
  // --------------------------------------------------------------------------
  tb_reduce_harness #(
      .RulesPerModule(RulesPerModule),
      .V4Strides     (V4Strides),
      .V6Strides     (V6Strides),
      .QueueDepth    (QueueDepth)
  ) u_reduce (
      .clk_i   (clk),
      .done_o  (done[0]),
      .ran_o   (ran[0]),
      .errors_o(errors[0])
  );

  // Second build with a non-empty third stride group
  if (WideV6Strides != 0) begin : g_wide
    tb_reduce_harness #(
        .RulesPerModule(RulesPerModule),
        .V4Strides     (V4Strides),
        .V6Strides     (WideV6Strides),
        .QueueDepth    (QueueDepth)
    ) u_reduce (
        .clk_i   (clk),
        .done_o  (done[1]),
        .ran_o   (ran[1]),
        .errors_o(errors[1])
    );
  end else begin : g_no_wide
    assign done[1]   = 1'b1;
    assign ran[1]    = 1'b0;
    assign errors[1] = 0;
  end

  // --------------------------------------------------------------------------
  // Priority encoders alone
  // --------------------------------------------------------------------------
  localparam int unsigned PrioWidths[4] = '{2, 4, 64, 1024};

  for (genvar i = 0; i < 4; i++) begin : g_prio
    if (WithPrioEnc) begin : g_on
      tb_prio_enc_harness #(
          .Width(PrioWidths[i])
      ) u_prio (
          .clk_i   (clk),
          .done_o  (done[2+i]),
          .ran_o   (ran[2+i]),
          .errors_o(errors[2+i])
      );
    end else begin : g_off
      assign done[2+i]   = 1'b1;
      assign ran[2+i]    = 1'b0;
      assign errors[2+i] = 0;
    end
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

    if (!$value$plusargs("TEST=%s", test)) test = "";
    wait (&done === 1'b1);
    @(posedge clk);

    total = 0;
    foreach (errors[i]) total += errors[i];
    if (ran == '0) begin
      $display("TEST FAILED: no harness runs test '%s'", test);
      $fatal(1, "unknown test");
    end else if (total != 0) begin
      $display("TEST FAILED: %0d mismatches in test %s", total, test);
      $fatal(1, "mismatches");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
