// ============================================================================
// macl_sig_top.sv
// Signature matcher top level
// ============================================================================

`include "macl_assert.svh"

module macl_sig_top
  import macl_sig_pkg::*;
#(
    parameter int unsigned BeatBytes      = macl_sig_pkg::BEAT_BYTES,
    parameter int unsigned Class0Capacity = macl_sig_pkg::CLASS0_CAPACITY,
    parameter int unsigned Class1Capacity = macl_sig_pkg::CLASS1_CAPACITY,
    parameter int unsigned Class2Capacity = macl_sig_pkg::CLASS2_CAPACITY,
    parameter int unsigned RecordDepth    = macl_sig_pkg::RECORD_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    // Payload stream
    input  logic                      pay_valid_i,
    output logic                      pay_ready_o,
    input  logic [BeatBytes-1:0][7:0] pay_data_i,
    input  logic [BeatBytes-1:0]      pay_keep_i,
    input  logic                      pay_last_i,
    input  logic [    TAG_W-1:0]      pay_tag_i,

    // Event stream
    output logic            evt_valid_o,
    input  logic            evt_ready_i,
    output macl_sig_event_t evt_o,

    // AXI4-Lite slave
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [           2:0] s_axi_awprot_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [           3:0] s_axi_wstrb_i,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [           1:0] s_axi_bresp_o,
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [           2:0] s_axi_arprot_i,
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [           1:0] s_axi_rresp_o,

    // Interrupt
    output logic irq_o
);

  localparam int unsigned WindowBytes = HIST_BYTES + BeatBytes;
  localparam int unsigned WindowDelay = HASH_STAGES + INDEX_STAGES;
  localparam int unsigned CtxDelay = HASH_STAGES + INDEX_STAGES + VERIFY_STAGES;

  `MACL_ASSERT_STATIC(BeatBytesPowerOfTwo_A, BeatBytes >= 2 && (BeatBytes & (BeatBytes - 1)) == 0)
  `MACL_ASSERT_STATIC(LatencyInBudget_A, LATENCY <= 16)

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  logic rst_n;

  macl_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // --------------------------------------------------------------------------
  // Internal nets
  // --------------------------------------------------------------------------
  // control
  logic                                                                enable;
  logic                                                                stopped;
  logic                                                                frontend_idle;
  logic                                                                events_idle;
  logic                [            1:0]                               credit_ret;
  macl_sig_cfg_t                                                       cfg;
  macl_sig_table_req_t                                                 table_req;
  logic                                                                pilot_done;
  logic                [    PILOT_W-1:0]                               pilot_rdata;
  logic                                                                entry_done;
  macl_sig_entry_t                                                     entry_rdata;
  macl_sig_stat_t                                                      stat;

  // front end, stage I1
  logic                                                                beat_valid_i1;
  macl_sig_ctx_t                                                       ctx_i1;
  logic                [WindowBytes-1:0][            7:0]              window_i1;
  logic                [  BeatBytes-1:0][  SIG_LEN_W-1:0]              avail_i1;
  logic                [  BeatBytes-1:0][NUM_CLASSES-1:0]              key_valid_i1;

  // hash, stage H3
  logic                [  BeatBytes-1:0][NUM_CLASSES-1:0]              key_valid_h3;
  macl_sig_hash_t      [  BeatBytes-1:0][NUM_CLASSES-1:0]              hash_h3;

  // index, stage M2
  logic                [  BeatBytes-1:0][NUM_CLASSES-1:0]              lookup_valid_m2;
  logic                [  BeatBytes-1:0][NUM_CLASSES-1:0][INDEX_W-1:0] index_m2;
  logic                [WindowBytes-1:0][            7:0]              window_m2;
  logic                [  BeatBytes-1:0][  SIG_LEN_W-1:0]              avail_m2;

  // verify, stage C2
  logic                [  BeatBytes-1:0][NUM_CLASSES-1:0]              hit_c2;
  logic                [  BeatBytes-1:0][NUM_CLASSES-1:0][   ID_W-1:0] id_c2;
  logic                                                                beat_valid_c2;
  macl_sig_ctx_t                                                       ctx_c2;

  // --------------------------------------------------------------------------
  // Stopped state
  // --------------------------------------------------------------------------
  assign stopped = !enable && frontend_idle && events_idle;

  // --------------------------------------------------------------------------
  // Stream front end
  // --------------------------------------------------------------------------
  macl_sig_frontend #(
      .BeatBytes  (BeatBytes),
      .RecordDepth(RecordDepth)
  ) u_frontend (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .pay_valid_i (pay_valid_i),
      .pay_ready_o (pay_ready_o),
      .pay_data_i  (pay_data_i),
      .pay_keep_i  (pay_keep_i),
      .pay_last_i  (pay_last_i),
      .pay_tag_i   (pay_tag_i),
      .enable_i    (enable),
      .credit_ret_i(credit_ret),
      .idle_o      (frontend_idle),
      .beat_valid_o(beat_valid_i1),
      .ctx_o       (ctx_i1),
      .window_o    (window_i1),
      .avail_o     (avail_i1),
      .key_valid_o (key_valid_i1)
  );

  // --------------------------------------------------------------------------
  // Hash
  // --------------------------------------------------------------------------
  macl_sig_hash #(
      .BeatBytes(BeatBytes)
  ) u_hash (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .seed_i     (cfg.seed),
      .key_valid_i(key_valid_i1),
      .window_i   (window_i1),
      .key_valid_o(key_valid_h3),
      .hash_o     (hash_h3)
  );

  // --------------------------------------------------------------------------
  // Index
  // --------------------------------------------------------------------------
  macl_sig_index #(
      .BeatBytes     (BeatBytes),
      .Class0Capacity(Class0Capacity),
      .Class1Capacity(Class1Capacity),
      .Class2Capacity(Class2Capacity)
  ) u_index (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .count_i       (cfg.count),
      .key_valid_i   (key_valid_h3),
      .hash_i        (hash_h3),
      .lookup_valid_o(lookup_valid_m2),
      .index_o       (index_m2),
      .table_req_i   (table_req),
      .table_done_o  (pilot_done),
      .pilot_rdata_o (pilot_rdata)
  );

  // window and valid lengths wait for the index
  macl_delay #(
      .Width($bits(window_i1) + $bits(avail_i1)),
      .Depth(WindowDelay)
  ) u_window_delay (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   ({window_i1, avail_i1}),
      .q_o   ({window_m2, avail_m2})
  );

  // --------------------------------------------------------------------------
  // Verify
  // --------------------------------------------------------------------------
  macl_sig_verify #(
      .BeatBytes     (BeatBytes),
      .Class0Capacity(Class0Capacity),
      .Class1Capacity(Class1Capacity),
      .Class2Capacity(Class2Capacity)
  ) u_verify (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .lookup_valid_i(lookup_valid_m2),
      .index_i       (index_m2),
      .window_i      (window_m2),
      .avail_i       (avail_m2),
      .hit_o         (hit_c2),
      .id_o          (id_c2),
      .table_req_i   (table_req),
      .table_done_o  (entry_done),
      .entry_rdata_o (entry_rdata)
  );

  // beat context waits for the compare
  macl_delay #(
      .Width(1 + $bits(macl_sig_ctx_t)),
      .Depth(CtxDelay)
  ) u_ctx_delay (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   ({beat_valid_i1, ctx_i1}),
      .q_o   ({beat_valid_c2, ctx_c2})
  );

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  macl_sig_events #(
      .BeatBytes  (BeatBytes),
      .RecordDepth(RecordDepth)
  ) u_events (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .beat_valid_i(beat_valid_c2),
      .ctx_i       (ctx_c2),
      .hit_i       (hit_c2),
      .id_i        (id_c2),
      .credit_ret_o(credit_ret),
      .evt_valid_o (evt_valid_o),
      .evt_ready_i (evt_ready_i),
      .evt_o       (evt_o),
      .idle_o      (events_idle),
      .stat_o      (stat)
  );

  // --------------------------------------------------------------------------
  // Control and status
  // --------------------------------------------------------------------------
  macl_sig_csr #(
      .Class0Capacity(Class0Capacity),
      .Class1Capacity(Class1Capacity),
      .Class2Capacity(Class2Capacity)
  ) u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awprot_i (s_axi_awprot_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arprot_i (s_axi_arprot_i),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .enable_o       (enable),
      .stopped_i      (stopped),
      .cfg_o          (cfg),
      .table_req_o    (table_req),
      .pilot_done_i   (pilot_done),
      .pilot_rdata_i  (pilot_rdata),
      .entry_done_i   (entry_done),
      .entry_rdata_i  (entry_rdata),
      .stat_i         (stat),
      .irq_o          (irq_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT_HANDSHAKE(EventHandshake_A, evt_valid_o, evt_ready_i, evt_o)
  `MACL_ASSERT_KNOWN(PayReadyKnown_A, pay_ready_o)
  `MACL_ASSERT_KNOWN(EventValidKnown_A, evt_valid_o)
  `MACL_ASSERT(NoTableAccessWhileRunning_A, table_req.valid |-> stopped)

endmodule
