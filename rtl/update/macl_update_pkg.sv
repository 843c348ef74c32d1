// ============================================================================
// macl_update_pkg.sv
// Rule compile and readback decode for the update engine
// ============================================================================

package macl_update_pkg;

  import macl_pkg::*;

  // --------------------------------------------------------------------------
  // Queue entries
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ENTRY_WRITE_RULE   = 2'd0,
    ENTRY_DELETE_RULE  = 2'd1,
    ENTRY_WRITE_ACTION = 2'd2,
    ENTRY_SET_MODE     = 2'd3
  } macl_entry_op_e;

  // A Set bank mode entry keeps its bank in the bank bit of index, with the
  // module and row bits zero.
  typedef struct packed {
    macl_entry_op_e op;
    macl_index_t    index;
    macl_mode_e     mode;
    macl_action_t   action;
  } macl_entry_t;

  typedef enum logic [1:0] {
    INIT_ONES  = 2'd0,
    INIT_VALID = 2'd1,
    INIT_DONE  = 2'd2
  } macl_init_e;

  typedef logic [STRIDE_VALUES-1:0] macl_column_t;
  typedef logic [STRIDE_W-1:0] macl_nibble_t;

  // --------------------------------------------------------------------------
  // Rule compile
  // --------------------------------------------------------------------------
  // Value bits under a 0 mask are cleared, so a compiled pattern is canonical.
  // The action field is not part of the pattern.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic macl_tern_t macl_compile_rule(input macl_rule_t rule, input macl_mode_e mode);
    logic       [NUM_CHECKERS-1:0] sport_hits;
    logic       [NUM_CHECKERS-1:0] dport_hits;
    logic       [      PORT_W-1:0] sport_value;
    logic       [      PORT_W-1:0] sport_mask;
    logic       [      PORT_W-1:0] dport_value;
    logic       [      PORT_W-1:0] dport_mask;
    logic       [     PROTO_W-1:0] proto_value;
    logic       [      ADDR_W-1:0] src_value;
    logic       [      ADDR_W-1:0] dst_value;
    macl_tern_t                    tern;

    sport_hits  = rule.sport_use_checker ? NUM_CHECKERS'(1) << rule.sport_checker : '0;
    dport_hits  = rule.dport_use_checker ? NUM_CHECKERS'(1) << rule.dport_checker : '0;
    sport_mask  = rule.sport_use_checker ? '0 : rule.sport_mask;
    dport_mask  = rule.dport_use_checker ? '0 : rule.dport_mask;
    sport_value = rule.sport_value & sport_mask;
    dport_value = rule.dport_value & dport_mask;
    proto_value = rule.proto_value & rule.proto_mask;
    src_value   = rule.src_value & rule.src_mask;
    dst_value   = rule.dst_value & rule.dst_mask;

    if (mode == MODE_IPV6) begin
      tern.value = {
        dport_hits, sport_hits, proto_value, dport_value, sport_value, dst_value, src_value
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
      tern.value = V6_KEY_W'({
        dport_hits,
        sport_hits,
        proto_value,
        dport_value,
        sport_value,
        dst_value[V4_ADDR_W-1:0],
        src_value[V4_ADDR_W-1:0]
      });
      tern.mask = V6_KEY_W'({
        dport_hits,
        sport_hits,
        rule.proto_mask,
        dport_mask,
        sport_mask,
        rule.dst_mask[V4_ADDR_W-1:0],
        rule.src_mask[V4_ADDR_W-1:0]
      });
    end
    return tern;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Table bit of one stride at one word
  function automatic logic macl_column_bit(input macl_nibble_t word, input macl_nibble_t value,
                                           input macl_nibble_t mask);
    return ((word ^ value) & mask) == '0;
  endfunction

  // --------------------------------------------------------------------------
  // Readback decode
  // --------------------------------------------------------------------------
  // Mask bit i is set when flipping bit i of the word changes the column
  // somewhere. The value is the lowest matching word under that mask.
  function automatic macl_nibble_t macl_column_mask(input macl_column_t column);
    macl_nibble_t mask;
    mask = '0;
    for (int unsigned i = 0; i < STRIDE_W; i++) begin
      for (int unsigned w = 0; w < STRIDE_VALUES; w++) begin
        if (column[w] != column[w^(1<<i)]) mask[i] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic macl_nibble_t macl_column_value(input macl_column_t column);
    macl_nibble_t value;
    value = '0;
    for (int w = STRIDE_VALUES - 1; w >= 0; w--) begin
      if (column[w]) value = macl_nibble_t'(w);
    end
    return value & macl_column_mask(column);
  endfunction

  // Lowest set hit bit of a checker group
  function automatic logic [CHECKER_W-1:0] macl_lowest_checker(input logic [NUM_CHECKERS-1:0] hits);
    logic [CHECKER_W-1:0] number;
    number = '0;
    for (int k = NUM_CHECKERS - 1; k >= 0; k--) begin
      if (hits[k]) number = CHECKER_W'(k);
    end
    return number;
  endfunction

  // Canonical software view of a decoded pattern. Hit bits are read from the
  // mask alone, because a compiled checker bit has value and mask both 1.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic macl_rule_t macl_decode_rule(input macl_tern_t tern, input macl_mode_e mode,
                                                  input macl_action_t action);
    macl_rule_t                    rule;
    logic       [NUM_CHECKERS-1:0] sport_hits;
    logic       [NUM_CHECKERS-1:0] dport_hits;

    rule = '0;
    if (mode == MODE_IPV6) begin
      {rule.proto_value, rule.dport_value, rule.sport_value, rule.dst_value, rule.src_value} =
          tern.value[V6_KEY_W-2*NUM_CHECKERS-1:0];
      {dport_hits, sport_hits, rule.proto_mask, rule.dport_mask, rule.sport_mask, rule.dst_mask,
       rule.src_mask} = tern.mask;
    end else begin
      {rule.proto_value,
       rule.dport_value,
       rule.sport_value,
       rule.dst_value[V4_ADDR_W-1:0],
       rule.src_value[V4_ADDR_W-1:0]} = tern.value[V4_KEY_W-2*NUM_CHECKERS-1:0];
      {dport_hits,
       sport_hits,
       rule.proto_mask,
       rule.dport_mask,
       rule.sport_mask,
       rule.dst_mask[V4_ADDR_W-1:0],
       rule.src_mask[V4_ADDR_W-1:0]} = tern.mask[V4_KEY_W-1:0];
    end

    // checker ports
    if (sport_hits != '0) begin
      rule.sport_use_checker = 1'b1;
      rule.sport_checker     = macl_lowest_checker(sport_hits);
      rule.sport_value       = '0;
      rule.sport_mask        = '0;
    end
    if (dport_hits != '0) begin
      rule.dport_use_checker = 1'b1;
      rule.dport_checker     = macl_lowest_checker(dport_hits);
      rule.dport_value       = '0;
      rule.dport_mask        = '0;
    end

    rule.action = action;
    return rule;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
