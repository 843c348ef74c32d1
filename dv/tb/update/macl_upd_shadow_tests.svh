// ============================================================================
// macl_upd_shadow_tests.svh
// Shadow bound read and commit right after the write
// ============================================================================

  // ==========================================================================
  // Read and Commit checkers on the edge after a shadow write's B
  // ==========================================================================
  // Each round writes one shadow bound with random strobes, then offers a read
  // of that register, a Commit checkers doorbell, or both, in the first cycle
  // after the B handshake. Keys aimed at both bounds of the checker, old and
  // new, run throughout.
  localparam int ShadowRounds = 48;
  localparam int ShadowCheckers = 4;
  localparam int ShadowKeyEdges = 32;

  // Rules that name the checker of the given direction and number
  function automatic bit names_checker(macl_rule_t r, int dir, int number);
    if (dir == 0) return r.sport_use_checker && r.sport_checker == 4'(number);
    return r.dport_use_checker && r.dport_checker == 4'(number);
  endfunction

  // Keys of the rules that name the checker, at and next to both bounds of
  // both sets
  task automatic shadow_race_keys(int rules[$], int dir, int number, macl_bounds_t active,
                                  macl_bounds_t shadow);
    macl_key_item_t item;
    macl_key_t      key;
    int             ports[$];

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
    race_keys.delete();
    foreach (rules[i]) begin
      if (!names_checker(env.rs.rule[rules[i]], dir, number)) continue;
      foreach (ports[j]) begin
        item = env.kgen.from_rule(rules[i], 0);
        key  = item.data;
        if (dir == 0) key.sport = 16'(ports[j]);
        else key.dport = 16'(ports[j]);
        item.data = key;
        race_keys.push_back(item);
      end
    end
  endtask

  task automatic test_shadow_after_b();
    macl_upd_db_t           db;
    macl_rule_t             r;
    raw_write_t             wr;
    raw_write_t             commit;
    raw_read_t              rd;
    window_outcome_t        outcome;
    chandle                 pre;
    chandle                 post;
    bit              [31:0] data;
    bit              [31:0] word;
    bit              [31:0] expected;
    bit              [31:0] value;
    bit              [ 3:0] strb;
    bit              [11:0] addr;
    int                     rules     [$];
    int                     lower;
    int                     dir;
    int                     number;
    int                     kind;
    int                     cmd;
    int                     code;
    int                     reads;
    int                     commits;
    int                     after_b;
    int                     sensitive;

    regs.set_bank_mode(1, MODE_IPV6, db);
    check(db.resp == RESP_OKAY, "Set bank mode refused");
    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);

    // two rules, one per bank, for each of the first checkers of each direction
    for (int i = 0; i < 4 * ShadowCheckers; i++) begin
      int index;

      do index = random_index(i % NUM_BANKS, 1); while (env.rs.rule.exists(index));
      r = env.rgen.gen_rule(env.rs.type_of(index));
      r.sport_use_checker = 0;
      r.dport_use_checker = 0;
      if ((i / 2) % 2 == 0) begin
        r.sport_use_checker = 1;
        r.sport_checker     = 4'(i / 4);
      end else begin
        r.dport_use_checker = 1;
        r.dport_checker     = 4'(i / 4);
      end
      regs.write_rule(index, r, db);
      check(db.resp == RESP_OKAY, $sformatf("Write rule of %0d refused with code %0d", index,
                                            db.code));
      rules.push_back(index);
    end
    regs.wait_idle();

    traffic(100, 30);
    focus_percent = 0;
    window_watch  = 1;
    reads         = 0;
    commits       = 0;
    after_b       = 0;
    sensitive     = 0;
    cycles(40);

    for (int n = 0; n < ShadowRounds; n++) begin
      kind   = n % 3;
      dir    = rng.below(2);
      number = rng.below(ShadowCheckers);
      addr   = reg_addr(dir == 0 ? "SRC_SHADOW" : "DST_SHADOW", number);
      lower  = rng.below(65536);
      data   = macl_regs_bounds(lower, lower + rng.below(65536 - lower));
      strb   = rng.chance(50) ? 4'hF : (4'(rng.next32()) | 4'(1 << rng.below(4)));
      expected = strobe_merge(macl_model_shadow_bounds(env.tl.last(), dir, number), data, strb);
      shadow_race_keys(rules, dir, number,
                       macl_bounds_t'(macl_model_active_bounds(env.tl.last(), dir, number)),
                       macl_bounds_t'(expected));
      window_done.delete();

      // shadow write, then the read and the doorbell offered at once
      raw_write(addr, data, strb, rng.below(3), rng.below(3), rng.chance(50) ? 0 : rng.below(4), wr);
      check(wr.resp == RESP_OKAY, $sformatf("shadow write of %h refused", addr));
      env.tl.set_shadow(dir, number, expected);
      regs.shadow[dir][number] = macl_bounds_t'(expected);
      pre = macl_model_copy(env.tl.last());
      fork
        if (kind != 1) raw_read(addr, 0, rng.below(3), rd);
        if (kind != 0) begin
          word = macl_regs_doorbell(OP_COMMIT_CHECKERS, rng.below(4096), rng.below(2),
                                    rng.below(2));
          cmd = env.tl.push(word, code);
          raw_write_request(reg_addr("DOORBELL"), word, 4'(rng.next32()), 0, 0, commit);
          env.tl.set_w(cmd, commit.w_edge);
          raw_write_response(rng.below(3), commit);
          env.tl.set_b(cmd, commit.b_edge, commit.resp != RESP_OKAY);
        end
      join

      if (kind != 1) begin
        check(rd.ar_edge == wr.b_edge + 1, $sformatf(
              "round %0d: AR taken at edge %0d, B at %0d", n, rd.ar_edge, wr.b_edge));
        check(rd.resp == RESP_OKAY && rd.data === expected, $sformatf(
              "round %0d: %h read %h (resp %0d) on the edge after B, the model gives %h",
              n,
              addr,
              rd.data,
              rd.resp,
              expected
              ));
        reads++;
      end

      if (kind != 0) begin
        check(commit.aw_edge == wr.b_edge + 1 && commit.w_edge == wr.b_edge + 1, $sformatf(
              "round %0d: doorbell AW at edge %0d and W at %0d, B of the shadow write at %0d",
              n,
              commit.aw_edge,
              commit.w_edge,
              wr.b_edge
              ));
        check(commit.resp == RESP_OKAY && code == 0, $sformatf(
              "round %0d: Commit checkers answered %0d, model code %0d", n, commit.resp, code));
        regs.note_command(OP_COMMIT_CHECKERS, 0, 0, 0, '0);
        post = macl_model_copy(env.tl.last());
        regs.read_reg(reg_addr(dir == 0 ? "SRC_ACTIVE" : "DST_ACTIVE", number), value);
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
      cycles(60 + rng.below(20));

      // keys accepted from the commit's B on take the new bound
      if (kind != 0) begin
        foreach (window_done[i]) begin
          if (window_done[i].at_edge < commit.b_edge ||
              window_done[i].at_edge >= commit.b_edge + ShadowKeyEdges) begin
            continue;
          end
          outcome = window_lookup(post, window_done[i].item);
          check(window_gives(outcome, window_done[i].got), $sformatf(
                "round %0d: key accepted at edge %0d after the commit B at %0d got hit %0d index %0d, the model gives hit %0d index %0d",
                n,
                window_done[i].at_edge,
                commit.b_edge,
                window_done[i].got.hit,
                window_done[i].got.index,
                outcome.hit,
                outcome.index
                ));
          after_b++;
          if (window_lookup(pre, window_done[i].item) != outcome) sensitive++;
        end
        macl_model_free(post);
      end
      macl_model_free(pre);
    end
    race_keys.delete();
    window_watch = 0;
    window_done.delete();

    $display(
        "[%s] MEASURED %0d reads and %0d Commit checkers on the edge after a shadow B, %0d keys checked after the commit B, %0d of them changed by it",
        test_name, reads, commits, after_b, sensitive);
    check(after_b >= 20 * commits, "too few keys accepted right after a commit");
    check(sensitive >= 40, "too few keys depend on the committed bound");
  endtask
