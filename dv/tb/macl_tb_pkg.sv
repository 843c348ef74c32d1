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
  // macl_rng
  // ==========================================================================
  class macl_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h6A09E667F3BCC909;
    endfunction

    function bit [63:0] next64();
      bit [63:0] z;

      state = state + 64'h9E3779B97F4A7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
      z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
      return z ^ (z >> 31);
    endfunction

    function bit [31:0] next32();
      bit [63:0] z;

      z = next64();
      return z[63:32];
    endfunction

    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return next32() % n;
    endfunction

    function int unsigned range(int unsigned lo, int unsigned hi);
      return lo + below(hi - lo + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function bit [127:0] bits128();
      return {next64(), next64()};
    endfunction

    function macl_rng fork_child();
      macl_rng child;

      child = new(next64());
      return child;
    endfunction
  endclass

  // ==========================================================================
  // macl_timeline
  // ==========================================================================
  // Snapshot i holds the model after command base + i. Command j (1-based)
  // leads from prefix j-1 to prefix j, and its W and B edges are kept in
  // cmd_w/cmd_b at position j-base-1.
  class macl_timeline;
    int unsigned rules_per_module;
    chandle      snap             [$];
    longint      cmd_w            [$];
    longint      cmd_b            [$];
    int          base;
    int          lower_k;
    int          refused;
    int          pushed;

    function new(int unsigned rules_per_module);
      this.rules_per_module = rules_per_module;
      base = 0;
      snap.push_back(macl_model_create(int'(rules_per_module)));
    endfunction

    function void reset();
      foreach (snap[i]) macl_model_free(snap[i]);
      snap.delete();
      cmd_w.delete();
      cmd_b.delete();
      base = 0;
      lower_k = 0;
      snap.push_back(macl_model_create(int'(rules_per_module)));
    endfunction

    function int commands();
      return base + snap.size() - 1;
    endfunction

    function chandle last();
      return snap[snap.size()-1];
    endfunction

    function chandle at(int prefix);
      if (prefix < base || prefix > commands()) return null;
      return snap[prefix-base];
    endfunction

    // lookup-invisible registers go to the newest state only
    function void set_staging(int word, bit [31:0] value);
      macl_model_set_staging(last(), word, value);
    endfunction

    function void set_shadow(int dir, int number, bit [31:0] bounds);
      macl_model_set_shadow(last(), dir, number, bounds);
    endfunction

    // Applied to every held state. Callers change the default action only
    // with no lookup in flight, because its visibility window differs from
    // that of commands.
    function void set_default_action(bit [31:0] action);
      foreach (snap[i]) macl_model_set_default_action(snap[i], action);
    endfunction

    // Backdoor preload of one index in every held state, staging untouched
    function void backdoor_rule(int index, macl_rule_t r, bit valid);
      bit [31:0] saved[STAGING_WORDS];

      foreach (snap[i]) begin
        for (int k = 0; k < STAGING_WORDS; k++) saved[k] = macl_model_get_staging(snap[i], k);
        if (valid) void'(macl_model_write_rule(snap[i], index, rule_to_staging(r)));
        else void'(macl_model_doorbell(snap[i], doorbell_word(OP_DELETE_RULE, index, 0, 0)));
        for (int k = 0; k < STAGING_WORDS; k++) macl_model_set_staging(snap[i], k, saved[k]);
      end
    endfunction

    // New command; returns its number and the model's error code
    function int push(bit [31:0] doorbell, output int code);
      chandle next_state;

      next_state = macl_model_copy(last());
      code = macl_model_doorbell(next_state, doorbell);
      snap.push_back(next_state);
      cmd_w.push_back(-1);
      cmd_b.push_back(-1);
      pushed++;
      return commands();
    endfunction

    function void set_w(int cmd, longint at_edge);
      if (cmd > base) cmd_w[cmd-base-1] = at_edge;
    endfunction

    // A refused doorbell changes nothing, so its state becomes a copy of
    // the previous one.
    function void set_b(int cmd, longint at_edge, bit was_refused);
      if (cmd <= base) return;
      cmd_b[cmd-base-1] = at_edge;
      if (was_refused) begin
        refused++;
        macl_model_free(snap[cmd-base]);
        snap[cmd-base] = macl_model_copy(snap[cmd-base-1]);
        for (int k = 0; k < STAGING_WORDS; k++) begin
          macl_model_set_staging(snap[cmd-base], k, macl_model_get_staging(snap[cmd-base-1], k));
        end
      end
    endfunction

    // Smallest prefix a key accepted on edge n must see
    function int min_seen(longint n);
      int k;

      k = base;
      foreach (cmd_b[i]) begin
        if (cmd_b[i] >= 0 && cmd_b[i] <= n) k = base + i + 1;
        else break;
      end
      return k;
    endfunction

    // Largest prefix a key accepted on edge n may see
    function int max_seen(longint n);
      int k;

      k = base;
      foreach (cmd_w[i]) begin
        if (cmd_w[i] >= 0 && cmd_w[i] <= n + 1) k = base + i + 1;
        else break;
      end
      return k;
    endfunction

    // Frees states below prefix k, keeping the newest
    function void prune(int k);
      while (base < k && snap.size() > 1) begin
        macl_model_free(snap[0]);
        void'(snap.pop_front());
        void'(cmd_w.pop_front());
        void'(cmd_b.pop_front());
        base++;
      end
    endfunction
  endclass

  // ==========================================================================
  // Admissible-prefix search
  // ==========================================================================
  typedef struct {
    bit          echo_ok;
    int          found;
    int          missing;
    int          exp_hit;
    int          exp_index;
    int unsigned exp_action;
  } macl_prefix_search_t;

  // Checks the echoed tag, type and flag, then finds the first prefix in
  // lo..hi whose model state gives the result's hit, index and action
  // (found, or -1). The search stops at a prefix no longer held (missing, or
  // -1). Without a match, the expected fields are those of prefix lo.
  function automatic macl_prefix_search_t search_prefixes(macl_timeline tl, macl_key_item_t item,
                                                          macl_result_t got, int lo, int hi);
    macl_prefix_search_t s;
    int                  hit;
    int                  index;
    int unsigned         action;

    s.echo_ok = got.tag === item.tag && got.ktype === item.ktype && got.inner === item.inner;
    s.found = -1;
    s.missing = -1;
    s.exp_hit = 0;
    s.exp_index = 0;
    s.exp_action = 0;

    for (int k = lo; k <= hi; k++) begin
      if (tl.at(k) == null) begin
        s.missing = k;
        break;
      end
      hit = macl_model_lookup(tl.at(k), item.data, int'(item.ktype), index, action);
      if (got.hit === 1'(hit) && got.index === RULE_IDX_W'(index) && got.action === action) begin
        s.found = k;
        break;
      end
    end

    if (s.found < 0 && tl.at(lo) != null) begin
      s.exp_hit =
          macl_model_lookup(tl.at(lo), item.data, int'(item.ktype), s.exp_index, s.exp_action);
    end
    return s;
  endfunction

  // Result whose tag, type or inner flag differs from its key
  function automatic string echo_error(int checked, macl_result_t got, macl_key_item_t item);
    return $sformatf(
        "result %0d: tag/type/inner %0d/%0d/%0d, expected %0d/%0d/%0d",
        checked,
        got.tag,
        got.ktype,
        got.inner,
        item.tag,
        item.ktype,
        item.inner
    );
  endfunction

  // ==========================================================================
  // macl_ruleset
  // ==========================================================================
  class macl_ruleset;
    int unsigned  rules_per_module;
    macl_mode_e   mode             [NUM_BANKS];
    macl_rule_t   rule[int];
    macl_bounds_t bounds           [        2] [NUM_CHECKERS];
    int           by_type          [        2] [           $];

    function new(int unsigned rules_per_module);
      this.rules_per_module = rules_per_module;
      clear();
    endfunction

    function void clear();
      rule.delete();
      foreach (mode[b]) mode[b] = MODE_IPV4;
      foreach (bounds[d, k]) bounds[d][k] = '0;
      by_type[0].delete();
      by_type[1].delete();
    endfunction

    function int bank_of(int index);
      return index / int'(MODULES_PER_BANK * rules_per_module);
    endfunction

    function int module_of(int index);
      return (index / int'(rules_per_module)) % MODULES_PER_BANK;
    endfunction

    function macl_mode_e type_of(int index);
      return mode[bank_of(index)];
    endfunction

    function bit usable(int index);
      return !(mode[bank_of(index)] == MODE_IPV6 && module_of(index) == 1);
    endfunction

    function void add(int index, macl_rule_t r);
      rule[index] = r;
    endfunction

    function void remove(int index);
      if (rule.exists(index)) rule.delete(index);
    endfunction

    // Set bank mode drops every rule of the bank
    function void set_mode(int bank, macl_mode_e m);
      int idx[$];

      mode[bank] = m;
      foreach (rule[i]) if (bank_of(i) == bank) idx.push_back(i);
      foreach (idx[i]) rule.delete(idx[i]);
    endfunction

    function void refresh();
      by_type[0].delete();
      by_type[1].delete();
      foreach (rule[i]) by_type[type_of(i)].push_back(i);
    endfunction

    function int num_rules();
      return NUM_BANKS * MODULES_PER_BANK * int'(rules_per_module);
    endfunction
  endclass

  // ==========================================================================
  // macl_rule_gen
  // ==========================================================================
  class macl_rule_gen;
    macl_rng                  rng;
    logic        [ADDR_W-1:0] src_pool [ 8];
    logic        [ADDR_W-1:0] dst_pool [ 8];
    int unsigned              port_pool[12];

    function new(macl_rng rng);
      this.rng = rng;
      foreach (src_pool[i]) src_pool[i] = rng.bits128();
      foreach (dst_pool[i]) dst_pool[i] = rng.bits128();
      port_pool = '{0, 22, 53, 80, 123, 443, 1023, 1024, 8080, 32768, 65534, 65535};
      for (int i = 8; i < 11; i++) if (rng.chance(50)) port_pool[i] = rng.below(65536);
    endfunction

    // Overlapping checker sets, with the odd full, empty and reset range
    function void gen_bounds(macl_ruleset rs);
      int unsigned lo;
      int unsigned hi;
      int unsigned p;

      for (int d = 0; d < 2; d++) begin
        for (int k = 0; k < NUM_CHECKERS; k++) begin
          case (rng.below(
              10
          ))
            0: begin
              lo = 0;
              hi = 65535;
            end
            1: begin
              lo = 0;
              hi = 1023;
            end
            2: begin
              lo = 1024;
              hi = 65535;
            end
            3: begin
              p  = port_pool[rng.below(12)];
              lo = p;
              hi = p;
            end
            4: begin
              p  = port_pool[rng.below(12)];
              lo = (p > 16) ? p - rng.below(16) : 0;
              hi = (p < 65519) ? p + rng.below(16) : 65535;
            end
            5: begin
              lo = rng.below(65536);
              hi = rng.below(65536);
              if (lo > hi) begin
                p  = lo;
                lo = hi;
                hi = p;
              end
            end
            6: begin
              if (k > 0) begin
                lo = rs.bounds[d][k-1].lower;
                hi = rs.bounds[d][k-1].upper;
                if (hi > lo + 2) begin
                  lo = lo + 1;
                  hi = hi - 1;
                end
              end else begin
                lo = 0;
                hi = 65535;
              end
            end
            7: begin
              lo = 100 + rng.below(1000);
              hi = lo - 1 - rng.below(50);
            end
            8: begin
              lo = 0;
              hi = 0;
            end
            default: begin
              lo = rng.below(32768);
              hi = lo + rng.below(32768);
            end
          endcase
          rs.bounds[d][k] = '{upper: 16'(hi), lower: 16'(lo)};
        end
      end
    endfunction

    // Address value and mask: prefix from a pool base, junk under the mask
    function void gen_addr(macl_mode_e mode, logic [ADDR_W-1:0] base, int length,
                           output logic [ADDR_W-1:0] value, output logic [ADDR_W-1:0] mask);
      int width;

      width = (mode == MODE_IPV6) ? ADDR_W : V4_ADDR_W;
      mask  = prefix_mask(width, length);
      value = (base & mask) | (rng.bits128() & ~mask);
      // IPv4 rules carry junk in the upper 96 bits, which must be ignored
      if (mode == MODE_IPV4) begin
        value[ADDR_W-1:V4_ADDR_W] = rng.bits128();
        mask[ADDR_W-1:V4_ADDR_W]  = rng.bits128();
      end
    endfunction

    function int pick_length(macl_mode_e mode, int kind);
      int v4_broad[4] = '{0, 8, 12, 16};
      int v6_broad[4] = '{0, 16, 32, 48};

      case (kind)
        0: return (mode == MODE_IPV6) ? v6_broad[rng.below(4)] : v4_broad[rng.below(4)];
        1: return (mode == MODE_IPV6) ? rng.range(56, 128) : rng.range(24, 32);
        default: return (mode == MODE_IPV6) ? 128 : 32;
      endcase
    endfunction

    function void gen_port(int kind, output logic [15:0] value, output logic [15:0] mask,
                           output logic use_checker, output logic [3:0] number);
      value       = 16'(rng.next32());
      mask        = 16'(rng.next32());
      use_checker = 1'b0;
      number      = 4'(rng.below(16));
      case (kind)
        0: begin
          case (rng.below(
              10
          ))
            0, 1, 2, 3, 4, 5: use_checker = 1'b1;
            6, 7, 8: mask = '0;
            default: begin
              value = 16'(port_pool[rng.below(12)]);
              mask  = '1;
            end
          endcase
        end
        1, 2: begin
          if (rng.chance(80)) begin
            value = 16'(port_pool[rng.below(12)]);
            mask  = '1;
          end else begin
            use_checker = 1'b1;
          end
        end
        default: mask = (rng.chance(50)) ? 16'(rng.next32() & rng.next32()) : '0;
      endcase
    endfunction

    function macl_rule_t gen_rule(macl_mode_e mode);
      macl_rule_t r;
      int         kind;
      int         roll;

      roll = rng.below(100);
      kind = (roll < 35) ? 0 : (roll < 75) ? 1 : (roll < 88) ? 2 : 3;

      if (kind == 3) begin
        r.src_value = rng.bits128();
        r.dst_value = rng.bits128();
        r.src_mask  = rng.bits128() & rng.bits128() & rng.bits128();
        r.dst_mask  = rng.bits128() & rng.bits128() & rng.bits128();
      end else begin
        gen_addr(mode, src_pool[rng.below(8)], pick_length(mode, kind), r.src_value, r.src_mask);
        gen_addr(mode, dst_pool[rng.below(8)], pick_length(mode, kind), r.dst_value, r.dst_mask);
      end

      gen_port(kind, r.sport_value, r.sport_mask, r.sport_use_checker, r.sport_checker);
      gen_port(kind, r.dport_value, r.dport_mask, r.dport_use_checker, r.dport_checker);

      r.proto_value = 8'(rng.next32());
      if (kind == 0 && rng.chance(50)) r.proto_mask = '0;
      else if (kind == 3) r.proto_mask = 8'(rng.next32());
      else begin
        r.proto_value = rng.chance(50) ? 8'd6 : rng.chance(70) ? 8'd17 : 8'(rng.next32());
        r.proto_mask  = '1;
      end

      r.action = rng.next32();
      return r;
    endfunction

    function macl_rule_t match_all();
      macl_rule_t r;

      r             = '0;
      r.src_value   = rng.bits128();
      r.dst_value   = rng.bits128();
      r.sport_value = 16'(rng.next32());
      r.dport_value = 16'(rng.next32());
      r.proto_value = 8'(rng.next32());
      r.action      = rng.next32();
      return r;
    endfunction

    // count rules of the bank's mode from index first on
    function void fill(macl_ruleset rs, int first, int count);
      for (int i = first; i < first + count; i++) begin
        if (rs.usable(i)) rs.add(i, gen_rule(rs.type_of(i)));
      end
      rs.refresh();
    endfunction
  endclass

  // ==========================================================================
  // macl_key_gen
  // ==========================================================================
  class macl_key_gen;
    macl_rng      rng;
    macl_ruleset  rs;
    macl_rule_gen rgen;
    int unsigned  hit_percent        = 85;
    int unsigned  mutate_percent     = 15;
    int unsigned  v6_percent         = 0;
    int unsigned  recent_percent     = 0;
    macl_rule_t   recent        [$];
    macl_mode_e   recent_type   [$];

    function new(macl_rng rng, macl_ruleset rs, macl_rule_gen rgen);
      this.rng  = rng;
      this.rs   = rs;
      this.rgen = rgen;
    endfunction

    function logic [15:0] port_for(int dir, logic [15:0] value, logic [15:0] mask,
                                   logic use_checker, logic [3:0] number, bit mutate);
      macl_bounds_t b;
      logic [15:0] p;

      if (use_checker) begin
        b = rs.bounds[dir][number];
        if (b.lower > b.upper) return 16'(rng.next32());
        case (rng.below(
            4
        ))
          0: p = b.lower;
          1: p = b.upper;
          default: p = 16'(b.lower + rng.below(int'(b.upper) - int'(b.lower) + 1));
        endcase
        if (mutate) p = rng.chance(50) ? b.lower - 16'd1 : b.upper + 16'd1;
        return p;
      end

      p = (value & mask) | (16'(rng.next32()) & ~mask);
      if (mutate && mask != 0) begin
        for (int tries = 0; tries < 16; tries++) begin
          int bit_index = rng.below(16);

          if (mask[bit_index]) begin
            p[bit_index] = ~p[bit_index];
            break;
          end
        end
      end
      return p;
    endfunction

    function logic [ADDR_W-1:0] addr_for(logic [ADDR_W-1:0] value, logic [ADDR_W-1:0] mask,
                                         int width, bit mutate);
      logic [ADDR_W-1:0] a;

      a = (value & mask) | (rng.bits128() & ~mask);
      if (mutate) begin
        for (int tries = 0; tries < 32; tries++) begin
          int bit_index = rng.below(width);

          if (mask[bit_index]) begin
            a[bit_index] = ~a[bit_index];
            break;
          end
        end
      end
      return a;
    endfunction

    // Key that satisfies the rule at index, or misses it narrowly
    function macl_key_item_t from_rule(int index, bit mutate);
      if (!rs.rule.exists(index)) return random_key(rs.type_of(index));
      return from_value(rs.rule[index], rs.type_of(index), mutate);
    endfunction

    // Rules being replaced and their replacements, so that keys race the
    // updates
    function void note_recent(macl_rule_t r, macl_mode_e ktype);
      recent.push_back(r);
      recent_type.push_back(ktype);
      if (recent.size() > 8) begin
        void'(recent.pop_front());
        void'(recent_type.pop_front());
      end
    endfunction

    function macl_key_item_t from_value(macl_rule_t r, macl_mode_e ktype, bit mutate);
      macl_key_item_t item;
      macl_key_t      key;
      int             width;
      int             field;

      width = (ktype == MODE_IPV6) ? ADDR_W : V4_ADDR_W;
      field = mutate ? int'(rng.below(5)) : -1;

      key.unused = 24'(rng.next32());
      key.src = addr_for(r.src_value, r.src_mask, width, field == 0);
      key.dst = addr_for(r.dst_value, r.dst_mask, width, field == 1);
      key.sport = port_for(0, r.sport_value, r.sport_mask, r.sport_use_checker, r.sport_checker,
                           field == 2);
      key.dport = port_for(1, r.dport_value, r.dport_mask, r.dport_use_checker, r.dport_checker,
                           field == 3);
      key.proto = (r.proto_value & r.proto_mask) | (8'(rng.next32()) & ~r.proto_mask);
      if (field == 4 && r.proto_mask != 0) key.proto = key.proto ^ (r.proto_mask & -r.proto_mask);

      item.check_exp = 0;
      item.exp_hit   = 0;
      item.exp_index = 0;
      item.tag       = '0;
      item.data      = key;
      item.ktype     = ktype;
      item.inner     = rng.chance(50);
      return item;
    endfunction

    // Addresses near the pools, ports from the pool or at random
    function macl_key_item_t random_key(macl_mode_e ktype);
      macl_key_item_t item;
      macl_key_t      key;

      key.unused = 24'(rng.next32());
      key.src = rng.chance(70) ? rgen.src_pool[rng.below(8)] ^ (rng.bits128() >> rng.below(128)) :
          rng.bits128();
      key.dst = rng.chance(70) ? rgen.dst_pool[rng.below(8)] ^ (rng.bits128() >> rng.below(128)) :
          rng.bits128();
      key.sport = rng.chance(50) ? 16'(rgen.port_pool[rng.below(12)]) : 16'(rng.next32());
      key.dport = rng.chance(50) ? 16'(rgen.port_pool[rng.below(12)]) : 16'(rng.next32());
      key.proto = rng.chance(60) ? (rng.chance(50) ? 8'd6 : 8'd17) : 8'(rng.next32());

      item.check_exp = 0;
      item.exp_hit = 0;
      item.exp_index = 0;
      item.tag = '0;
      item.data = key;
      item.ktype = ktype;
      item.inner = rng.chance(50);
      return item;
    endfunction

    function macl_key_item_t next();
      macl_mode_e ktype;
      int         count;

      if (recent.size() > 0 && rng.chance(recent_percent)) begin
        count = rng.below(recent.size());
        return from_value(recent[count], recent_type[count], rng.chance(mutate_percent));
      end
      ktype = rng.chance(v6_percent) ? MODE_IPV6 : MODE_IPV4;
      count = rs.by_type[ktype].size();
      if (count > 0 && rng.chance(hit_percent)) begin
        return from_rule(rs.by_type[ktype][rng.below(count)], rng.chance(mutate_percent));
      end
      return random_key(ktype);
    endfunction
  endclass

  // ==========================================================================
  // macl_rule_compiler
  // ==========================================================================
  // Stride vector offsets: source, destination, source port, destination
  // port, protocol, source hits, destination hits.
  class macl_rule_compiler;
    int unsigned rules_per_module;
    logic [RULES_PER_MODULE-1:0] img[NUM_BANKS][MAX_TABLES][TABLE_WORDS];

    function new(int unsigned rules_per_module);
      this.rules_per_module = rules_per_module;
    endfunction

    static function void offsets(macl_mode_e mode, output int off[7], output int addr_w);
      if (mode == MODE_IPV6) begin
        off    = '{0, 128, 256, 272, 288, 296, 312};
        addr_w = ADDR_W;
      end else begin
        off    = '{0, 32, 64, 80, 96, 104, 120};
        addr_w = V4_ADDR_W;
      end
    endfunction

    static function void compile(macl_rule_t r, macl_mode_e mode, output macl_strides_t value,
                                 output macl_strides_t mask);
      int off[7];
      int addr_w;

      offsets(mode, off, addr_w);
      value = '0;
      mask  = '0;

      for (int i = 0; i < addr_w; i++) begin
        mask[off[0]+i]  = r.src_mask[i];
        value[off[0]+i] = r.src_value[i] & r.src_mask[i];
        mask[off[1]+i]  = r.dst_mask[i];
        value[off[1]+i] = r.dst_value[i] & r.dst_mask[i];
      end

      if (r.sport_use_checker) begin
        mask[off[5]+r.sport_checker]  = 1'b1;
        value[off[5]+r.sport_checker] = 1'b1;
      end else begin
        for (int i = 0; i < PORT_W; i++) begin
          mask[off[2]+i]  = r.sport_mask[i];
          value[off[2]+i] = r.sport_value[i] & r.sport_mask[i];
        end
      end

      if (r.dport_use_checker) begin
        mask[off[6]+r.dport_checker]  = 1'b1;
        value[off[6]+r.dport_checker] = 1'b1;
      end else begin
        for (int i = 0; i < PORT_W; i++) begin
          mask[off[3]+i]  = r.dport_mask[i];
          value[off[3]+i] = r.dport_value[i] & r.dport_mask[i];
        end
      end

      for (int i = 0; i < PROTO_W; i++) begin
        mask[off[4]+i]  = r.proto_mask[i];
        value[off[4]+i] = r.proto_value[i] & r.proto_mask[i];
      end
    endfunction

    // Words 0 to 15 of one stride's column, word 16 set
    static function logic [TABLE_WORDS-1:0] column(macl_strides_t value, macl_strides_t mask,
                                                   int stride);
      logic [TABLE_WORDS-1:0] c;
      logic [3:0] v;
      logic [3:0] m;

      v = value[4*stride+:4];
      m = mask[4*stride+:4];
      for (int w = 0; w < STRIDE_VALUES; w++) c[w] = ((4'(w) ^ v) & m) == 4'h0;
      c[PROBE_WORD] = 1'b1;
      return c;
    endfunction

    // Stride vector of a key with the given checker hits
    static function macl_strides_t key_strides(logic [KEY_W-1:0] data, macl_mode_e ktype,
                                               logic [15:0] src_hits, logic [15:0] dst_hits);
      macl_key_t     key;
      macl_strides_t s;
      int            off    [7];
      int            addr_w;

      key = data;
      offsets(ktype, off, addr_w);
      s = '0;
      for (int i = 0; i < addr_w; i++) begin
        s[off[0]+i] = key.src[i];
        s[off[1]+i] = key.dst[i];
      end
      for (int i = 0; i < PORT_W; i++) begin
        s[off[2]+i] = key.sport[i];
        s[off[3]+i] = key.dport[i];
        s[off[5]+i] = src_hits[i];
        s[off[6]+i] = dst_hits[i];
      end
      for (int i = 0; i < PROTO_W; i++) s[off[4]+i] = key.proto[i];
      return s;
    endfunction

    // Match through the stride columns, as the tables would
    static function bit stride_match(macl_strides_t value, macl_strides_t mask,
                                     macl_strides_t strides, int num_strides);
      logic [TABLE_WORDS-1:0] c;

      for (int s = 0; s < num_strides; s++) begin
        c = column(value, mask, s);
        if (!c[strides[4*s+:4]]) return 0;
      end
      return 1;
    endfunction

    // Image of one bank: junk first, then the columns of every valid rule,
    // the valid words and the all-ones probe words
    function void build_bank(macl_ruleset rs, int bank, macl_rng rng);
      macl_strides_t                   value;
      macl_strides_t                   mask;
      logic          [TABLE_WORDS-1:0] c;
      int                              modules;
      int                              strides;
      int                              index;
      int                              tbl;

      for (int t = 0; t < MAX_TABLES; t++) begin
        for (int w = 0; w < TABLE_WORDS; w++) begin
          for (int k = 0; k < RULES_PER_MODULE / 32; k++) img[bank][t][w][32*k+:32] = rng.next32();
        end
        img[bank][t][PROBE_WORD] = '1;
      end

      modules = (rs.mode[bank] == MODE_IPV6) ? 1 : MODULES_PER_BANK;
      strides = (rs.mode[bank] == MODE_IPV6) ? V6_STRIDES : V4_STRIDES;
      for (int m = 0; m < modules; m++) begin
        for (int row = 0; row < int'(rules_per_module); row++) begin
          index = bank * MODULES_PER_BANK * rules_per_module + m * rules_per_module + row;
          img[bank][V6_STRIDES+m][0][row] = rs.rule.exists(index);
          if (!rs.rule.exists(index)) continue;
          compile(rs.rule[index], rs.mode[bank], value, mask);
          for (int s = 0; s < strides; s++) begin
            c   = column(value, mask, s);
            tbl = m * V4_STRIDES + s;
            for (int w = 0; w < TABLE_WORDS; w++) img[bank][tbl][w][row] = c[w];
          end
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // macl_scoreboard
  // ==========================================================================
  class macl_scoreboard;
    macl_timeline  tl;
    macl_pending_t pending           [$];
    int            lower_k;
    int            errors;
    int            checked;
    int            hits;
    int            max_report             = 10;
    longint        latency_min;
    longint        latency_max;
    longint        latency_hist[int];
    int            strict_checked;
    int            strict_failed;
    int            directed_checked;
    bit            require_prefix;

    function new(macl_timeline tl);
      this.tl = tl;
      clear_stats();
    endfunction

    function void clear_stats();
      latency_min = 64'h7FFFFFFFFFFFFFFF;
      latency_max = 0;
      latency_hist.delete();
      strict_checked = 0;
      strict_failed  = 0;
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= max_report) $display("[%0t] SCOREBOARD ERROR: %s", $time, msg);
    endfunction

    function int outstanding();
      return pending.size();
    endfunction

    function void key_accepted(macl_key_item_t item, longint unsigned at_edge);
      pending.push_back('{item: item, at_edge: at_edge});
    endfunction

    // Keys in flight are dropped by a reset, and so is the model history
    function void on_reset();
      pending.delete();
      tl.reset();
      lower_k = 0;
    endfunction

    function string key_text(macl_key_item_t item);
      macl_key_t k;

      k = item.data;
      return $sformatf(
          "tag %0d %s src %h dst %h sport %0d dport %0d proto %0d",
          item.tag,
          item.ktype == MODE_IPV6 ? "v6" : "v4",
          k.src,
          k.dst,
          k.sport,
          k.dport,
          k.proto
      );
    endfunction

    function void result(macl_result_t got, longint unsigned at_edge, longint last_ready_low);
      macl_pending_t       p;
      macl_prefix_search_t search;
      longint              latency;
      int                  lo;
      int                  hi;

      if (pending.size() == 0) begin
        error($sformatf(
              "result with no key in flight: tag %0d hit %0d index %0d", got.tag, got.hit, got.index
              ));
        return;
      end
      p = pending.pop_front();
      checked++;
      if (got.hit) hits++;

      // hit, index, action against the admissible prefixes
      lo     = (tl.min_seen(p.at_edge) > lower_k) ? tl.min_seen(p.at_edge) : lower_k;
      hi     = tl.max_seen(p.at_edge);
      search = search_prefixes(tl, p.item, got, lo, hi);
      if (!search.echo_ok) error(echo_error(checked, got, p.item));
      if (search.missing >= 0) error($sformatf("prefix %0d no longer held", search.missing));
      if (search.found < 0) begin
        error($sformatf(
              "%s accepted edge %0d: got hit %0d index %0d action %h, expected hit %0d index %0d action %h (prefixes %0d..%0d)",
              key_text(
                  p.item
              ),
              p.at_edge,
              got.hit,
              got.index,
              got.action,
              search.exp_hit,
              search.exp_index,
              search.exp_action,
              lo,
              hi
              ));
      end else begin
        lower_k = search.found;
      end

      // directed expectation, independent of the model
      if (p.item.check_exp) begin
        directed_checked++;
        if (got.hit !== p.item.exp_hit || (p.item.exp_hit && got.index !== RULE_IDX_W'(p.item.exp_index))) begin
          error($sformatf(
                "%s: got hit %0d index %0d, test expects hit %0d index %0d",
                key_text(
                    p.item
                ),
                got.hit,
                got.index,
                p.item.exp_hit,
                p.item.exp_index
                ));
        end
      end

      // latency
      latency = longint'(at_edge) - longint'(p.at_edge);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      if (latency_hist.exists(int'(latency))) latency_hist[int'(latency)]++;
      else latency_hist[int'(latency)] = 1;
      if (last_ready_low < longint'(p.at_edge)) begin
        strict_checked++;
        if (latency != LATENCY) begin
          strict_failed++;
          error($sformatf(
                "tag %0d accepted on edge %0d, res_ready high throughout: latency %0d, expected %0d",
                p.item.tag,
                p.at_edge,
                latency,
                LATENCY
                ));
        end
      end else if (latency < LATENCY) begin
        error($sformatf("tag %0d: latency %0d below %0d", p.item.tag, latency, LATENCY));
      end

    endfunction

    // Drops states that no key in flight or still to come can see
    function void tick(longint unsigned at_edge);
      int floor_k;

      floor_k = (pending.size() > 0) ? tl.min_seen(pending[0].at_edge) : tl.min_seen(at_edge);
      if (floor_k < lower_k) floor_k = lower_k;
      tl.prune(floor_k);
    endfunction

    function void report(string name);
      string hist;

      hist = "";
      foreach (latency_hist[l]) hist = {hist, $sformatf(" %0d:%0d", l, latency_hist[l])};
      $display(
          "[%s] results %0d (hits %0d, directed %0d), errors %0d, latency min %0d max %0d, res_ready-high keys %0d with latency 16: %0d, histogram%s",
          name, checked, hits, directed_checked, errors, (checked > 0) ? latency_min : 0,
          latency_max, strict_checked, strict_checked - strict_failed, hist);
    endfunction
  endclass

  // ==========================================================================
  // macl_key_driver
  // ==========================================================================
  class macl_key_driver;
    virtual macl_tb_if             vif;
    macl_key_gen                   gen;
    macl_scoreboard                sb;
    macl_rng                       rng;
    macl_key_item_t                queue            [$];
    macl_key_item_t                current;
    bit                            have;
    bit                            enable;
    int unsigned                   valid_percent         = 100;
    // Chance that a key refused on an edge is withdrawn and replaced, to
    // show that only a handshake takes a key. Off by default.
    int unsigned                   withdraw_percent      = 0;
    longint                        withdrawn;
    longint                        keys_left             = 0;
    logic              [TAG_W-1:0] next_tag;
    longint                        accepted;
    longint                        last_accept_edge;

    // throughput over 16-cycle windows while measure is set
    bit                            measure;
    longint                        measured_cycles;
    longint                        measured_keys;
    longint                        measured_bubbles;
    int                            min_window;
    bit                [     15:0] window;
    int                            window_fill;

    function new(virtual macl_tb_if vif, macl_key_gen gen, macl_scoreboard sb, macl_rng rng);
      this.vif = vif;
      this.gen = gen;
      this.sb  = sb;
      this.rng = rng;
      next_tag = TAG_W'(rng.next32());
      clear_measure();
    endfunction

    function void clear_measure();
      measured_cycles  = 0;
      measured_keys    = 0;
      measured_bubbles = 0;
      min_window       = 16;
      window           = '0;
      window_fill      = 0;
    endfunction

    function void push(macl_key_item_t item);
      queue.push_back(item);
    endfunction

    function bit idle();
      return !have && queue.size() == 0 && (!enable || keys_left == 0);
    endfunction

    task run();
      bit taken;

      have = 0;
      forever begin
        @(posedge vif.clk_i);
        taken = vif.key_valid_i === 1'b1 && vif.key_ready_o === 1'b1;
        if (taken) begin
          sb.key_accepted(current, vif.cycle);
          accepted++;
          last_accept_edge = longint'(vif.cycle);
          have = 0;
        end

        if (measure) begin
          measured_cycles++;
          if (taken) measured_keys++;
          if (vif.key_valid_i && !vif.key_ready_o) measured_bubbles++;
          window = {window[14:0], taken};
          if (window_fill < 16) window_fill++;
          if (window_fill == 16 && $countones(window) < min_window) min_window = $countones(window);
        end

        if (have && !taken && withdraw_percent > 0 && vif.key_valid_i === 1'b1 && rng.chance(
                withdraw_percent
            )) begin
          have = 0;
          withdrawn++;
        end

        if (!have) begin
          if (queue.size() > 0) begin
            current = queue.pop_front();
            have    = 1;
          end else if (enable && keys_left != 0 && rng.chance(valid_percent)) begin
            current = gen.next();
            have    = 1;
            if (keys_left > 0) keys_left--;
          end
          if (have) begin
            current.tag = next_tag;
            next_tag    = next_tag + 1'b1;
          end
        end

        vif.key_valid_i <= have;
        if (have) begin
          vif.key_data_i  <= current.data;
          vif.key_type_i  <= current.ktype;
          vif.key_inner_i <= current.inner;
          vif.key_tag_i   <= current.tag;
        end else begin
          vif.key_data_i  <= {rng.bits128(), rng.bits128(), rng.next64()};
          vif.key_type_i  <= rng.chance(50);
          vif.key_inner_i <= rng.chance(50);
          vif.key_tag_i   <= TAG_W'(rng.next32());
        end
      end
    endtask
  endclass

  // ==========================================================================
  // macl_result_monitor
  // ==========================================================================
  class macl_result_monitor;
    virtual macl_tb_if vif;
    macl_scoreboard    sb;
    macl_rng           rng;
    int unsigned       ready_percent   = 100;
    bit                hold_low;
    longint            last_ready_low  = -1;
    bit                stalled;
    macl_result_t      stalled_result;
    int                errors;
    int                reset_edges;
    int                max_report      = 10;

    function new(virtual macl_tb_if vif, macl_scoreboard sb, macl_rng rng);
      this.vif = vif;
      this.sb  = sb;
      this.rng = rng;
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= max_report) $display("[%0t] MONITOR ERROR: %s", $time, msg);
    endfunction

    task run();
      macl_result_t res;
      bit           in_reset;
      bit           was_in_reset;

      forever begin
        @(posedge vif.clk_i);
        in_reset = vif.rst_ni !== 1'b1;

        // No port may offer or accept a transfer in reset. The first edge
        // is skipped, because a reset held low from time 0 gives the
        // synchronized internal reset no falling edge in simulation, so the
        // flops keep their random start values until that clock edge.
        if (in_reset) begin
          reset_edges++;
          if (vif.cycle > 0 && (vif.key_ready_o !== 1'b0 || vif.res_valid_o !== 1'b0 || vif.irq_o !== 1'b0 ||
              vif.s_axi_awready_o !== 1'b0 || vif.s_axi_wready_o !== 1'b0 ||
              vif.s_axi_bvalid_o !== 1'b0 || vif.s_axi_arready_o !== 1'b0 ||
              vif.s_axi_rvalid_o !== 1'b0)) begin
            error($sformatf(
                  "edge %0d in reset: key_ready %b res_valid %b irq %b awready %b wready %b bvalid %b arready %b rvalid %b",
                  vif.cycle,
                  vif.key_ready_o,
                  vif.res_valid_o,
                  vif.irq_o,
                  vif.s_axi_awready_o,
                  vif.s_axi_wready_o,
                  vif.s_axi_bvalid_o,
                  vif.s_axi_arready_o,
                  vif.s_axi_rvalid_o
                  ));
          end
          if (!was_in_reset) sb.on_reset();
          stalled = 0;
        end else begin
          if (vif.res_ready_i !== 1'b1) last_ready_low = longint'(vif.cycle);

          res.tag    = vif.res_tag_o;
          res.ktype  = macl_mode_e'(vif.res_type_o);
          res.inner  = vif.res_inner_o;
          res.hit    = vif.res_hit_o;
          res.index  = vif.res_index_o;
          res.action = vif.res_action_o;

          if (vif.res_valid_o === 1'bx || vif.key_ready_o === 1'bx) begin
            error($sformatf(
                  "edge %0d: res_valid %b key_ready %b unknown",
                  vif.cycle,
                  vif.res_valid_o,
                  vif.key_ready_o
                  ));
          end

          // a waiting result holds still
          if (stalled) begin
            if (vif.res_valid_o !== 1'b1)
              error($sformatf("edge %0d: res_valid dropped while stalled", vif.cycle));
            else if (res !== stalled_result)
              error($sformatf("edge %0d: result changed while stalled", vif.cycle));
          end

          if (vif.res_valid_o === 1'b1 && vif.res_ready_i === 1'b1) begin
            sb.result(res, vif.cycle, last_ready_low);
          end
          stalled        = vif.res_valid_o === 1'b1 && vif.res_ready_i !== 1'b1;
          stalled_result = res;
          sb.tick(vif.cycle);
        end
        was_in_reset = in_reset;

        vif.res_ready_i <= !hold_low && rng.chance(ready_percent);
      end
    endtask
  endclass

  // ==========================================================================
  // macl_axi_master
  // ==========================================================================
  class macl_axi_master;
    virtual macl_tb_if        vif;
    macl_rng                  rng;
    macl_timeline             tl;
    macl_ruleset              rs;
    int unsigned              max_delay                     = 3;
    int unsigned              timeout                       = 2000;
    bit                [31:0] staging_cache[STAGING_WORDS];
    int                       errors;
    int                       doorbells;
    int                       queue_full;
    longint                   last_w_edge;
    longint                   last_b_edge;

    function new(virtual macl_tb_if vif, macl_rng rng, macl_timeline tl, macl_ruleset rs);
      this.vif = vif;
      this.rng = rng;
      this.tl  = tl;
      this.rs  = rs;
      reset_cache();
    endfunction

    function void error(string msg);
      errors++;
      $display("[%0t] AXI ERROR: %s", $time, msg);
    endfunction

    // Staging registers are 0 after reset
    function void reset_cache();
      foreach (staging_cache[i]) staging_cache[i] = '0;
    endfunction

    function int unsigned delay();
      return rng.chance(50) ? 0 : rng.below(max_delay + 1);
    endfunction

    // ------------------------------------------------------------------------
    // Channel level
    // ------------------------------------------------------------------------
    task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp,
                         input int track_cmd = 0);
      int unsigned aw_delay;
      int unsigned w_delay;
      int unsigned b_delay;
      int unsigned waited;

      aw_delay = delay();
      w_delay  = delay();
      b_delay  = rng.below(3);

      fork
        begin
          repeat (aw_delay) @(posedge vif.clk_i);
          vif.s_axi_awvalid_i <= 1'b1;
          vif.s_axi_awaddr_i  <= addr;
          vif.s_axi_awprot_i  <= 3'(rng.next32());
          waited = 0;
          forever begin
            @(posedge vif.clk_i);
            if (vif.s_axi_awready_o === 1'b1) break;
            if (++waited > timeout) begin
              error($sformatf("AW handshake timeout at %h", addr));
              break;
            end
          end
          vif.s_axi_awvalid_i <= 1'b0;
          vif.s_axi_awaddr_i  <= 12'(rng.next32());
        end
        begin
          int unsigned w_waited;

          repeat (w_delay) @(posedge vif.clk_i);
          vif.s_axi_wvalid_i <= 1'b1;
          vif.s_axi_wdata_i  <= data;
          vif.s_axi_wstrb_i  <= strb;
          w_waited = 0;
          forever begin
            @(posedge vif.clk_i);
            if (vif.s_axi_wready_o === 1'b1) break;
            if (++w_waited > timeout) begin
              error($sformatf("W handshake timeout at %h", addr));
              break;
            end
          end
          last_w_edge = longint'(vif.cycle);
          if (track_cmd > 0) tl.set_w(track_cmd, last_w_edge);
          vif.s_axi_wvalid_i <= 1'b0;
          vif.s_axi_wdata_i  <= rng.next32();
        end
      join

      repeat (b_delay) @(posedge vif.clk_i);
      vif.s_axi_bready_i <= 1'b1;
      waited = 0;
      forever begin
        @(posedge vif.clk_i);
        if (vif.s_axi_bvalid_o === 1'b1 && vif.s_axi_bready_i === 1'b1) break;
        if (++waited > timeout) begin
          error($sformatf("B timeout at %h", addr));
          break;
        end
      end
      resp        = vif.s_axi_bresp_o;
      last_b_edge = longint'(vif.cycle);
      vif.s_axi_bready_i <= 1'b0;
    endtask

    task automatic read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
      int unsigned waited;

      repeat (delay()) @(posedge vif.clk_i);
      vif.s_axi_arvalid_i <= 1'b1;
      vif.s_axi_araddr_i  <= addr;
      vif.s_axi_arprot_i  <= 3'(rng.next32());
      waited = 0;
      forever begin
        @(posedge vif.clk_i);
        if (vif.s_axi_arready_o === 1'b1) break;
        if (++waited > timeout) begin
          error($sformatf("AR handshake timeout at %h", addr));
          break;
        end
      end
      vif.s_axi_arvalid_i <= 1'b0;

      repeat (rng.below(3)) @(posedge vif.clk_i);
      vif.s_axi_rready_i <= 1'b1;
      waited = 0;
      forever begin
        @(posedge vif.clk_i);
        if (vif.s_axi_rvalid_o === 1'b1 && vif.s_axi_rready_i === 1'b1) break;
        if (++waited > timeout) begin
          error($sformatf("R timeout at %h", addr));
          break;
        end
      end
      data = vif.s_axi_rdata_o;
      resp = vif.s_axi_rresp_o;
      vif.s_axi_rready_i <= 1'b0;
    endtask

    // ------------------------------------------------------------------------
    // Register level
    // ------------------------------------------------------------------------
    task automatic write_reg(bit [11:0] addr, bit [31:0] data, bit [1:0] expect_resp = RESP_OKAY);
      bit [1:0] resp;

      write(addr, data, 4'hF, resp);
      if (resp !== expect_resp)
        error($sformatf("write %h: resp %0d, expected %0d", addr, resp, expect_resp));
    endtask

    task automatic read_reg(bit [11:0] addr, output bit [31:0] data,
                            input bit [1:0] expect_resp = RESP_OKAY);
      bit [1:0] resp;

      read(addr, data, resp);
      if (resp !== expect_resp)
        error($sformatf("read %h: resp %0d, expected %0d", addr, resp, expect_resp));
    endtask

    // Writes only the staging words that differ from what the block holds
    task automatic stage_words(bit [671:0] words);
      for (int k = 0; k < STAGING_WORDS; k++) begin
        if (words[32*k+:32] != staging_cache[k]) begin
          write_reg(REG_STAGING + 12'(4 * k), words[32*k+:32]);
          staging_cache[k] = words[32*k+:32];
          tl.set_staging(k, words[32*k+:32]);
        end
      end
    endtask

    task automatic stage_rule(macl_rule_t r);
      stage_words(rule_to_staging(r));
    endtask

    // Tracked doorbell. Returns the error code read back on SLVERR (or 0),
    // and checks it against the model where the model can decide it.
    task automatic doorbell(int op, int index, int bank, int mode, output int code);
      bit [31:0] word;
      bit [31:0] error_code;
      bit [ 1:0] resp;
      int        model_code;
      int        cmd;

      word = doorbell_word(op, index, bank, mode);
      cmd  = tl.push(word, model_code);
      doorbells++;
      write(REG_DOORBELL, word, 4'(rng.next32()), resp, cmd);
      tl.set_b(cmd, last_b_edge, resp != RESP_OKAY);

      code = 0;
      if (resp != RESP_OKAY) begin
        read_reg(REG_ERROR_CODE, error_code);
        code = int'(error_code[2:0]);
        if (code == 1) queue_full++;
      end

      if (model_code != 0 && code != model_code) begin
        error($sformatf(
              "doorbell %h: resp %0d code %0d, model expects code %0d", word, resp, code, model_code
              ));
      end else if (model_code == 0 && resp != RESP_OKAY && code != 1 && code != 2) begin
        error($sformatf("doorbell %h refused with code %0d", word, code));
      end else if (resp != RESP_OKAY && resp != RESP_SLVERR) begin
        error($sformatf("doorbell %h: resp %0d", word, resp));
      end
    endtask

    // Retries while the queue is full
    task automatic command(int op, int index, int bank, int mode);
      int code;

      for (int attempt = 0; attempt < 1000; attempt++) begin
        doorbell(op, index, bank, mode, code);
        if (code != 1) return;
        repeat (4 + rng.below(16)) @(posedge vif.clk_i);
      end
      error($sformatf("doorbell op %0d index %0d: queue stayed full", op, index));
    endtask

    task automatic write_rule(int index, macl_rule_t r);
      stage_rule(r);
      command(OP_WRITE_RULE, index, 0, 0);
      rs.add(index, r);
    endtask

    task automatic delete_rule(int index);
      command(OP_DELETE_RULE, index, 0, 0);
      rs.remove(index);
    endtask

    task automatic write_action(int index, bit [31:0] action);
      bit [671:0] words;

      for (int k = 0; k < STAGING_WORDS; k++) words[32*k+:32] = staging_cache[k];
      words[32*STG_ACTION+:32] = action;
      stage_words(words);
      command(OP_WRITE_ACTION, index, 0, 0);
      if (rs.rule.exists(index)) rs.rule[index].action = action;
    endtask

    task automatic set_bank_mode(int bank, macl_mode_e mode);
      command(OP_SET_BANK_MODE, rng.next32(), bank, int'(mode));
      rs.set_mode(bank, mode);
    endtask

    task automatic set_shadow(int dir, int number, macl_bounds_t bounds);
      write_reg((dir == 0 ? REG_SRC_SHADOW : REG_DST_SHADOW) + 12'(4 * number), bounds);
      tl.set_shadow(dir, number, bounds);
    endtask

    task automatic commit_checkers();
      command(OP_COMMIT_CHECKERS, rng.next32(), 0, 0);
    endtask

    // Shadow bounds from the rule set, then one commit
    task automatic load_bounds();
      for (int d = 0; d < 2; d++) begin
        for (int k = 0; k < NUM_CHECKERS; k++) set_shadow(d, k, rs.bounds[d][k]);
      end
      commit_checkers();
    endtask

    task automatic set_default_action(bit [31:0] action);
      write_reg(REG_DEFAULT_ACTION, action);
      tl.set_default_action(action);
    endtask

    task automatic wait_status(int bit_index, bit value, int unsigned limit = 20000);
      bit [31:0] status;

      for (int unsigned i = 0; i < limit; i++) begin
        read_reg(REG_STATUS, status);
        if (status[bit_index] == value) return;
        repeat (8) @(posedge vif.clk_i);
      end
      error($sformatf("STATUS bit %0d stayed %0d", bit_index, !value));
    endtask

    task automatic wait_init_done();
      wait_status(STATUS_INIT_DONE, 1'b1);
    endtask

    task automatic wait_idle();
      wait_status(STATUS_BUSY, 1'b0);
    endtask
  endclass

  // ==========================================================================
  // macl_env
  // ==========================================================================
  class macl_env;
    virtual macl_tb_if  vif;
    macl_rng            rng;
    macl_timeline       tl;
    macl_ruleset        rs;
    macl_rule_gen       rgen;
    macl_key_gen        kgen;
    macl_rule_compiler  comp;
    macl_scoreboard     sb;
    macl_key_driver     drv;
    macl_result_monitor mon;
    macl_axi_master     axi;

    function new(virtual macl_tb_if vif, bit [63:0] seed, int unsigned rules_per_module);
      this.vif = vif;
      rng = new(seed);
      tl = new(rules_per_module);
      rs = new(rules_per_module);
      rgen = new(rng.fork_child());
      kgen = new(rng.fork_child(), rs, rgen);
      comp = new(rules_per_module);
      sb = new(tl);
      drv = new(vif, kgen, sb, rng.fork_child());
      mon = new(vif, sb, rng.fork_child());
      axi = new(vif, rng.fork_child(), tl, rs);
    endfunction

    task start();
      fork
        drv.run();
        mon.run();
      join_none
    endtask

    function int errors();
      return sb.errors + mon.errors + axi.errors;
    endfunction
  endclass

  // ==========================================================================
  // macl_port_checker
  // ==========================================================================
  // Cycle-exact check of key_ready_o and res_valid_o from the port history
  // alone. With updates_expected clear no forced bubble may appear, so
  // key_ready_o must equal "intake open and a credit free" in every cycle.
  // With it set a drop with a free credit counts as a forced bubble, and two
  // of them must be at least BubbleSpacing edges apart.
  class macl_port_checker;
    virtual macl_tb_if vif;
    bit                enable;
    bit                intake_open             = 1;
    bit                updates_expected;
    int                errors;
    int                max_report              = 10;
    longint            accepted_at        [$];
    longint            last_bubble             = -1000;
    longint            cycles_checked;
    longint            bubbles;
    longint            credit_stops;
    longint            waiting_offers;
    int                max_in_flight;
    // The block stays in reset for two edges after rst_ni rises
    bit                reset_checks;
    int                edges_since_release     = 1000;
    longint            release_checks;

    function new(virtual macl_tb_if vif);
      this.vif = vif;
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= max_report) $display("[%0t] PORT ERROR: %s", $time, msg);
    endfunction

    function void clear();
      accepted_at.delete();
      last_bubble = -1000;
    endfunction

    task run();
      longint edge_now;
      bit     credit_free;
      bit     head_due;
      bit     key_taken;
      bit     result_taken;

      forever begin
        @(posedge vif.clk_i);
        edge_now = longint'(vif.cycle);
        if (vif.rst_ni !== 1'b1) begin
          clear();
          edges_since_release = 0;
          continue;
        end
        if (edges_since_release < 2) begin
          edges_since_release++;
          if (reset_checks) begin
            release_checks++;
            if (vif.key_ready_o !== 1'b0 || vif.res_valid_o !== 1'b0 || vif.irq_o !== 1'b0 ||
                vif.s_axi_awready_o !== 1'b0 || vif.s_axi_wready_o !== 1'b0 ||
                vif.s_axi_bvalid_o !== 1'b0 || vif.s_axi_arready_o !== 1'b0 ||
                vif.s_axi_rvalid_o !== 1'b0) begin
              error($sformatf(
                    "edge %0d, %0d after rst_ni rose: a ready or valid output is high while the block is in reset",
                    edge_now,
                    edges_since_release
                    ));
            end
          end
        end
        key_taken    = vif.key_valid_i === 1'b1 && vif.key_ready_o === 1'b1;
        result_taken = vif.res_valid_o === 1'b1 && vif.res_ready_i === 1'b1;

        if (enable) begin
          cycles_checked++;
          credit_free = accepted_at.size() < RESULT_DEPTH;
          head_due    = accepted_at.size() > 0 && accepted_at[0] + LATENCY <= edge_now;

          // key_ready_o against the credits left after the previous edge
          if (vif.key_ready_o === 1'b1 && !(credit_free && intake_open)) begin
            error($sformatf(
                  "edge %0d: key_ready high with %0d keys in flight, intake %0b",
                  edge_now,
                  accepted_at.size(),
                  intake_open
                  ));
          end else if (vif.key_ready_o !== 1'b1 && credit_free && intake_open) begin
            if (!updates_expected) begin
              error($sformatf(
                    "edge %0d: key_ready low with %0d keys in flight and no update work",
                    edge_now,
                    accepted_at.size()
                    ));
            end else if (edge_now - last_bubble < BUBBLE_SPACING) begin
              error($sformatf(
                    "edge %0d: forced bubble %0d edges after the previous one",
                    edge_now,
                    edge_now - last_bubble
                    ));
            end
            bubbles++;
            last_bubble = edge_now;
          end
          if (!credit_free) credit_stops++;

          // a result is offered exactly when the oldest one is due
          if (vif.res_valid_o === 1'b1 && !head_due) begin
            error($sformatf(
                  "edge %0d: res_valid high with no result due (%0d in flight)",
                  edge_now,
                  accepted_at.size()
                  ));
          end else if (vif.res_valid_o !== 1'b1 && head_due) begin
            error($sformatf(
                  "edge %0d: result of the key accepted on edge %0d not offered",
                  edge_now,
                  accepted_at[0]
                  ));
          end
          if (head_due && accepted_at[0] + LATENCY < edge_now) waiting_offers++;
        end

        if (result_taken && accepted_at.size() > 0) void'(accepted_at.pop_front());
        if (key_taken) accepted_at.push_back(edge_now);
        if (accepted_at.size() > max_in_flight) max_in_flight = accepted_at.size();
      end
    endtask

    function void report(string name);
      $display(
          "[%s] port checks: %0d cycles, %0d with every credit taken, %0d forced bubbles, %0d results offered late by backpressure, up to %0d keys in flight, %0d edges checked just after reset, %0d errors",
          name, cycles_checked, credit_stops, bubbles, waiting_offers, max_in_flight,
          release_checks, errors);
    endfunction
  endclass

endpackage
