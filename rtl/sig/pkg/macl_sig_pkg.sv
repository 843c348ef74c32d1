// ============================================================================
// macl_sig_pkg.sv
// Signature matcher widths, structs and stage map
// ============================================================================

package macl_sig_pkg;

  // --------------------------------------------------------------------------
  // Shipped build
  // --------------------------------------------------------------------------
  localparam int unsigned BEAT_BYTES = 8;
  localparam int unsigned NUM_CLASSES = 3;
  localparam int unsigned CLASS0_CAPACITY = 1024;
  localparam int unsigned CLASS1_CAPACITY = 2048;
  localparam int unsigned CLASS2_CAPACITY = 1024;
  localparam int unsigned RECORD_DEPTH = 32;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned SIG_MIN_BYTES = 4;
  localparam int unsigned SIG_MAX_BYTES = 32;
  localparam int unsigned HIST_BYTES = SIG_MAX_BYTES - 1;
  localparam int unsigned SIG_LEN_W = 6;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned ID_W = 16;
  localparam int unsigned OFFSET_W = 16;
  localparam int unsigned LENGTH_W = 16;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned HASH_W = 32;
  localparam int unsigned SEED_W = 64;
  localparam int unsigned PILOT_W = 16;
  localparam int unsigned DISP_W = 8;
  localparam int unsigned FOLD_W = 16;
  localparam int unsigned MAX_CAPACITY = 2048;
  localparam int unsigned INDEX_W = $clog2(MAX_CAPACITY);
  localparam int unsigned SIZE_W = INDEX_W + 1;
  localparam int unsigned MAX_PACKET_BYTES = 65535;
  localparam int unsigned AXI_ADDR_W = 12;
  localparam int unsigned AXI_DATA_W = 32;

  // --------------------------------------------------------------------------
  // Stage map
  // --------------------------------------------------------------------------
  // Registers of each unit between its inputs and its outputs. The sum is the
  // latency from the accepting edge of a beat to its first event.
  localparam int unsigned FRONTEND_STAGES = 2;
  localparam int unsigned HASH_STAGES = 3;
  localparam int unsigned INDEX_STAGES = 5;
  localparam int unsigned VERIFY_STAGES = 4;
  localparam int unsigned EVENTS_STAGES = 2;
  localparam int unsigned LATENCY = FRONTEND_STAGES + HASH_STAGES + INDEX_STAGES
                                  + VERIFY_STAGES + EVENTS_STAGES;

  // --------------------------------------------------------------------------
  // Length classes
  // --------------------------------------------------------------------------
  function automatic int unsigned class_key_len(int unsigned cls);
    case (cls)
      0:       return 4;
      1:       return 8;
      default: return 16;
    endcase
  endfunction

  function automatic int unsigned class_max_len(int unsigned cls);
    case (cls)
      0:       return 7;
      1:       return 15;
      default: return 32;
    endcase
  endfunction

  // Entry length field holds length minus the key length
  function automatic int unsigned class_len_w(int unsigned cls);
    return $clog2(class_max_len(cls) - class_key_len(cls) + 1);
  endfunction

  function automatic int unsigned class_entry_w(int unsigned cls);
    return 8 * class_max_len(cls) + class_len_w(cls) + ID_W;
  endfunction

  // --------------------------------------------------------------------------
  // Beat context
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [OFFSET_W-1:0] base;
    logic                last;
    logic [LENGTH_W-1:0] length;
    logic                framing_err;
    logic                oversize;
  } macl_sig_ctx_t;

  // --------------------------------------------------------------------------
  // Lookup path
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [HASH_W-1:0] ha;
    logic [HASH_W-1:0] hb;
  } macl_sig_hash_t;

  typedef struct packed {
    logic [NUM_CLASSES-1:0][SIZE_W-1:0] count;
    logic [NUM_CLASSES-1:0][SEED_W-1:0] seed;
  } macl_sig_cfg_t;

  // --------------------------------------------------------------------------
  // Table access
  // --------------------------------------------------------------------------
  typedef enum logic {
    SIG_TABLE_PILOT = 1'b0,
    SIG_TABLE_ENTRY = 1'b1
  } macl_sig_table_e;

  // bytes[0] is the last byte of the signature
  typedef struct packed {
    logic [SIG_MAX_BYTES-1:0][7:0] bytes;
    logic [SIG_LEN_W-1:0]          length;
    logic [ID_W-1:0]               id;
  } macl_sig_entry_t;

  typedef struct packed {
    logic                 valid;
    logic                 write;
    macl_sig_table_e      table_sel;
    logic [CLASS_W-1:0]   cls;
    logic [INDEX_W-1:0]   index;
    logic [PILOT_W-1:0]   pilot;
    macl_sig_entry_t      entry;
  } macl_sig_table_req_t;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic                is_match;
    logic                is_end;
    logic [CLASS_W-1:0]  cls;
    logic [ID_W-1:0]     id;
    logic [OFFSET_W-1:0] offset;
    logic [LENGTH_W-1:0] length;
    logic [COUNT_W-1:0]  count;
    logic                framing_err;
    logic                oversize;
  } macl_sig_event_t;

  // Events handed over on the port, for the counters and sticky errors
  typedef struct packed {
    logic packet;
    logic match;
    logic framing_err;
    logic oversize;
  } macl_sig_stat_t;

endpackage
