// ============================================================================
// macl_key_gen.svh
// Key generator biased to hit the rule set
// ============================================================================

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
