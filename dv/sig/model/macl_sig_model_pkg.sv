// ============================================================================
// macl_sig_model_pkg.sv
// DPI imports of the signature matcher model and builder
// ============================================================================

package macl_sig_model_pkg;

  import macl_sig_pkg::*;

  // --------------------------------------------------------------------------
  // Constants shared with the C side
  // --------------------------------------------------------------------------
  localparam int KIND_RANDOM = 0;
  localparam int KIND_COUNTER = 1;
  localparam int KIND_ASCII = 2;
  localparam int KIND_PREFIX = 3;

  localparam int ERR_LENGTH = -1;
  localparam int ERR_FULL = -2;
  localparam int ERR_DUPLICATE = -3;
  localparam int ERR_ARG = -4;
  localparam int ERR_CONFIG = -5;

  localparam int STAT_PACKETS = 0;
  localparam int STAT_MATCHES = 1;
  localparam int STAT_FRAMING = 2;
  localparam int STAT_OVERSIZE = 3;

  // Entry words: STAGE_BYTES0 to STAGE_BYTES7, then STAGE_META
  localparam int ENTRY_WORDS = 9;
  localparam int ENTRY_WORD_META = 8;

  // --------------------------------------------------------------------------
  // Build
  // --------------------------------------------------------------------------
  import "DPI-C" function int macl_sig_config(
    input int beat_bytes,
    input int cap0,
    input int cap1,
    input int cap2
  );
  import "DPI-C" function int macl_sig_beat_bytes();
  import "DPI-C" function int macl_sig_class_capacity(input int cls);
  import "DPI-C" function int macl_sig_class_buckets(input int cls);
  import "DPI-C" function int macl_sig_key_length(input int cls);
  import "DPI-C" function int macl_sig_min_length(input int cls);
  import "DPI-C" function int macl_sig_max_length(input int cls);

  // --------------------------------------------------------------------------
  // Signature set
  // --------------------------------------------------------------------------
  import "DPI-C" function void macl_sig_set_clear();
  import "DPI-C" function void macl_sig_set_clear_class(input int cls);
  import "DPI-C" function int macl_sig_set_add(
    input int bytes [32],
    input int length,
    input int id
  );
  import "DPI-C" function int macl_sig_set_generate(
    input int     kind,
    input int     cls,
    input int     count,
    input longint seed
  );
  import "DPI-C" function int macl_sig_set_size(input int cls);
  import "DPI-C" function int macl_sig_set_length(
    input int cls,
    input int index
  );
  import "DPI-C" function int macl_sig_set_id(
    input int cls,
    input int index
  );
  import "DPI-C" function int macl_sig_set_byte(
    input int cls,
    input int index,
    input int pos
  );
  import "DPI-C" function int macl_sig_set_rejected();

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  import "DPI-C" function int macl_sig_build(input int cls);
  import "DPI-C" function int macl_sig_build_all();
  import "DPI-C" function void macl_sig_build_seed_base(
    input int     cls,
    input longint seed
  );
  import "DPI-C" function longint macl_sig_build_seed_base_of(input int cls);
  import "DPI-C" function int macl_sig_build_seeds(input int cls);
  import "DPI-C" function int macl_sig_table_count(input int cls);
  import "DPI-C" function longint macl_sig_table_seed(input int cls);
  import "DPI-C" function int macl_sig_table_pilot(
    input int cls,
    input int bucket
  );
  import "DPI-C" function int unsigned macl_sig_table_entry_word(
    input int cls,
    input int index,
    input int word
  );
  import "DPI-C" function int macl_sig_table_slot(
    input int cls,
    input int index
  );
  import "DPI-C" function int macl_sig_lookup_index(
    input int cls,
    input int bytes [32],
    input int length
  );

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  import "DPI-C" function void macl_sig_model_load();
  import "DPI-C" function void macl_sig_model_reset();
  import "DPI-C" function void macl_sig_model_set_direct(input int on);
  import "DPI-C" function void macl_sig_model_beat(
    input longint data,
    input int     keep,
    input int     last,
    input int     tag
  );
  import "DPI-C" function int macl_sig_model_in_packet();
  import "DPI-C" function int macl_sig_model_pending();
  import "DPI-C" function int macl_sig_model_pop(
    output int tag,
    output int is_match,
    output int is_end,
    output int cls,
    output int id,
    output int offset,
    output int length,
    output int count,
    output int framing_err,
    output int oversize
  );
  import "DPI-C" function int macl_sig_model_popped(input int which);

  // --------------------------------------------------------------------------
  // Event in the port format
  // --------------------------------------------------------------------------
  // Returns 0 with an all-zero event when the queue is empty
  function automatic int pop_event(output macl_sig_event_t evt);
    int tag;
    int is_match;
    int is_end;
    int cls;
    int id;
    int offset;
    int length;
    int count;
    int framing_err;
    int oversize;
    int found;

    found = macl_sig_model_pop(tag, is_match, is_end, cls, id, offset, length, count, framing_err,
                               oversize);
    evt.tag = tag[TAG_W-1:0];
    evt.is_match = is_match[0];
    evt.is_end = is_end[0];
    evt.cls = cls[CLASS_W-1:0];
    evt.id = id[ID_W-1:0];
    evt.offset = offset[OFFSET_W-1:0];
    evt.length = length[LENGTH_W-1:0];
    evt.count = count[COUNT_W-1:0];
    evt.framing_err = framing_err[0];
    evt.oversize = oversize[0];
    return found;
  endfunction

endpackage
