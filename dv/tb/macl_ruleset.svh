// ============================================================================
// macl_ruleset.svh
// Intended rule set, bank modes and checker bounds
// ============================================================================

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
