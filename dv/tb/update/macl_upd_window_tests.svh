// ============================================================================
// macl_upd_window_tests.svh
// Keys accepted at the edges of a doorbell window
// ============================================================================

  // --------------------------------------------------------------------------
  // Keys and their results at the ports
  // --------------------------------------------------------------------------
  typedef struct {
    longint         at_edge;
    longint         result_edge;
    macl_key_item_t item;
    macl_result_t   got;
  } window_key_t;

  typedef struct packed {
    bit          hit;
    int          index;
    int unsigned action;
  } window_outcome_t;

  localparam int WindowRounds = 64;
  localparam int WindowPlaces = 5;

  window_key_t window_flight       [$];
  window_key_t window_done         [$];
  bit          window_watch = 1'b0;
  longint      window_results = 0;
  longint      window_b_held = 0;

  // Results leave in acceptance order, so each one closes the oldest key
  always @(posedge clk_i) begin
    if (tb_if.rst_ni !== 1'b1) begin
      window_flight.delete();
    end else begin
      if (tb_if.res_valid_o === 1'b1 && tb_if.res_ready_i === 1'b1 && window_flight.size() > 0) begin
        window_key_t done;

        done             = window_flight.pop_front();
        done.result_edge = longint'(tb_if.cycle);
        done.got.tag     = tb_if.res_tag_o;
        done.got.ktype   = macl_mode_e'(tb_if.res_type_o);
        done.got.inner   = tb_if.res_inner_o;
        done.got.hit     = tb_if.res_hit_o;
        done.got.index   = tb_if.res_index_o;
        done.got.action  = tb_if.res_action_o;
        window_results++;
        if (window_watch) window_done.push_back(done);
      end
      if (tb_if.key_valid_i === 1'b1 && tb_if.key_ready_o === 1'b1) begin
        window_key_t taken;

        taken.at_edge    = longint'(tb_if.cycle);
        taken.item.data  = tb_if.key_data_i;
        taken.item.ktype = macl_mode_e'(tb_if.key_type_i);
        taken.item.inner = tb_if.key_inner_i;
        taken.item.tag   = tb_if.key_tag_i;
        window_flight.push_back(taken);
      end
      if (tb_if.s_axi_bvalid_o === 1'b1 && tb_if.s_axi_bready_i !== 1'b1) window_b_held++;
    end
  end

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic window_outcome_t window_lookup(chandle state, macl_key_item_t item);
    window_outcome_t outcome;
    int              index;
    int unsigned     action;

    outcome.hit    = macl_model_lookup(state, item.data, int'(item.ktype), index, action) != 0;
    outcome.index  = index;
    outcome.action = action;
    return outcome;
  endfunction

  function automatic bit window_gives(window_outcome_t outcome, macl_result_t got);
    return got.hit === outcome.hit && got.index === RULE_IDX_W'(outcome.index) &&
        got.action === outcome.action;
  endfunction

  function automatic int window_existing();
    int index;

    for (int tries = 0; tries < 400; tries++) begin
      index = random_usable();
      if (env.rs.rule.exists(index)) return index;
    end
    return -1;
  endfunction

  function automatic string window_place_name(int place);
    case (place)
      0:       return "w-2";
      1:       return "w-1";
      2:       return "w";
      3:       return "b-1";
      default: return "b";
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Commands raced by the keys
  // --------------------------------------------------------------------------
  typedef struct {
    int           op;
    int           index;
    int           bank;
    int           mode;
    macl_rule_t   rule;
    int           moves;
    int           move_dir[3];
    int           move_number[3];
    macl_bounds_t move_bounds[3];
  } window_cmd_t;

  // Command of the kind given, with keys aimed at what it changes
  function automatic window_cmd_t window_draw(int op, int bank, int mode,
                                              output macl_key_item_t candidates[$]);
    window_cmd_t  cmd;
    macl_rule_t   user;
    macl_bounds_t bounds;
    int           users  [$];
    int           index;
    int           dir;
    int           number;

    cmd.op    = op;
    cmd.bank  = bank;
    cmd.mode  = mode;
    cmd.rule  = '0;
    cmd.moves = 0;
    cmd.index = window_existing();
    if (cmd.index < 0 && op inside {OP_DELETE_RULE, OP_WRITE_ACTION}) cmd.op = OP_WRITE_RULE;
    candidates.delete();

    case (cmd.op)
      OP_WRITE_RULE: begin
        cmd.index = random_usable();
        cmd.rule = rng.chance(20) ? env.rgen.match_all() :
            env.rgen.gen_rule(env.rs.type_of(cmd.index));
        for (int i = 0; i < 16; i++) begin
          candidates.push_back(focus.key_for(cmd.rule, env.rs.type_of(cmd.index), rng.chance(30)));
          if (env.rs.rule.exists(cmd.index)) begin
            candidates.push_back(
                focus.key_for(env.rs.rule[cmd.index], env.rs.type_of(cmd.index), rng.chance(30)));
          end
        end
      end
      OP_DELETE_RULE, OP_WRITE_ACTION: begin
        cmd.rule.action = rng.next32();
        for (int i = 0; i < 24; i++) begin
          candidates.push_back(focus.key_for(
                               env.rs.rule[cmd.index], env.rs.type_of(cmd.index), rng.chance(30)));
        end
      end
      OP_COMMIT_CHECKERS: begin
        // bounds moved under rules that name a checker
        for (int tries = 0; tries < 200 && users.size() < 1 + int'(rng.below(3)); tries++) begin
          index = window_existing();
          if (index < 0) break;
          if (env.rs.rule[index].sport_use_checker || env.rs.rule[index].dport_use_checker) begin
            users.push_back(index);
          end
        end
        if (users.size() == 0) users.push_back(-1);
        foreach (users[i]) begin
          if (users[i] < 0) begin
            dir    = rng.below(2);
            number = rng.below(NUM_CHECKERS);
          end else begin
            user   = env.rs.rule[users[i]];
            dir    = user.sport_use_checker ? 0 : 1;
            number = (dir == 0) ? user.sport_checker : user.dport_checker;
            for (int k = 0; k < 12; k++) begin
              candidates.push_back(focus.key_for(user, env.rs.type_of(users[i]), rng.chance(50)));
            end
          end
          bounds                     = env.rs.bounds[dir][number];
          bounds.lower               = bounds.lower + 16'(rng.below(9)) - 16'd4;
          bounds.upper               = bounds.upper + 16'(rng.below(9)) - 16'd4;
          cmd.move_dir[cmd.moves]    = dir;
          cmd.move_number[cmd.moves] = number;
          cmd.move_bounds[cmd.moves] = bounds;
          cmd.moves++;
        end
      end
      default: begin
        for (int i = 0; i < 48; i++) begin
          index = random_index(bank);
          if (env.rs.rule.exists(index)) begin
            candidates.push_back(focus.key_for(
                                 env.rs.rule[index], env.rs.type_of(index), rng.chance(20)));
          end
        end
      end
    endcase
    if (cmd.op inside {OP_COMMIT_CHECKERS, OP_SET_BANK_MODE}) cmd.index = rng.below(4096);
    for (int i = 0; i < 8; i++) candidates.push_back(env.kgen.next());
    return cmd;
  endfunction

  function automatic bit [31:0] window_word(window_cmd_t cmd);
    return macl_regs_doorbell(cmd.op, cmd.index, cmd.bank, cmd.mode);
  endfunction

  // Staging words, shadow bounds and doorbell of a command, on a model state
  function automatic int window_apply(chandle state, window_cmd_t cmd);
    macl_upd_words_t words;

    if (cmd.op == OP_WRITE_RULE) begin
      rule_words(cmd.rule, words);
      for (int k = 0; k < STAGING_WORDS; k++) macl_model_set_staging(state, k, words[k]);
    end
    if (cmd.op == OP_WRITE_ACTION) macl_model_set_staging(state, STG_ACTION, cmd.rule.action);
    for (int m = 0; m < cmd.moves; m++) begin
      macl_model_set_shadow(state, cmd.move_dir[m], cmd.move_number[m], cmd.move_bounds[m]);
    end
    return macl_model_doorbell(state, window_word(cmd));
  endfunction

  // Keys whose outcome differs between the two states
  function automatic void window_split(chandle pre, chandle post, macl_key_item_t candidates[$],
                                       output macl_key_item_t keys[$]);
    keys.delete();
    foreach (candidates[i]) begin
      if (window_lookup(pre, candidates[i]) != window_lookup(post, candidates[i])) begin
        keys.push_back(candidates[i]);
      end
    end
  endfunction

  task automatic window_stage(window_cmd_t cmd);
    case (cmd.op)
      OP_WRITE_RULE:   regs.stage_rule(cmd.rule);
      OP_WRITE_ACTION: regs.stage_word(STG_ACTION, cmd.rule.action);
      default:         ;
    endcase
    for (int m = 0; m < cmd.moves; m++) begin
      regs.set_shadow(cmd.move_dir[m], cmd.move_number[m], cmd.move_bounds[m]);
    end
  endtask

  // --------------------------------------------------------------------------
  // Keys accepted on edges w-2, w-1, w, b-1 and b of rule commands
  // --------------------------------------------------------------------------
  task automatic test_window_edges();
    macl_upd_db_t    db;
    window_cmd_t     cmd;
    window_cmd_t     trial;
    macl_key_item_t  candidates    [           $];
    macl_key_item_t  trial_keys    [           $];
    macl_key_item_t  split         [           $];
    window_outcome_t old_outcome;
    window_outcome_t new_outcome;
    chandle          pre;
    chandle          post;
    int              op;
    int              pick;
    int              bank;
    int              mode;
    int              code;
    int              best;
    int              attempts;
    int              kinds         [           6];
    int              quiet_rounds;
    int              held_rounds;
    int              long_rounds;
    longint          last_b;
    longint          start_edge;
    longint          sb_checked;
    longint          seen          [WindowPlaces];
    longint          sensitive     [WindowPlaces];
    longint          saw_command   [WindowPlaces];
    longint          held          [WindowPlaces];
    longint          early_results;
    int unsigned     b_delays      [           4];

    b_delays = '{1, 3, 10, 40};
    setup_full(macl_mode_e'(rng.below(2)), macl_mode_e'(rng.below(2)), 70);
    focus_percent = 0;
    usb.clear_stats();
    sb_checked     = longint'(env.sb.checked);
    window_results = 0;
    foreach (kinds[k]) kinds[k] = 0;
    foreach (seen[p]) begin
      seen[p]        = 0;
      sensitive[p]   = 0;
      saw_command[p] = 0;
      held[p]        = 0;
    end
    early_results = 0;
    quiet_rounds  = 0;
    held_rounds   = 0;
    long_rounds   = 0;
    last_b        = 0;
    traffic(100, 50);
    cycles(100);

    for (int round = 0; round < WindowRounds; round++) begin
      // Command kind
      bank = rng.below(NUM_BANKS);
      mode = rng.below(2);
      pick = rng.below(10);
      case (pick)
        0, 1, 2: op = OP_WRITE_RULE;
        3, 4:    op = OP_DELETE_RULE;
        5, 6:    op = OP_WRITE_ACTION;
        default: op = OP_COMMIT_CHECKERS;
      endcase
      if (round == WindowRounds / 2) begin
        op   = OP_SET_BANK_MODE;
        mode = !env.rs.mode[bank];
      end

      // The draw with the most keys that depend on it
      best = -1;
      for (int draw = 0; draw < 12 && best < 8; draw++) begin
        trial = window_draw(op, bank, mode, trial_keys);
        pre   = macl_model_copy(regs.tl.last());
        post  = macl_model_copy(pre);
        code  = window_apply(post, trial);
        window_split(pre, post, trial_keys, split);
        macl_model_free(pre);
        macl_model_free(post);
        if (code == 0 && int'(split.size()) > best) begin
          best       = split.size();
          cmd        = trial;
          candidates = trial_keys;
        end
      end
      check(best >= 0, $sformatf("round %0d: the model refuses every command drawn", round));
      window_stage(cmd);

      // States before and after the doorbell, and the keys that race it
      pre  = macl_model_copy(regs.tl.last());
      post = macl_model_copy(pre);
      code = macl_model_doorbell(post, window_word(cmd));
      check(
          code == 0, $sformatf(
          "round %0d: model refuses op %0d index %0d with code %0d", round, cmd.op, cmd.index, code
          ));
      window_split(pre, post, candidates, split);
      race_keys = split;
      if (race_keys.size() == 0) quiet_rounds++;

      // The driver queues two keys ahead, so the race keys need a few
      // cycles to reach the port before the doorbell starts.
      env.mon.ready_percent = rng.chance(30) ? 60 : 100;
      regs.b_delay_max = b_delays[rng.below(4)];
      cycles(6);
      window_done.delete();
      window_watch = 1'b1;
      for (attempts = 0; attempts < 400; attempts++) begin
        window_b_held = 0;
        regs.doorbell(cmd.op, cmd.index, cmd.bank, cmd.mode, db, macl_upd_order_e'(rng.below(4)));
        if (db.resp == RESP_OKAY) break;
        check(db.code == int'(ERR_QUEUE_FULL), $sformatf(
              "round %0d: doorbell op %0d index %0d refused with code %0d",
              round,
              cmd.op,
              cmd.index,
              db.code
              ));
        cycles(8 + rng.below(16));
      end
      check(db.resp == RESP_OKAY, $sformatf("round %0d: queue stayed full", round));
      check(db.w_edge - 4 > last_b, $sformatf(
            "round %0d: W on edge %0d too close to the last B", round, db.w_edge));
      regs.note_command(cmd.op, cmd.index, cmd.bank, cmd.mode, cmd.rule);
      kinds[cmd.op]++;
      if (window_b_held > 0) held_rounds++;
      if (db.b_edge - db.w_edge > longint'(LATENCY)) long_rounds++;

      // Every key accepted up to edge b+2 has its result
      start_edge = longint'(tb_if.cycle);
      while (longint'(tb_if.cycle) <= db.b_edge + 2 ||
             (window_flight.size() > 0 && window_flight[0].at_edge <= db.b_edge + 2)) begin
        if (longint'(tb_if.cycle) - start_edge > 4000) fail("results of the window keys missing");
        cycles(1);
      end
      window_watch = 1'b0;
      race_keys.delete();

      // Outcomes admitted by the window, and the prefix growing in order
      begin
        bit seen_new;

        seen_new = 0;
        foreach (window_done[i]) begin
          window_key_t k;
          bit          is_old;
          bit          is_new;
          bit          ok;
          int          place  [$];

          k = window_done[i];
          place.delete();
          if (k.at_edge < db.w_edge - 4 || k.at_edge > db.b_edge + 2) continue;
          old_outcome = window_lookup(pre, k.item);
          new_outcome = window_lookup(post, k.item);
          is_old = window_gives(old_outcome, k.got);
          is_new = window_gives(new_outcome, k.got);
          if (k.at_edge <= db.w_edge - 2) ok = is_old;
          else if (k.at_edge >= db.b_edge) ok = is_new;
          else ok = is_old || is_new;
          if (seen_new && is_old && !is_new) ok = 0;
          if (!ok) begin
            fail($sformatf(
                 "round %0d, op %0d index %0d: tag %0d accepted on edge %0d (W %0d, B %0d, BREADY low %0d edges) got hit %0d index %0d action %h, before %0d/%0d/%h, after %0d/%0d/%h%s",
                 round,
                 cmd.op,
                 cmd.index,
                 k.item.tag,
                 k.at_edge,
                 db.w_edge,
                 db.b_edge,
                 window_b_held,
                 k.got.hit,
                 k.got.index,
                 k.got.action,
                 old_outcome.hit,
                 old_outcome.index,
                 old_outcome.action,
                 new_outcome.hit,
                 new_outcome.index,
                 new_outcome.action,
                 seen_new ? ", an earlier key already saw the command" : ""
                 ));
          end
          if (is_new && !is_old) seen_new = 1;

          if (k.at_edge == db.w_edge - 2) place.push_back(0);
          if (k.at_edge == db.w_edge - 1) place.push_back(1);
          if (k.at_edge == db.w_edge) place.push_back(2);
          if (k.at_edge == db.b_edge - 1) place.push_back(3);
          if (k.at_edge == db.b_edge) place.push_back(4);
          foreach (place[j]) begin
            seen[place[j]]++;
            if (old_outcome != new_outcome) begin
              sensitive[place[j]]++;
              if (is_new) saw_command[place[j]]++;
              if (window_b_held > 0) held[place[j]]++;
            end
          end
          if (old_outcome != new_outcome && k.at_edge >= db.w_edge - 1 &&
              k.at_edge < db.b_edge && k.result_edge < db.b_edge) begin
            early_results++;
          end
        end
      end

      macl_model_free(pre);
      macl_model_free(post);
      last_b = db.b_edge;
      cycles(rng.below(40));
    end

    regs.b_delay_max      = 3;
    env.mon.ready_percent = 100;
    regs.wait_queue_empty();
    drain();

    $display(
        "[%s] %0d rounds: %0d Write rule, %0d Delete rule, %0d Write action, %0d Commit checkers, %0d Set bank mode, %0d without a dependent key, %0d with BREADY held low, %0d with B more than 16 edges after W",
        test_name, WindowRounds, kinds[OP_WRITE_RULE], kinds[OP_DELETE_RULE],
        kinds[OP_WRITE_ACTION], kinds[OP_COMMIT_CHECKERS], kinds[OP_SET_BANK_MODE], quiet_rounds,
        held_rounds, long_rounds);
    for (int p = 0; p < WindowPlaces; p++) begin
      $display(
          "[%s] key on edge %s: %0d checked, %0d depend on the command, %0d of them saw it, %0d with BREADY held low",
          test_name, window_place_name(p), seen[p], sensitive[p], saw_command[p], held[p]);
    end
    $display("[%s] %0d dependent keys between w-1 and b-1 left before the B handshake", test_name,
             early_results);

    // The scoreboards skipped no result
    check_eq("results checked by the update scoreboard", usb.checked, window_results);
    check_eq("results checked by the lookup scoreboard", longint'(env.sb.checked) - sb_checked,
             window_results);
    for (int p = 0; p < WindowPlaces; p++) begin
      check(sensitive[p] >= 16, $sformatf(
            "%0d keys on edge %s depended on the command", sensitive[p], window_place_name(p)));
      check(held[p] >= 4, $sformatf(
            "%0d dependent keys on edge %s with BREADY held low", held[p], window_place_name(p)));
    end
    check(early_results >= 4, "no dependent key left before a held B handshake");
  endtask
