// ============================================================================
// macl_sig_bench.svh
// Clock, design, environment and reset of the matcher benches
// ============================================================================
// verilog_syntax: parse-as-module-body

// -----------------------------------------------------------------------------
// Clock, edge counter, watchdog
// -----------------------------------------------------------------------------
logic clk_i;

initial begin
  clk_i = 1'b0;
  forever #(HalfPeriod) clk_i = ~clk_i;
end

macl_sig_tb_if tb_if (.clk_i(clk_i));

initial tb_if.cycle = 0;
always @(posedge clk_i) tb_if.cycle <= tb_if.cycle + 1;

longint unsigned watchdog_cycles;

initial begin
  if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = WatchdogCycles;
  wait (tb_if.cycle >= watchdog_cycles);
  fail($sformatf("watchdog after %0d cycles", watchdog_cycles));
end

// -----------------------------------------------------------------------------
// Design
// -----------------------------------------------------------------------------
// The bench's payload lanes are BEAT_BYTES wide. A design of fewer bytes per
// beat takes the low BeatBytes of them.
macl_sig_top #(
    .BeatBytes     (BeatBytes),
    .Class0Capacity(Class0Capacity),
    .Class1Capacity(Class1Capacity),
    .Class2Capacity(Class2Capacity)
) dut (
    .clk_i          (clk_i),
    .rst_ni         (tb_if.rst_ni),
    .pay_valid_i    (tb_if.pay_valid_i),
    .pay_ready_o    (tb_if.pay_ready_o),
    .pay_data_i     (tb_if.pay_data_i[BeatBytes-1:0]),
    .pay_keep_i     (tb_if.pay_keep_i[BeatBytes-1:0]),
    .pay_last_i     (tb_if.pay_last_i),
    .pay_tag_i      (tb_if.pay_tag_i),
    .evt_valid_o    (tb_if.evt_valid_o),
    .evt_ready_i    (tb_if.evt_ready_i),
    .evt_o          (tb_if.evt_o),
    .s_axi_awvalid_i(tb_if.s_axi_awvalid_i),
    .s_axi_awready_o(tb_if.s_axi_awready_o),
    .s_axi_awaddr_i (tb_if.s_axi_awaddr_i),
    .s_axi_awprot_i (tb_if.s_axi_awprot_i),
    .s_axi_wvalid_i (tb_if.s_axi_wvalid_i),
    .s_axi_wready_o (tb_if.s_axi_wready_o),
    .s_axi_wdata_i  (tb_if.s_axi_wdata_i),
    .s_axi_wstrb_i  (tb_if.s_axi_wstrb_i),
    .s_axi_bvalid_o (tb_if.s_axi_bvalid_o),
    .s_axi_bready_i (tb_if.s_axi_bready_i),
    .s_axi_bresp_o  (tb_if.s_axi_bresp_o),
    .s_axi_arvalid_i(tb_if.s_axi_arvalid_i),
    .s_axi_arready_o(tb_if.s_axi_arready_o),
    .s_axi_araddr_i (tb_if.s_axi_araddr_i),
    .s_axi_arprot_i (tb_if.s_axi_arprot_i),
    .s_axi_rvalid_o (tb_if.s_axi_rvalid_o),
    .s_axi_rready_i (tb_if.s_axi_rready_i),
    .s_axi_rdata_o  (tb_if.s_axi_rdata_o),
    .s_axi_rresp_o  (tb_if.s_axi_rresp_o),
    .irq_o          (tb_if.irq_o)
);

// -----------------------------------------------------------------------------
// Environment
// -----------------------------------------------------------------------------
macl_sig_rng         rng;
macl_sig_rng         drv_rng;
macl_sig_rng         mon_rng;
macl_sig_rng         axi_rng;
macl_sig_scoreboard  sb;
macl_sig_pay_driver  drv;
macl_sig_evt_monitor mon;
macl_sig_axi_master  axi;
macl_sig_regs        regs;
string               test_name;
int unsigned         seed;
int unsigned         next_tag;

task automatic fail(string reason);
  $display("TEST FAILED: %s", reason);
  $fatal(1, "TEST FAILED: %s", reason);
endtask

// Every generator is drawn from SEED
function automatic void new_environment(string default_test);
  if (!$value$plusargs("TEST=%s", test_name)) test_name = default_test;
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  rng      = new(64'(seed));
  sb       = new();
  drv_rng  = new(rng.next64());
  mon_rng  = new(rng.next64());
  axi_rng  = new(rng.next64());
  drv      = new(tb_if, drv_rng, sb);
  mon      = new(tb_if, mon_rng, sb);
  axi      = new(tb_if, axi_rng);
  regs     = new(axi, sb, drv);
  next_tag = rng.below(65536);
endfunction

task automatic check_counters();
  regs.check_reg(REG_PACKETS);
  regs.check_reg(REG_MATCHES);
  regs.check_reg(REG_FRAMING);
  regs.check_reg(REG_ERR_STATUS);
endtask

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------
// in_reset covers the asserted reset and the two synchronizer edges after
// its release.
bit     in_reset;
longint leave_edge;

// Asserted assert_delay after a rising edge and released ResetRelease after
// one, both between edges. The block leaves reset at the second rising edge
// after the release (leave_edge).
task automatic apply_reset(int unsigned cycles, realtime assert_delay = ResetAssert);
  #(assert_delay) tb_if.rst_ni = 1'b0;
  in_reset = 1;
  drv.flush();
  sb.on_reset();
  mon.on_reset();
  regs.on_reset();
  repeat (cycles) @(posedge clk_i);
  #(ResetRelease) tb_if.rst_ni = 1'b1;
  @(posedge clk_i);
  @(negedge clk_i);
  leave_edge = longint'(tb_if.cycle) + 1;
  @(posedge clk_i);
  in_reset = 0;
endtask
