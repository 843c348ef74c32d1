// ============================================================================
// macl_rule_compiler.svh
// Independent stride compiler and backdoor table image
// ============================================================================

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
