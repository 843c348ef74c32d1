// ============================================================================
// macl_sig_tb_pkg.sv
// Signature matcher testbench classes
// ============================================================================
//
// Every component samples the interface at the falling edge, which gives the
// values that the next rising edge uses, and drives with nonblocking
// assignments right after a rising edge. An edge number is the interface's
// cycle counter at that falling edge plus one.

package macl_sig_tb_pkg;

  import macl_sig_pkg::*;
  import macl_sig_model_pkg::*;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CTRL = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_ERR_STATUS = 12'h00C;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam bit [11:0] REG_PACKETS = 12'h020;
  localparam bit [11:0] REG_MATCHES = 12'h024;
  localparam bit [11:0] REG_FRAMING = 12'h028;
  localparam bit [11:0] REG_CAPACITY0 = 12'h030;
  localparam bit [11:0] REG_COUNT0 = 12'h040;
  localparam bit [11:0] REG_SEED0_LO = 12'h050;
  localparam bit [11:0] REG_TBL_CMD = 12'h080;
  localparam bit [11:0] REG_STAGE_BYTES0 = 12'h0A0;
  localparam bit [11:0] REG_STAGE_META = 12'h0C0;
  localparam bit [11:0] REG_STAGE_PILOT = 12'h0C4;
  localparam bit [11:0] REG_RB_BYTES0 = 12'h0E0;
  localparam bit [11:0] REG_RB_META = 12'h100;
  localparam bit [11:0] REG_RB_PILOT = 12'h104;

  localparam bit [31:0] ID_VALUE = 32'h4D53_0100;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  localparam int ERR_FRAMING = 0;
  localparam int ERR_OVERSIZE = 1;
  localparam int ERR_BUSY = 2;
  localparam int ERR_ENTRY_LENGTH = 3;
  localparam int ERR_COUNT_RANGE = 4;
  localparam int ERR_INDEX_RANGE = 5;
  localparam int ERR_DECODE = 6;
  localparam int ERR_BITS = 7;
  localparam int NO_ERROR = -1;

  localparam int STAGE_WORDS = 8;

  // Specified figures
  localparam int unsigned SPEC_LATENCY = 16;
  localparam int unsigned SPEC_SLACK = 16;
  localparam int unsigned SPEC_RECORD_DEPTH = 32;

  localparam int unsigned CAPACITY[NUM_CLASSES] = '{
      CLASS0_CAPACITY,
      CLASS1_CAPACITY,
      CLASS2_CAPACITY
  };
  localparam int unsigned MIN_LEN[NUM_CLASSES] = '{4, 8, 16};
  localparam int unsigned MAX_LEN[NUM_CLASSES] = '{7, 15, 32};

  function automatic bit [11:0] count_addr(int cls);
    return REG_COUNT0 + 12'(4 * cls);
  endfunction

  function automatic bit [11:0] seed_addr(int cls, bit high);
    return REG_SEED0_LO + 12'(8 * cls) + (high ? 12'h4 : 12'h0);
  endfunction

  function automatic bit [31:0] tbl_cmd(int cls, bit entry, int index, bit read);
    return {7'h0, read, 7'h0, entry, 2'b00, 2'(cls), 1'b0, 11'(index)};
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic string event_str(macl_sig_event_t e);
    if (e.is_end && !e.is_match)
      return $sformatf(
          "end tag %04h length %0d count %0d framing %0b oversize %0b",
          e.tag,
          e.length,
          e.count,
          e.framing_err,
          e.oversize
      );
    if (e.is_match && !e.is_end)
      return $sformatf("match tag %04h class %0d id %04h offset %0d", e.tag, e.cls, e.id, e.offset);
    return $sformatf("malformed %h", e);
  endfunction

  // --------------------------------------------------------------------------
  // Bench components
  // --------------------------------------------------------------------------
  `include "macl_sig_rng.svh"
  `include "macl_sig_packet.svh"
  `include "macl_sig_scoreboard.svh"
  `include "macl_sig_pay_driver.svh"
  `include "macl_sig_evt_monitor.svh"
  `include "macl_sig_axi_master.svh"
  `include "macl_sig_regs.svh"

endpackage
