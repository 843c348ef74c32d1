// ============================================================================
// macl_rule_gen.svh
// Rule and range checker generators
// ============================================================================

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
