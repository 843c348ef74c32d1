// ============================================================================
// macl_top_shadow_tests.svh
// Shadow bound write, then read and commit
// ============================================================================

  // ==========================================================================
  // Shadow bound write, then its read and Commit checkers at once
  // ==========================================================================
  // The channels are driven here rather than by the AXI master, so that the
  // read and the doorbell are taken on the first edge after the B handshake
  // of the shadow write.
  localparam int unsigned DirectTimeout = 2000;

  function automatic bit [31:0] merge_strobes(bit [31:0] old_value, bit [31:0] data,
                                              bit [3:0] strb);
    bit [31:0] value;

    value = old_value;
    for (int i = 0; i < 4; i++) if (strb[i]) value[8*i+:8] = data[8*i+:8];
    return value;
  endfunction

  // AW and W offered together from the current cycle, BREADY high throughout.
  // A doorbell passes its timeline number in cmd.
  task automatic direct_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, int cmd,
                              output bit [1:0] resp, output longint aw_edge, output longint w_edge,
                              output longint b_edge);
    int unsigned waited;

    tb_if.s_axi_awvalid_i <= 1'b1;
    tb_if.s_axi_awaddr_i  <= addr;
    tb_if.s_axi_awprot_i  <= 3'(rng.next32());
    tb_if.s_axi_wvalid_i  <= 1'b1;
    tb_if.s_axi_wdata_i   <= data;
    tb_if.s_axi_wstrb_i   <= strb;
    tb_if.s_axi_bready_i  <= 1'b1;
    aw_edge = -1;
    w_edge  = -1;
    waited  = 0;
    while (aw_edge < 0 || w_edge < 0) begin
      @(posedge clk_i);
      if (aw_edge < 0 && tb_if.s_axi_awready_o === 1'b1) begin
        aw_edge = longint'(tb_if.cycle);
        tb_if.s_axi_awvalid_i <= 1'b0;
      end
      if (w_edge < 0 && tb_if.s_axi_wready_o === 1'b1) begin
        w_edge = longint'(tb_if.cycle);
        if (cmd > 0) env.tl.set_w(cmd, w_edge);
        tb_if.s_axi_wvalid_i <= 1'b0;
      end
      if (++waited > DirectTimeout) fail($sformatf("AW or W handshake timeout at %h", addr));
    end
    do begin
      @(posedge clk_i);
      if (++waited > DirectTimeout) fail($sformatf("B timeout at %h", addr));
    end while (tb_if.s_axi_bvalid_o !== 1'b1);
    resp   = tb_if.s_axi_bresp_o;
    b_edge = longint'(tb_if.cycle);
    tb_if.s_axi_bready_i <= 1'b0;
  endtask

  task automatic direct_read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                             output longint ar_edge);
    int unsigned waited;

    tb_if.s_axi_arvalid_i <= 1'b1;
    tb_if.s_axi_araddr_i  <= addr;
    tb_if.s_axi_arprot_i  <= 3'(rng.next32());
    tb_if.s_axi_rready_i  <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      if (++waited > DirectTimeout) fail($sformatf("AR handshake timeout at %h", addr));
    end while (tb_if.s_axi_arready_o !== 1'b1);
    ar_edge = longint'(tb_if.cycle);
    tb_if.s_axi_arvalid_i <= 1'b0;
    do begin
      @(posedge clk_i);
      if (++waited > DirectTimeout) fail($sformatf("R timeout at %h", addr));
    end while (tb_if.s_axi_rvalid_o !== 1'b1);
    data = tb_if.s_axi_rdata_o;
    resp = tb_if.s_axi_rresp_o;
    tb_if.s_axi_rready_i <= 1'b0;
  endtask

  task automatic test_shadow_after_b();
    logic           [ADDR_W-1:0] dst_of      [int];
    macl_rule_t                  r;
    macl_key_item_t              item;
    macl_key_t                   key;
    macl_bounds_t                active;
    macl_bounds_t                shadow;
    macl_mode_e                  mode;
    chandle                      pre;
    chandle                      post;
    logic           [ TAG_W-1:0] first_tag;
    bit             [      31:0] data;
    bit             [      31:0] expected;
    bit             [      31:0] value;
    bit             [      31:0] word;
    bit             [       3:0] strb;
    bit             [      11:0] addr;
    bit             [       1:0] resp;
    bit             [       1:0] commit_resp;
    longint                      aw_edge;
    longint                      w_edge;
    longint                      b_edge;
    longint                      ar_edge;
    longint                      commit_aw;
    longint                      commit_w;
    longint                      commit_b;
    macl_key_item_t              pushed      [$];
    int                          ports       [$];
    int                          index;
    int                          lower;
    int                          dir;
    int                          number;
    int                          kind;
    int                          cmd;
    int                          code;
    int                          reads;
    int                          commits;
    int                          after_b;
    int                          sensitive;

    // one rule per checker and direction in each bank, a catch-all below them
    env.axi.set_bank_mode(1, MODE_IPV6);
    env.rgen.gen_bounds(env.rs);
    env.axi.load_bounds();
    for (int b = 0; b < NUM_BANKS; b++) begin
      mode = (b == 0) ? MODE_IPV4 : MODE_IPV6;
      for (int d = 0; d < 2; d++) begin
        for (int c = 0; c < NUM_CHECKERS; c++) begin
          index = b * BankRules + d * NUM_CHECKERS + c;
          dst_of[index] = rng.bits128();
          r = host_rule(dst_of[index], mode);
          if (d == 0) begin
            r.sport_use_checker = 1;
            r.sport_checker     = 4'(c);
          end else begin
            r.dport_use_checker = 1;
            r.dport_checker     = 4'(c);
          end
          env.rs.add(index, r);
        end
      end
      env.rs.add(b * BankRules + RulesPerModule - 1, env.rgen.match_all());
    end
    frontdoor_load(0, NumRules - 1);
    env.axi.wait_idle();

    env.drv.valid_percent = 100;
    env.mon.ready_percent = 100;
    env.drv.keys_left     = -1;
    env.drv.enable        = 1;
    env.kgen.v6_percent   = 40;
    reads                 = 0;
    commits               = 0;
    after_b               = 0;
    sensitive             = 0;
    repeat (40) @(posedge clk_i);

    for (int n = 0; n < 48; n++) begin
      kind = n % 3;
      dir = rng.below(2);
      number = rng.below(NUM_CHECKERS);
      addr = (dir == 0 ? REG_SRC_SHADOW : REG_DST_SHADOW) + 12'(4 * number);
      lower = rng.below(65536);
      data = {16'(lower + rng.below(65536 - lower)), 16'(lower)};
      strb = rng.chance(50) ? 4'hF : (4'(rng.next32()) | 4'(1 << rng.below(4)));
      expected = merge_strobes(macl_model_shadow_bounds(env.tl.last(), dir, number), data, strb);
      active = macl_bounds_t'(macl_model_active_bounds(env.tl.last(), dir, number));
      shadow = macl_bounds_t'(expected);

      // keys at and next to both bounds of the old and the new range, to the
      // rule of each bank that names the checker
      ports = '{
          active.lower,
          active.upper,
          shadow.lower,
          shadow.upper,
          (active.lower + 65535) % 65536,
          (active.upper + 1) % 65536,
          (shadow.lower + 65535) % 65536,
          (shadow.upper + 1) % 65536
      };
      first_tag = env.drv.next_tag;
      pushed.delete();
      for (int m = 0; m < 3; m++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          index = b * BankRules + dir * NUM_CHECKERS + number;
          foreach (ports[j]) begin
            item = key_to(dst_of[index], env.rs.type_of(index));
            key  = item.data;
            if (dir == 0) key.sport = 16'(ports[j]);
            else key.dport = 16'(ports[j]);
            item.data = key;
            env.drv.push(item);
            pushed.push_back(item);
          end
        end
      end

      // shadow write, then the read and the doorbell offered at once
      direct_write(addr, data, strb, 0, resp, aw_edge, w_edge, b_edge);
      check(resp == RESP_OKAY, $sformatf("round %0d: shadow write of %h refused", n, addr));
      env.tl.set_shadow(dir, number, expected);
      pre = macl_model_copy(env.tl.last());
      fork
        if (kind != 1) begin
          direct_read(addr, value, resp, ar_edge);
          check(ar_edge == b_edge + 1, $sformatf(
                "round %0d: AR taken at edge %0d, B at %0d", n, ar_edge, b_edge));
          check(resp == RESP_OKAY && value === expected, $sformatf(
                "round %0d: %h read %h on the edge after B, the model gives %h",
                n,
                addr,
                value,
                expected
                ));
          reads++;
        end
        if (kind != 0) begin
          word = doorbell_word(OP_COMMIT_CHECKERS, rng.below(4096), 0, 0);
          cmd  = env.tl.push(word, code);
          direct_write(REG_DOORBELL, word, 4'(rng.next32()), cmd, commit_resp, commit_aw, commit_w,
                       commit_b);
          env.tl.set_b(cmd, commit_b, commit_resp != RESP_OKAY);
        end
      join

      if (kind != 0) begin
        check(commit_aw == b_edge + 1 && commit_w == b_edge + 1, $sformatf(
              "round %0d: doorbell AW at edge %0d and W at %0d, B of the shadow write at %0d",
              n,
              commit_aw,
              commit_w,
              b_edge
              ));
        check(commit_resp == RESP_OKAY && code == 0, $sformatf(
              "round %0d: Commit checkers answered %0d, model code %0d", n, commit_resp, code));
        post = macl_model_copy(env.tl.last());
        for (int d = 0; d < 2; d++) begin
          for (int k = 0; k < NUM_CHECKERS; k++) begin
            env.rs.bounds[d][k] = macl_bounds_t'(macl_model_active_bounds(post, d, k));
          end
        end
        env.axi.read_reg((dir == 0 ? REG_SRC_ACTIVE : REG_DST_ACTIVE) + 12'(4 * number), value);
        check(value == macl_model_active_bounds(post, dir, number), $sformatf(
              "round %0d: active bound reads %h after the commit, the model gives %h",
              n,
              value,
              macl_model_active_bounds(
                  post, dir, number
              )
              ));
        commits++;
      end

      // keys of the batch accepted from the commit's B on take the new bound
      while (env.drv.queue.size() > 0) @(posedge clk_i);
      repeat (40 + rng.below(20)) @(posedge clk_i);
      if (kind != 0) begin
        foreach (pushed[j]) begin
          int          tag;
          int          hit_pre;
          int          hit_post;
          int          index_pre;
          int          index_post;
          int unsigned action_pre;
          int unsigned action_post;
          macl_seen_t  got;

          tag = int'(TAG_W'(first_tag + j));
          check(accept_edge_by_tag.exists(tag) && seen_by_tag.exists(tag), $sformatf(
                "round %0d: key with tag %0d has no result", n, tag));
          if (accept_edge_by_tag[tag] < commit_b) continue;
          got = seen_by_tag[tag];
          hit_pre =
              macl_model_lookup(pre, pushed[j].data, int'(pushed[j].ktype), index_pre, action_pre);
          hit_post = macl_model_lookup(post, pushed[j].data, int'(pushed[j].ktype), index_post,
                                       action_post);
          check(
              got.hit === 1'(hit_post) && got.index === RULE_IDX_W'(index_post) &&
                got.action === action_post,
              $sformatf(
              "round %0d: key %0d accepted at edge %0d after the commit B at %0d got hit %0d index %0d, the model gives hit %0d index %0d",
              n,
              tag,
              accept_edge_by_tag[tag],
              commit_b,
              got.hit,
              got.index,
              hit_post,
              index_post
              ));
          after_b++;
          if (hit_pre != hit_post || index_pre != index_post) sensitive++;
        end
        macl_model_free(post);
      end
      macl_model_free(pre);
    end
    stop_keys();
    drain();
    $display(
        "[%s] MEASURED %0d reads and %0d Commit checkers on the edge after a shadow B, %0d keys checked after the commit B, %0d of them changed by it",
        test_name, reads, commits, after_b, sensitive);
    check(after_b >= 20 * commits, "too few keys accepted after a commit");
    check(sensitive >= 40, "too few keys depend on the committed bound");
  endtask
