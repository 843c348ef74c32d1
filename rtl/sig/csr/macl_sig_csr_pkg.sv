// ============================================================================
// macl_sig_csr_pkg.sv
// Signature matcher register map, fields and bus codes
// ============================================================================

package macl_sig_csr_pkg;

  import macl_sig_pkg::*;

  // --------------------------------------------------------------------------
  // AXI4-Lite
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned BYTE_W     = 8;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / BYTE_W;
  localparam int unsigned AXI_PROT_W = 3;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned WORD_LSB   = $clog2(AXI_STRB_W);

  localparam logic [AXI_STRB_W-1:0] STRB_ALL = '1;
  // verilog_format: on

  typedef enum logic [AXI_RESP_W-1:0] {
    SIG_RESP_OKAY   = 'h0,
    SIG_RESP_SLVERR = 'h2
  } macl_sig_resp_e;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam logic [AXI_ADDR_W-1:0] ADDR_ID           = 'h000;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CTRL         = 'h004;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STATUS       = 'h008;
  localparam logic [AXI_ADDR_W-1:0] ADDR_ERR_STATUS   = 'h00C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_IRQ_ENABLE   = 'h010;
  localparam logic [AXI_ADDR_W-1:0] ADDR_PACKETS      = 'h020;
  localparam logic [AXI_ADDR_W-1:0] ADDR_MATCHES      = 'h024;
  localparam logic [AXI_ADDR_W-1:0] ADDR_FRAMING      = 'h028;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CAPACITY0    = 'h030;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CAPACITY2    = 'h038;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COUNT0       = 'h040;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COUNT2       = 'h048;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SEED0_LO     = 'h050;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SEED2_HI     = 'h064;
  localparam logic [AXI_ADDR_W-1:0] ADDR_TBL_CMD      = 'h080;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STAGE_BYTES0 = 'h0A0;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STAGE_BYTES7 = 'h0BC;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STAGE_META   = 'h0C0;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STAGE_PILOT  = 'h0C4;
  localparam logic [AXI_ADDR_W-1:0] ADDR_RB_BYTES0    = 'h0E0;
  localparam logic [AXI_ADDR_W-1:0] ADDR_RB_BYTES7    = 'h0FC;
  localparam logic [AXI_ADDR_W-1:0] ADDR_RB_META      = 'h100;
  localparam logic [AXI_ADDR_W-1:0] ADDR_RB_PILOT     = 'h104;

  localparam logic [AXI_DATA_W-1:0] ID_VALUE = 'h4D53_0100;

  // Words of the staging and readback bytes, and of every class's seed
  localparam int unsigned STAGE_WORDS = SIG_MAX_BYTES / AXI_STRB_W;
  localparam int unsigned SEED_WORDS  = SEED_W / AXI_DATA_W;
  localparam int unsigned WORD_SEL_W  = $clog2(STAGE_WORDS);
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned CTRL_ENABLE    = 0;
  localparam int unsigned STATUS_STOPPED = 0;

  // ERR_STATUS and IRQ_ENABLE
  localparam int unsigned ERR_W            = 7;
  localparam int unsigned ERR_FRAMING      = 0;
  localparam int unsigned ERR_OVERSIZE     = 1;
  localparam int unsigned ERR_BUSY         = 2;
  localparam int unsigned ERR_ENTRY_LENGTH = 3;
  localparam int unsigned ERR_COUNT_RANGE  = 4;
  localparam int unsigned ERR_INDEX_RANGE  = 5;
  localparam int unsigned ERR_DECODE       = 6;

  // TBL_CMD
  localparam int unsigned CMD_INDEX_LSB = 0;
  localparam int unsigned CMD_CLASS_LSB = 12;
  localparam int unsigned CMD_TABLE_BIT = 16;
  localparam int unsigned CMD_READ_BIT  = 24;

  // STAGE_META and RB_META
  localparam int unsigned META_ID_LSB     = 0;
  localparam int unsigned META_LENGTH_LSB = 16;

  localparam logic [AXI_DATA_W-1:0] META_MASK  = (AXI_DATA_W'({SIG_LEN_W{1'b1}}) << META_LENGTH_LSB)
                                               | (AXI_DATA_W'({ID_W{1'b1}}) << META_ID_LSB);
  localparam logic [AXI_DATA_W-1:0] PILOT_MASK = AXI_DATA_W'({PILOT_W{1'b1}});
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Byte strobes
  // --------------------------------------------------------------------------
  function automatic logic [AXI_DATA_W-1:0] byte_merge(
      logic [AXI_DATA_W-1:0] old, logic [AXI_DATA_W-1:0] data, logic [AXI_STRB_W-1:0] strb);
    logic [AXI_DATA_W-1:0] mask;
    for (int unsigned lane = 0; lane < AXI_STRB_W; lane++) begin
      mask[lane*BYTE_W+:BYTE_W] = {BYTE_W{strb[lane]}};
    end
    return (old & ~mask) | (data & mask);
  endfunction

endpackage
