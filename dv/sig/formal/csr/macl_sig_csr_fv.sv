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
    parameter bit          CheckInduct    = 1'b0,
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

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // The block commits a write at the edge that serves it and the model one
  // cycle later, at the edge of its B response, so in the cycle between the
  // block holds the model's next registers.
  if (CheckInduct) begin : g_induct
    regs_t                   design_regs;
    regs_t                   model_regs;
    logic                    b_due;
    logic  [TABLE_LATENCY:0] table_stage;
    err_t                    known;

    always_comb begin
      design_regs            = '0;
      design_regs.enable     = u_dut.enable_q;
      design_regs.irq_enable = u_dut.irq_enable_q;
      design_regs.count      = u_dut.count_q;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        design_regs.seed[c] = {u_dut.seed_q[2*c+1], u_dut.seed_q[2*c]};
      end
      design_regs.stage_bytes  = u_dut.u_table.stage_bytes_q;
      design_regs.stage_id     = u_dut.u_table.stage_meta_q[META_ID_LSB+:ID_W];
      design_regs.stage_length = u_dut.u_table.stage_meta_q[META_LENGTH_LSB+:SIG_LEN_W];
      design_regs.stage_pilot  = u_dut.u_table.stage_pilot_q[PILOT_W-1:0];
      design_regs.rb_bytes     = u_dut.u_table.rb_bytes_q;
      design_regs.rb_id        = u_dut.u_table.rb_id_q;
      design_regs.rb_length    = u_dut.u_table.rb_length_q;
      design_regs.rb_pilot     = u_dut.u_table.rb_pilot_q;
    end

    // A B response presented in this cycle for the first time
    assign b_due       = u_dut.u_axi.bvalid_q && !u_sva.u_model.b_held_q;
    assign model_regs  = b_due ? u_sva.u_model.regs_new : u_sva.u_model.regs_q;
    assign table_stage = {pilot_pipe_q | entry_pipe_q, u_dut.u_table.table_valid_q};
    assign known       = ~(u_sva.u_model.unsure_q & u_sva.u_model.unsure_served);

    // Port slots and responses
    always_comb begin
      if (rst_ni) begin
        assert (up_q == u_sva.u_model.up_q && up_q == u_dut.u_axi.port_open_q);
        assert (!u_sva.u_model.up2_q || u_sva.u_model.up_q);
        // nothing is taken before the port opens
        if (!up_q) begin
          assert (!u_sva.u_model.aw_open_q && !u_sva.u_model.w_open_q);
          assert (!u_sva.u_model.ar_open_q && stopped_q);
        end
        assert (u_sva.u_model.aw_open_q == u_dut.u_axi.aw_held_q);
        assert (u_sva.u_model.w_open_q == u_dut.u_axi.w_held_q);
        assert (u_sva.u_model.ar_open_q == u_dut.u_axi.ar_held_q);
        if (u_sva.u_model.aw_open_q) assert (u_sva.u_model.aw_addr_q == u_dut.u_axi.aw_addr_q);
        if (u_sva.u_model.w_open_q) begin
          assert (u_sva.u_model.w_data_q == u_dut.u_axi.w_data_q);
          assert (u_sva.u_model.w_strb_q == u_dut.u_axi.w_strb_q);
        end
        if (u_sva.u_model.ar_open_q) assert (u_sva.u_model.ar_addr_q == u_dut.u_axi.ar_addr_q);

        assert (u_sva.u_model.b_served_q == u_sva.u_model.b_held_q);
        assert (u_sva.u_model.r_served_q == u_sva.u_model.r_held_q);
        assert (!u_sva.u_model.b_held_q || u_dut.u_axi.bvalid_q);
        assert (!u_sva.u_model.r_held_q || u_dut.u_axi.rvalid_q);
        assert (!u_dut.u_axi.bvalid_q || (u_dut.u_axi.aw_held_q && u_dut.u_axi.w_held_q));
        assert (!u_dut.u_axi.rvalid_q || u_dut.u_axi.ar_held_q);
        assert (!(u_dut.u_axi.bvalid_q && u_dut.u_axi.rvalid_q));
        if (u_sva.u_model.b_held_q) assert (u_sva.u_model.bresp_q == u_dut.u_axi.bresp_q);
        if (u_sva.u_model.r_held_q) begin
          assert (u_sva.u_model.rresp_q == u_dut.u_axi.rresp_q);
          assert (u_sva.u_model.rdata_q == u_dut.u_axi.rdata_q);
        end
      end
    end

    // Stopped state
    always_comb begin
      if (rst_ni) begin
        assert (stopped_q == u_sva.u_model.stopped_q);

        // no stopped rise meets an access here, so no race is flagged
        assert (!u_sva.u_model.w_rose_q && !u_sva.u_model.r_rose_q);
      end
    end

    // Table command
    always_comb begin
      if (rst_ni) begin
        assert (pilot_pipe_q == u_sva.u_model.pilot_pipe_q);
        assert (entry_pipe_q == u_sva.u_model.entry_pipe_q);
        assert (u_dut.u_table.table_wait_q == |table_stage);
        assert ((table_stage & (table_stage - 1'b1)) == '0);
        if (|pilot_pipe_q) assert (u_dut.u_table.table_sel_q == SIG_TABLE_PILOT);
        if (|entry_pipe_q) assert (u_dut.u_table.table_sel_q == SIG_TABLE_ENTRY);
        for (int unsigned k = 0; k < TABLE_LATENCY; k++) begin
          if (pilot_pipe_q[k] || entry_pipe_q[k]) begin
            assert (u_sva.u_model.req_pipe_q[k].write == u_dut.u_table.table_write_q);
            assert (u_sva.u_model.req_pipe_q[k].cls == u_dut.u_table.table_class_q);
            assert (req_pipe_q[k].cls == u_dut.u_table.table_class_q);
          end
        end

        if (u_dut.u_table.table_wait_q) begin
          assert (u_dut.u_axi.aw_held_q && u_dut.u_axi.w_held_q);
          assert (!u_dut.u_axi.bvalid_q && !u_dut.u_axi.rvalid_q);
          assert (stopped_q && !u_dut.enable_q);
          assert (u_sva.u_model.w_okay && u_sva.u_model.aw_addr_q == ADDR_TBL_CMD);
          assert (u_dut.u_table.table_write_q == !u_sva.u_model.w_data_q[CMD_READ_BIT]);
          assert (u_dut.u_table.table_sel_q
                  == macl_sig_table_e'(u_sva.u_model.w_data_q[CMD_TABLE_BIT]));
          assert (u_dut.u_table.table_class_q == u_sva.u_model.w_data_q[CMD_CLASS_LSB+:CLASS_W]);
          assert (u_dut.u_table.table_index_q == u_sva.u_model.w_data_q[INDEX_W-1:0]);
          assert (u_sva.u_model.requested_q == !u_dut.u_table.table_valid_q);
          assert (!u_sva.u_model.answered_q);
        end else begin
          assert (u_sva.u_model.requested_q == u_sva.u_model.answered_q);
          if (u_sva.u_model.requested_q) assert (u_dut.u_axi.bvalid_q);
        end
        if (b_due) assert (u_sva.u_model.is_tbl_cmd == u_sva.u_model.requested_q);
      end
    end

    // Registers, errors and counters
    always_comb begin
      if (rst_ni) begin
        assert (design_regs == model_regs);
        assert ((u_dut.u_table.stage_meta_q & ~META_MASK) == '0);
        assert (u_dut.u_table.stage_pilot_q[AXI_DATA_W-1:PILOT_W] == '0);
        if (b_due) begin
          assert (u_dut.u_axi.bresp_q == (u_sva.u_model.w_okay ? RESP_OKAY : RESP_SLVERR));
        end

        assert (((u_dut.err_q ^ u_sva.u_model.err_served) & known) == '0);
        assert ((u_sva.u_model.stat_err_q & ~u_sva.u_model.err_q) == '0);
        assert ((u_sva.u_model.stat_err_q & ~u_dut.err_q) == '0);
        if (u_sva.u_model.ar_open_q && !u_sva.u_model.r_served_q && !b_due) begin
          assert ((u_sva.u_model.err_lo_q & ~u_dut.err_q) == '0);
        end

        assert (u_dut.packets_q == u_sva.u_model.packets_q);
        assert (u_dut.matches_q == u_sva.u_model.matches_q);
        assert (u_dut.framing_q == u_sva.u_model.framing_q);
      end
    end

    // Counter wrap at 2^32, from any count the induction allows
    if (CheckCounters) begin : g_wrap
      localparam int unsigned Counters = 3;

      logic [Counters-1:0][AXI_DATA_W-1:0] count;
      logic [Counters-1:0][AXI_DATA_W-1:0] count_prev_q;
      logic [Counters-1:0]                 step_prev_q;

      assign count = {u_dut.framing_q, u_dut.matches_q, u_dut.packets_q};

      always_ff @(posedge clk_i) begin
        count_prev_q <= count;
        step_prev_q  <= {stat_i.framing_err, stat_i.match, stat_i.packet};
      end

      always_comb begin
        for (int unsigned k = 0; k < Counters; k++) begin
          if (rst_ni && step_prev_q[k] && count_prev_q[k] == '1) assert (count[k] == '0);
        end
      end
    end

    // Interrupt bounds of the checker
    if (CheckErrors) begin : g_errors
      always_comb begin
        if (rst_ni) begin
          assert ((u_sva.g_errors.err_lo & ~u_dut.err_q) == '0);
          assert ((u_dut.err_q & ~u_sva.g_errors.err_hi) == '0);
          assert ((u_sva.g_errors.enable_lo & ~u_dut.irq_enable_q) == '0);
          assert ((u_dut.irq_enable_q & ~u_sva.g_errors.enable_hi) == '0);
        end
      end
    end
  end

endmodule
