// ============================================================================
// macl_atomicity_model.sv
// Abstract rule set and one tracked lookup
// ============================================================================

module macl_atomicity_model
  import macl_pkg::*;
#(
    parameter int unsigned RulesPerModule = RULES_PER_MODULE,
    parameter int unsigned V4Strides      = V4_STRIDES,
    parameter int unsigned V6Strides      = V6_STRIDES,
    parameter bit          Complete       = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sample_i,

    // Key and result ports of the block
    input logic                  key_valid_i,
    input logic                  key_ready_i,
    input logic [     KEY_W-1:0] key_data_i,
    input logic                  key_type_i,
    input logic                  res_valid_i,
    input logic                  res_ready_i,
    input logic                  res_hit_i,
    input logic [RULE_IDX_W-1:0] res_index_i,
    input logic [  ACTION_W-1:0] res_action_i,

    // AXI4-Lite write channels of the block
    input logic                  awvalid_i,
    input logic                  awready_i,
    input logic [AXI_ADDR_W-1:0] awaddr_i,
    input logic                  wvalid_i,
    input logic                  wready_i,
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic [           3:0] wstrb_i,
    input logic                  bvalid_i,
    input logic                  bready_i,
    input logic [           1:0] bresp_i,

    output logic check_o,
    output logic pass_o,
    output logic racing_o,
    output logic complete_o
);

  localparam int unsigned RowW = $clog2(RulesPerModule);
  localparam int unsigned NumRules = NUM_BANKS * MODULES_PER_BANK * RulesPerModule;
  localparam int unsigned IndexW = RowW + 2;
  localparam int unsigned CountW = 6;
  localparam logic [V6_KEY_W-1:0] V4Keep = V6_KEY_W'({(STRIDE_W * V4Strides) {1'b1}});
  localparam logic [V6_KEY_W-1:0] V6Keep = V6_KEY_W'({(STRIDE_W * V6Strides) {1'b1}});

  localparam logic [AXI_ADDR_W-1:0] AddrDefaultAction = 12'h020;
  localparam logic [AXI_ADDR_W-1:0] AddrDoorbell = 12'h024;
  localparam logic [3:0] PageStaging = 4'h1;
  localparam logic [3:0] PageCheckers = 4'h2;
  localparam int unsigned StageWords = 21;
  localparam int unsigned StageSrcValue = 0;
  localparam int unsigned StageSrcMask = 4;
  localparam int unsigned StageDstValue = 8;
  localparam int unsigned StageDstMask = 12;
  localparam int unsigned StagePortValue = 16;
  localparam int unsigned StagePortMask = 17;
  localparam int unsigned StageProto = 18;
  localparam int unsigned StageCheckerSel = 19;
  localparam int unsigned StageAction = 20;
  localparam logic [1:0] RespOkay = 2'b00;

  typedef logic [V6_KEY_W-1:0] vector_t;
  typedef logic [StageWords-1:0][AXI_DATA_W-1:0] stage_t;
  typedef logic [1:0][NUM_CHECKERS-1:0][AXI_DATA_W-1:0] bounds_t;

  // Expected outcome of the tracked lookup over one rule set. With
  // Complete clear, unknown_mask names the rules whose state is not known.
  typedef struct packed {
    logic                found;
    logic [IndexW-1:0]   index;
    logic [ACTION_W-1:0] action;
    logic                action_known;
    logic [NumRules-1:0] unknown_mask;
    logic [ACTION_W-1:0] default_action;
  } outcome_t;

  // ==========================================================================
  // Matching, written from the interface specification
  // ==========================================================================
  function automatic logic [AXI_DATA_W-1:0] merge(logic [AXI_DATA_W-1:0] old,
                                                  logic [AXI_DATA_W-1:0] data, logic [3:0] strb);
    logic [AXI_DATA_W-1:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic [NUM_CHECKERS-1:0] checker_hits(
      logic [PORT_W-1:0] port, logic [NUM_CHECKERS-1:0][AXI_DATA_W-1:0] bounds);
    logic [NUM_CHECKERS-1:0] hits;
    for (int k = 0; k < NUM_CHECKERS; k++) begin
      hits[k] = bounds[k][15:0] <= port && port <= bounds[k][31:16];
    end
    return hits;
  endfunction

  function automatic vector_t key_vector(logic [KEY_W-1:0] data, logic ktype, bounds_t bounds);
    macl_key_t                    key;
    logic      [NUM_CHECKERS-1:0] src_hits;
    logic      [NUM_CHECKERS-1:0] dst_hits;
    key      = macl_key_t'(data);
    src_hits = checker_hits(key.sport, bounds[0]);
    dst_hits = checker_hits(key.dport, bounds[1]);
    if (ktype) begin
      return {dst_hits, src_hits, key.proto, key.dport, key.sport, key.dst, key.src};
    end
    return V6_KEY_W'({
      dst_hits,
      src_hits,
      key.proto,
      key.dport,
      key.sport,
      key.dst[V4_ADDR_W-1:0],
      key.src[V4_ADDR_W-1:0]
    });
  endfunction

  // Rule value and mask from the staging words
  function automatic logic [1:0][V6_KEY_W-1:0] rule_pattern(stage_t stage, logic mode);
    logic [      ADDR_W-1:0]               src_value;
    logic [      ADDR_W-1:0]               src_mask;
    logic [      ADDR_W-1:0]               dst_value;
    logic [      ADDR_W-1:0]               dst_mask;
    logic [      PORT_W-1:0]               sport_value;
    logic [      PORT_W-1:0]               sport_mask;
    logic [      PORT_W-1:0]               dport_value;
    logic [      PORT_W-1:0]               dport_mask;
    logic [NUM_CHECKERS-1:0]               src_hit_value;
    logic [NUM_CHECKERS-1:0]               dst_hit_value;
    logic [             1:0][V6_KEY_W-1:0] pattern;

    for (int k = 0; k < 4; k++) begin
      src_value[32*k+:32] = stage[StageSrcValue+k];
      src_mask[32*k+:32]  = stage[StageSrcMask+k];
      dst_value[32*k+:32] = stage[StageDstValue+k];
      dst_mask[32*k+:32]  = stage[StageDstMask+k];
    end
    sport_value   = stage[StagePortValue][15:0];
    dport_value   = stage[StagePortValue][31:16];
    sport_mask    = stage[StagePortMask][15:0];
    dport_mask    = stage[StagePortMask][31:16];
    src_hit_value = '0;
    dst_hit_value = '0;

    // checker ports
    if (stage[StageCheckerSel][7]) begin
      sport_mask = '0;
      src_hit_value[stage[StageCheckerSel][3:0]] = 1'b1;
    end
    if (stage[StageCheckerSel][15]) begin
      dport_mask = '0;
      dst_hit_value[stage[StageCheckerSel][11:8]] = 1'b1;
    end

    // Checker hit bits carry value and mask alike: a named checker must hit.
    if (mode) begin
      pattern[0] = {
        dst_hit_value,
        src_hit_value,
        stage[StageProto][7:0],
        dport_value,
        sport_value,
        dst_value,
        src_value
      };
      pattern[1] = {
        dst_hit_value,
        src_hit_value,
        stage[StageProto][15:8],
        dport_mask,
        sport_mask,
        dst_mask,
        src_mask
      };
    end else begin
      pattern[0] = V6_KEY_W'({
        dst_hit_value,
        src_hit_value,
        stage[StageProto][7:0],
        dport_value,
        sport_value,
        dst_value[V4_ADDR_W-1:0],
        src_value[V4_ADDR_W-1:0]
      });
      pattern[1] = V6_KEY_W'({
        dst_hit_value,
        src_hit_value,
        stage[StageProto][15:8],
        dport_mask,
        sport_mask,
        dst_mask[V4_ADDR_W-1:0],
        src_mask[V4_ADDR_W-1:0]
      });
    end
    return pattern;
  endfunction

  // ==========================================================================
  // Abstract state
  // ==========================================================================
  stage_t                  stage_q;
  bounds_t                 shadow_q;
  bounds_t                 active_q;
  logic    [NUM_BANKS-1:0] bank_mode_q;
  logic    [ ACTION_W-1:0] default_q;
  logic    [ NumRules-1:0] rule_known_q;
  logic    [ NumRules-1:0] rule_valid_q;
  logic    [ NumRules-1:0] rule_mode_q;
  logic    [ NumRules-1:0] action_known_q;
  logic    [ V6_KEY_W-1:0] rule_value_q   [NumRules];
  logic    [ V6_KEY_W-1:0] rule_mask_q    [NumRules];
  logic    [ ACTION_W-1:0] action_q       [NumRules];

  // Expected outcome over the current state
  function automatic outcome_t outcome(logic [KEY_W-1:0] data, logic ktype);
    outcome_t outcome_v;
    vector_t vector;
    vector_t keep;
    logic [IndexW-1:0] index;

    vector                   = key_vector(data, ktype, active_q);
    keep                     = ktype ? V6Keep : V4Keep;
    outcome_v                = '0;
    outcome_v.default_action = default_q;
    for (int i = NumRules - 1; i >= 0; i--) begin
      index = IndexW'(i);
      if (rule_known_q[i]) begin
        if (rule_valid_q[i] && rule_mode_q[i] == ktype &&
            ((vector ^ rule_value_q[i]) & rule_mask_q[i] & keep) == '0) begin
          outcome_v.found        = 1'b1;
          outcome_v.index        = IndexW'(i);
          outcome_v.action       = action_q[i];
          outcome_v.action_known = action_known_q[i];
        end
      end else if (bank_mode_q[index[RowW+1]] == ktype && !(ktype && index[RowW])) begin
        outcome_v.unknown_mask[i] = 1'b1;
      end
    end
    return outcome_v;
  endfunction

  // ==========================================================================
  // Write observed on the AXI port
  // ==========================================================================
  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;
  logic                  w_seen_q;
  logic [AXI_ADDR_W-1:0] wr_addr_q;
  logic [AXI_DATA_W-1:0] wr_data_q;
  logic [           3:0] wr_strb_q;

  assign aw_fire = awvalid_i && awready_i;
  assign w_fire  = wvalid_i && wready_i;
  assign b_fire  = bvalid_i && bready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_seen_q  <= 1'b0;
      wr_addr_q <= '0;
      wr_data_q <= '0;
      wr_strb_q <= '0;
    end else begin
      if (aw_fire) begin
        wr_addr_q <= awaddr_i;
      end
      if (w_fire) begin
        wr_data_q <= wdata_i;
        wr_strb_q <= wstrb_i;
      end
      if (w_fire) begin
        w_seen_q <= 1'b1;
      end else if (b_fire) begin
        w_seen_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Commit points
  // ==========================================================================
  // Every write takes effect in the model at its OKAY response. Writes are
  // serialized by the slave, so this keeps W-handshake order.
  logic                                commit;
  logic [AXI_ADDR_W-1:0]               commit_addr;
  logic [AXI_DATA_W-1:0]               commit_data;
  logic [    IndexW-1:0]               db_index;
  logic                                db_in_range;
  logic                                db_bank;
  logic [           3:0]               db_opcode;
  logic [           1:0][V6_KEY_W-1:0] db_pattern;

  assign commit      = b_fire && bresp_i == RespOkay;
  assign commit_addr = wr_addr_q;
  assign commit_data = wr_data_q;
  assign db_index    = commit_data[IndexW-1:0];
  assign db_in_range = 32'(commit_data[11:0]) < NumRules;
  assign db_bank     = db_index[RowW+1];
  assign db_opcode   = commit_data[27:24];
  assign db_pattern  = rule_pattern(stage_q, bank_mode_q[db_bank]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q        <= '0;
      shadow_q       <= '0;
      active_q       <= '0;
      bank_mode_q    <= '0;
      default_q      <= '0;
      rule_known_q   <= {NumRules{Complete}};
      rule_valid_q   <= '0;
      rule_mode_q    <= '0;
      action_known_q <= {NumRules{Complete}};
    end else if (commit) begin
      // staging and shadow bounds
      if (commit_addr[11:8] == PageStaging && !commit_addr[7] &&
          commit_addr[6:2] < 5'(StageWords)) begin
        stage_q[commit_addr[6:2]] <= merge(stage_q[commit_addr[6:2]], commit_data, wr_strb_q);
      end
      if (commit_addr[11:8] == PageCheckers && !commit_addr[7]) begin
        shadow_q[commit_addr[6]][commit_addr[5:2]] <=
            merge(shadow_q[commit_addr[6]][commit_addr[5:2]], commit_data, wr_strb_q);
      end
      if (commit_addr == AddrDefaultAction) begin
        default_q <= merge(default_q, commit_data, wr_strb_q);
      end

      // commands
      if (commit_addr == AddrDoorbell) begin
        unique case (db_opcode)
          OP_WRITE_RULE: begin
            if (db_in_range) begin
              rule_known_q[db_index]   <= 1'b1;
              rule_valid_q[db_index]   <= 1'b1;
              rule_mode_q[db_index]    <= bank_mode_q[db_bank];
              action_known_q[db_index] <= 1'b1;
            end
          end
          OP_DELETE_RULE: begin
            if (db_in_range) begin
              rule_known_q[db_index] <= 1'b1;
              rule_valid_q[db_index] <= 1'b0;
            end
          end
          OP_WRITE_ACTION: begin
            if (db_in_range) begin
              action_known_q[db_index] <= 1'b1;
            end
          end
          OP_COMMIT_CHECKERS: active_q <= shadow_q;
          OP_SET_BANK_MODE: begin
            // Without a complete history the bank may be preloaded next.
            bank_mode_q[commit_data[16]] <= commit_data[20];
            for (int i = 0; i < NumRules; i++) begin
              if ((IndexW'(i) >> (RowW + 1)) == IndexW'(commit_data[16])) begin
                rule_known_q[i]   <= Complete;
                rule_valid_q[i]   <= 1'b0;
                action_known_q[i] <= Complete;
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  // rule payload
  logic db_rule;
  logic db_action;

  assign db_rule = commit && commit_addr == AddrDoorbell && db_opcode == OP_WRITE_RULE && db_in_range;
  assign db_action = commit && commit_addr == AddrDoorbell && db_in_range &&
                     (db_opcode == OP_WRITE_RULE || db_opcode == OP_WRITE_ACTION);

  always_ff @(posedge clk_i) begin
    if (db_rule) begin
      rule_value_q[db_index] <= db_pattern[0];
      rule_mask_q[db_index]  <= db_pattern[1];
    end
    if (db_action) begin
      action_q[db_index] <= stage_q[StageAction];
    end
  end

  // ==========================================================================
  // Tracked lookup
  // ==========================================================================
  // The outcome before a racing command is taken one cycle after the key's
  // acceptance edge n, when the model holds every response up to edge n. A
  // write whose W handshake falls on edge n+1 or earlier and whose B falls
  // after edge n may be seen or not. Its outcome is taken one cycle after
  // that B.
  typedef enum logic [1:0] {
    TRACK_IDLE    = 2'd0,
    TRACK_CAPTURE = 2'd1,
    TRACK_WAIT    = 2'd2
  } track_e;

  logic                  accept;
  logic                  pop;
  logic     [CountW-1:0] outstanding_q;
  track_e                track_q;
  logic     [CountW-1:0] ahead_q;
  logic     [ KEY_W-1:0] track_key_q;
  logic                  track_type_q;
  outcome_t              before_q;
  outcome_t              after_q;
  logic                  racing_q;
  logic                  open_q;
  logic                  resolve_q;
  logic                  default_moved_q;
  logic                  mine;

  assign accept = key_valid_i && key_ready_i;
  assign pop    = res_valid_i && res_ready_i;
  assign mine   = pop && track_q != TRACK_IDLE && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q   <= '0;
      track_q         <= TRACK_IDLE;
      ahead_q         <= '0;
      track_key_q     <= '0;
      track_type_q    <= 1'b0;
      before_q        <= '0;
      after_q         <= '0;
      racing_q        <= 1'b0;
      open_q          <= 1'b0;
      resolve_q       <= 1'b0;
      default_moved_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + CountW'(accept) - CountW'(pop);

      // results ahead of the tracked one
      if (pop && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end

      unique case (track_q)
        TRACK_IDLE: begin
          if (accept && sample_i) begin
            track_q         <= TRACK_CAPTURE;
            ahead_q         <= outstanding_q - CountW'(pop);
            track_key_q     <= key_data_i;
            track_type_q    <= key_type_i;
            racing_q        <= 1'b0;
            open_q          <= 1'b0;
            resolve_q       <= 1'b0;
            default_moved_q <= 1'b0;
          end
        end
        TRACK_CAPTURE: begin
          track_q  <= TRACK_WAIT;
          before_q <= outcome(track_key_q, track_type_q);
          after_q  <= outcome(track_key_q, track_type_q);
          racing_q <= w_seen_q || w_fire;
          open_q   <= w_seen_q || w_fire;
        end
        default: begin
          if (mine) begin
            track_q <= TRACK_IDLE;
          end
        end
      endcase

      // outcome after the racing write
      if (open_q && b_fire) begin
        resolve_q <= 1'b1;
      end
      if (track_q == TRACK_CAPTURE && w_seen_q && b_fire) begin
        resolve_q <= 1'b1;
      end
      if (resolve_q) begin
        after_q   <= outcome(track_key_q, track_type_q);
        open_q    <= 1'b0;
        resolve_q <= 1'b0;
      end

      // DEFAULT_ACTION has its own, wider window
      if (track_q != TRACK_IDLE && b_fire && wr_addr_q == AddrDefaultAction) begin
        default_moved_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Result check
  // ==========================================================================
  function automatic logic allowed(outcome_t expect_v, logic default_settled);
    if (!res_hit_i) begin
      return res_index_i == '0 && !expect_v.found &&
             (!default_settled || res_action_i == expect_v.default_action);
    end
    if (32'(res_index_i) >= NumRules) begin
      return 1'b0;
    end
    if (expect_v.found && IndexW'(res_index_i) == expect_v.index) begin
      return !expect_v.action_known || res_action_i == expect_v.action;
    end
    return expect_v.unknown_mask[IndexW'(res_index_i)] &&
           (!expect_v.found || IndexW'(res_index_i) < expect_v.index);
  endfunction

  logic default_settled;

  assign default_settled = !default_moved_q && !w_seen_q;
  // A result that leaves before the racing write's B (BREADY held low) has no
  // outcome after yet, so it is left to the update scoreboard.
  assign check_o = mine && !open_q && !resolve_q;
  assign racing_o = racing_q;
  assign complete_o = before_q.unknown_mask == '0 && (!racing_q || after_q.unknown_mask == '0);
  assign pass_o = track_q == TRACK_WAIT && !open_q && !resolve_q && (allowed(
      before_q, default_settled
  ) || (racing_q && allowed(
      after_q, default_settled
  )));

endmodule
