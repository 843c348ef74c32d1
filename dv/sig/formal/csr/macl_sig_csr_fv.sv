// ============================================================================
// macl_sig_csr_fv.sv
// Proof harness for the signature matcher register block
// ============================================================================

module macl_sig_csr_fv
  import macl_sig_pkg::*;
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
  // Register map
  // ==========================================================================
  localparam logic [AXI_ADDR_W-1:0] AddrId = 12'h000;
  localparam logic [AXI_ADDR_W-1:0] AddrCtrl = 12'h004;
  localparam logic [AXI_ADDR_W-1:0] AddrStatus = 12'h008;
  localparam logic [AXI_ADDR_W-1:0] AddrErrStatus = 12'h00C;
  localparam logic [AXI_ADDR_W-1:0] AddrIrqEnable = 12'h010;
  localparam logic [AXI_ADDR_W-1:0] AddrPackets = 12'h020;
  localparam logic [AXI_ADDR_W-1:0] AddrMatches = 12'h024;
  localparam logic [AXI_ADDR_W-1:0] AddrFraming = 12'h028;
  localparam logic [AXI_ADDR_W-1:0] AddrCapacity0 = 12'h030;
  localparam logic [AXI_ADDR_W-1:0] AddrCount0 = 12'h040;
  localparam logic [AXI_ADDR_W-1:0] AddrSeed0 = 12'h050;
  localparam logic [AXI_ADDR_W-1:0] AddrTblCmd = 12'h080;
  localparam logic [AXI_ADDR_W-1:0] AddrStageBytes0 = 12'h0A0;
  localparam logic [AXI_ADDR_W-1:0] AddrStageMeta = 12'h0C0;
  localparam logic [AXI_ADDR_W-1:0] AddrStagePilot = 12'h0C4;
  localparam logic [AXI_ADDR_W-1:0] AddrRbBytes0 = 12'h0E0;
  localparam logic [AXI_ADDR_W-1:0] AddrRbMeta = 12'h100;
  localparam logic [AXI_ADDR_W-1:0] AddrRbPilot = 12'h104;

  localparam logic [AXI_DATA_W-1:0] IdValue = 32'h4D53_0100;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // ERR_STATUS bits
  localparam int unsigned ErrBits = 7;
  localparam int unsigned ErrFraming = 0;
  localparam int unsigned ErrOversize = 1;
  localparam int unsigned ErrBusy = 2;
  localparam int unsigned ErrEntryLength = 3;
  localparam int unsigned ErrCountRange = 4;
  localparam int unsigned ErrIndexRange = 5;
  localparam int unsigned ErrDecode = 6;

  // TBL_CMD fields
  localparam int unsigned CmdClassLsb = 12;
  localparam int unsigned CmdTableBit = 16;
  localparam int unsigned CmdReadBit = 24;

  localparam int unsigned StageWords = SIG_MAX_BYTES / 4;
  localparam int unsigned TableLatency = 3;

  localparam int unsigned ClassCapacity[NUM_CLASSES] = '{
      Class0Capacity,
      Class1Capacity,
      Class2Capacity
  };

  typedef logic [ErrBits-1:0] err_t;

  // Registers that hold their value between accesses
  typedef struct packed {
    logic                                  enable;
    err_t                                  irq_enable;
    logic [NUM_CLASSES-1:0][SIZE_W-1:0]    count;
    logic [NUM_CLASSES-1:0][SEED_W-1:0]    seed;
    logic [StageWords-1:0][AXI_DATA_W-1:0] stage_bytes;
    logic [ID_W-1:0]                       stage_id;
    logic [SIG_LEN_W-1:0]                  stage_length;
    logic [PILOT_W-1:0]                    stage_pilot;
    logic [StageWords-1:0][AXI_DATA_W-1:0] rb_bytes;
    logic [ID_W-1:0]                       rb_id;
    logic [SIG_LEN_W-1:0]                  rb_length;
    logic [PILOT_W-1:0]                    rb_pilot;
  } regs_t;

  // ==========================================================================
  // Reference functions
  // ==========================================================================
  function automatic logic [AXI_DATA_W-1:0] merge(logic [AXI_DATA_W-1:0] old_value,
                                                  logic [AXI_DATA_W-1:0] data, logic [3:0] strb);
    logic [AXI_DATA_W-1:0] value;
    value = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) value[8*b+:8] = data[8*b+:8];
    end
    return value;
  endfunction

  function automatic bit in_range(logic [AXI_ADDR_W-1:0] addr, logic [AXI_ADDR_W-1:0] first,
                                  int unsigned words);
    return addr >= first && addr < first + AXI_ADDR_W'(4 * words) && addr[1:0] == 2'b00;
  endfunction

  function automatic bit is_busy_class(logic [AXI_ADDR_W-1:0] addr);
    bit busy;
    busy = addr == AddrTblCmd;
    busy |= in_range(addr, AddrCount0, NUM_CLASSES);
    busy |= in_range(addr, AddrSeed0, 2 * NUM_CLASSES);
    return busy;
  endfunction

  function automatic bit is_readable(logic [AXI_ADDR_W-1:0] addr);
    bit readable;
    readable = addr == AddrId || addr == AddrCtrl || addr == AddrStatus;
    readable |= addr == AddrErrStatus || addr == AddrIrqEnable;
    readable |= in_range(addr, AddrPackets, 3);
    readable |= in_range(addr, AddrCapacity0, NUM_CLASSES);
    readable |= in_range(addr, AddrCount0, NUM_CLASSES);
    readable |= in_range(addr, AddrSeed0, 2 * NUM_CLASSES);
    readable |= in_range(addr, AddrStageBytes0, StageWords + 2);
    readable |= in_range(addr, AddrRbBytes0, StageWords + 2);
    return readable;
  endfunction

  function automatic bit is_writable(logic [AXI_ADDR_W-1:0] addr);
    bit writable;
    writable = addr == AddrCtrl || addr == AddrErrStatus || addr == AddrIrqEnable;
    writable |= in_range(addr, AddrCount0, NUM_CLASSES);
    writable |= in_range(addr, AddrSeed0, 2 * NUM_CLASSES);
    writable |= addr == AddrTblCmd;
    writable |= in_range(addr, AddrStageBytes0, StageWords + 2);
    return writable;
  endfunction

  function automatic int unsigned class_min_len(int unsigned cls);
    return class_key_len(cls);
  endfunction

  // Refusal of a read, one ERR_STATUS bit or none
  function automatic err_t read_refusal(logic [AXI_ADDR_W-1:0] addr, logic stopped);
    err_t refusal;
    refusal = '0;
    if (!is_readable(addr)) refusal[ErrDecode] = 1'b1;
    else if (is_busy_class(addr) && !stopped) refusal[ErrBusy] = 1'b1;
    return refusal;
  endfunction

  // Refusal of a write, first failing check in order
  function automatic err_t write_refusal(regs_t regs, logic [AXI_ADDR_W-1:0] addr,
                                         logic [AXI_DATA_W-1:0] data, logic [3:0] strb,
                                         logic stopped);
    err_t                  refusal;
    logic [   CLASS_W-1:0] cls;
    logic [   INDEX_W-1:0] index;
    logic                  entry;
    logic                  range_ok;
    logic                  length_ok;
    logic [AXI_DATA_W-1:0] count;
    refusal   = '0;
    cls       = data[CmdClassLsb+:CLASS_W];
    index     = data[INDEX_W-1:0];
    entry     = data[CmdTableBit];
    range_ok  = 1'b0;
    length_ok = 1'b0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (cls == CLASS_W'(c)) begin
        range_ok = 32'(index) < (entry ? ClassCapacity[c] : ClassCapacity[c] / 4);
        length_ok = 32'(regs.stage_length) >= class_min_len(c) &&
            32'(regs.stage_length) <= class_max_len(c);
      end
    end
    if (!is_writable(addr) || (addr == AddrTblCmd && strb != 4'hF)) begin
      refusal[ErrDecode] = 1'b1;
    end else if (is_busy_class(addr) && !stopped) begin
      refusal[ErrBusy] = 1'b1;
    end else if (addr == AddrTblCmd) begin
      if (!range_ok) begin
        refusal[ErrIndexRange] = 1'b1;
      end else if (entry && !data[CmdReadBit] && !length_ok) begin
        refusal[ErrEntryLength] = 1'b1;
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        count = merge(AXI_DATA_W'(regs.count[c]), data, strb);
        if (addr == AddrCount0 + AXI_ADDR_W'(4 * c) && count > ClassCapacity[c]) begin
          refusal[ErrCountRange] = 1'b1;
        end
      end
    end
    return refusal;
  endfunction

  // Registers after an accepted write. ERR_STATUS and TBL_CMD are not here.
  function automatic regs_t write_effect(regs_t regs, logic [AXI_ADDR_W-1:0] addr,
                                         logic [AXI_DATA_W-1:0] data, logic [3:0] strb);
    regs_t                  next;
    logic  [AXI_DATA_W-1:0] word;
    next = regs;
    if (addr == AddrCtrl) begin
      word        = merge(AXI_DATA_W'(regs.enable), data, strb);
      next.enable = word[0];
    end
    if (addr == AddrIrqEnable) begin
      word            = merge(AXI_DATA_W'(regs.irq_enable), data, strb);
      next.irq_enable = word[ErrBits-1:0];
    end
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (addr == AddrCount0 + AXI_ADDR_W'(4 * c)) begin
        word          = merge(AXI_DATA_W'(regs.count[c]), data, strb);
        next.count[c] = word[SIZE_W-1:0];
      end
      if (addr == AddrSeed0 + AXI_ADDR_W'(8 * c)) begin
        next.seed[c][31:0] = merge(regs.seed[c][31:0], data, strb);
      end
      if (addr == AddrSeed0 + AXI_ADDR_W'(8 * c + 4)) begin
        next.seed[c][63:32] = merge(regs.seed[c][63:32], data, strb);
      end
    end
    for (int unsigned k = 0; k < StageWords; k++) begin
      if (addr == AddrStageBytes0 + AXI_ADDR_W'(4 * k)) begin
        next.stage_bytes[k] = merge(regs.stage_bytes[k], data, strb);
      end
    end
    if (addr == AddrStageMeta) begin
      word              = merge({10'h0, regs.stage_length, regs.stage_id}, data, strb);
      next.stage_id     = word[15:0];
      next.stage_length = word[21:16];
    end
    if (addr == AddrStagePilot) begin
      word             = merge(AXI_DATA_W'(regs.stage_pilot), data, strb);
      next.stage_pilot = word[15:0];
    end
    return next;
  endfunction

  // Read data of the registers that hold their value
  function automatic logic [AXI_DATA_W-1:0] read_value(regs_t regs, logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] value;
    value = '0;
    if (addr == AddrId) value = IdValue;
    if (addr == AddrCtrl) value = AXI_DATA_W'(regs.enable);
    if (addr == AddrIrqEnable) value = AXI_DATA_W'(regs.irq_enable);
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (addr == AddrCapacity0 + AXI_ADDR_W'(4 * c)) value = ClassCapacity[c];
      if (addr == AddrCount0 + AXI_ADDR_W'(4 * c)) value = AXI_DATA_W'(regs.count[c]);
      if (addr == AddrSeed0 + AXI_ADDR_W'(8 * c)) value = regs.seed[c][31:0];
      if (addr == AddrSeed0 + AXI_ADDR_W'(8 * c + 4)) value = regs.seed[c][63:32];
    end
    for (int unsigned k = 0; k < StageWords; k++) begin
      if (addr == AddrStageBytes0 + AXI_ADDR_W'(4 * k)) value = regs.stage_bytes[k];
      if (addr == AddrRbBytes0 + AXI_ADDR_W'(4 * k)) value = regs.rb_bytes[k];
    end
    if (addr == AddrStageMeta) value = {10'h0, regs.stage_length, regs.stage_id};
    if (addr == AddrStagePilot) value = AXI_DATA_W'(regs.stage_pilot);
    if (addr == AddrRbMeta) value = {10'h0, regs.rb_length, regs.rb_id};
    if (addr == AddrRbPilot) value = AXI_DATA_W'(regs.rb_pilot);
    return value;
  endfunction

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
  // Environment
  // ==========================================================================
  // Reset in the first cycle, free afterwards. Only the proof relies on an
  // initial value.
  logic first_q = 1'b1;
  logic up_q;
  logic up2_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q  <= 1'b0;
      up2_q <= 1'b0;
    end else begin
      up_q  <= 1'b1;
      up2_q <= up_q;
    end
  end

  // Channel handshakes
  logic aw_taken;
  logic w_taken;
  logic b_taken;
  logic ar_taken;
  logic r_taken;

  assign aw_taken = awvalid_i && awready;
  assign w_taken  = wvalid_i && wready;
  assign b_taken  = bvalid && bready_i;
  assign ar_taken = arvalid_i && arready;
  assign r_taken  = rvalid && rready_i;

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

  // Open requests, one of each kind at most
  logic                  aw_open_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic                  w_open_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [           3:0] w_strb_q;
  logic                  ar_open_q;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic                  pair_open;
  logic                  b_held_q;
  logic                  r_held_q;
  logic                  b_new;
  logic                  r_new;
  logic                  b_served_q;
  logic                  r_served_q;

  assign pair_open = aw_open_q && w_open_q;
  assign b_new     = bvalid && !b_held_q;
  assign r_new     = rvalid && !r_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q  <= 1'b0;
      w_open_q   <= 1'b0;
      ar_open_q  <= 1'b0;
      b_held_q   <= 1'b0;
      r_held_q   <= 1'b0;
      b_served_q <= 1'b0;
      r_served_q <= 1'b0;
    end else begin
      if (b_taken) begin
        aw_open_q  <= 1'b0;
        w_open_q   <= 1'b0;
        b_served_q <= 1'b0;
      end else if (b_new) begin
        b_served_q <= 1'b1;
      end
      if (aw_taken) aw_open_q <= 1'b1;
      if (w_taken) w_open_q <= 1'b1;
      if (r_taken) begin
        ar_open_q  <= 1'b0;
        r_served_q <= 1'b0;
      end else if (r_new) begin
        r_served_q <= 1'b1;
      end
      if (ar_taken) ar_open_q <= 1'b1;
      b_held_q <= bvalid && !bready_i;
      r_held_q <= rvalid && !rready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_taken) aw_addr_q <= awaddr_i;
    if (w_taken) begin
      w_data_q <= wdata_i;
      w_strb_q <= wstrb_i;
    end
    if (ar_taken) ar_addr_q <= araddr_i;
  end

  // The master holds a request until it is taken. The matcher is stopped
  // out of reset, stays stopped while ENABLE is clear, and stops only after
  // its last event, which the harness places where no access is open.
  // Events are handed over only while the matcher runs.
  logic held;
  logic access_open;

  assign held        = rst_ni && up_q;
  assign access_open = aw_open_q || w_open_q || ar_open_q;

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
    if (held && !stopped_q && stopped_i)
      assume (!access_open && !aw_taken && !w_taken && !ar_taken);

    if (!rst_ni || stopped_i) assume (stat_i == '0);
    if (stat_i.framing_err || stat_i.oversize) assume (stat_i.packet);
    assume (!(stat_i.packet && stat_i.match));
  end

  // --------------------------------------------------------------------------
  // Table units
  // --------------------------------------------------------------------------
  // Both units answer every request exactly three cycles later, and the entry
  // table reads 0 above the class's longest signature, as their own proofs
  // show. Read data is free.
  logic                [TableLatency-1:0] pilot_pipe_q;
  logic                [TableLatency-1:0] entry_pipe_q;
  macl_sig_table_req_t [TableLatency-1:0] req_pipe_q;
  macl_sig_table_req_t                    done_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_pipe_q <= '0;
      entry_pipe_q <= '0;
    end else begin
      pilot_pipe_q <= {
        pilot_pipe_q[TableLatency-2:0], table_req.valid && table_req.table_sel == SIG_TABLE_PILOT
      };
      entry_pipe_q <= {
        entry_pipe_q[TableLatency-2:0], table_req.valid && table_req.table_sel == SIG_TABLE_ENTRY
      };
    end
  end

  always_ff @(posedge clk_i) begin
    req_pipe_q <= {req_pipe_q[TableLatency-2:0], table_req};
  end

  assign pilot_done = pilot_pipe_q[TableLatency-1];
  assign entry_done = entry_pipe_q[TableLatency-1];
  assign done_req   = req_pipe_q[TableLatency-1];

  always_comb begin
    if (entry_done) begin
      for (int unsigned i = 0; i < SIG_MAX_BYTES; i++) begin
        if (i >= class_max_len(32'(done_req.cls))) assume (entry_rdata_i.bytes[i] == 8'h00);
      end
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // A write takes effect in the cycle of its B response at the latest, and
  // the model commits it at the end of that cycle. Until then the block may
  // show the old or the new value. A read is answered with the state between
  // its address handshake, or the last write served after it, and its R
  // response.
  regs_t                  regs_q;
  regs_t                  regs_new;
  err_t                   err_q;
  err_t                   unsure_q;
  logic  [AXI_DATA_W-1:0] packets_q;
  logic  [AXI_DATA_W-1:0] matches_q;
  logic  [AXI_DATA_W-1:0] framing_q;
  err_t                   stat_err;
  err_t                   stat_err_q;
  err_t                   window_stat_q;

  // Decision on the open write and the open read
  err_t                   w_refusal;
  err_t                   r_refusal;
  logic                   w_okay;
  logic                   r_okay;
  err_t                   w_clear;
  logic                   is_tbl_cmd;
  logic                   is_table_read;

  assign stat_err = {5'b0, stat_i.oversize, stat_i.framing_err};

  assign w_refusal = write_refusal(regs_q, aw_addr_q, w_data_q, w_strb_q, stopped_i);
  assign r_refusal = read_refusal(ar_addr_q, stopped_i);
  assign w_okay = (w_refusal == '0);
  assign r_okay = (r_refusal == '0);
  assign w_clear = (w_okay && aw_addr_q == AddrErrStatus && w_strb_q[0]) ? w_data_q[ErrBits-1:0] : '0;
  assign regs_new = w_okay ? write_effect(regs_q, aw_addr_q, w_data_q, w_strb_q) : regs_q;
  assign is_tbl_cmd = w_okay && aw_addr_q == AddrTblCmd;
  assign is_table_read = w_data_q[CmdReadBit];

  // Stat bits seen while the open write could take effect
  logic pair_closing;

  assign pair_closing = (aw_taken || (aw_open_q && !b_taken)) && (w_taken || (w_open_q && !b_taken))
      && !(pair_open && !b_taken);

  always_ff @(posedge clk_i) begin
    stat_err_q <= stat_err;
    if (pair_closing) begin
      window_stat_q <= stat_err;
    end else begin
      window_stat_q <= window_stat_q | stat_err;
    end
  end

  // ERR_STATUS after the served access, before this cycle's events. A bit
  // that a W1C write clears while events set it is uncertain until read.
  err_t err_served;
  err_t unsure_served;

  always_comb begin
    err_served    = err_q;
    unsure_served = unsure_q;
    if (b_new && pair_open) begin
      err_served    = (err_q & ~w_clear) | (w_clear & stat_err_q) | w_refusal;
      unsure_served = (unsure_q & ~w_clear) | (w_clear & window_stat_q & ~stat_err_q);
    end
    if (r_new && ar_open_q) begin
      err_served = err_served | r_refusal;
      if (r_okay && ar_addr_q == AddrErrStatus) begin
        err_served    = (err_served & ~unsure_q) | (rdata[ErrBits-1:0] & unsure_q);
        unsure_served = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q    <= '0;
      err_q     <= '0;
      unsure_q  <= '0;
      packets_q <= '0;
      matches_q <= '0;
      framing_q <= '0;
    end else begin
      if (b_new && pair_open) regs_q <= regs_new;

      // readback from the unit's answer
      if (pilot_done && !done_req.write) regs_q.rb_pilot <= pilot_rdata_i;
      if (entry_done && !done_req.write) begin
        regs_q.rb_bytes  <= entry_rdata_i.bytes;
        regs_q.rb_id     <= entry_rdata_i.id;
        regs_q.rb_length <= entry_rdata_i.length;
      end

      err_q     <= err_served | stat_err;
      unsure_q  <= unsure_served & ~stat_err;
      packets_q <= packets_q + AXI_DATA_W'(stat_i.packet);
      matches_q <= matches_q + AXI_DATA_W'(stat_i.match);
      framing_q <= framing_q + AXI_DATA_W'(stat_i.framing_err);
    end
  end

  // --------------------------------------------------------------------------
  // Read window
  // --------------------------------------------------------------------------
  // Values at the start of the window of the open read
  logic [AXI_DATA_W-1:0] packets_lo_q;
  logic [AXI_DATA_W-1:0] matches_lo_q;
  logic [AXI_DATA_W-1:0] framing_lo_q;
  err_t                  err_lo_q;
  logic                  seen_stopped_q;
  logic                  seen_running_q;
  logic                  window_start;

  assign window_start = ar_taken || (ar_open_q && !r_served_q && b_new);

  always_ff @(posedge clk_i) begin
    if (window_start) begin
      packets_lo_q   <= packets_q;
      matches_lo_q   <= matches_q;
      framing_lo_q   <= framing_q;
      err_lo_q       <= err_served & ~unsure_served;
      seen_stopped_q <= stopped_i;
      seen_running_q <= !stopped_i;
    end else begin
      seen_stopped_q <= seen_stopped_q || stopped_i;
      seen_running_q <= seen_running_q || !stopped_i;
    end
  end

  // --------------------------------------------------------------------------
  // Order of service
  // --------------------------------------------------------------------------
  // A write waiting when a read is offered goes first. A read offered while
  // one write channel alone has been taken goes first.
  logic read_offered;
  logic write_waiting;
  logic write_first_q;
  logic read_first_q;

  assign read_offered  = arvalid_i && !ar_open_q;
  assign write_waiting = (pair_open && !b_served_q && !b_new) || pair_closing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_first_q <= 1'b0;
      read_first_q  <= 1'b0;
    end else begin
      if (read_offered && write_waiting) begin
        write_first_q <= 1'b1;
      end else if (b_new) begin
        write_first_q <= 1'b0;
      end
      if (read_offered && aw_open_q != w_open_q && !pair_closing) begin
        read_first_q <= 1'b1;
      end else if (r_new) begin
        read_first_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Table command of the open write
  // --------------------------------------------------------------------------
  logic requested_q;
  logic answered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= 1'b0;
      answered_q  <= 1'b0;
    end else if (b_taken || !pair_open) begin
      requested_q <= 1'b0;
      answered_q  <= 1'b0;
    end else begin
      if (table_req.valid) requested_q <= 1'b1;
      if (pilot_done || entry_done) answered_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // --------------------------------------------------------------------------
  // AXI4-Lite slave
  // --------------------------------------------------------------------------
  logic [$clog2(ResponseBound+1)-1:0] stall_q;
  logic                               work;
  logic                               progress;

  assign work = (pair_open && !b_served_q) || (ar_open_q && !r_served_q)
      || (awvalid_i && !aw_open_q && (wvalid_i || w_open_q))
      || (wvalid_i && !w_open_q && (awvalid_i || aw_open_q))
      || (arvalid_i && !ar_open_q);
  assign progress = aw_taken || w_taken || ar_taken || b_new || r_new
      || (bvalid && !bready_i) || (rvalid && !rready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (progress || !work) begin
      stall_q <= '0;
    end else if (stall_q != ResponseBound) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  logic [1:0] bresp_q;
  logic [1:0] rresp_q;
  logic [AXI_DATA_W-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    bresp_q <= bresp;
    rresp_q <= rresp;
    rdata_q <= rdata;
  end

  if (CheckAxi) begin : g_axi
    always_comb begin
      // nothing taken or answered in reset, ready opens a cycle later
      if (!rst_ni) begin
        assert (!awready && !wready && !arready && !bvalid && !rvalid);
        assert (!table_req.valid && !irq && !enable);
      end
      if (rst_ni && !up_q) assert (!awready && !wready && !arready);
      // a request offered in the first cycle out of reset is taken in the next
      if (rst_ni && up_q && !up2_q) begin
        if (arvalid_i) assert (arready);
        if (awvalid_i && wvalid_i) assert (awready && wready);
      end

      if (rst_ni) begin
        // a response only for an open request, once
        if (bvalid) assert (pair_open);
        if (rvalid) assert (ar_open_q);
        if (b_new) assert (!b_served_q);
        if (r_new) assert (!r_served_q);
        assert (!(b_new && r_new));

        // held responses stay stable
        if (b_held_q) assert (bvalid && bresp == bresp_q);
        if (r_held_q) assert (rvalid && rresp == rresp_q && rdata == rdata_q);

        // one request of each kind open at a time
        if (aw_taken) assert (!aw_open_q || b_taken);
        if (w_taken) assert (!w_open_q || b_taken);
        if (ar_taken) assert (!ar_open_q || r_taken);

        // order of service
        if (r_new) assert (!(write_first_q && pair_open && !b_served_q));
        if (b_new) assert (!read_first_q);

        // no request waits past the bound
        assert (stall_q < ResponseBound);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Accesses
  // --------------------------------------------------------------------------
  if (CheckReads) begin : g_reads
    logic [AXI_DATA_W-1:0] expected_rdata;

    assign expected_rdata = read_value(regs_q, ar_addr_q);

    always_comb begin
      if (rst_ni && b_new && pair_open) begin
        assert (bresp == (w_okay ? RespOkay : RespSlverr));
      end

      if (rst_ni && r_new && ar_open_q) begin
        assert (rresp == (r_okay ? RespOkay : RespSlverr));
        if (!r_okay) begin
          assert (rdata == '0);
        end else if (ar_addr_q == AddrStatus) begin
          assert (rdata[AXI_DATA_W-1:1] == '0);
          assert (rdata[0] ? seen_stopped_q || stopped_i : seen_running_q || !stopped_i);
        end else if (ar_addr_q != AddrErrStatus && !in_range(ar_addr_q, AddrPackets, 3)) begin
          assert (rdata == expected_rdata);
        end
      end
    end
  end

  // Control outputs follow the registers, old or new while a write is open
  // and new once it is answered
  if (CheckOutputs) begin : g_outputs
    always_comb begin
      if (rst_ni) begin
        if (b_new && pair_open) begin
          assert (enable == regs_new.enable);
          assert (cfg.count == regs_new.count);
          assert (cfg.seed == regs_new.seed);
        end else if (pair_open && !b_served_q) begin
          assert (enable == regs_q.enable || enable == regs_new.enable);
          for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
            assert (cfg.count[c] == regs_q.count[c] || cfg.count[c] == regs_new.count[c]);
            assert (cfg.seed[c] == regs_q.seed[c] || cfg.seed[c] == regs_new.seed[c]);
          end
        end else begin
          assert (enable == regs_q.enable);
          assert (cfg.count == regs_q.count);
          assert (cfg.seed == regs_q.seed);
        end
      end
    end
  end

  // one table request for an accepted table command, none otherwise
  if (CheckTable) begin : g_table
    logic                 table_expected;
    logic [SIG_LEN_W-1:0] max_len;

    assign table_expected = is_tbl_cmd && pair_open && !b_served_q && !requested_q;

    always_comb begin
      max_len = '0;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (w_data_q[CmdClassLsb+:CLASS_W] == CLASS_W'(c)) max_len = SIG_LEN_W'(class_max_len(c));
      end
    end

    always_comb begin
      // a table command is answered after its table
      if (rst_ni && b_new && pair_open && is_tbl_cmd) assert (requested_q && answered_q);

      if (rst_ni && table_req.valid) begin
        assert (table_expected);
        assert (stopped_i);
        assert (table_req.write == !is_table_read);
        assert (table_req.table_sel == macl_sig_table_e'(w_data_q[CmdTableBit]));
        assert (table_req.cls == w_data_q[CmdClassLsb+:CLASS_W]);
        assert (table_req.index == w_data_q[INDEX_W-1:0]);
        if (!is_table_read && !w_data_q[CmdTableBit]) begin
          assert (table_req.pilot == regs_q.stage_pilot);
        end
        if (!is_table_read && w_data_q[CmdTableBit]) begin
          assert (table_req.entry.id == regs_q.stage_id);
          assert (table_req.entry.length == regs_q.stage_length);
          for (int unsigned i = 0; i < SIG_MAX_BYTES; i++) begin
            if (i < 32'(max_len)) begin
              assert (table_req.entry.bytes[i] == regs_q.stage_bytes[i/4][8*(i%4)+:8]);
            end
          end
        end
      end
    end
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

    always_comb begin
      err_lo    = err_q & ~unsure_q;
      err_hi    = err_q | unsure_q;
      enable_lo = regs_q.irq_enable;
      enable_hi = regs_q.irq_enable;
      if (pair_open && !b_served_q) begin
        err_lo    = err_lo & ~w_clear;
        err_hi    = err_hi | w_refusal;
        enable_lo = enable_lo & regs_new.irq_enable;
        enable_hi = enable_hi | regs_new.irq_enable;
      end
      if (ar_open_q && !r_served_q) err_hi = err_hi | r_refusal;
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

    always_comb begin
      if (rst_ni) begin
        // interrupt level one cycle after the bits
        if (|(err_lo_prev_q & enable_lo_prev_q)) assert (irq);
        if (!(|(err_hi_prev_q & enable_hi_prev_q))) assert (!irq);
      end

      if (rst_ni && r_new && ar_open_q && r_okay) begin
        if (ar_addr_q == AddrErrStatus) begin
          assert (rdata[AXI_DATA_W-1:ErrBits] == '0);
          assert ((rdata[ErrBits-1:0] & err_lo_q) == err_lo_q);
          assert ((rdata[ErrBits-1:0] & ~(err_q | unsure_q)) == '0);
        end
      end
    end
  end

  // counters read between their values at the ends of the read window
  if (CheckCounters) begin : g_counters
    always_comb begin
      if (rst_ni && r_new && ar_open_q && r_okay) begin
        if (ar_addr_q == AddrPackets) assert (rdata - packets_lo_q <= packets_q - packets_lo_q);
        if (ar_addr_q == AddrMatches) assert (rdata - matches_lo_q <= matches_q - matches_lo_q);
        if (ar_addr_q == AddrFraming) assert (rdata - framing_lo_q <= framing_q - framing_lo_q);
      end
    end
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
        if (pilot_done && !done_req.write) pilot_read_q <= 1'b1;
        if (entry_done && !done_req.write) entry_read_q <= 1'b1;
      end
    end

    assign served_read  = rst_ni && r_new && ar_open_q;
    assign served_write = rst_ni && b_new && pair_open;

    always_comb begin
      cover (served_read && pilot_read_q && ar_addr_q == AddrRbPilot);
      cover (served_read && entry_read_q && ar_addr_q == AddrRbMeta);
      cover (served_write && is_tbl_cmd && w_data_q[CmdTableBit] && !is_table_read);
      cover (served_write && w_refusal[ErrCountRange]);
      cover (served_write && w_refusal[ErrEntryLength]);
      cover (served_write && w_refusal[ErrIndexRange]);
      cover (served_write && w_refusal[ErrBusy]);
      cover (served_read && r_refusal[ErrBusy]);
      cover (served_write && w_okay && in_range(aw_addr_q, AddrCount0, NUM_CLASSES));
      cover (served_read && r_okay && ar_addr_q == AddrErrStatus && unsure_q != '0);
      cover (served_read && ar_addr_q == AddrPackets && rdata != '0);
      cover (served_write && write_first_q && ar_open_q);
      cover (served_read && read_first_q);
      cover (rst_ni && irq);
    end
  end

endmodule
