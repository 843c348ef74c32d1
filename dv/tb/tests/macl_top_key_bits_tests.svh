// ============================================================================
// macl_top_key_bits_tests.svh
// Tests of every key field bit and unused bits
// ============================================================================

  // ==========================================================================
  // Every key bit of every field, by value and by wildcard
  // ==========================================================================
  // Rule j matches the base key exactly except at key bit j, where it wants
  // the other value (variant 0) or takes either value (variant 1). The key
  // with bit j flipped must then hit rule j and no other.
  task automatic test_field_bits();
    logic           [KEY_W-1:0] base_key;
    logic           [KEY_W-1:0] flipped;
    logic           [KEY_W-1:0] r_value;
    logic           [KEY_W-1:0] r_mask;
    macl_key_t                  bk;
    macl_rule_t                 r;
    macl_key_item_t             item;
    macl_mode_e                 mode;
    int                         key_bits     [$];
    int                         bank;
    int                         width;
    int                         rows;
    int                         first;
    int                         count;
    int                         catch_all;
    int                         checked_bits;

    env.axi.set_bank_mode(1, MODE_IPV6);
    env.axi.wait_idle();
    ports.enable = 1;
    checked_bits = 0;

    for (int b = 0; b < NUM_BANKS; b++) begin
      bank = b;
      mode = (b == 0) ? MODE_IPV4 : MODE_IPV6;
      width = (mode == MODE_IPV6) ? ADDR_W : V4_ADDR_W;
      rows = (mode == MODE_IPV6) ? RulesPerModule : BankRules;
      catch_all = bank * BankRules + rows - 1;

      key_bits.delete();
      for (int i = 0; i < width; i++) key_bits.push_back(i);
      for (int i = 0; i < width; i++) key_bits.push_back(ADDR_W + i);
      for (int i = 2 * ADDR_W; i < 2 * ADDR_W + 2 * PORT_W + PROTO_W; i++) key_bits.push_back(i);

      for (int variant = 0; variant < 2; variant++) begin
        for (first = 0; first < key_bits.size(); first += rows - 1) begin
          count = key_bits.size() - first;
          if (count > rows - 1) count = rows - 1;
          base_key = {rng.bits128(), rng.bits128(), rng.next64()};
          bk       = base_key;

          for (int i = bank * BankRules; i < (bank + 1) * BankRules; i++) env.rs.remove(i);
          for (int j = 0; j < count; j++) begin
            r_value = base_key;
            r_mask  = '1;
            if (variant == 0) r_value[key_bits[first+j]] = ~r_value[key_bits[first+j]];
            else r_mask[key_bits[first+j]] = 1'b0;
            r             = '0;
            r.src_value   = r_value[ADDR_W-1:0];
            r.src_mask    = r_mask[ADDR_W-1:0];
            r.dst_value   = r_value[2*ADDR_W-1:ADDR_W];
            r.dst_mask    = r_mask[2*ADDR_W-1:ADDR_W];
            r.sport_value = r_value[2*ADDR_W+:PORT_W];
            r.sport_mask  = r_mask[2*ADDR_W+:PORT_W];
            r.dport_value = r_value[2*ADDR_W+PORT_W+:PORT_W];
            r.dport_mask  = r_mask[2*ADDR_W+PORT_W+:PORT_W];
            r.proto_value = r_value[2*ADDR_W+2*PORT_W+:PROTO_W];
            r.proto_mask  = r_mask[2*ADDR_W+2*PORT_W+:PROTO_W];
            if (mode == MODE_IPV4) begin
              r.src_value[ADDR_W-1:V4_ADDR_W] = rng.bits128();
              r.src_mask[ADDR_W-1:V4_ADDR_W]  = rng.bits128();
              r.dst_value[ADDR_W-1:V4_ADDR_W] = rng.bits128();
              r.dst_mask[ADDR_W-1:V4_ADDR_W]  = rng.bits128();
            end
            r.action = rng.next32();
            env.rs.add(bank * BankRules + j, r);
          end
          env.rs.add(catch_all, env.rgen.match_all());
          preload(2'b01 << bank);

          for (int n = 0; n < 2; n++) begin
            for (int j = 0; j < count; j++) begin
              flipped = base_key;
              flipped[key_bits[first+j]] = ~flipped[key_bits[first+j]];
              // IPv4 keys carry junk in the unused address bits and key bits
              if (mode == MODE_IPV4) begin
                flipped[ADDR_W-1:V4_ADDR_W] = rng.bits128();
                flipped[2*ADDR_W-1:ADDR_W+V4_ADDR_W] = rng.bits128();
              end
              flipped[KEY_W-1:2*ADDR_W+2*PORT_W+PROTO_W] = 24'(rng.next32());
              item = env.kgen.random_key(mode);
              item.data = flipped;
              env.drv.push(directed(item, 1, bank * BankRules + j));
              checked_bits++;
            end
            item = env.kgen.random_key(mode);
            item.data = base_key;
            env.drv.push(directed(item, 1, (variant == 0) ? catch_all : bank * BankRules));
          end
          env.drv.valid_percent = 90;
          env.mon.ready_percent = 80;
          drain();
        end
      end
    end
    $display("[%s] %0d keys with one key bit flipped", test_name, checked_bits);
  endtask

  // ==========================================================================
  // Unused key bits
  // ==========================================================================
  // Every hit key is sent twice, the second time with bits 319:296 and, for
  // IPv4, the upper 96 address bits redrawn. Both must give one result.
  task automatic test_ignored_bits();
    macl_key_item_t             item;
    macl_key_t                  key;
    logic           [TAG_W-1:0] first_tag;
    int                         pairs;
    int                         differ;
    macl_seen_t                 a;
    macl_seen_t                 b;

    env.axi.set_bank_mode(1, MODE_IPV6);
    env.axi.wait_idle();
    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    env.rgen.fill(env.rs, 0, NumRules);
    preload(2'b11);
    ports.enable = 1;

    drain();
    first_tag = env.drv.next_tag;
    pairs = 400;
    for (int i = 0; i < pairs; i++) begin
      item = env.kgen.from_rule(env.rs.by_type[i%2][rng.below(env.rs.by_type[i%2].size())],
                                rng.chance(20));
      env.drv.push(item);
      key = item.data;
      key.unused = 24'(rng.next32());
      if (item.ktype == MODE_IPV4) begin
        key.src[ADDR_W-1:V4_ADDR_W] = rng.bits128();
        key.dst[ADDR_W-1:V4_ADDR_W] = rng.bits128();
      end
      item.data = key;
      env.drv.push(item);
    end
    env.drv.valid_percent = 95;
    env.mon.ready_percent = 85;
    drain();
    @(posedge clk_i);

    differ = 0;
    for (int i = 0; i < pairs; i++) begin
      int tag_a = int'(TAG_W'(first_tag + 2 * i));
      int tag_b = int'(TAG_W'(first_tag + 2 * i + 1));

      check(seen_by_tag.exists(tag_a) && seen_by_tag.exists(tag_b), $sformatf(
            "pair %0d: result of tag %0d or %0d missing", i, tag_a, tag_b));
      a = seen_by_tag[tag_a];
      b = seen_by_tag[tag_b];
      if (a !== b) begin
        differ++;
        $display("[%s] pair %0d: hit %0d index %0d action %h, then hit %0d index %0d action %h",
                 test_name, i, a.hit, a.index, a.action, b.hit, b.index, b.action);
      end
    end
    $display("[%s] %0d key pairs that differ only in ignored bits, %0d gave different results",
             test_name, pairs, differ);
    check(differ == 0, "a result depends on ignored key bits");
  endtask
