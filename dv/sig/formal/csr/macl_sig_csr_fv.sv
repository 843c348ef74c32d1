// ============================================================================
// macl_sig_csr_fv.sv
// Proof harness for the signature matcher register block
// ============================================================================

module macl_sig_csr_fv
  import macl_sig_pkg::*;
  import macl_sig_csr_ref_pkg::*;
#(
    parameter int unsigned Class0Capacity = CLASS0_CAPACITY,
    parameter int unsigned Class1Capacity = CLASS1_CAPACITY,
    parameter int unsigned Class2Capacity = CLASS2_CAPACITY,
    // Property groups
    parameter bit          CheckAxi       = 1'b1,
    parameter bit          CheckReads     = 1'b1,
    parameter bit          CheckOutputs   = 1'b1,
    parameter bit          CheckTable     = 1'b1,
    parameter bit          CheckErrors    = 1'b1,
    parameter bit          CheckCounters  = 1'b1,
    parameter bit          CheckCover     = 1'b0,
    // Cycles a waiting request may go without progress
    parameter int unsigned ResponseBound  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite master
    input logic                  awvalid_i,
    input logic [AXI_ADDR_W-1:0] awaddr_i,
    input logic [           2:0] awprot_i,
    input logic                  wvalid_i,
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic [           3:0] wstrb_i,
    input logic                  bready_i,
    input logic                  arvalid_i,
    input logic [AXI_ADDR_W-1:0] araddr_i,
    input logic [           2:0] arprot_i,
    input logic                  rready_i,

    // Matcher and table units
    input logic                          stopped_i,
    input logic            [PILOT_W-1:0] pilot_rdata_i,
    input macl_sig_entry_t               entry_rdata_i,
    input macl_sig_stat_t                stat_i
);

  // ==========================================================================
  // Block under proof
  // ==========================================================================
  logic                                 awready;
  logic                                 wready;
  logic                                 bvalid;
  logic                [           1:0] bresp;
  logic                                 arready;
  logic                                 rvalid;
  logic                [AXI_DATA_W-1:0] rdata;
  logic                [           1:0] rresp;
  logic                                 enable;
  macl_sig_cfg_t                        cfg;
  macl_sig_table_req_t                  table_req;
  logic                                 pilot_done;
  logic                                 entry_done;
  logic                                 irq;

  macl_sig_csr #(
      .Class0Capacity(Class0Capacity),
      .Class1Capacity(Class1Capacity),
      .Class2Capacity(Class2Capacity)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axi_awvalid_i(awvalid_i),
      .s_axi_awready_o(awready),
      .s_axi_awaddr_i (awaddr_i),
      .s_axi_awprot_i (awprot_i),
      .s_axi_wvalid_i (wvalid_i),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (wdata_i),
      .s_axi_wstrb_i  (wstrb_i),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready_i),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(arvalid_i),
      .s_axi_arready_o(arready),
      .s_axi_araddr_i (araddr_i),
      .s_axi_arprot_i (arprot_i),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready_i),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .enable_o       (enable),
      .stopped_i      (stopped_i),
      .cfg_o          (cfg),
      .table_req_o    (table_req),
      .pilot_done_i   (pilot_done),
      .pilot_rdata_i  (pilot_rdata_i),
      .entry_done_i   (entry_done),
      .entry_rdata_i  (entry_rdata_i),
      .stat_i         (stat_i),
      .irq_o          (irq)
  );

  // ==========================================================================
  // Checker
  // ==========================================================================
  macl_sig_csr_sva #(
      .Class0Capacity(Class0Capacity),
      .Class1Capacity(Class1Capacity),
      .Class2Capacity(Class2Capacity),
      .CheckAxi      (CheckAxi),
      .CheckReads    (CheckReads),
      .CheckOutputs  (CheckOutputs),
      .CheckTable    (CheckTable),
      .CheckErrors   (CheckErrors),
      .CheckCounters (CheckCounters),
      .CheckCover    (CheckCover),
      .ResponseBound (ResponseBound)
  ) u_sva (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .awvalid_i    (awvalid_i),
      .awready_i    (awready),
      .awaddr_i     (awaddr_i),
      .awprot_i     (awprot_i),
      .wvalid_i     (wvalid_i),
      .wready_i     (wready),
      .wdata_i      (wdata_i),
      .wstrb_i      (wstrb_i),
      .bvalid_i     (bvalid),
      .bready_i     (bready_i),
      .bresp_i      (bresp),
      .arvalid_i    (arvalid_i),
      .arready_i    (arready),
      .araddr_i     (araddr_i),
      .arprot_i     (arprot_i),
      .rvalid_i     (rvalid),
      .rready_i     (rready_i),
      .rdata_i      (rdata),
      .rresp_i      (rresp),
      .enable_i     (enable),
      .stopped_i    (stopped_i),
      .cfg_i        (cfg),
      .table_req_i  (table_req),
      .pilot_done_i (pilot_done),
      .pilot_rdata_i(pilot_rdata_i),
      .entry_done_i (entry_done),
      .entry_rdata_i(entry_rdata_i),
      .stat_i       (stat_i),
      .irq_i        (irq)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Reset in the first cycle, free afterwards. Only the proof relies on an
  // initial value.
  logic first_q = 1'b1;
  logic up_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Inputs of the previous cycle
  logic                  awvalid_q;
  logic [AXI_ADDR_W-1:0] awaddr_q;
  logic [           2:0] awprot_q;
  logic                  wvalid_q;
  logic [AXI_DATA_W-1:0] wdata_q;
  logic [           3:0] wstrb_q;
  logic                  arvalid_q;
  logic [AXI_ADDR_W-1:0] araddr_q;
  logic [           2:0] arprot_q;
  logic                  awready_q;
  logic                  wready_q;
  logic                  arready_q;
  logic                  stopped_q;

  always_ff @(posedge clk_i) begin
    awvalid_q <= awvalid_i;
    awaddr_q  <= awaddr_i;
    awprot_q  <= awprot_i;
    wvalid_q  <= wvalid_i;
    wdata_q   <= wdata_i;
    wstrb_q   <= wstrb_i;
    arvalid_q <= arvalid_i;
    araddr_q  <= araddr_i;
    arprot_q  <= arprot_i;
    awready_q <= awready;
    wready_q  <= wready;
    arready_q <= arready;
    stopped_q <= stopped_i;
  end

  // The master holds a request until it is taken. The matcher is stopped
  // out of reset, stays stopped while ENABLE is clear, and stops only after
  // its last event, which the harness places where no access is open.
  // Events are handed over only while the matcher runs.
  logic held;
  logic access_open;

  assign held = rst_ni && up_q;
  assign access_open = u_sva.u_model.aw_open_q || u_sva.u_model.w_open_q || u_sva.u_model.ar_open_q;

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (held && awvalid_q && !awready_q) begin
      assume (awvalid_i && awaddr_i == awaddr_q && awprot_i == awprot_q);
    end
    if (held && wvalid_q && !wready_q) begin
      assume (wvalid_i && wdata_i == wdata_q && wstrb_i == wstrb_q);
    end
    if (held && arvalid_q && !arready_q) begin
      assume (arvalid_i && araddr_i == araddr_q && arprot_i == arprot_q);
    end

    if (!rst_ni || !up_q) assume (stopped_i);
    if (stopped_i) assume (!enable);
    if (held && stopped_q && !enable) assume (stopped_i);
    if (held && !stopped_q && stopped_i) begin
      assume (!access_open && !u_sva.u_model.aw_taken && !u_sva.u_model.w_taken && !u_sva.u_model.ar_taken);
    end

    if (!rst_ni || stopped_i) assume (stat_i == '0);
    if (stat_i.framing_err || stat_i.oversize) assume (stat_i.packet);
    assume (!(stat_i.packet && stat_i.match));
  end

  // ==========================================================================
  // Table units
  // ==========================================================================
  // Both units answer every request exactly three cycles later, and the entry
  // table reads 0 above the class's longest signature, as their own proofs
  // show. Read data is free.
  logic                [TABLE_LATENCY-1:0] pilot_pipe_q;
  logic                [TABLE_LATENCY-1:0] entry_pipe_q;
  macl_sig_table_req_t [TABLE_LATENCY-1:0] req_pipe_q;
  macl_sig_table_req_t                     done_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_pipe_q <= '0;
      entry_pipe_q <= '0;
    end else begin
      pilot_pipe_q <= {
        pilot_pipe_q[TABLE_LATENCY-2:0], table_req.valid && table_req.table_sel == SIG_TABLE_PILOT
      };
      entry_pipe_q <= {
        entry_pipe_q[TABLE_LATENCY-2:0], table_req.valid && table_req.table_sel == SIG_TABLE_ENTRY
      };
    end
  end

  always_ff @(posedge clk_i) begin
    req_pipe_q <= {req_pipe_q[TABLE_LATENCY-2:0], table_req};
  end

  assign pilot_done = pilot_pipe_q[TABLE_LATENCY-1];
  assign entry_done = entry_pipe_q[TABLE_LATENCY-1];
  assign done_req   = req_pipe_q[TABLE_LATENCY-1];

  always_comb begin
    if (entry_done) begin
      for (int unsigned i = 0; i < SIG_MAX_BYTES; i++) begin
        if (i >= class_max_len(32'(done_req.cls))) assume (entry_rdata_i.bytes[i] == 8'h00);
      end
    end
  end

endmodule
