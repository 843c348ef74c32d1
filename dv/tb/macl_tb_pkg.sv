// ============================================================================
// macl_tb_pkg.sv
// Top-level testbench classes for Motala-ACL
// ============================================================================
//
// Classes and their main methods
//
//   macl_rng             Seeded SplitMix64 generator for bulk data
//                          new(seed), next32(), next64(), below(n),
//                          range(lo, hi), chance(percent), bits128()
//   macl_timeline        Model states after every prefix of the committed
//                          command sequence, with the W and B edges of each
//                          doorbell (interface specification, Section 8.2)
//                          new(rules_per_module), last(), at(prefix),
//                          commands(), set_staging(word, value),
//                          set_shadow(dir, k, bounds), set_default_action(a),
//                          push(doorbell, edge, code), set_w(cmd, edge),
//                          set_b(cmd, edge, refused), min_seen(edge),
//                          max_seen(edge), reset()
//   macl_ruleset         Intended rule set: rules by index, bank modes and
//                          checker bounds; lists valid indices by key type
//                          add(index, rule), remove(index), bank_of(index),
//                          type_of(index), refresh(), clear()
//   macl_rule_gen        Rule and checker generators on a seed
//                          gen_bounds(rs), gen_rule(mode), fill(rs, first,
//                          count, mode), match_all(mode)
//   macl_key_gen         Keys biased to hit, derived from the rule set
//                          next(), from_rule(index, mutate),
//                          from_value(rule, ktype, mutate), random_key(ktype),
//                          note_recent(rule, ktype), recent_percent
//   macl_rule_compiler   Independent stride compiler and backdoor image
//                          compile(rule, mode, value, mask), column(),
//                          build_bank(rs, bank, rng), key_strides(), matches()
//   macl_scoreboard      Checks every result field against the timeline and
//                          measures latency in cycles
//                          key_accepted(item, edge), result(res, edge,
//                          last_ready_low), on_reset(), outstanding(),
//                          report(), errors
//   macl_key_driver      Upstream parser model on the key port
//                          run(), push(item), valid_percent, keys_left,
//                          measure (throughput windows), min_window
//   macl_result_monitor  Result port monitor with random backpressure and
//                          reset output checks
//                          run(), ready_percent, hold_low
//   macl_axi_master      AXI4-Lite master with random AW/W order and delays,
//                          and register tasks that keep the timeline in step
//                          write(), read(), write_reg(), read_reg(),
//                          stage_rule(rule), doorbell(op, index, bank, mode),
//                          write_rule(index, rule), delete_rule(index),
//                          write_action(index, action), set_bank_mode(bank,
//                          mode), set_shadow(dir, k, bounds),
//                          commit_checkers(), set_default_action(a),
//                          wait_idle(), wait_init_done(), reset_cache()
//   macl_port_checker    Cycle-exact key_ready_o and res_valid_o from the
//                          port history, forced bubble spacing, outputs in
//                          the two edges after reset
//                          run(), enable, intake_open, updates_expected,
//                          reset_checks, report(name), errors
//   macl_env             One of each, wired to one interface
//                          new(vif, seed, rules_per_module), start()
//
// Free functions: rule_to_staging(rule), doorbell_word(op, index, bank,
// mode), prefix_mask(width, length), search_prefixes(tl, item, got, lo, hi).
//
// Every component samples the interface right after a rising edge, which
// gives the values that edge used, and drives with nonblocking assignments.
// Edge numbers are the interface's cycle counter sampled the same way.

package macl_tb_pkg;

  import macl_pkg::*;
  import macl_model_pkg::*;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CONFIG = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_ERROR = 12'h010;
  localparam bit [11:0] REG_ERROR_CODE = 12'h014;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h018;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h01C;
  localparam bit [11:0] REG_DEFAULT_ACTION = 12'h020;
  localparam bit [11:0] REG_DOORBELL = 12'h024;
  localparam bit [11:0] REG_RB_CTRL = 12'h028;
  localparam bit [11:0] REG_RB_STATUS = 12'h02C;
  localparam bit [11:0] REG_STAGING = 12'h100;
  localparam bit [11:0] REG_RB_STAGING = 12'h180;
  localparam bit [11:0] REG_SRC_SHADOW = 12'h200;
  localparam bit [11:0] REG_DST_SHADOW = 12'h240;
  localparam bit [11:0] REG_SRC_ACTIVE = 12'h280;
  localparam bit [11:0] REG_DST_ACTIVE = 12'h2C0;

  localparam bit [31:0] ID_VALUE = 32'h4D41434C;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  localparam int STATUS_QUEUE_LEVEL_LSB = 0;
  localparam int STATUS_BUSY = 3;
  localparam int STATUS_INIT_DONE = 4;

  localparam int unsigned NUM_RULES_MAX = NUM_BANKS * MODULES_PER_BANK * RULES_PER_MODULE;

  // --------------------------------------------------------------------------
  // Items
  // --------------------------------------------------------------------------
  typedef struct {
    logic [KEY_W-1:0] data;
    macl_mode_e       ktype;
    logic             inner;
    logic [TAG_W-1:0] tag;
    bit               check_exp;
    bit               exp_hit;
    int               exp_index;
  } macl_key_item_t;

  typedef struct {
    macl_key_item_t  item;
    longint unsigned at_edge;
  } macl_pending_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic bit [671:0] rule_to_staging(macl_rule_t r);
    bit [31:0] w[STAGING_WORDS];
    bit [671:0] packed_words;

    for (int k = 0; k < 4; k++) begin
      w[STG_SRC_VALUE+k] = r.src_value[32*k+:32];
      w[STG_SRC_MASK+k]  = r.src_mask[32*k+:32];
      w[STG_DST_VALUE+k] = r.dst_value[32*k+:32];
      w[STG_DST_MASK+k]  = r.dst_mask[32*k+:32];
    end
    w[STG_PORT_VALUE] = {r.dport_value, r.sport_value};
    w[STG_PORT_MASK] = {r.dport_mask, r.sport_mask};
    w[STG_PROTO] = {16'h0, r.proto_mask, r.proto_value};
    w[STG_CHECKER_SEL] = {
      16'h0,
      r.dport_use_checker,
      3'b000,
      r.dport_checker,
      r.sport_use_checker,
      3'b000,
      r.sport_checker
    };
    w[STG_ACTION] = r.action;

    for (int k = 0; k < STAGING_WORDS; k++) packed_words[32*k+:32] = w[k];
    return packed_words;
  endfunction

  function automatic bit [31:0] doorbell_word(int op, int index, int bank, int mode);
    return {4'h0, 4'(op), 3'b000, 1'(mode), 3'b000, 1'(bank), 4'h0, 12'(index)};
  endfunction

  function automatic logic [ADDR_W-1:0] prefix_mask(int width, int length);
    logic [ADDR_W-1:0] m;

    m = '0;
    for (int i = 0; i < length; i++) m[width-1-i] = 1'b1;
    return m;
  endfunction

  // ==========================================================================
  // Classes
  // ==========================================================================
  `include "dv/tb/macl_rng.svh"
  `include "dv/tb/macl_timeline.svh"
  `include "dv/tb/macl_ruleset.svh"
  `include "dv/tb/macl_rule_gen.svh"
  `include "dv/tb/macl_key_gen.svh"
  `include "dv/tb/macl_rule_compiler.svh"
  `include "dv/tb/macl_scoreboard.svh"
  `include "dv/tb/macl_key_driver.svh"
  `include "dv/tb/macl_result_monitor.svh"
  `include "dv/tb/macl_axi_master.svh"
  `include "dv/tb/macl_env.svh"
  `include "dv/tb/macl_port_checker.svh"

endpackage
