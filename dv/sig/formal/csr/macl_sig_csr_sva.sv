// ============================================================================
// macl_sig_csr_sva.sv
// Register block checker against a reference register model
// ============================================================================

`include "macl_assert.svh"

// A property is an immediate assertion in the proof, where the concurrent
// macros are compiled out, and a concurrent one sampled at the clock edge in
// simulation. Both forms check the same expression in every cycle.
`ifdef MACL_ASSERTIONS_ON
`define MACL_CSR_CHECK(name, cond, prop) `MACL_ASSERT(name, (cond) |-> (prop))
`define MACL_CSR_CHECK_RESET(name, prop) \
  `MACL_ASSERT_CLK(name, !rst_ni && edge_seen_q |-> (prop), clk_i, 1'b1)
`define MACL_CSR_COVER(name, prop) `MACL_COVER(name, prop)
`else
`define MACL_CSR_CHECK(name, cond, prop) always_comb if (rst_ni && (cond)) assert (prop);
`define MACL_CSR_CHECK_RESET(name, prop) always_comb if (!rst_ni) assert (prop);
`define MACL_CSR_COVER(name, prop) always_comb cover (rst_ni && (prop));
`endif

module macl_sig_csr_sva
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

    // AXI4-Lite slave
    input logic                  awvalid_i,
    input logic                  awready_i,
    input logic [AXI_ADDR_W-1:0] awaddr_i,
    input logic [           2:0] awprot_i,
    input logic                  wvalid_i,
    input logic                  wready_i,
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic [           3:0] wstrb_i,
    input logic                  bvalid_i,
    input logic                  bready_i,
    input logic [           1:0] bresp_i,
    input logic                  arvalid_i,
    input logic                  arready_i,
    input logic [AXI_ADDR_W-1:0] araddr_i,
    input logic [           2:0] arprot_i,
    input logic                  rvalid_i,
    input logic                  rready_i,
    input logic [AXI_DATA_W-1:0] rdata_i,
    input logic [           1:0] rresp_i,

    // Matcher control
    input logic          enable_i,
    input logic          stopped_i,
    input macl_sig_cfg_t cfg_i,

    // Table port
    input macl_sig_table_req_t               table_req_i,
    input logic                              pilot_done_i,
    input logic                [PILOT_W-1:0] pilot_rdata_i,
    input logic                              entry_done_i,
    input macl_sig_entry_t                   entry_rdata_i,

    // Events handed over
    input macl_sig_stat_t stat_i,
    input logic           irq_i
);

  localparam capacity_t Capacity = {
    AXI_DATA_W'(Class2Capacity), AXI_DATA_W'(Class1Capacity), AXI_DATA_W'(Class0Capacity)
  };

`ifdef MACL_ASSERTIONS_ON
  // The flops of a bench that starts from random state take their reset
  // value at the first clock edge, so checks in reset start one edge later.
  bit edge_seen_q;

  initial edge_seen_q = 1'b0;

  always @(posedge clk_i) edge_seen_q <= 1'b1;
`endif

  // ==========================================================================
  // Reference model
  // ==========================================================================
  model_t model;

  macl_sig_csr_model #(
      .Class0Capacity(Class0Capacity),
      .Class1Capacity(Class1Capacity),
      .Class2Capacity(Class2Capacity),
      .ResponseBound (ResponseBound)
  ) u_model (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .awvalid_i    (awvalid_i),
      .awready_i    (awready_i),
      .awaddr_i     (awaddr_i),
      .wvalid_i     (wvalid_i),
      .wready_i     (wready_i),
      .wdata_i      (wdata_i),
      .wstrb_i      (wstrb_i),
      .bvalid_i     (bvalid_i),
      .bready_i     (bready_i),
      .bresp_i      (bresp_i),
      .arvalid_i    (arvalid_i),
      .arready_i    (arready_i),
      .araddr_i     (araddr_i),
      .rvalid_i     (rvalid_i),
      .rready_i     (rready_i),
      .rdata_i      (rdata_i),
      .rresp_i      (rresp_i),
      .stopped_i    (stopped_i),
      .table_req_i  (table_req_i),
      .pilot_done_i (pilot_done_i),
      .pilot_rdata_i(pilot_rdata_i),
      .entry_done_i (entry_done_i),
      .entry_rdata_i(entry_rdata_i),
      .stat_i       (stat_i),
      .model_o      (model)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The proof assumes these of the master, the stopped gate, the events unit
  // and the table units, so simulation checks them.
  logic entry_zero;

  always_comb begin
    entry_zero = 1'b1;
    for (int unsigned i = 0; i < SIG_MAX_BYTES; i++) begin
      if (i >= class_max_len(32'(model.done_req.cls)) && entry_rdata_i.bytes[i] != 8'h00) begin
        entry_zero = 1'b0;
      end
    end
  end

  `MACL_ASSERT_HANDSHAKE(EnvAwHeld_A, awvalid_i, awready_i, {awaddr_i, awprot_i})
  `MACL_ASSERT_HANDSHAKE(EnvWHeld_A, wvalid_i, wready_i, {wdata_i, wstrb_i})
  `MACL_ASSERT_HANDSHAKE(EnvArHeld_A, arvalid_i, arready_i, {araddr_i, arprot_i})
  `MACL_ASSERT_CLK(EnvStoppedInReset_A, !rst_ni && edge_seen_q |-> stopped_i, clk_i, 1'b1)
  `MACL_ASSERT(EnvStoppedAfterReset_A, !model.up |-> stopped_i)
  `MACL_ASSERT(EnvStoppedDisabled_A, stopped_i |-> !enable_i)
  `MACL_ASSERT(EnvStoppedHeld_A, model.up && model.stopped_prev && !enable_i |-> stopped_i)
  `MACL_ASSERT(EnvStatStopped_A, stopped_i |-> stat_i == '0)
  `MACL_ASSERT(EnvStatPacket_A, stat_i.framing_err || stat_i.oversize |-> stat_i.packet)
  `MACL_ASSERT(EnvStatOne_A, !(stat_i.packet && stat_i.match))
  `MACL_ASSERT(EnvPilotTime_A, pilot_done_i == model.pilot_due)
  `MACL_ASSERT(EnvEntryTime_A, entry_done_i == model.entry_due)
  `MACL_ASSERT(EnvEntryZero_A, entry_done_i && !model.done_req.write |-> entry_zero)

  // ==========================================================================
  // Properties
  // ==========================================================================
  // --------------------------------------------------------------------------
  // AXI4-Lite slave
  // --------------------------------------------------------------------------
  if (CheckAxi) begin : g_axi
    // nothing taken or answered in reset, ready opens a cycle later
    `MACL_CSR_CHECK_RESET(ResetQuiet_A,
                          !awready_i && !wready_i && !arready_i && !bvalid_i && !rvalid_i
                          && !table_req_i.valid && !irq_i && !enable_i)
    `MACL_CSR_CHECK(ReadyAfterReset_A, !model.up, !awready_i && !wready_i && !arready_i)

    // a request offered in the first cycle out of reset is taken in the next
    `MACL_CSR_CHECK(ReadTakenAfterReset_A, model.up && !model.up2 && arvalid_i, arready_i)
    `MACL_CSR_CHECK(WriteTakenAfterReset_A, model.up && !model.up2 && awvalid_i && wvalid_i,
                    awready_i && wready_i)

    // a response only for an open request, once
    `MACL_CSR_CHECK(BvalidOpen_A, bvalid_i, model.pair_open)
    `MACL_CSR_CHECK(RvalidOpen_A, rvalid_i, model.ar_open)
    `MACL_CSR_CHECK(BOnce_A, model.b_new, !model.b_served)
    `MACL_CSR_CHECK(ROnce_A, model.r_new, !model.r_served)
    `MACL_CSR_CHECK(BRApart_A, 1'b1, !(model.b_new && model.r_new))

    // held responses stay stable
    `MACL_CSR_CHECK(BHeld_A, model.b_held, bvalid_i && bresp_i == model.bresp_prev)
    `MACL_CSR_CHECK(RHeld_A, model.r_held,
                    rvalid_i && rresp_i == model.rresp_prev && rdata_i == model.rdata_prev)

    // one request of each kind open at a time
    `MACL_CSR_CHECK(OneWriteAddress_A, model.aw_taken, !model.aw_open || model.b_taken)
    `MACL_CSR_CHECK(OneWriteData_A, model.w_taken, !model.w_open || model.b_taken)
    `MACL_CSR_CHECK(OneRead_A, model.ar_taken, !model.ar_open || model.r_taken)

    // order of service
    `MACL_CSR_CHECK(WriteFirst_A, model.r_new,
                    !(model.write_first && model.pair_open && !model.b_served))
    `MACL_CSR_CHECK(ReadFirst_A, model.b_new, !model.read_first)

    // no request waits past the bound
    `MACL_CSR_CHECK(Progress_A, 1'b1, model.stall < ResponseBound)
  end

  // --------------------------------------------------------------------------
  // Accesses
  // --------------------------------------------------------------------------
  if (CheckReads) begin : g_reads
    logic [AXI_DATA_W-1:0] expected_rdata;
    logic                  served_read;
    logic                  status_ok;
    logic                  held_register;

    assign expected_rdata = read_value(model.regs, Capacity, model.ar_addr);
    assign served_read = model.r_new && model.ar_open;
    assign status_ok = rdata_i[AXI_DATA_W-1:1] == '0
        && (rdata_i[0] ? model.seen_stopped || stopped_i : model.seen_running || !stopped_i);
    assign held_register = model.ar_addr != ADDR_STATUS && model.ar_addr != ADDR_ERR_STATUS && !in_range(
        model.ar_addr, ADDR_PACKETS, 3
    );

    `MACL_CSR_CHECK(WriteResponse_A, model.b_new && model.pair_open,
                    bresp_i == (model.w_okay ? RESP_OKAY : RESP_SLVERR))
    `MACL_CSR_CHECK(ReadResponse_A, served_read,
                    rresp_i == (model.r_okay ? RESP_OKAY : RESP_SLVERR))
    `MACL_CSR_CHECK(RefusedReadZero_A, served_read && !model.r_okay, rdata_i == '0)
    `MACL_CSR_CHECK(StatusRead_A, served_read && model.r_okay && model.ar_addr == ADDR_STATUS,
                    status_ok)
    `MACL_CSR_CHECK(ReadValue_A, served_read && model.r_okay && held_register,
                    rdata_i == expected_rdata)
  end

  // Control outputs follow the registers, old or new while a write is open
  // and new once it is answered
  if (CheckOutputs) begin : g_outputs
    logic write_served;
    logic write_pending;
    logic between;

    assign write_served  = model.b_new && model.pair_open;
    assign write_pending = !write_served && model.pair_open && !model.b_served;

    always_comb begin
      between = enable_i == model.regs.enable || enable_i == model.regs_new.enable;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        between &= cfg_i.count[c] == model.regs.count[c] || cfg_i.count[c] == model.regs_new.count[c];
        between &= cfg_i.seed[c] == model.regs.seed[c] || cfg_i.seed[c] == model.regs_new.seed[c];
      end
    end

    `MACL_CSR_CHECK(OutputsNew_A, write_served,
                    enable_i == model.regs_new.enable && cfg_i.count == model.regs_new.count && cfg_i.seed == model.regs_new.seed)
    `MACL_CSR_CHECK(OutputsBetween_A, write_pending, between)
    `MACL_CSR_CHECK(OutputsHeld_A, !write_served && !write_pending,
                    enable_i == model.regs.enable && cfg_i.count == model.regs.count && cfg_i.seed == model.regs.seed)
  end

  // one table request for an accepted table command, none otherwise
  if (CheckTable) begin : g_table
    logic                 table_expected;
    logic [SIG_LEN_W-1:0] max_len;
    logic                 fields_ok;
    logic                 bytes_ok;

    assign table_expected = model.is_tbl_cmd && model.pair_open && !model.b_served && !model.requested;
    assign fields_ok = table_req_i.write == !model.is_table_read
        && table_req_i.table_sel == macl_sig_table_e'(model.w_data[CMD_TABLE_BIT])
        && table_req_i.cls == model.w_data[CMD_CLASS_LSB+:CLASS_W]
        && table_req_i.index == model.w_data[INDEX_W-1:0];

    always_comb begin
      max_len = '0;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (model.w_data[CMD_CLASS_LSB+:CLASS_W] == CLASS_W'(c)) begin
          max_len = SIG_LEN_W'(class_max_len(c));
        end
      end
    end

    always_comb begin
      bytes_ok = table_req_i.entry.id == model.regs.stage_id
          && table_req_i.entry.length == model.regs.stage_length;
      for (int unsigned i = 0; i < SIG_MAX_BYTES; i++) begin
        if (i < 32'(max_len)) begin
          bytes_ok &= table_req_i.entry.bytes[i] == model.regs.stage_bytes[i/4][8*(i%4)+:8];
        end
      end
    end

    // a table command is answered after its table
    `MACL_CSR_CHECK(TableBeforeResponse_A, model.b_new && model.pair_open && model.is_tbl_cmd,
                    model.requested && model.answered)
    `MACL_CSR_CHECK(TableExpected_A, table_req_i.valid, table_expected)
    `MACL_CSR_CHECK(TableStopped_A, table_req_i.valid, stopped_i)
    `MACL_CSR_CHECK(TableFields_A, table_req_i.valid, fields_ok)
    `MACL_CSR_CHECK(TablePilot_A,
                    table_req_i.valid && !model.is_table_read && !model.w_data[CMD_TABLE_BIT],
                    table_req_i.pilot == model.regs.stage_pilot)
    `MACL_CSR_CHECK(TableEntry_A,
                    table_req_i.valid && !model.is_table_read && model.w_data[CMD_TABLE_BIT],
                    bytes_ok)
  end

  // --------------------------------------------------------------------------
  // Sticky errors, interrupt, counters and status
  // --------------------------------------------------------------------------
  if (CheckErrors) begin : g_errors
    // Bounds on ERR_STATUS and IRQ_ENABLE in the previous cycle
    err_t err_lo_prev_q;
    err_t err_hi_prev_q;
    err_t enable_lo_prev_q;
    err_t enable_hi_prev_q;
    err_t err_lo;
    err_t err_hi;
    err_t enable_lo;
    err_t enable_hi;
    logic err_read_ok;

    always_comb begin
      err_lo    = model.err & ~model.unsure;
      err_hi    = model.err | model.unsure;
      enable_lo = model.regs.irq_enable;
      enable_hi = model.regs.irq_enable;
      if (model.pair_open && !model.b_served) begin
        err_lo    = err_lo & ~model.w_clear;
        err_hi    = err_hi | model.w_refusal_any;
        enable_lo = enable_lo & model.regs_new.irq_enable;
        enable_hi = enable_hi | model.regs_new.irq_enable;
      end
      if (model.ar_open && !model.r_served) err_hi = err_hi | model.r_refusal_any;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_lo_prev_q    <= '0;
        err_hi_prev_q    <= '0;
        enable_lo_prev_q <= '0;
        enable_hi_prev_q <= '0;
      end else begin
        err_lo_prev_q    <= err_lo;
        err_hi_prev_q    <= err_hi;
        enable_lo_prev_q <= enable_lo;
        enable_hi_prev_q <= enable_hi;
      end
    end

    assign err_read_ok = rdata_i[AXI_DATA_W-1:ERR_BITS] == '0
        && (rdata_i[ERR_BITS-1:0] & model.err_read_lo) == model.err_read_lo
        && (rdata_i[ERR_BITS-1:0] & ~(model.err | model.unsure)) == '0;

    // interrupt level one cycle after the bits
    `MACL_CSR_CHECK(IrqSet_A, |(err_lo_prev_q & enable_lo_prev_q), irq_i)
    `MACL_CSR_CHECK(IrqClear_A, !(|(err_hi_prev_q & enable_hi_prev_q)), !irq_i)
    `MACL_CSR_CHECK(
        ErrStatusRead_A,
        model.r_new && model.ar_open && model.r_okay && model.ar_addr == ADDR_ERR_STATUS,
        err_read_ok)
  end

  // counters read between their values at the ends of the read window
  if (CheckCounters) begin : g_counters
    logic counter_read;

    assign counter_read = model.r_new && model.ar_open && model.r_okay;

    `MACL_CSR_CHECK(PacketsRead_A, counter_read && model.ar_addr == ADDR_PACKETS,
                    model.packets_turned
                    || rdata_i - model.packets_low <= model.packets_now - model.packets_low)
    `MACL_CSR_CHECK(MatchesRead_A, counter_read && model.ar_addr == ADDR_MATCHES,
                    model.matches_turned
                    || rdata_i - model.matches_low <= model.matches_now - model.matches_low)
    `MACL_CSR_CHECK(FramingRead_A, counter_read && model.ar_addr == ADDR_FRAMING,
                    model.framing_turned
                    || rdata_i - model.framing_low <= model.framing_now - model.framing_low)
  end

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
  if (CheckCover) begin : g_cover
    logic pilot_read_q;
    logic entry_read_q;
    logic served_read;
    logic served_write;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pilot_read_q <= 1'b0;
        entry_read_q <= 1'b0;
      end else begin
        if (pilot_done_i && !model.done_req.write) pilot_read_q <= 1'b1;
        if (entry_done_i && !model.done_req.write) entry_read_q <= 1'b1;
      end
    end

    assign served_read  = model.r_new && model.ar_open;
    assign served_write = model.b_new && model.pair_open;

    `MACL_CSR_COVER(RbPilotRead_C, served_read && pilot_read_q && model.ar_addr == ADDR_RB_PILOT)
    `MACL_CSR_COVER(RbMetaRead_C, served_read && entry_read_q && model.ar_addr == ADDR_RB_META)
    `MACL_CSR_COVER(
        EntryWrite_C,
        served_write && model.is_tbl_cmd && model.w_data[CMD_TABLE_BIT] && !model.is_table_read)
    `MACL_CSR_COVER(CountRange_C, served_write && model.w_refusal[ERR_COUNT_RANGE])
    `MACL_CSR_COVER(EntryLength_C, served_write && model.w_refusal[ERR_ENTRY_LENGTH])
    `MACL_CSR_COVER(IndexRange_C, served_write && model.w_refusal[ERR_INDEX_RANGE])
    `MACL_CSR_COVER(BusyWrite_C, served_write && model.w_refusal[ERR_BUSY])
    `MACL_CSR_COVER(BusyRead_C, served_read && model.r_refusal[ERR_BUSY])
    `MACL_CSR_COVER(CountWrite_C, served_write && model.w_okay && in_range(
                    model.aw_addr, ADDR_COUNT0, NUM_CLASSES))
    `MACL_CSR_COVER(
        UnsureRead_C,
        served_read && model.r_okay && model.ar_addr == ADDR_ERR_STATUS && model.unsure != '0)
    `MACL_CSR_COVER(PacketsRead_C, served_read && model.ar_addr == ADDR_PACKETS && rdata_i != '0)
    `MACL_CSR_COVER(WriteFirst_C, served_write && model.write_first && model.ar_open)
    `MACL_CSR_COVER(ReadFirst_C, served_read && model.read_first)
    `MACL_CSR_COVER(Irq_C, irq_i)
  end

endmodule

`undef MACL_CSR_CHECK
`undef MACL_CSR_CHECK_RESET
`undef MACL_CSR_COVER
