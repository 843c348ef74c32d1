// ============================================================================
// macl_timeline.svh
// Model states after every committed command prefix
// ============================================================================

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
