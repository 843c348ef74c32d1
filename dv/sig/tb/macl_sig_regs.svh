// ============================================================================
// macl_sig_regs.svh
// Register accesses against a predicted register file
// ============================================================================

// Register accesses checked against a prediction from the specification:
// response, refusal bit and read data. The tables written through the
// front door are kept for readback checks.
class macl_sig_regs;
  typedef enum int {
    STATE_STOPPED,
    STATE_RUNNING,
    STATE_UNKNOWN
  } state_e;

  macl_sig_axi_master         axi;
  macl_sig_scoreboard         sb;
  macl_sig_pay_driver         drv;
  state_e                     state;
  int                         errors;
  longint                     refused;

  // register shadow
  bit                 [ 31:0] ctrl;
  bit                 [ 31:0] irq_enable;
  bit                 [ 31:0] err_status;
  bit                 [ 31:0] count          [NUM_CLASSES];
  bit                 [ 63:0] seed           [NUM_CLASSES];
  bit                 [ 31:0] stage_bytes    [STAGE_WORDS];
  bit                 [ 31:0] stage_meta;
  bit                 [ 31:0] stage_pilot;
  bit                 [ 31:0] rb_bytes       [STAGE_WORDS];
  bit                 [ 31:0] rb_meta;
  bit                 [ 31:0] rb_pilot;
  bit                         rb_entry_known;
  bit                         rb_pilot_known;

  // tables as written: pilot word, or entry words 0 to 8
  bit                 [ 31:0] pilot_table    [NUM_CLASSES][int];
  bit                 [287:0] entry_table    [NUM_CLASSES][int];
  bit                 [  1:0] poll_resp;

  function new(macl_sig_axi_master axi, macl_sig_scoreboard sb, macl_sig_pay_driver drv);
    this.axi = axi;
    this.sb  = sb;
    this.drv = drv;
    on_reset();
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 20) $display("[%0t] REGISTER ERROR: %s", $time, msg);
  endfunction

  // Tables keep their contents over a reset
  function void on_reset();
    state      = STATE_STOPPED;
    ctrl       = '0;
    irq_enable = '0;
    err_status = '0;
    foreach (count[c]) count[c] = '0;
    foreach (seed[c]) seed[c] = '0;
    foreach (stage_bytes[k]) stage_bytes[k] = '0;
    stage_meta  = '0;
    stage_pilot = '0;
    // readback registers read 0 from reset until the first table read
    foreach (rb_bytes[k]) rb_bytes[k] = '0;
    rb_meta        = '0;
    rb_pilot       = '0;
    rb_entry_known = 1;
    rb_pilot_known = 1;
  endfunction

  // ENABLE clear, and the matcher known not to be stopped at the response
  // of an access. Once ENABLE is clear STOPPED can only rise, so an event
  // still outstanding or a packet still open after the response means the
  // access was decided before the rise.
  function bit known_stopping();
    return state == STATE_UNKNOWN && (drv.in_packet || sb.outstanding() > 0);
  endfunction

  function bit quiet();
    return drv.idle() && !drv.in_packet && sb.outstanding() == 0;
  endfunction

  function bit [31:0] err_expected();
    return err_status | {30'h0, sb.sticky_oversize, sb.sticky_framing};
  endfunction

  // ------------------------------------------------------------------------
  // Prediction
  // ------------------------------------------------------------------------
  function int decode_write(bit [11:0] addr, bit [3:0] strb);
    if (addr == REG_CTRL || addr == REG_ERR_STATUS || addr == REG_IRQ_ENABLE) return NO_ERROR;
    if (addr >= REG_COUNT0 && addr <= REG_COUNT0 + 8 && addr[1:0] == 0) return NO_ERROR;
    if (addr >= REG_SEED0_LO && addr <= REG_SEED0_LO + 20 && addr[1:0] == 0) return NO_ERROR;
    if (addr == REG_TBL_CMD) return (strb == 4'hF) ? NO_ERROR : ERR_DECODE;
    if (addr >= REG_STAGE_BYTES0 && addr <= REG_STAGE_PILOT && addr[1:0] == 0) return NO_ERROR;
    return ERR_DECODE;
  endfunction

  function int decode_read(bit [11:0] addr);
    case (addr)
      REG_ID, REG_CTRL, REG_STATUS, REG_ERR_STATUS, REG_IRQ_ENABLE, REG_PACKETS, REG_MATCHES,
          REG_FRAMING, REG_CAPACITY0, REG_CAPACITY0 + 4, REG_CAPACITY0 + 8, REG_STAGE_META,
          REG_STAGE_PILOT, REG_RB_META, REG_RB_PILOT:
      return NO_ERROR;
      default: ;
    endcase
    if (addr >= REG_COUNT0 && addr <= REG_COUNT0 + 8 && addr[1:0] == 0) return NO_ERROR;
    if (addr >= REG_SEED0_LO && addr <= REG_SEED0_LO + 20 && addr[1:0] == 0) return NO_ERROR;
    if (addr >= REG_STAGE_BYTES0 && addr < REG_STAGE_META && addr[1:0] == 0) return NO_ERROR;
    if (addr >= REG_RB_BYTES0 && addr < REG_RB_META && addr[1:0] == 0) return NO_ERROR;
    return ERR_DECODE;
  endfunction

  function bit guarded(bit [11:0] addr);
    return addr == REG_TBL_CMD || (addr >= REG_COUNT0 && addr <= REG_COUNT0 + 8) ||
        (addr >= REG_SEED0_LO && addr <= REG_SEED0_LO + 20);
  endfunction

  function int check_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    int                 code;
    int                 cls;
    int                 index;
    bit          [31:0] merged;
    int unsigned        length;

    code = decode_write(addr, strb);
    if (code != NO_ERROR) return code;
    if (guarded(addr) && state != STATE_STOPPED) return ERR_BUSY;
    if (addr == REG_TBL_CMD) begin
      cls   = int'(data[13:12]);
      index = int'(data[10:0]);
      if (cls == 3) return ERR_INDEX_RANGE;
      if (index >= (data[16] ? CAPACITY[cls] : CAPACITY[cls] / 4)) return ERR_INDEX_RANGE;
      length = stage_meta[21:16];
      if (!data[24] && data[16] && (length < MIN_LEN[cls] || length > MAX_LEN[cls]))
        return ERR_ENTRY_LENGTH;
    end
    if (addr >= REG_COUNT0 && addr <= REG_COUNT0 + 8) begin
      cls = int'((addr - REG_COUNT0) >> 2);
      merged = (count[cls] & ~strobe_mask(strb)) | (data & strobe_mask(strb));
      if (merged > CAPACITY[cls]) return ERR_COUNT_RANGE;
    end
    return NO_ERROR;
  endfunction

  function void apply_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] m;
    int        cls;
    int        index;
    int        k;

    m = strobe_mask(strb);
    case (addr)
      REG_CTRL: begin
        ctrl = ((ctrl & ~m) | (data & m)) & 32'h1;
        if (ctrl[0]) state = STATE_RUNNING;
        else if (state == STATE_RUNNING) state = STATE_UNKNOWN;
      end
      REG_ERR_STATUS: begin
        err_status &= ~(data & m);
        if (data[ERR_FRAMING] && strb[0]) sb.sticky_framing = 0;
        if (data[ERR_OVERSIZE] && strb[0]) sb.sticky_oversize = 0;
      end
      REG_IRQ_ENABLE:  irq_enable = ((irq_enable & ~m) | (data & m)) & 32'h7F;
      REG_STAGE_META:  stage_meta = ((stage_meta & ~m) | (data & m)) & 32'h003F_FFFF;
      REG_STAGE_PILOT: stage_pilot = ((stage_pilot & ~m) | (data & m)) & 32'h0000_FFFF;
      REG_TBL_CMD: begin
        cls   = int'(data[13:12]);
        index = int'(data[10:0]);
        if (data[24]) begin
          if (data[16]) begin
            rb_entry_known = entry_table[cls].exists(index);
            if (rb_entry_known) begin
              for (k = 0; k < STAGE_WORDS; k++) rb_bytes[k] = entry_table[cls][index][32*k+:32];
              rb_meta = entry_table[cls][index][256+:32];
            end
          end else begin
            rb_pilot_known = pilot_table[cls].exists(index);
            if (rb_pilot_known) rb_pilot = pilot_table[cls][index];
          end
        end else if (data[16]) begin
          // bytes at and above the class's max are not stored
          for (k = 0; k < STAGE_WORDS; k++) begin
            for (int b = 0; b < 4; b++) begin
              entry_table[cls][index][32*k+8*b+:8] =
                  (4 * k + b < MAX_LEN[cls]) ? stage_bytes[k][8*b+:8] : 8'h00;
            end
          end
          entry_table[cls][index][256+:32] = stage_meta;
        end else begin
          pilot_table[cls][index] = stage_pilot;
        end
      end
      default: begin
        if (addr >= REG_COUNT0 && addr <= REG_COUNT0 + 8) begin
          cls = int'((addr - REG_COUNT0) >> 2);
          count[cls] = ((count[cls] & ~m) | (data & m)) & 32'h0FFF;
        end else if (addr >= REG_SEED0_LO && addr <= REG_SEED0_LO + 20) begin
          cls = int'((addr - REG_SEED0_LO) >> 3);
          if (addr[2]) seed[cls][63:32] = (seed[cls][63:32] & ~m) | (data & m);
          else seed[cls][31:0] = (seed[cls][31:0] & ~m) | (data & m);
        end else if (addr >= REG_STAGE_BYTES0 && addr < REG_STAGE_META) begin
          k = int'((addr - REG_STAGE_BYTES0) >> 2);
          stage_bytes[k] = (stage_bytes[k] & ~m) | (data & m);
        end
      end
    endcase
  endfunction

  // Read data and the bits that can be predicted
  function void expect_read(bit [11:0] addr, bit is_quiet, output bit [31:0] value,
                            output bit [31:0] care);
    int cls;

    value = '0;
    care  = '1;
    case (addr)
      REG_ID: value = ID_VALUE;
      REG_CTRL: value = ctrl;
      REG_STATUS: begin
        value = {31'h0, state == STATE_STOPPED};
        if (state == STATE_UNKNOWN) care = 32'hFFFF_FFFE;
      end
      REG_ERR_STATUS: begin
        value = err_expected();
        if (!is_quiet) care = 32'hFFFF_FFFC;
      end
      REG_IRQ_ENABLE: value = irq_enable;
      REG_PACKETS: begin
        value = sb.packets;
        if (!is_quiet) care = '0;
      end
      REG_MATCHES: begin
        value = sb.match_count;
        if (!is_quiet) care = '0;
      end
      REG_FRAMING: begin
        value = sb.framing;
        if (!is_quiet) care = '0;
      end
      REG_STAGE_META: value = stage_meta;
      REG_STAGE_PILOT: value = stage_pilot;
      REG_RB_META: begin
        value = rb_meta;
        if (!rb_entry_known) care = '0;
      end
      REG_RB_PILOT: begin
        value = rb_pilot;
        if (!rb_pilot_known) care = '0;
      end
      default: begin
        if (addr >= REG_CAPACITY0 && addr <= REG_CAPACITY0 + 8) begin
          value = CAPACITY[(addr-REG_CAPACITY0)>>2];
        end else if (addr >= REG_COUNT0 && addr <= REG_COUNT0 + 8) begin
          value = count[(addr-REG_COUNT0)>>2];
        end else if (addr >= REG_SEED0_LO && addr <= REG_SEED0_LO + 20) begin
          cls   = int'((addr - REG_SEED0_LO) >> 3);
          value = addr[2] ? seed[cls][63:32] : seed[cls][31:0];
        end else if (addr >= REG_STAGE_BYTES0 && addr < REG_STAGE_META) begin
          value = stage_bytes[(addr-REG_STAGE_BYTES0)>>2];
        end else if (addr >= REG_RB_BYTES0 && addr < REG_RB_META) begin
          value = rb_bytes[(addr-REG_RB_BYTES0)>>2];
          if (!rb_entry_known) care = '0;
        end
      end
    endcase
  endfunction

  // ------------------------------------------------------------------------
  // Checked accesses
  // ------------------------------------------------------------------------
  task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                       input bit no_delay = 0);
    bit     [1:0] resp;
    int           code;
    state_e       prior;

    prior = state;
    code  = check_write(addr, data, strb);
    axi.write(addr, data, strb, resp, no_delay);
    if (prior == STATE_UNKNOWN && code == ERR_BUSY && !known_stopping()) begin
      error($sformatf("write %h issued while the stopped state is not known", addr));
      return;
    end
    if (code == NO_ERROR) begin
      if (resp !== RESP_OKAY)
        error($sformatf("write %h data %h strb %h: resp %0d, expected OKAY", addr, data, strb, resp
              ));
      apply_write(addr, data, strb);
    end else begin
      refused++;
      if (resp !== RESP_SLVERR)
        error($sformatf(
              "write %h data %h strb %h: resp %0d, expected SLVERR (bit %0d)",
              addr,
              data,
              strb,
              resp,
              code
              ));
      err_status[code] = 1'b1;
    end
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data, input bit no_delay = 0);
    bit [ 1:0] resp;
    bit [31:0] value;
    bit [31:0] care;
    int        code;
    bit        was_quiet;

    code = decode_read(addr);
    if (code == NO_ERROR && guarded(addr) && state != STATE_STOPPED) code = ERR_BUSY;
    was_quiet = quiet();
    expect_read(addr, was_quiet, value, care);
    axi.read(addr, data, resp, no_delay);
    if (!quiet()) begin
      expect_read(addr, 0, value, care);
    end
    if (state == STATE_UNKNOWN && code == ERR_BUSY && !known_stopping()) begin
      error($sformatf("read %h issued while the stopped state is not known", addr));
      return;
    end
    if (code == NO_ERROR) begin
      if (resp !== RESP_OKAY) error($sformatf("read %h: resp %0d, expected OKAY", addr, resp));
      else if ((data & care) !== (value & care))
        error($sformatf("read %h: %h, expected %h (mask %h)", addr, data, value, care));
    end else begin
      refused++;
      if (resp !== RESP_SLVERR)
        error($sformatf("read %h: resp %0d, expected SLVERR (bit %0d)", addr, resp, code));
      if (data !== 32'h0) error($sformatf("refused read %h returned %h, expected 0", addr, data));
      err_status[code] = 1'b1;
    end
  endtask

  task automatic check_reg(bit [11:0] addr);
    bit [31:0] data;

    read(addr, data);
  endtask

  // Clears ENABLE and polls STOPPED
  task automatic stop(int unsigned limit = 200000);
    bit [31:0] status;

    write(REG_CTRL, 32'h0);
    for (int unsigned i = 0; i < limit; i++) begin
      axi.read(REG_STATUS, status, poll_resp);
      if (status[0] && (sb.outstanding() > 0 || drv.in_packet))
        error($sformatf(
              "STATUS.STOPPED with %0d events outstanding, inside a packet %0b",
              sb.outstanding(),
              drv.in_packet
              ));
      if (status[0]) begin
        state = STATE_STOPPED;
        return;
      end
    end
    error("STATUS.STOPPED never rose");
  endtask

  task automatic start();
    write(REG_CTRL, 32'h1);
  endtask

  // Staging words that differ from the shadow, then the command
  task automatic stage_entry(bit [31:0] words[9]);
    for (int k = 0; k < STAGE_WORDS; k++) begin
      if (words[k] != stage_bytes[k]) write(REG_STAGE_BYTES0 + 12'(4 * k), words[k]);
    end
    if (words[8] != stage_meta) write(REG_STAGE_META, words[8]);
  endtask

  task automatic write_entry(int cls, int index, bit [31:0] words[9]);
    stage_entry(words);
    write(REG_TBL_CMD, tbl_cmd(cls, 1, index, 0));
  endtask

  task automatic write_pilot(int cls, int bucket, bit [15:0] pilot);
    if (pilot != stage_pilot[15:0]) write(REG_STAGE_PILOT, {16'h0, pilot});
    write(REG_TBL_CMD, tbl_cmd(cls, 0, bucket, 0));
  endtask

  // Readback of one entry or pilot, checked against what was written
  task automatic read_entry(int cls, int index);
    bit [31:0] data;

    write(REG_TBL_CMD, tbl_cmd(cls, 1, index, 1));
    for (int k = 0; k < STAGE_WORDS; k++) read(REG_RB_BYTES0 + 12'(4 * k), data);
    read(REG_RB_META, data);
    read(REG_RB_PILOT, data);
  endtask

  task automatic read_pilot(int cls, int bucket);
    bit [31:0] data;

    write(REG_TBL_CMD, tbl_cmd(cls, 0, bucket, 1));
    read(REG_RB_PILOT, data);
    read(REG_RB_META, data);
    read(REG_RB_BYTES0, data);
  endtask
endclass
