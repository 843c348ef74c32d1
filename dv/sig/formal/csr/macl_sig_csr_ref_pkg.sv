// ============================================================================
// macl_sig_csr_ref_pkg.sv
// Reference register map and access rules
// ============================================================================

package macl_sig_csr_ref_pkg;

  import macl_sig_pkg::*;

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [AXI_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [AXI_ADDR_W-1:0] ADDR_ERR_STATUS = 12'h00C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h010;
  localparam logic [AXI_ADDR_W-1:0] ADDR_PACKETS = 12'h020;
  localparam logic [AXI_ADDR_W-1:0] ADDR_MATCHES = 12'h024;
  localparam logic [AXI_ADDR_W-1:0] ADDR_FRAMING = 12'h028;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CAPACITY0 = 12'h030;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COUNT0 = 12'h040;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SEED0 = 12'h050;
  localparam logic [AXI_ADDR_W-1:0] ADDR_TBL_CMD = 12'h080;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STAGE_BYTES0 = 12'h0A0;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STAGE_META = 12'h0C0;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STAGE_PILOT = 12'h0C4;
  localparam logic [AXI_ADDR_W-1:0] ADDR_RB_BYTES0 = 12'h0E0;
  localparam logic [AXI_ADDR_W-1:0] ADDR_RB_META = 12'h100;
  localparam logic [AXI_ADDR_W-1:0] ADDR_RB_PILOT = 12'h104;

  localparam logic [AXI_DATA_W-1:0] ID_VALUE = 32'h4D53_0100;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ERR_STATUS bits
  localparam int unsigned ERR_BITS = 7;
  localparam int unsigned ERR_FRAMING = 0;
  localparam int unsigned ERR_OVERSIZE = 1;
  localparam int unsigned ERR_BUSY = 2;
  localparam int unsigned ERR_ENTRY_LENGTH = 3;
  localparam int unsigned ERR_COUNT_RANGE = 4;
  localparam int unsigned ERR_INDEX_RANGE = 5;
  localparam int unsigned ERR_DECODE = 6;

  // TBL_CMD fields
  localparam int unsigned CMD_CLASS_LSB = 12;
  localparam int unsigned CMD_TABLE_BIT = 16;
  localparam int unsigned CMD_READ_BIT = 24;

  // STAGE_META and RB_META fields
  localparam int unsigned META_ID_LSB = 0;
  localparam int unsigned META_LENGTH_LSB = 16;
  localparam logic [AXI_DATA_W-1:0] META_MASK = 32'h003F_FFFF;

  localparam int unsigned STAGE_WORDS = SIG_MAX_BYTES / 4;
  localparam int unsigned TABLE_LATENCY = 3;
  localparam int unsigned STALL_W = 8;

  typedef logic [ERR_BITS-1:0] err_t;
  typedef logic [NUM_CLASSES-1:0][AXI_DATA_W-1:0] capacity_t;

  // Registers that hold their value between accesses
  typedef struct packed {
    logic                                   enable;
    err_t                                   irq_enable;
    logic [NUM_CLASSES-1:0][SIZE_W-1:0]     count;
    logic [NUM_CLASSES-1:0][SEED_W-1:0]     seed;
    logic [STAGE_WORDS-1:0][AXI_DATA_W-1:0] stage_bytes;
    logic [ID_W-1:0]                        stage_id;
    logic [SIG_LEN_W-1:0]                   stage_length;
    logic [PILOT_W-1:0]                     stage_pilot;
    logic [STAGE_WORDS-1:0][AXI_DATA_W-1:0] rb_bytes;
    logic [ID_W-1:0]                        rb_id;
    logic [SIG_LEN_W-1:0]                   rb_length;
    logic [PILOT_W-1:0]                     rb_pilot;
  } regs_t;

  // State of the reference model seen by the properties
  typedef struct packed {
    logic                  up;
    logic                  up2;
    logic                  aw_taken;
    logic                  w_taken;
    logic                  b_taken;
    logic                  ar_taken;
    logic                  r_taken;
    logic                  aw_open;
    logic                  w_open;
    logic                  ar_open;
    logic [AXI_ADDR_W-1:0] aw_addr;
    logic [AXI_DATA_W-1:0] w_data;
    logic [AXI_ADDR_W-1:0] ar_addr;
    logic                  pair_open;
    logic                  b_held;
    logic                  r_held;
    logic                  b_new;
    logic                  r_new;
    logic                  b_served;
    logic                  r_served;
    macl_sig_table_req_t   done_req;
    logic                  pilot_due;
    logic                  entry_due;
    logic                  stopped_prev;
    regs_t                 regs;
    regs_t                 regs_new;
    err_t                  err;
    err_t                  unsure;
    logic [AXI_DATA_W-1:0] packets_now;
    logic [AXI_DATA_W-1:0] matches_now;
    logic [AXI_DATA_W-1:0] framing_now;
    err_t                  w_refusal;
    err_t                  w_refusal_any;
    err_t                  r_refusal;
    err_t                  r_refusal_any;
    logic                  w_okay;
    logic                  r_okay;
    err_t                  w_clear;
    logic                  is_tbl_cmd;
    logic                  is_table_read;
    logic [AXI_DATA_W-1:0] packets_low;
    logic [AXI_DATA_W-1:0] matches_low;
    logic [AXI_DATA_W-1:0] framing_low;
    logic                  packets_turned;
    logic                  matches_turned;
    logic                  framing_turned;
    err_t                  err_read_lo;
    logic                  seen_stopped;
    logic                  seen_running;
    logic                  write_first;
    logic                  read_first;
    logic                  requested;
    logic                  answered;
    logic [STALL_W-1:0]    stall;
    logic [1:0]            bresp_prev;
    logic [1:0]            rresp_prev;
    logic [AXI_DATA_W-1:0] rdata_prev;
  } model_t;

  // ==========================================================================
  // Decode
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
    busy = addr == ADDR_TBL_CMD;
    busy |= in_range(addr, ADDR_COUNT0, NUM_CLASSES);
    busy |= in_range(addr, ADDR_SEED0, 2 * NUM_CLASSES);
    return busy;
  endfunction

  function automatic bit is_readable(logic [AXI_ADDR_W-1:0] addr);
    bit readable;
    readable = addr == ADDR_ID || addr == ADDR_CTRL || addr == ADDR_STATUS;
    readable |= addr == ADDR_ERR_STATUS || addr == ADDR_IRQ_ENABLE;
    readable |= in_range(addr, ADDR_PACKETS, 3);
    readable |= in_range(addr, ADDR_CAPACITY0, NUM_CLASSES);
    readable |= in_range(addr, ADDR_COUNT0, NUM_CLASSES);
    readable |= in_range(addr, ADDR_SEED0, 2 * NUM_CLASSES);
    readable |= in_range(addr, ADDR_STAGE_BYTES0, STAGE_WORDS + 2);
    readable |= in_range(addr, ADDR_RB_BYTES0, STAGE_WORDS + 2);
    return readable;
  endfunction

  function automatic bit is_writable(logic [AXI_ADDR_W-1:0] addr);
    bit writable;
    writable = addr == ADDR_CTRL || addr == ADDR_ERR_STATUS || addr == ADDR_IRQ_ENABLE;
    writable |= in_range(addr, ADDR_COUNT0, NUM_CLASSES);
    writable |= in_range(addr, ADDR_SEED0, 2 * NUM_CLASSES);
    writable |= addr == ADDR_TBL_CMD;
    writable |= in_range(addr, ADDR_STAGE_BYTES0, STAGE_WORDS + 2);
    return writable;
  endfunction

  // ==========================================================================
  // Refusals
  // ==========================================================================
  // Refusal of a read, one ERR_STATUS bit or none
  function automatic err_t read_refusal(logic [AXI_ADDR_W-1:0] addr, logic stopped);
    err_t refusal;
    refusal = '0;
    if (!is_readable(addr)) refusal[ERR_DECODE] = 1'b1;
    else if (is_busy_class(addr) && !stopped) refusal[ERR_BUSY] = 1'b1;
    return refusal;
  endfunction

  // Refusal of a write, first failing check in order
  function automatic err_t write_refusal(regs_t regs, capacity_t capacity,
                                         logic [AXI_ADDR_W-1:0] addr, logic [AXI_DATA_W-1:0] data,
                                         logic [3:0] strb, logic stopped);
    err_t                  refusal;
    logic [   CLASS_W-1:0] cls;
    logic [   INDEX_W-1:0] index;
    logic                  entry;
    logic                  range_ok;
    logic                  length_ok;
    logic [AXI_DATA_W-1:0] count;
    refusal   = '0;
    cls       = data[CMD_CLASS_LSB+:CLASS_W];
    index     = data[INDEX_W-1:0];
    entry     = data[CMD_TABLE_BIT];
    range_ok  = 1'b0;
    length_ok = 1'b0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (cls == CLASS_W'(c)) begin
        range_ok = 32'(index) < (entry ? capacity[c] : capacity[c] / 4);
        length_ok = 32'(regs.stage_length) >= class_key_len(c) &&
            32'(regs.stage_length) <= class_max_len(c);
      end
    end
    if (!is_writable(addr) || (addr == ADDR_TBL_CMD && strb != 4'hF)) begin
      refusal[ERR_DECODE] = 1'b1;
    end else if (is_busy_class(addr) && !stopped) begin
      refusal[ERR_BUSY] = 1'b1;
    end else if (addr == ADDR_TBL_CMD) begin
      if (!range_ok) begin
        refusal[ERR_INDEX_RANGE] = 1'b1;
      end else if (entry && !data[CMD_READ_BIT] && !length_ok) begin
        refusal[ERR_ENTRY_LENGTH] = 1'b1;
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        count = merge(AXI_DATA_W'(regs.count[c]), data, strb);
        if (addr == ADDR_COUNT0 + AXI_ADDR_W'(4 * c) && count > capacity[c]) begin
          refusal[ERR_COUNT_RANGE] = 1'b1;
        end
      end
    end
    return refusal;
  endfunction

  // ==========================================================================
  // Register contents
  // ==========================================================================
  // Registers after an accepted write. ERR_STATUS and TBL_CMD are not here.
  function automatic regs_t write_effect(regs_t regs, logic [AXI_ADDR_W-1:0] addr,
                                         logic [AXI_DATA_W-1:0] data, logic [3:0] strb);
    regs_t                  next;
    logic  [AXI_DATA_W-1:0] word;
    next = regs;
    if (addr == ADDR_CTRL) begin
      word        = merge(AXI_DATA_W'(regs.enable), data, strb);
      next.enable = word[0];
    end
    if (addr == ADDR_IRQ_ENABLE) begin
      word            = merge(AXI_DATA_W'(regs.irq_enable), data, strb);
      next.irq_enable = word[ERR_BITS-1:0];
    end
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (addr == ADDR_COUNT0 + AXI_ADDR_W'(4 * c)) begin
        word          = merge(AXI_DATA_W'(regs.count[c]), data, strb);
        next.count[c] = word[SIZE_W-1:0];
      end
      if (addr == ADDR_SEED0 + AXI_ADDR_W'(8 * c)) begin
        next.seed[c][31:0] = merge(regs.seed[c][31:0], data, strb);
      end
      if (addr == ADDR_SEED0 + AXI_ADDR_W'(8 * c + 4)) begin
        next.seed[c][63:32] = merge(regs.seed[c][63:32], data, strb);
      end
    end
    for (int unsigned k = 0; k < STAGE_WORDS; k++) begin
      if (addr == ADDR_STAGE_BYTES0 + AXI_ADDR_W'(4 * k)) begin
        next.stage_bytes[k] = merge(regs.stage_bytes[k], data, strb);
      end
    end
    if (addr == ADDR_STAGE_META) begin
      word              = merge({10'h0, regs.stage_length, regs.stage_id}, data, strb);
      next.stage_id     = word[15:0];
      next.stage_length = word[21:16];
    end
    if (addr == ADDR_STAGE_PILOT) begin
      word             = merge(AXI_DATA_W'(regs.stage_pilot), data, strb);
      next.stage_pilot = word[15:0];
    end
    return next;
  endfunction

  // Read data of the registers that hold their value
  function automatic logic [AXI_DATA_W-1:0] read_value(regs_t regs, capacity_t capacity,
                                                       logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] value;
    value = '0;
    if (addr == ADDR_ID) value = ID_VALUE;
    if (addr == ADDR_CTRL) value = AXI_DATA_W'(regs.enable);
    if (addr == ADDR_IRQ_ENABLE) value = AXI_DATA_W'(regs.irq_enable);
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (addr == ADDR_CAPACITY0 + AXI_ADDR_W'(4 * c)) value = capacity[c];
      if (addr == ADDR_COUNT0 + AXI_ADDR_W'(4 * c)) value = AXI_DATA_W'(regs.count[c]);
      if (addr == ADDR_SEED0 + AXI_ADDR_W'(8 * c)) value = regs.seed[c][31:0];
      if (addr == ADDR_SEED0 + AXI_ADDR_W'(8 * c + 4)) value = regs.seed[c][63:32];
    end
    for (int unsigned k = 0; k < STAGE_WORDS; k++) begin
      if (addr == ADDR_STAGE_BYTES0 + AXI_ADDR_W'(4 * k)) value = regs.stage_bytes[k];
      if (addr == ADDR_RB_BYTES0 + AXI_ADDR_W'(4 * k)) value = regs.rb_bytes[k];
    end
    if (addr == ADDR_STAGE_META) value = {10'h0, regs.stage_length, regs.stage_id};
    if (addr == ADDR_STAGE_PILOT) value = AXI_DATA_W'(regs.stage_pilot);
    if (addr == ADDR_RB_META) value = {10'h0, regs.rb_length, regs.rb_id};
    if (addr == ADDR_RB_PILOT) value = AXI_DATA_W'(regs.rb_pilot);
    return value;
  endfunction

endpackage
