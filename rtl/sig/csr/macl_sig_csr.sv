// ============================================================================
// macl_sig_csr.sv
// Signature matcher registers, table command and interrupt
// ============================================================================

`include "macl_assert.svh"

module macl_sig_csr
  import macl_sig_pkg::*;
  import macl_sig_csr_pkg::*;
#(
    parameter int unsigned Class0Capacity = macl_sig_pkg::CLASS0_CAPACITY,
    parameter int unsigned Class1Capacity = macl_sig_pkg::CLASS1_CAPACITY,
    parameter int unsigned Class2Capacity = macl_sig_pkg::CLASS2_CAPACITY
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [AXI_PROT_W-1:0] s_axi_awprot_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb_i,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [AXI_RESP_W-1:0] s_axi_bresp_o,
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [AXI_PROT_W-1:0] s_axi_arprot_i,
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [AXI_RESP_W-1:0] s_axi_rresp_o,

    // Matcher control
    output logic          enable_o,
    input  logic          stopped_i,
    output macl_sig_cfg_t cfg_o,

    // Table port
    output macl_sig_table_req_t               table_req_o,
    input  logic                              pilot_done_i,
    input  logic                [PILOT_W-1:0] pilot_rdata_i,
    input  logic                              entry_done_i,
    input  macl_sig_entry_t                   entry_rdata_i,

    // Events handed over
    input  macl_sig_stat_t stat_i,
    output logic           irq_o
);

  // --------------------------------------------------------------------------
  // Class limits
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned ClassCodes = 2 ** CLASS_W;
  localparam int unsigned BucketSigs = 4;
  localparam int unsigned SeedRegs   = SEED_WORDS * NUM_CLASSES;
  localparam int unsigned SeedSelW   = $clog2(SeedRegs);
  // verilog_format: on

  localparam logic [NUM_CLASSES-1:0] CapacityOk = {
    $countones(Class2Capacity) == 1 && Class2Capacity inside {[BucketSigs : MAX_CAPACITY]},
    $countones(Class1Capacity) == 1 && Class1Capacity inside {[BucketSigs : MAX_CAPACITY]},
    $countones(Class0Capacity) == 1 && Class0Capacity inside {[BucketSigs : MAX_CAPACITY]}
  };

  `MACL_ASSERT_STATIC(CapacityRange_A, &CapacityOk)

  // ENABLE and the error bits each lie within one byte lane
  localparam int unsigned EnableLane = CTRL_ENABLE / BYTE_W;
  localparam int unsigned ErrLane = 0;

  `MACL_ASSERT_STATIC(ErrOneLane_A, ERR_W <= BYTE_W)

  // Class 3 reads as 0 and takes no length, so nothing fits it
  localparam logic [ClassCodes-1:0][SIZE_W-1:0] Capacity = {
    SIZE_W'(0), SIZE_W'(Class2Capacity), SIZE_W'(Class1Capacity), SIZE_W'(Class0Capacity)
  };
  localparam logic [ClassCodes-1:0][SIZE_W-1:0] Buckets = {
    SIZE_W'(0),
    SIZE_W'(Class2Capacity / BucketSigs),
    SIZE_W'(Class1Capacity / BucketSigs),
    SIZE_W'(Class0Capacity / BucketSigs)
  };
  localparam logic [ClassCodes-1:0][SIG_LEN_W-1:0] MinLength = {
    SIG_LEN_W'(SIG_MAX_BYTES + 1),
    SIG_LEN_W'(class_key_len(2)),
    SIG_LEN_W'(class_key_len(1)),
    SIG_LEN_W'(class_key_len(0))
  };
  localparam logic [ClassCodes-1:0][SIG_LEN_W-1:0] MaxLength = {
    SIG_LEN_W'(0),
    SIG_LEN_W'(class_max_len(2)),
    SIG_LEN_W'(class_max_len(1)),
    SIG_LEN_W'(class_max_len(0))
  };

  // --------------------------------------------------------------------------
  // Port and service order
  // --------------------------------------------------------------------------
  logic                  exec_write;
  logic                  exec_read;
  logic [AXI_ADDR_W-1:0] addr;
  logic [AXI_DATA_W-1:0] w_data;
  logic [AXI_STRB_W-1:0] w_strb;
  logic                  write_ok;
  logic                  read_ok;
  logic [AXI_DATA_W-1:0] read_value;
  logic                  table_start;
  logic                  table_wait;
  logic                  table_done;

  macl_sig_csr_axi u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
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
      .exec_write_o   (exec_write),
      .exec_read_o    (exec_read),
      .addr_o         (addr),
      .wdata_o        (w_data),
      .wstrb_o        (w_strb),
      .write_ok_i     (write_ok),
      .read_ok_i      (read_ok),
      .read_value_i   (read_value),
      .table_start_i  (table_start),
      .table_wait_i   (table_wait),
      .table_done_i   (table_done)
  );

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  logic                  sel_id;
  logic                  sel_ctrl;
  logic                  sel_status;
  logic                  sel_err_status;
  logic                  sel_irq_enable;
  logic                  sel_packets;
  logic                  sel_matches;
  logic                  sel_framing;
  logic                  sel_capacity;
  logic                  sel_count;
  logic                  sel_seed;
  logic                  sel_tbl_cmd;
  logic                  sel_stage_bytes;
  logic                  sel_stage_meta;
  logic                  sel_stage_pilot;
  logic                  sel_rb_bytes;
  logic                  sel_rb_meta;
  logic                  sel_rb_pilot;
  logic                  aligned;
  logic [   CLASS_W-1:0] sel_class;
  logic [  SeedSelW-1:0] sel_seed_word;
  logic [WORD_SEL_W-1:0] sel_word;

  assign aligned         = addr[WORD_LSB-1:0] == '0;
  assign sel_id          = addr == ADDR_ID;
  assign sel_ctrl        = addr == ADDR_CTRL;
  assign sel_status      = addr == ADDR_STATUS;
  assign sel_err_status  = addr == ADDR_ERR_STATUS;
  assign sel_irq_enable  = addr == ADDR_IRQ_ENABLE;
  assign sel_packets     = addr == ADDR_PACKETS;
  assign sel_matches     = addr == ADDR_MATCHES;
  assign sel_framing     = addr == ADDR_FRAMING;
  assign sel_capacity    = aligned && addr >= ADDR_CAPACITY0 && addr <= ADDR_CAPACITY2;
  assign sel_count       = aligned && addr >= ADDR_COUNT0 && addr <= ADDR_COUNT2;
  assign sel_seed        = aligned && addr >= ADDR_SEED0_LO && addr <= ADDR_SEED2_HI;
  assign sel_tbl_cmd     = addr == ADDR_TBL_CMD;
  assign sel_stage_bytes = aligned && addr >= ADDR_STAGE_BYTES0 && addr <= ADDR_STAGE_BYTES7;
  assign sel_stage_meta  = addr == ADDR_STAGE_META;
  assign sel_stage_pilot = addr == ADDR_STAGE_PILOT;
  assign sel_rb_bytes    = aligned && addr >= ADDR_RB_BYTES0 && addr <= ADDR_RB_BYTES7;
  assign sel_rb_meta     = addr == ADDR_RB_META;
  assign sel_rb_pilot    = addr == ADDR_RB_PILOT;

  // CAPACITYn and COUNTn sit one word apart from their first register,
  // SEEDn two words
  assign sel_class       = addr[WORD_LSB+:CLASS_W];
  assign sel_seed_word   = addr[WORD_LSB+:SeedSelW] - ADDR_SEED0_LO[WORD_LSB+:SeedSelW];
  assign sel_word        = addr[WORD_LSB+:WORD_SEL_W];

  logic readable;
  logic writable;
  logic stopped_only;

  assign readable = sel_id || sel_ctrl || sel_status || sel_err_status || sel_irq_enable
      || sel_packets || sel_matches || sel_framing || sel_capacity || sel_count || sel_seed
      || sel_stage_bytes || sel_stage_meta || sel_stage_pilot || sel_rb_bytes || sel_rb_meta
      || sel_rb_pilot;
  assign writable = sel_ctrl || sel_err_status || sel_irq_enable || sel_count || sel_seed
      || sel_tbl_cmd || sel_stage_bytes || sel_stage_meta || sel_stage_pilot;
  assign stopped_only = sel_count || sel_seed || sel_tbl_cmd;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic                                   enable_q;
  logic [      ERR_W-1:0]                 err_q;
  logic [      ERR_W-1:0]                 irq_enable_q;
  logic [NUM_CLASSES-1:0][    SIZE_W-1:0] count_q;
  logic [   SeedRegs-1:0][AXI_DATA_W-1:0] seed_q;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  logic [      ERR_W-1:0]                 refuse_bit;
  logic [ AXI_DATA_W-1:0]                 seed_merged;
  logic [ AXI_DATA_W-1:0]                 count_merged;
  logic [  SIG_LEN_W-1:0]                 stage_length;
  logic [    CLASS_W-1:0]                 cmd_class;
  logic [    INDEX_W-1:0]                 cmd_index;
  logic                                   cmd_entry;
  logic                                   cmd_read;
  logic [     SIZE_W-1:0]                 cmd_limit;
  logic                                   decode_err;
  logic                                   busy_err;
  logic                                   index_err;
  logic                                   count_err;
  logic                                   length_err;

  assign cmd_index = w_data[CMD_INDEX_LSB+:INDEX_W];
  assign cmd_class = w_data[CMD_CLASS_LSB+:CLASS_W];
  assign cmd_entry = w_data[CMD_TABLE_BIT];
  assign cmd_read = w_data[CMD_READ_BIT];
  assign cmd_limit = cmd_entry ? Capacity[cmd_class] : Buckets[cmd_class];

  assign seed_merged = byte_merge(seed_q[sel_seed_word], w_data, w_strb);
  assign count_merged = byte_merge(AXI_DATA_W'(count_q[sel_class]), w_data, w_strb);

  // In the order of the refusal table, the first failing check decides
  always_comb begin
    decode_err = exec_write ? !writable || (sel_tbl_cmd && w_strb != STRB_ALL) : !readable;
    busy_err = stopped_only && !stopped_i;
    index_err = exec_write && sel_tbl_cmd && SIZE_W'(cmd_index) >= cmd_limit;
    count_err = exec_write && sel_count && count_merged > AXI_DATA_W'(Capacity[sel_class]);
    length_err = exec_write && sel_tbl_cmd && cmd_entry && !cmd_read
        && (stage_length < MinLength[cmd_class] || stage_length > MaxLength[cmd_class]);

    refuse_bit = '0;
    if (!exec_write && !exec_read) begin
      // nothing served
    end else if (decode_err) begin
      refuse_bit[ERR_DECODE] = 1'b1;
    end else if (busy_err) begin
      refuse_bit[ERR_BUSY] = 1'b1;
    end else if (index_err) begin
      refuse_bit[ERR_INDEX_RANGE] = 1'b1;
    end else if (count_err) begin
      refuse_bit[ERR_COUNT_RANGE] = 1'b1;
    end else if (length_err) begin
      refuse_bit[ERR_ENTRY_LENGTH] = 1'b1;
    end
  end

  assign write_ok = exec_write && refuse_bit == '0;
  assign read_ok  = exec_read && refuse_bit == '0;

  // --------------------------------------------------------------------------
  // Control and configuration
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      irq_enable_q <= '0;
      count_q      <= '0;
      seed_q       <= '0;
    end else if (write_ok) begin
      if (sel_ctrl && w_strb[EnableLane]) begin
        enable_q <= w_data[CTRL_ENABLE];
      end
      if (sel_irq_enable && w_strb[ErrLane]) begin
        irq_enable_q <= w_data[ERR_W-1:0];
      end
      if (sel_count) begin
        count_q[sel_class] <= count_merged[SIZE_W-1:0];
      end
      if (sel_seed) begin
        seed_q[sel_seed_word] <= seed_merged;
      end
    end
  end

  assign enable_o = enable_q;

  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      cfg_o.count[cls] = count_q[cls];
      cfg_o.seed[cls]  = seed_q[SEED_WORDS*cls+:SEED_WORDS];
    end
  end

  // --------------------------------------------------------------------------
  // Table staging and command
  // --------------------------------------------------------------------------
  logic                  stage_bytes_write;
  logic                  stage_meta_write;
  logic                  stage_pilot_write;
  logic [AXI_DATA_W-1:0] stage_word;
  logic [AXI_DATA_W-1:0] stage_meta;
  logic [AXI_DATA_W-1:0] stage_pilot;
  logic [AXI_DATA_W-1:0] rb_word;
  logic [      ID_W-1:0] rb_id;
  logic [ SIG_LEN_W-1:0] rb_length;
  logic [   PILOT_W-1:0] rb_pilot;

  assign stage_bytes_write = write_ok && sel_stage_bytes;
  assign stage_meta_write  = write_ok && sel_stage_meta;
  assign stage_pilot_write = write_ok && sel_stage_pilot;
  assign table_start       = write_ok && sel_tbl_cmd;

  macl_sig_csr_table u_table (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .stage_bytes_write_i(stage_bytes_write),
      .stage_meta_write_i (stage_meta_write),
      .stage_pilot_write_i(stage_pilot_write),
      .word_i             (sel_word),
      .wdata_i            (w_data),
      .wstrb_i            (w_strb),
      .start_i            (table_start),
      .read_i             (cmd_read),
      .entry_i            (cmd_entry),
      .class_i            (cmd_class),
      .index_i            (cmd_index),
      .wait_o             (table_wait),
      .done_o             (table_done),
      .stage_length_o     (stage_length),
      .stage_word_o       (stage_word),
      .stage_meta_o       (stage_meta),
      .stage_pilot_o      (stage_pilot),
      .rb_word_o          (rb_word),
      .rb_id_o            (rb_id),
      .rb_length_o        (rb_length),
      .rb_pilot_o         (rb_pilot),
      .table_req_o        (table_req_o),
      .pilot_done_i       (pilot_done_i),
      .pilot_rdata_i      (pilot_rdata_i),
      .entry_done_i       (entry_done_i),
      .entry_rdata_i      (entry_rdata_i)
  );

  // --------------------------------------------------------------------------
  // Counters, errors and interrupt
  // --------------------------------------------------------------------------
  logic [AXI_DATA_W-1:0] packets_q;
  logic [AXI_DATA_W-1:0] matches_q;
  logic [AXI_DATA_W-1:0] framing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packets_q <= '0;
      matches_q <= '0;
      framing_q <= '0;
    end else begin
      if (stat_i.packet) begin
        packets_q <= packets_q + 1'b1;
      end
      if (stat_i.match) begin
        matches_q <= matches_q + 1'b1;
      end
      if (stat_i.framing_err) begin
        framing_q <= framing_q + 1'b1;
      end
    end
  end

  // A new error on the edge of a clearing write stays set
  logic [ERR_W-1:0] err_set;
  logic [ERR_W-1:0] err_clear;
  logic             irq_q;

  always_comb begin
    err_set               = refuse_bit;
    err_set[ERR_FRAMING]  = stat_i.framing_err;
    err_set[ERR_OVERSIZE] = stat_i.oversize;
    err_clear             = '0;
    if (write_ok && sel_err_status && w_strb[ErrLane]) begin
      err_clear = w_data[ERR_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      irq_q <= 1'b0;
    end else begin
      err_q <= (err_q & ~err_clear) | err_set;
      irq_q <= |(err_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  always_comb begin
    read_value = '0;
    if (sel_id) begin
      read_value = ID_VALUE;
    end
    if (sel_ctrl) begin
      read_value[CTRL_ENABLE] = enable_q;
    end
    if (sel_status) begin
      read_value[STATUS_STOPPED] = stopped_i;
    end
    if (sel_err_status) begin
      read_value[ERR_W-1:0] = err_q;
    end
    if (sel_irq_enable) begin
      read_value[ERR_W-1:0] = irq_enable_q;
    end
    if (sel_packets) begin
      read_value = packets_q;
    end
    if (sel_matches) begin
      read_value = matches_q;
    end
    if (sel_framing) begin
      read_value = framing_q;
    end
    if (sel_capacity) begin
      read_value = AXI_DATA_W'(Capacity[sel_class]);
    end
    if (sel_count) begin
      read_value = AXI_DATA_W'(count_q[sel_class]);
    end
    if (sel_seed) begin
      read_value = seed_q[sel_seed_word];
    end
    if (sel_stage_bytes) begin
      read_value = stage_word;
    end
    if (sel_stage_meta) begin
      read_value = stage_meta;
    end
    if (sel_stage_pilot) begin
      read_value = stage_pilot;
    end
    if (sel_rb_bytes) begin
      read_value = rb_word;
    end
    if (sel_rb_meta) begin
      read_value[META_ID_LSB+:ID_W]          = rb_id;
      read_value[META_LENGTH_LSB+:SIG_LEN_W] = rb_length;
    end
    if (sel_rb_pilot) begin
      read_value[PILOT_W-1:0] = rb_pilot;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT_KNOWN(EnableKnown_A, enable_o)
  `MACL_ASSERT_KNOWN(IrqKnown_A, irq_o)

  `MACL_ASSERT(TableOnlyStopped_A, table_req_o.valid |-> stopped_i)
  `MACL_ASSERT(ConfigHeldWhileRunning_A, !stopped_i |=> $stable(cfg_o))
  `MACL_ASSERT(OneRefusal_A, $onehot0(refuse_bit))

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    `MACL_ASSERT(CountInRange_A, count_q[cls] <= Capacity[cls])
  end

`ifdef MACL_ASSERTIONS_ON
  // Checked outside reset, which would otherwise disable it. The first edge
  // is skipped because a simulator applies a reset held from time zero only
  // at that edge.
  logic axi_quiet;
  assign axi_quiet = !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o && !s_axi_bvalid_o
      && !s_axi_rvalid_o;
  `MACL_ASSERT_CLK(NoTransferInReset_A, !rst_ni [* 2] |-> axi_quiet && !irq_o, clk_i, 1'b1)
`endif

  `MACL_COVER(PilotWrite_C, table_start && !cmd_entry && !cmd_read)
  `MACL_COVER(PilotRead_C, table_start && !cmd_entry && cmd_read)
  `MACL_COVER(EntryWrite_C, table_start && cmd_entry && !cmd_read)
  `MACL_COVER(EntryRead_C, table_start && cmd_entry && cmd_read)
  `MACL_COVER(RefusedDecode_C, refuse_bit[ERR_DECODE])
  `MACL_COVER(RefusedBusy_C, refuse_bit[ERR_BUSY])
  `MACL_COVER(RefusedIndex_C, refuse_bit[ERR_INDEX_RANGE])
  `MACL_COVER(RefusedCount_C, refuse_bit[ERR_COUNT_RANGE])
  `MACL_COVER(RefusedLength_C, refuse_bit[ERR_ENTRY_LENGTH])

endmodule
