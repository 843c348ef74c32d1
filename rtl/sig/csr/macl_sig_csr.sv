// ============================================================================
// macl_sig_csr.sv
// Signature matcher registers, table command and interrupt
// ============================================================================

`include "macl_assert.svh"

module macl_sig_csr
  import macl_sig_pkg::*;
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

  localparam logic [2:0] CapacityOk = {
    Class2Capacity >= 4 && Class2Capacity <= MAX_CAPACITY && $countones(Class2Capacity) == 1,
    Class1Capacity >= 4 && Class1Capacity <= MAX_CAPACITY && $countones(Class1Capacity) == 1,
    Class0Capacity >= 4 && Class0Capacity <= MAX_CAPACITY && $countones(Class0Capacity) == 1
  };

  `MACL_ASSERT_STATIC(CapacityRange_A, &CapacityOk)

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam logic [AXI_ADDR_W-1:0] AddrId          = 12'h000;
  localparam logic [AXI_ADDR_W-1:0] AddrCtrl        = 12'h004;
  localparam logic [AXI_ADDR_W-1:0] AddrStatus      = 12'h008;
  localparam logic [AXI_ADDR_W-1:0] AddrErrStatus   = 12'h00C;
  localparam logic [AXI_ADDR_W-1:0] AddrIrqEnable   = 12'h010;
  localparam logic [AXI_ADDR_W-1:0] AddrPackets     = 12'h020;
  localparam logic [AXI_ADDR_W-1:0] AddrMatches     = 12'h024;
  localparam logic [AXI_ADDR_W-1:0] AddrFraming     = 12'h028;
  localparam logic [AXI_ADDR_W-1:0] AddrCapacity0   = 12'h030;
  localparam logic [AXI_ADDR_W-1:0] AddrCapacity2   = 12'h038;
  localparam logic [AXI_ADDR_W-1:0] AddrCount0      = 12'h040;
  localparam logic [AXI_ADDR_W-1:0] AddrCount2      = 12'h048;
  localparam logic [AXI_ADDR_W-1:0] AddrSeed0Lo     = 12'h050;
  localparam logic [AXI_ADDR_W-1:0] AddrSeed2Hi     = 12'h064;
  localparam logic [AXI_ADDR_W-1:0] AddrTblCmd      = 12'h080;
  localparam logic [AXI_ADDR_W-1:0] AddrStageBytes0 = 12'h0A0;
  localparam logic [AXI_ADDR_W-1:0] AddrStageBytes7 = 12'h0BC;
  localparam logic [AXI_ADDR_W-1:0] AddrStageMeta   = 12'h0C0;
  localparam logic [AXI_ADDR_W-1:0] AddrStagePilot  = 12'h0C4;
  localparam logic [AXI_ADDR_W-1:0] AddrRbBytes0    = 12'h0E0;
  localparam logic [AXI_ADDR_W-1:0] AddrRbBytes7    = 12'h0FC;
  localparam logic [AXI_ADDR_W-1:0] AddrRbMeta      = 12'h100;
  localparam logic [AXI_ADDR_W-1:0] AddrRbPilot     = 12'h104;

  localparam logic [AXI_DATA_W-1:0] IdValue = 32'h4D53_0100;

  localparam logic [1:0] RespOkay   = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // ERR_STATUS bits
  localparam int unsigned ErrBits        = 7;
  localparam int unsigned ErrFraming     = 0;
  localparam int unsigned ErrOversize    = 1;
  localparam int unsigned ErrBusy        = 2;
  localparam int unsigned ErrEntryLength = 3;
  localparam int unsigned ErrCountRange  = 4;
  localparam int unsigned ErrIndexRange  = 5;
  localparam int unsigned ErrDecode      = 6;

  // TBL_CMD fields
  localparam int unsigned CmdIndexLsb = 0;
  localparam int unsigned CmdClassLsb = 12;
  localparam int unsigned CmdTableBit = 16;
  localparam int unsigned CmdReadBit  = 24;

  // STAGE_META and RB_META fields
  localparam int unsigned MetaIdLsb           = 0;
  localparam int unsigned MetaLengthLsb       = 16;
  localparam logic [AXI_DATA_W-1:0] MetaBits  = 32'h003F_FFFF;
  localparam logic [AXI_DATA_W-1:0] PilotBits = 32'h0000_FFFF;

  localparam int unsigned StageWords = SIG_MAX_BYTES / 4;
  localparam int unsigned SeedWords  = 2 * NUM_CLASSES;
  localparam int unsigned WordSelW   = $clog2(StageWords);
  localparam int unsigned SeedSelW   = $clog2(SeedWords);
  // verilog_format: on

  // Class limits, class 3 reads as 0 so nothing fits it
  localparam logic [3:0][SIZE_W-1:0] Capacity = {
    SIZE_W'(0), SIZE_W'(Class2Capacity), SIZE_W'(Class1Capacity), SIZE_W'(Class0Capacity)
  };
  localparam logic [3:0][SIZE_W-1:0] Buckets = {
    SIZE_W'(0),
    SIZE_W'(Class2Capacity / 4),
    SIZE_W'(Class1Capacity / 4),
    SIZE_W'(Class0Capacity / 4)
  };
  localparam logic [3:0][SIG_LEN_W-1:0] MinLength = {
    SIG_LEN_W'(SIG_MAX_BYTES + 1),
    SIG_LEN_W'(class_key_len(2)),
    SIG_LEN_W'(class_key_len(1)),
    SIG_LEN_W'(class_key_len(0))
  };
  localparam logic [3:0][SIG_LEN_W-1:0] MaxLength = {
    SIG_LEN_W'(0),
    SIG_LEN_W'(class_max_len(2)),
    SIG_LEN_W'(class_max_len(1)),
    SIG_LEN_W'(class_max_len(0))
  };

  function automatic logic [31:0] byte_merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return (old & ~mask) | (data & mask);
  endfunction

  // --------------------------------------------------------------------------
  // Request slots
  // --------------------------------------------------------------------------
  // Each channel holds one request from its handshake until its response is
  // taken, so ready is the free slot once the port is open. The port opens
  // one cycle after reset ends, because ready gated by the reset net itself
  // would put that net, with its load of every flop, in a data path.
  logic                  port_open_q;
  logic                  aw_held_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic                  w_held_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [           3:0] w_strb_q;
  logic                  ar_held_q;
  logic [AXI_ADDR_W-1:0] ar_addr_q;

  logic                  aw_fire;
  logic                  w_fire;
  logic                  ar_fire;
  logic                  b_fire;
  logic                  r_fire;

  assign s_axi_awready_o = port_open_q && !aw_held_q;
  assign s_axi_wready_o  = port_open_q && !w_held_q;
  assign s_axi_arready_o = port_open_q && !ar_held_q;

  assign aw_fire         = s_axi_awvalid_i && s_axi_awready_o;
  assign w_fire          = s_axi_wvalid_i && s_axi_wready_o;
  assign ar_fire         = s_axi_arvalid_i && s_axi_arready_o;
  assign b_fire          = s_axi_bvalid_o && s_axi_bready_i;
  assign r_fire          = s_axi_rvalid_o && s_axi_rready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_open_q <= 1'b0;
      aw_held_q   <= 1'b0;
      w_held_q    <= 1'b0;
      ar_held_q   <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
      aw_held_q <= (aw_held_q && !b_fire) || aw_fire;
      w_held_q <= (w_held_q && !b_fire) || w_fire;
      ar_held_q <= (ar_held_q && !r_fire) || ar_fire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_addr_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      ar_addr_q <= '0;
    end else begin
      if (aw_fire) begin
        aw_addr_q <= s_axi_awaddr_i;
      end
      if (w_fire) begin
        w_data_q <= s_axi_wdata_i;
        w_strb_q <= s_axi_wstrb_i;
      end
      if (ar_fire) begin
        ar_addr_q <= s_axi_araddr_i;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Service order
  // --------------------------------------------------------------------------
  // One request is served at a time. A complete write goes ahead of a
  // waiting read.
  logic                  table_wait_q;
  logic                  bvalid_q;
  logic                  rvalid_q;
  logic                  serve_idle;
  logic                  exec_write;
  logic                  exec_read;
  logic [AXI_ADDR_W-1:0] req_addr;

  assign serve_idle = !table_wait_q && !bvalid_q && !rvalid_q;
  assign exec_write = serve_idle && aw_held_q && w_held_q;
  assign exec_read  = serve_idle && ar_held_q && !(aw_held_q && w_held_q);
  assign req_addr   = exec_write ? aw_addr_q : ar_addr_q;

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  logic                sel_id;
  logic                sel_ctrl;
  logic                sel_status;
  logic                sel_err_status;
  logic                sel_irq_enable;
  logic                sel_packets;
  logic                sel_matches;
  logic                sel_framing;
  logic                sel_capacity;
  logic                sel_count;
  logic                sel_seed;
  logic                sel_tbl_cmd;
  logic                sel_stage_bytes;
  logic                sel_stage_meta;
  logic                sel_stage_pilot;
  logic                sel_rb_bytes;
  logic                sel_rb_meta;
  logic                sel_rb_pilot;
  logic                aligned;
  logic [ CLASS_W-1:0] sel_class;
  logic [SeedSelW-1:0] sel_seed_word;
  logic [WordSelW-1:0] sel_word;

  assign aligned         = req_addr[1:0] == 2'b00;
  assign sel_id          = req_addr == AddrId;
  assign sel_ctrl        = req_addr == AddrCtrl;
  assign sel_status      = req_addr == AddrStatus;
  assign sel_err_status  = req_addr == AddrErrStatus;
  assign sel_irq_enable  = req_addr == AddrIrqEnable;
  assign sel_packets     = req_addr == AddrPackets;
  assign sel_matches     = req_addr == AddrMatches;
  assign sel_framing     = req_addr == AddrFraming;
  assign sel_capacity    = aligned && req_addr >= AddrCapacity0 && req_addr <= AddrCapacity2;
  assign sel_count       = aligned && req_addr >= AddrCount0 && req_addr <= AddrCount2;
  assign sel_seed        = aligned && req_addr >= AddrSeed0Lo && req_addr <= AddrSeed2Hi;
  assign sel_tbl_cmd     = req_addr == AddrTblCmd;
  assign sel_stage_bytes = aligned && req_addr >= AddrStageBytes0 && req_addr <= AddrStageBytes7;
  assign sel_stage_meta  = req_addr == AddrStageMeta;
  assign sel_stage_pilot = req_addr == AddrStagePilot;
  assign sel_rb_bytes    = aligned && req_addr >= AddrRbBytes0 && req_addr <= AddrRbBytes7;
  assign sel_rb_meta     = req_addr == AddrRbMeta;
  assign sel_rb_pilot    = req_addr == AddrRbPilot;

  // CAPACITYn and COUNTn sit at 4n from their first register, SEEDn at 8n
  assign sel_class       = req_addr[3:2];
  assign sel_seed_word   = req_addr[2+:SeedSelW] - AddrSeed0Lo[2+:SeedSelW];
  assign sel_word        = req_addr[2+:WordSelW];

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
  logic [    ErrBits-1:0]                 err_q;
  logic [    ErrBits-1:0]                 irq_enable_q;
  logic [ AXI_DATA_W-1:0]                 packets_q;
  logic [ AXI_DATA_W-1:0]                 matches_q;
  logic [ AXI_DATA_W-1:0]                 framing_q;
  logic [NUM_CLASSES-1:0][    SIZE_W-1:0] count_q;
  logic [  SeedWords-1:0][AXI_DATA_W-1:0] seed_q;
  logic [ StageWords-1:0][AXI_DATA_W-1:0] stage_bytes_q;
  logic [ AXI_DATA_W-1:0]                 stage_meta_q;
  logic [ AXI_DATA_W-1:0]                 stage_pilot_q;
  logic [       ID_W-1:0]                 stage_id;
  logic [  SIG_LEN_W-1:0]                 stage_length;
  logic [ StageWords-1:0][AXI_DATA_W-1:0] rb_bytes_q;
  logic [       ID_W-1:0]                 rb_id_q;
  logic [  SIG_LEN_W-1:0]                 rb_length_q;
  logic [    PILOT_W-1:0]                 rb_pilot_q;

  assign stage_id     = stage_meta_q[MetaIdLsb+:ID_W];
  assign stage_length = stage_meta_q[MetaLengthLsb+:SIG_LEN_W];

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  logic                  write_ok;
  logic                  read_ok;
  logic [   ErrBits-1:0] refuse_bit;
  logic [AXI_DATA_W-1:0] seed_merged;
  logic [AXI_DATA_W-1:0] count_merged;
  logic [   CLASS_W-1:0] cmd_class;
  logic [   INDEX_W-1:0] cmd_index;
  logic                  cmd_entry;
  logic                  cmd_read;
  logic [    SIZE_W-1:0] cmd_limit;
  logic                  decode_err;
  logic                  busy_err;
  logic                  index_err;
  logic                  count_err;
  logic                  length_err;

  assign cmd_index = w_data_q[CmdIndexLsb+:INDEX_W];
  assign cmd_class = w_data_q[CmdClassLsb+:CLASS_W];
  assign cmd_entry = w_data_q[CmdTableBit];
  assign cmd_read = w_data_q[CmdReadBit];
  assign cmd_limit = cmd_entry ? Capacity[cmd_class] : Buckets[cmd_class];

  assign seed_merged = byte_merge(seed_q[sel_seed_word], w_data_q, w_strb_q);
  assign count_merged = byte_merge(AXI_DATA_W'(count_q[sel_class]), w_data_q, w_strb_q);

  // In the order of the refusal table, the first failing check decides
  always_comb begin
    decode_err = exec_write ? !writable || (sel_tbl_cmd && w_strb_q != 4'hF) : !readable;
    busy_err = stopped_only && !stopped_i;
    index_err = exec_write && sel_tbl_cmd && SIZE_W'(cmd_index) >= cmd_limit;
    count_err = exec_write && sel_count && count_merged > AXI_DATA_W'(Capacity[sel_class]);
    length_err = exec_write && sel_tbl_cmd && cmd_entry && !cmd_read
        && (stage_length < MinLength[cmd_class] || stage_length > MaxLength[cmd_class]);

    refuse_bit = '0;
    if (!exec_write && !exec_read) begin
      // nothing served
    end else if (decode_err) begin
      refuse_bit[ErrDecode] = 1'b1;
    end else if (busy_err) begin
      refuse_bit[ErrBusy] = 1'b1;
    end else if (index_err) begin
      refuse_bit[ErrIndexRange] = 1'b1;
    end else if (count_err) begin
      refuse_bit[ErrCountRange] = 1'b1;
    end else if (length_err) begin
      refuse_bit[ErrEntryLength] = 1'b1;
    end
  end

  assign write_ok = exec_write && refuse_bit == '0;
  assign read_ok  = exec_read && refuse_bit == '0;

  // --------------------------------------------------------------------------
  // Control, configuration and staging
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      irq_enable_q <= '0;
      count_q      <= '0;
      seed_q       <= '0;
    end else if (write_ok) begin
      if (sel_ctrl && w_strb_q[0]) begin
        enable_q <= w_data_q[0];
      end
      if (sel_irq_enable && w_strb_q[0]) begin
        irq_enable_q <= w_data_q[ErrBits-1:0];
      end
      if (sel_count) begin
        count_q[sel_class] <= count_merged[SIZE_W-1:0];
      end
      if (sel_seed) begin
        seed_q[sel_seed_word] <= seed_merged;
      end
    end
  end

  logic [AXI_DATA_W-1:0] bytes_merged;

  assign bytes_merged = byte_merge(stage_bytes_q[sel_word], w_data_q, w_strb_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_bytes_q <= '0;
      stage_meta_q  <= '0;
      stage_pilot_q <= '0;
    end else if (write_ok) begin
      if (sel_stage_bytes) begin
        stage_bytes_q[sel_word] <= bytes_merged;
      end
      if (sel_stage_meta) begin
        stage_meta_q <= byte_merge(stage_meta_q, w_data_q, w_strb_q) & MetaBits;
      end
      if (sel_stage_pilot) begin
        stage_pilot_q <= byte_merge(stage_pilot_q, w_data_q, w_strb_q) & PilotBits;
      end
    end
  end

  assign enable_o = enable_q;

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      cfg_o.count[cls] = count_q[cls];
      cfg_o.seed[cls]  = {seed_q[2*cls+1], seed_q[2*cls]};
    end
  end

  // --------------------------------------------------------------------------
  // Table command
  // --------------------------------------------------------------------------
  logic                          table_valid_q;
  logic                          table_write_q;
  macl_sig_table_e               table_sel_q;
  logic            [CLASS_W-1:0] table_class_q;
  logic            [INDEX_W-1:0] table_index_q;
  logic                          table_start;
  logic                          table_done;

  assign table_start = write_ok && sel_tbl_cmd;
  assign table_done = table_wait_q
      && (table_sel_q == SIG_TABLE_ENTRY ? entry_done_i : pilot_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q <= 1'b0;
      table_wait_q  <= 1'b0;
      table_write_q <= 1'b0;
      table_sel_q   <= SIG_TABLE_PILOT;
      table_class_q <= '0;
      table_index_q <= '0;
    end else begin
      table_valid_q <= table_start;
      table_wait_q  <= (table_wait_q && !table_done) || table_start;
      if (table_start) begin
        table_write_q <= !cmd_read;
        table_sel_q   <= macl_sig_table_e'(cmd_entry);
        table_class_q <= cmd_class;
        table_index_q <= cmd_index;
      end
    end
  end

  // The staged words cannot change while a command waits, as no other
  // request is served until its B response.
  always_comb begin
    table_req_o              = '0;
    table_req_o.valid        = table_valid_q;
    table_req_o.write        = table_write_q;
    table_req_o.table_sel    = table_sel_q;
    table_req_o.cls          = table_class_q;
    table_req_o.index        = table_index_q;
    table_req_o.pilot        = stage_pilot_q[PILOT_W-1:0];
    table_req_o.entry.bytes  = stage_bytes_q;
    table_req_o.entry.length = stage_length;
    table_req_o.entry.id     = stage_id;
  end

  // Readback
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_bytes_q  <= '0;
      rb_id_q     <= '0;
      rb_length_q <= '0;
      rb_pilot_q  <= '0;
    end else if (table_done && !table_write_q) begin
      if (table_sel_q == SIG_TABLE_ENTRY) begin
        rb_bytes_q  <= entry_rdata_i.bytes;
        rb_id_q     <= entry_rdata_i.id;
        rb_length_q <= entry_rdata_i.length;
      end else begin
        rb_pilot_q <= pilot_rdata_i;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Counters, errors and interrupt
  // --------------------------------------------------------------------------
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
  logic [ErrBits-1:0] err_set;
  logic [ErrBits-1:0] err_clear;
  logic               irq_q;

  always_comb begin
    err_set              = refuse_bit;
    err_set[ErrFraming]  = stat_i.framing_err;
    err_set[ErrOversize] = stat_i.oversize;
    err_clear            = '0;
    if (write_ok && sel_err_status && w_strb_q[0]) begin
      err_clear = w_data_q[ErrBits-1:0];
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
  logic [AXI_DATA_W-1:0] read_value;

  always_comb begin
    read_value = '0;
    if (sel_id) begin
      read_value = IdValue;
    end
    if (sel_ctrl) begin
      read_value[0] = enable_q;
    end
    if (sel_status) begin
      read_value[0] = stopped_i;
    end
    if (sel_err_status) begin
      read_value[ErrBits-1:0] = err_q;
    end
    if (sel_irq_enable) begin
      read_value[ErrBits-1:0] = irq_enable_q;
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
      read_value = stage_bytes_q[sel_word];
    end
    if (sel_stage_meta) begin
      read_value = stage_meta_q;
    end
    if (sel_stage_pilot) begin
      read_value = stage_pilot_q;
    end
    if (sel_rb_bytes) begin
      read_value = rb_bytes_q[sel_word];
    end
    if (sel_rb_meta) begin
      read_value[MetaIdLsb+:ID_W]          = rb_id_q;
      read_value[MetaLengthLsb+:SIG_LEN_W] = rb_length_q;
    end
    if (sel_rb_pilot) begin
      read_value[PILOT_W-1:0] = rb_pilot_q;
    end
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  logic [           1:0] bresp_q;
  logic [AXI_DATA_W-1:0] rdata_q;
  logic [           1:0] rresp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
      rresp_q  <= RespOkay;
    end else begin
      if (b_fire) begin
        bvalid_q <= 1'b0;
      end else if ((exec_write && !table_start) || table_done) begin
        bvalid_q <= 1'b1;
        bresp_q  <= (exec_write && !write_ok) ? RespSlvErr : RespOkay;
      end
      if (r_fire) begin
        rvalid_q <= 1'b0;
      end else if (exec_read) begin
        rvalid_q <= 1'b1;
        rdata_q  <= read_ok ? read_value : '0;
        rresp_q  <= read_ok ? RespOkay : RespSlvErr;
      end
    end
  end

  assign s_axi_bvalid_o = bvalid_q;
  assign s_axi_bresp_o  = bresp_q;
  assign s_axi_rvalid_o = rvalid_q;
  assign s_axi_rdata_o  = rdata_q;
  assign s_axi_rresp_o  = rresp_q;

  // awprot and arprot carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axi_awprot_i, s_axi_arprot_i};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MACL_ASSERT_KNOWN(AwReadyKnown_A, s_axi_awready_o)
  `MACL_ASSERT_KNOWN(WReadyKnown_A, s_axi_wready_o)
  `MACL_ASSERT_KNOWN(BValidKnown_A, s_axi_bvalid_o)
  `MACL_ASSERT_KNOWN(ArReadyKnown_A, s_axi_arready_o)
  `MACL_ASSERT_KNOWN(RValidKnown_A, s_axi_rvalid_o)
  `MACL_ASSERT_KNOWN(TableValidKnown_A, table_req_o.valid)
  `MACL_ASSERT_KNOWN(EnableKnown_A, enable_o)
  `MACL_ASSERT_KNOWN(IrqKnown_A, irq_o)

  `MACL_ASSERT_HANDSHAKE(AwChannel_A, s_axi_awvalid_i, s_axi_awready_o, s_axi_awaddr_i)
  `MACL_ASSERT_HANDSHAKE(WChannel_A, s_axi_wvalid_i, s_axi_wready_o, {s_axi_wdata_i, s_axi_wstrb_i})
  `MACL_ASSERT_HANDSHAKE(ArChannel_A, s_axi_arvalid_i, s_axi_arready_o, s_axi_araddr_i)
  `MACL_ASSERT_HANDSHAKE(BChannel_A, s_axi_bvalid_o, s_axi_bready_i, s_axi_bresp_o)
  `MACL_ASSERT_HANDSHAKE(RChannel_A, s_axi_rvalid_o, s_axi_rready_i, {s_axi_rdata_o, s_axi_rresp_o})

  `MACL_ASSERT(OneResponse_A, !(s_axi_bvalid_o && s_axi_rvalid_o))
  `MACL_ASSERT(TablePulse_A, table_req_o.valid |=> !table_req_o.valid)
  `MACL_ASSERT(TableOnlyStopped_A, table_req_o.valid |-> stopped_i)
  `MACL_ASSERT(ConfigHeldWhileRunning_A, !stopped_i |=> $stable(cfg_o))
  `MACL_ASSERT(CountInRange_A,
               count_q[0] <= Capacity[0] && count_q[1] <= Capacity[1] && count_q[2] <= Capacity[2])

`ifdef MACL_ASSERTIONS_ON
  // Checked outside reset, which would otherwise disable it. The first edge
  // is skipped because a simulator applies a reset held from time zero only
  // at that edge.
  logic axi_quiet;
  assign axi_quiet = !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o && !s_axi_bvalid_o
      && !s_axi_rvalid_o;
  `MACL_ASSERT_CLK(NoTransferInReset_A, !rst_ni [* 2] |-> axi_quiet && !irq_o, clk_i, 1'b1)

  // Outstanding requests counted from the port handshakes alone
  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;
  logic       table_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q    <= '0;
      w_open_q     <= '0;
      ar_open_q    <= '0;
      table_open_q <= 1'b0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_fire) - 2'(b_fire);
      w_open_q <= w_open_q + 2'(w_fire) - 2'(b_fire);
      ar_open_q <= ar_open_q + 2'(ar_fire) - 2'(r_fire);
      table_open_q <= (table_open_q || table_req_o.valid) && !(pilot_done_i || entry_done_i);
    end
  end

  `MACL_ASSERT(BOnRequest_A, s_axi_bvalid_o |-> aw_open_q == 2'd1 && w_open_q == 2'd1)
  `MACL_ASSERT(ROnRequest_A, s_axi_rvalid_o |-> ar_open_q == 2'd1)
  `MACL_ASSERT(WriteOpenBound_A, aw_open_q <= 2'd1 && w_open_q <= 2'd1)
  `MACL_ASSERT(ReadOpenBound_A, ar_open_q <= 2'd1)
  `MACL_ASSERT(OneTableRequest_A, table_req_o.valid |-> !table_open_q)
  `MACL_ASSERT(DoneOnRequest_A,
               (pilot_done_i || entry_done_i) |-> table_open_q || table_req_o.valid)
  `MACL_ASSERT(OneDone_A, !(pilot_done_i && entry_done_i))
`endif

  `MACL_COVER(WriteBeforeWaitingRead_C, exec_write && ar_held_q)
  `MACL_COVER(AwBeforeW_C, aw_fire && !w_fire && !w_held_q)
  `MACL_COVER(WBeforeAw_C, w_fire && !aw_fire && !aw_held_q)
  `MACL_COVER(PilotWrite_C, table_start && !cmd_entry && !cmd_read)
  `MACL_COVER(PilotRead_C, table_start && !cmd_entry && cmd_read)
  `MACL_COVER(EntryWrite_C, table_start && cmd_entry && !cmd_read)
  `MACL_COVER(EntryRead_C, table_start && cmd_entry && cmd_read)
  `MACL_COVER(RefusedDecode_C, refuse_bit[ErrDecode])
  `MACL_COVER(RefusedBusy_C, refuse_bit[ErrBusy])
  `MACL_COVER(RefusedIndex_C, refuse_bit[ErrIndexRange])
  `MACL_COVER(RefusedCount_C, refuse_bit[ErrCountRange])
  `MACL_COVER(RefusedLength_C, refuse_bit[ErrEntryLength])

endmodule
