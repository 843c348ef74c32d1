// ============================================================================
// macl_engine_ref_pkg.sv
// Reference compiler and records of the engine bench
// ============================================================================

package macl_engine_ref_pkg;
  import macl_pkg::*;

  // --------------------------------------------------------------------------
  // Rule compile and canonical readback form
  // --------------------------------------------------------------------------
  function automatic int unsigned mode_strides(macl_mode_e mode, int unsigned v4_strides,
                                               int unsigned v6_strides);
    return (mode == MODE_IPV6) ? v6_strides : v4_strides;
  endfunction

  // Ternary pattern of a staged rule over the stride vector of its mode. Only
  // the first strides of the layout exist in a reduced build.
  function automatic macl_tern_t compile_rule(macl_rule_t rule, macl_mode_e mode,
                                              int unsigned v4_strides, int unsigned v6_strides);
    /*verilator no_inline_task*/
    macl_tern_t               tern;
    logic        [PORT_W-1:0] sport_value;
    logic        [PORT_W-1:0] sport_mask;
    logic        [PORT_W-1:0] dport_value;
    logic        [PORT_W-1:0] dport_mask;
    logic        [PORT_W-1:0] sport_hits;
    logic        [PORT_W-1:0] dport_hits;
    int unsigned              width;

    sport_value = rule.sport_value;
    sport_mask  = rule.sport_mask;
    sport_hits  = '0;
    if (rule.sport_use_checker) begin
      sport_value = '0;
      sport_mask  = '0;
      sport_hits  = PORT_W'(1) << rule.sport_checker;
    end
    dport_value = rule.dport_value;
    dport_mask  = rule.dport_mask;
    dport_hits  = '0;
    if (rule.dport_use_checker) begin
      dport_value = '0;
      dport_mask  = '0;
      dport_hits  = PORT_W'(1) << rule.dport_checker;
    end

    if (mode == MODE_IPV6) begin
      tern.value = {
        dport_hits,
        sport_hits,
        rule.proto_value,
        dport_value,
        sport_value,
        rule.dst_value,
        rule.src_value
      };
      tern.mask = {
        dport_hits,
        sport_hits,
        rule.proto_mask,
        dport_mask,
        sport_mask,
        rule.dst_mask,
        rule.src_mask
      };
    end else begin
      tern.value = macl_strides_t'({
        dport_hits,
        sport_hits,
        rule.proto_value,
        dport_value,
        sport_value,
        rule.dst_value[V4_ADDR_W-1:0],
        rule.src_value[V4_ADDR_W-1:0]
      });
      tern.mask = macl_strides_t'({
        dport_hits,
        sport_hits,
        rule.proto_mask,
        dport_mask,
        sport_mask,
        rule.dst_mask[V4_ADDR_W-1:0],
        rule.src_mask[V4_ADDR_W-1:0]
      });
    end

    width = STRIDE_W * mode_strides(mode, v4_strides, v6_strides);
    for (int unsigned b = width; b < V6_KEY_W; b++) begin
      tern.mask[b] = 1'b0;
    end
    tern.value &= tern.mask;
    return tern;
  endfunction

  // Column bit of one stride table word
  function automatic logic column_bit(macl_tern_t tern, int unsigned stride, int unsigned word);
    logic [STRIDE_W-1:0] value;
    logic [STRIDE_W-1:0] mask;
    value = tern.value[stride*STRIDE_W+:STRIDE_W];
    mask  = tern.mask[stride*STRIDE_W+:STRIDE_W];
    return ((STRIDE_W'(word) ^ value) & mask) == '0;
  endfunction

  function automatic logic tern_match(macl_tern_t tern, macl_strides_t strides);
    return ((strides ^ tern.value) & tern.mask) == '0;
  endfunction

  function automatic int lowest_bit(logic [PORT_W-1:0] bits);
    for (int k = 0; k < PORT_W; k++) begin
      if (bits[k]) return k;
    end
    return 0;
  endfunction

  // Staging layout of a compiled rule: masked value bits zero, checker ports
  // with value and mask zero, upper IPv4 address words zero
  function automatic macl_rule_t canonical_rule(macl_tern_t tern, macl_mode_e mode,
                                                macl_action_t action);
    /*verilator no_inline_task*/
    macl_rule_t              rule;
    logic       [PORT_W-1:0] sport_hits;
    logic       [PORT_W-1:0] dport_hits;

    rule = '0;
    if (mode == MODE_IPV6) begin
      rule.src_value   = tern.value[127:0];
      rule.src_mask    = tern.mask[127:0];
      rule.dst_value   = tern.value[255:128];
      rule.dst_mask    = tern.mask[255:128];
      rule.sport_value = tern.value[271:256];
      rule.sport_mask  = tern.mask[271:256];
      rule.dport_value = tern.value[287:272];
      rule.dport_mask  = tern.mask[287:272];
      rule.proto_value = tern.value[295:288];
      rule.proto_mask  = tern.mask[295:288];
      sport_hits       = tern.mask[311:296];
      dport_hits       = tern.mask[327:312];
    end else begin
      rule.src_value[31:0] = tern.value[31:0];
      rule.src_mask[31:0]  = tern.mask[31:0];
      rule.dst_value[31:0] = tern.value[63:32];
      rule.dst_mask[31:0]  = tern.mask[63:32];
      rule.sport_value     = tern.value[79:64];
      rule.sport_mask      = tern.mask[79:64];
      rule.dport_value     = tern.value[95:80];
      rule.dport_mask      = tern.mask[95:80];
      rule.proto_value     = tern.value[103:96];
      rule.proto_mask      = tern.mask[103:96];
      sport_hits           = tern.mask[119:104];
      dport_hits           = tern.mask[135:120];
    end
    rule.sport_use_checker = |sport_hits;
    rule.sport_checker     = CHECKER_W'(lowest_bit(sport_hits));
    rule.dport_use_checker = |dport_hits;
    rule.dport_checker     = CHECKER_W'(lowest_bit(dport_hits));
    rule.action            = action;
    return rule;
  endfunction

  // --------------------------------------------------------------------------
  // Random rules
  // --------------------------------------------------------------------------
  // Masks are drawn per nibble so that small builds still see matches. Value
  // bits under a zero mask are left random on purpose.
  function automatic logic [3:0] random_nibble_mask();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 45) return 4'h0;
    if (pick < 75) return 4'hF;
    return 4'($urandom());
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr_mask();
    logic        [ADDR_W-1:0] mask;
    int unsigned              pick;
    int                       length;
    pick = $urandom_range(0, 99);
    if (pick < 30) begin
      mask = '0;
      for (int k = 0; k < ADDR_W / 4; k++) begin
        mask[k*4+:4] = random_nibble_mask();
      end
    end else if (pick < 45) begin
      mask = '0;
    end else if (pick < 60) begin
      mask = '1;
    end else begin
      // prefix at the low end, then a prefix from the top of an IPv4 word
      length = $urandom_range(0, 24);
      mask   = '0;
      for (int k = 0; k < ADDR_W; k++) begin
        mask[k] = (k < length);
      end
      if ($urandom_range(0, 1) == 1) begin
        mask[31:0] = 32'hFFFF_FFFF << $urandom_range(0, 32);
      end
    end
    return mask;
  endfunction

  function automatic logic [PORT_W-1:0] random_port_mask();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 40) return '0;
    if (pick < 70) return '1;
    return {random_nibble_mask(), random_nibble_mask(), random_nibble_mask(), random_nibble_mask()};
  endfunction

  function automatic macl_rule_t random_rule();
    /*verilator no_inline_task*/
    macl_rule_t rule;
    rule.src_value         = {$urandom(), $urandom(), $urandom(), $urandom()};
    rule.src_mask          = random_addr_mask();
    rule.dst_value         = {$urandom(), $urandom(), $urandom(), $urandom()};
    rule.dst_mask          = random_addr_mask();
    rule.sport_value       = PORT_W'($urandom());
    rule.sport_mask        = random_port_mask();
    rule.dport_value       = PORT_W'($urandom());
    rule.dport_mask        = random_port_mask();
    rule.proto_value       = PROTO_W'($urandom());
    rule.proto_mask        = ($urandom_range(0, 1) == 1) ? '1 : '0;
    rule.sport_use_checker = ($urandom_range(0, 3) == 0);
    rule.sport_checker     = CHECKER_W'($urandom());
    rule.dport_use_checker = ($urandom_range(0, 3) == 0);
    rule.dport_checker     = CHECKER_W'($urandom());
    rule.action            = $urandom();
    return rule;
  endfunction

  // Stride vector that satisfies a pattern, random elsewhere
  function automatic macl_strides_t strides_for(macl_tern_t tern, macl_mode_e mode,
                                                int unsigned v4_strides, int unsigned v6_strides);
    /*verilator no_inline_task*/
    macl_strides_t strides;
    int unsigned   width;
    for (int k = 0; k < V6_KEY_W / 32 + 1; k++) begin
      strides[k*32+:32] = $urandom();
    end
    strides = (strides & ~tern.mask) | (tern.value & tern.mask);
    width   = STRIDE_W * mode_strides(mode, v4_strides, v6_strides);
    for (int unsigned b = width; b < V6_KEY_W; b++) begin
      strides[b] = 1'b0;
    end
    return strides;
  endfunction

  function automatic macl_strides_t random_strides(macl_mode_e mode, int unsigned v4_strides,
                                                   int unsigned v6_strides);
    macl_tern_t none;
    none = '0;
    return strides_for(none, mode, v4_strides, v6_strides);
  endfunction

  // --------------------------------------------------------------------------
  // Queue entry of the reference
  // --------------------------------------------------------------------------
  class engine_entry;
    macl_opcode_e op;
    int unsigned  seq;
    longint       commit_edge;
    int unsigned  index;
    int unsigned  bank;
    int unsigned  module_sel;
    int unsigned  row;
    macl_mode_e   mode;
    macl_mode_e   new_mode;
    macl_tern_t   tern;
    macl_action_t action;
    bit           void_flag;
    int unsigned  step;
    int unsigned  act_writes;
    bit           old_conflict;
    bit           young_conflict;

    function new();
      void_flag      = 1'b0;
      step           = 0;
      act_writes     = 0;
      old_conflict   = 1'b0;
      young_conflict = 1'b0;
    endfunction
  endclass

  // Committed command, kept for the prefix search
  typedef struct {
    int unsigned  seq;
    longint       edge_no;
    macl_opcode_e op;
    int unsigned  index;
    int unsigned  bank;
    macl_mode_e   new_mode;
    macl_tern_t   tern;
    macl_action_t action;
  } commit_rec_t;

  // --------------------------------------------------------------------------
  // Pipeline position, a lookup or a slot
  // --------------------------------------------------------------------------
  typedef logic [RULES_PER_MODULE-1:0] column_vec_t;

  class engine_position;
    bit            lookup;
    macl_mode_e    ktype;
    macl_strides_t strides;
    longint        k3_edge;
    macl_mode_e    ctx_mode       [NUM_BANKS];
    int unsigned   seq_before;
    int unsigned   seq_lower;

    // expected override snapshot
    bit            exp_mask       [       ];
    bit            exp_act_valid  [       ];
    macl_action_t  exp_act        [       ];
    bit            exp_cand_valid;
    int unsigned   exp_cand;
    bit            exp_flush      [NUM_BANKS];

    // slot operations seen at K3
    macl_tbl_wr_t  wr             [NUM_BANKS];
    macl_probe_t   probe;
    engine_entry   wb_entry;
    bit            wb_last;
    engine_entry   column_check;
    bit            rb_read_ok;
    int unsigned   rb_id;
    int unsigned   rb_index;

    // data gathered along the pipeline
    column_vec_t   match_vec      [NUM_BANKS] [MODULES_PER_BANK];
    column_vec_t   probe_rdata    [       ];
    bit            dut_mask       [       ];
    bit            dut_flush      [NUM_BANKS];
    bit            dut_cand_valid;
    int unsigned   dut_cand;
    bit            view_match     [       ];
    bit            view_known     [       ];
    macl_action_t  view_act       [       ];

    function new(int unsigned num_indices);
      exp_mask      = new[num_indices];
      exp_act_valid = new[num_indices];
      exp_act       = new[num_indices];
      dut_mask      = new[num_indices];
      view_match    = new[num_indices];
      view_known    = new[num_indices];
      view_act      = new[num_indices];
      lookup        = 1'b0;
      wb_last       = 1'b0;
      rb_read_ok    = 1'b0;
      probe         = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        wr[b] = '0;
      end
    endfunction

    // Reset empties the pipeline, so nothing in flight completes
    function void kill();
      lookup       = 1'b0;
      probe        = '0;
      wb_entry     = null;
      wb_last      = 1'b0;
      column_check = null;
      rb_read_ok   = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        wr[b] = '0;
      end
    endfunction
  endclass

endpackage
