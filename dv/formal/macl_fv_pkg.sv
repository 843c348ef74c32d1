// ============================================================================
// macl_fv_pkg.sv
// Progress bounds and proof harness port types
// ============================================================================

package macl_fv_pkg;

  import macl_pkg::*;

  // ==========================================================================
  // Progress bounds
  // ==========================================================================
  // In slots unless noted. The proofs and the bound checker both take them
  // from here.
  localparam int unsigned RULE_SLOTS = STRIDE_VALUES + 1;
  localparam int unsigned OTHER_SLOTS = 2;
  localparam int unsigned NEXT_PROBE = STRIDE_VALUES;
  localparam int unsigned TAIL_CYCLES = 6;

  function automatic int unsigned first_probe(int unsigned queue_depth);
    return queue_depth * STRIDE_VALUES;
  endfunction

  function automatic int unsigned probe_count(int unsigned strides);
    return strides * STRIDE_VALUES + 1;
  endfunction

  // Cycles, the bubble spacing less one, and never under 3
  function automatic int unsigned slot_wait(int unsigned bubble_spacing);
    return (bubble_spacing > 4) ? bubble_spacing - 1 : 3;
  endfunction

  // ==========================================================================
  // Ports of macl_top
  // ==========================================================================
  typedef struct packed {
    logic                  key_valid;
    logic [KEY_W-1:0]      key_data;
    logic                  key_type;
    logic                  key_inner;
    logic [TAG_W-1:0]      key_tag;
    logic                  res_ready;
    logic                  awvalid;
    logic [AXI_ADDR_W-1:0] awaddr;
    logic [2:0]            awprot;
    logic                  wvalid;
    logic [AXI_DATA_W-1:0] wdata;
    logic [3:0]            wstrb;
    logic                  bready;
    logic                  arvalid;
    logic [AXI_ADDR_W-1:0] araddr;
    logic [2:0]            arprot;
    logic                  rready;
  } macl_fv_drive_t;

  typedef struct packed {
    logic                  key_ready;
    logic                  res_valid;
    logic [TAG_W-1:0]      res_tag;
    logic                  res_type;
    logic                  res_inner;
    logic                  res_hit;
    logic [RULE_IDX_W-1:0] res_index;
    logic [ACTION_W-1:0]   res_action;
    logic                  awready;
    logic                  wready;
    logic                  bvalid;
    logic [1:0]            bresp;
    logic                  arready;
    logic                  rvalid;
    logic [AXI_DATA_W-1:0] rdata;
    logic [1:0]            rresp;
    logic                  irq;
  } macl_fv_observe_t;

endpackage
