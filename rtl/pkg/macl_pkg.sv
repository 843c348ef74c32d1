// ============================================================================
// macl_pkg.sv
// Shared widths, structs and enums of Motala-ACL
// ============================================================================

package macl_pkg;

  // --------------------------------------------------------------------------
  // Shipped build
  // --------------------------------------------------------------------------
  // Struct fields below are sized for the shipped build. A reduced build
  // (fewer rules or strides) uses the low part of each field.
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned MODULES_PER_BANK = 2;
  localparam int unsigned RULES_PER_MODULE = 1024;
  localparam int unsigned V4_STRIDES = 34;
  localparam int unsigned V6_STRIDES = 82;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned BUBBLE_SPACING = 16;
  localparam int unsigned SLICE_RULES = 64;

  // --------------------------------------------------------------------------
  // Named widths
  // --------------------------------------------------------------------------
  localparam int unsigned KEY_W = 320;
  localparam int unsigned ADDR_W = 128;
  localparam int unsigned V4_ADDR_W = 32;
  localparam int unsigned PORT_W = 16;
  localparam int unsigned PROTO_W = 8;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned ACTION_W = 32;
  localparam int unsigned STRIDE_W = 4;
  localparam int unsigned NUM_CHECKERS = 16;
  localparam int unsigned CHECKER_W = $clog2(NUM_CHECKERS);
  localparam int unsigned STRIDE_VALUES = 1 << STRIDE_W;
  localparam int unsigned PROBE_WORD = STRIDE_VALUES;
  localparam int unsigned TABLE_WORDS = STRIDE_VALUES + 1;
  localparam int unsigned WORD_W = $clog2(TABLE_WORDS);
  localparam int unsigned V4_KEY_W = STRIDE_W * V4_STRIDES;
  localparam int unsigned V6_KEY_W = STRIDE_W * V6_STRIDES;
  localparam int unsigned MAX_TABLES = V6_STRIDES + MODULES_PER_BANK;
  localparam int unsigned TABLE_W = $clog2(MAX_TABLES);
  localparam int unsigned ROW_W = $clog2(RULES_PER_MODULE);
  localparam int unsigned RULE_IDX_W = ROW_W + $clog2(MODULES_PER_BANK) + $clog2(NUM_BANKS);
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned AXI_ADDR_W = 12;
  localparam int unsigned AXI_DATA_W = 32;

  // --------------------------------------------------------------------------
  // Pipeline stage map
  // --------------------------------------------------------------------------
  // Edge numbers after the edge that completes the key handshake. A signal
  // "at stage S" is valid in the cycle after edge S.
  localparam int unsigned STAGE_K1 = 1;
  localparam int unsigned STAGE_K2 = 2;
  localparam int unsigned STAGE_K3 = 3;
  localparam int unsigned STAGE_T0 = 4;
  localparam int unsigned STAGE_T1 = 5;
  localparam int unsigned STAGE_R1 = 6;
  localparam int unsigned STAGE_R2 = 7;
  localparam int unsigned STAGE_P1 = 8;
  localparam int unsigned STAGE_P4 = 11;
  localparam int unsigned STAGE_G = 12;
  localparam int unsigned STAGE_A1 = 13;
  localparam int unsigned STAGE_A2 = 14;
  localparam int unsigned STAGE_O = 15;
  localparam int unsigned LATENCY = 16;
  localparam int unsigned RESULT_DEPTH = LATENCY + 1;

  // --------------------------------------------------------------------------
  // Key and lookup types
  // --------------------------------------------------------------------------
  typedef enum logic {
    MODE_IPV4 = 1'b0,
    MODE_IPV6 = 1'b1
  } macl_mode_e;

  typedef struct packed {
    logic [KEY_W-ADDR_W*2-PORT_W*2-PROTO_W-1:0] unused;
    logic [PROTO_W-1:0]                         proto;
    logic [PORT_W-1:0]                          dport;
    logic [PORT_W-1:0]                          sport;
    logic [ADDR_W-1:0]                          dst;
    logic [ADDR_W-1:0]                          src;
  } macl_key_t;

  // Stride vector in the IPv6 layout. An IPv4 vector sits in the low
  // V4_KEY_W bits with the upper bits zero.
  typedef logic [V6_KEY_W-1:0] macl_strides_t;

  typedef logic [WORD_W-1:0] macl_word_t;
  typedef logic [RULE_IDX_W-1:0] macl_index_t;
  typedef logic [ACTION_W-1:0] macl_action_t;

  // Lookup context as sampled at K3
  typedef struct packed {
    logic                 valid;
    logic [TAG_W-1:0]     tag;
    macl_mode_e           ktype;
    logic                 inner;
    logic [NUM_BANKS-1:0] search;
    macl_mode_e [NUM_BANKS-1:0] mode;
  } macl_ctx_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    macl_mode_e       ktype;
    logic             inner;
    logic             hit;
    macl_index_t      index;
    macl_action_t     action;
  } macl_result_t;

  // --------------------------------------------------------------------------
  // Rules and commands
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [ADDR_W-1:0]    src_value;
    logic [ADDR_W-1:0]    src_mask;
    logic [ADDR_W-1:0]    dst_value;
    logic [ADDR_W-1:0]    dst_mask;
    logic [PORT_W-1:0]    sport_value;
    logic [PORT_W-1:0]    sport_mask;
    logic [PORT_W-1:0]    dport_value;
    logic [PORT_W-1:0]    dport_mask;
    logic [PROTO_W-1:0]   proto_value;
    logic [PROTO_W-1:0]   proto_mask;
    logic                 sport_use_checker;
    logic [CHECKER_W-1:0] sport_checker;
    logic                 dport_use_checker;
    logic [CHECKER_W-1:0] dport_checker;
    macl_action_t         action;
  } macl_rule_t;

  // Compiled rule, one value and mask bit per stride-vector bit
  typedef struct packed {
    macl_strides_t value;
    macl_strides_t mask;
  } macl_tern_t;

  typedef enum logic [3:0] {
    OP_NONE           = 4'd0,
    OP_WRITE_RULE     = 4'd1,
    OP_DELETE_RULE    = 4'd2,
    OP_WRITE_ACTION   = 4'd3,
    OP_COMMIT_CHECKERS = 4'd4,
    OP_SET_BANK_MODE  = 4'd5,
    OP_READ_RULE      = 4'd6
  } macl_opcode_e;

  typedef struct packed {
    macl_opcode_e         opcode;
    macl_index_t          index;
    logic [BANK_W-1:0]    bank;
    macl_mode_e           mode;
    macl_rule_t           rule;
  } macl_cmd_t;

  // Error codes, also the doorbell response
  typedef enum logic [2:0] {
    ERR_NONE          = 3'd0,
    ERR_QUEUE_FULL    = 3'd1,
    ERR_READBACK_BUSY = 3'd2,
    ERR_BAD_INDEX     = 3'd3,
    ERR_BAD_OPCODE    = 3'd4
  } macl_err_e;

  // --------------------------------------------------------------------------
  // Checker bounds
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [PORT_W-1:0] upper;
    logic [PORT_W-1:0] lower;
  } macl_bounds_t;

  typedef enum logic {
    DIR_SRC = 1'b0,
    DIR_DST = 1'b1
  } macl_dir_e;

  typedef struct packed {
    logic                 valid;
    macl_dir_e            dir;
    logic [CHECKER_W-1:0] checker_id;
    macl_bounds_t         bounds;
  } macl_bounds_wr_t;

  // --------------------------------------------------------------------------
  // Slot operations of the update engine
  // --------------------------------------------------------------------------
  // Table write for one bank. Every enabled table writes data bit
  // table_bit[t] into one column (or every column) of its word. Stride
  // tables use stride_word, valid tables use valid_word.
  typedef struct packed {
    logic                  valid;
    macl_word_t            stride_word;
    macl_word_t            valid_word;
    logic                  all_columns;
    logic [ROW_W-1:0]      column;
    logic [MAX_TABLES-1:0] table_en;
    logic [MAX_TABLES-1:0] table_bit;
  } macl_tbl_wr_t;

  // Probe of one table word of one rule column
  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    macl_mode_e        mode;
    logic              module_sel;
    logic [ROW_W-1:0]  row;
    logic [TABLE_W-1:0] tbl;
    macl_word_t        word;
  } macl_probe_t;

  // Action SRAM access carried by a bubble
  typedef struct packed {
    logic         write;
    logic         read;
    macl_index_t  index;
    macl_action_t data;
  } macl_act_op_t;

  // Override row mask entry
  typedef struct packed {
    logic        valid;
    macl_index_t index;
  } macl_ovr_idx_t;

  // Override action entry
  typedef struct packed {
    logic         valid;
    macl_index_t  index;
    macl_action_t action;
  } macl_ovr_act_t;

  // --------------------------------------------------------------------------
  // Readback
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RB_IDLE       = 2'd0,
    RB_BUSY       = 2'd1,
    RB_DONE       = 2'd2,
    RB_SUPERSEDED = 2'd3
  } macl_rb_state_e;

  typedef struct packed {
    macl_rb_state_e state;
    macl_index_t    index;
    macl_mode_e     mode;
    logic           rule_valid;
    macl_rule_t     rule;
  } macl_rb_t;

endpackage
