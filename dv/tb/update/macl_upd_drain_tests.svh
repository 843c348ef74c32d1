// ============================================================================
// macl_upd_drain_tests.svh
// Worst-case write-back and QUEUE_FULL refusal times
// ============================================================================

  // ==========================================================================
  // Bounds
  // ==========================================================================
  // One probe slot per entry on top of its own slots, and three edges from
  // the key port to the engine
  localparam int unsigned DrainWriteSlots = STRIDE_VALUES;
  localparam int unsigned DrainPortToEngine = STAGE_K3;
  localparam int DrainDepth = QUEUE_DEPTH;

  function automatic longint drain_bound(int op);
    int unsigned slots;

    slots = (op == int'(OP_WRITE_RULE)) ? DrainWriteSlots : 1;
    return longint'(DrainPortToEngine + (slots + 1) * BUBBLE_SPACING);
  endfunction

  function automatic string drain_op_name(int op);
    case (op)
      int'(OP_WRITE_RULE):   return "Write rule";
      int'(OP_DELETE_RULE):  return "Delete rule";
      int'(OP_WRITE_ACTION): return "Write action";
      default:               return $sformatf("opcode %0d", op);
    endcase
  endfunction

  // ==========================================================================
  // Doorbell retried at once
  // ==========================================================================
  typedef struct {
    int     op;
    int     index;
    int     refusals;
    longint first_w;
    longint last_refused_w;
    longint w_edge;
    longint b_edge;
  } drain_cmd_t;

  // Rings a queue command and offers it again right after every refusal.
  // ERROR_CODE is read once the command is in, so no read delays a retry.
  task automatic drain_ring(int op, int index, macl_rule_t r, output drain_cmd_t c);
    bit     [31:0] word;
    bit     [31:0] code_word;
    bit     [ 1:0] resp;
    int            cmd;
    int            model_code;
    longint        start;

    word             = macl_regs_doorbell(op, index, 0, 0);
    c.op             = op;
    c.index          = index;
    c.refusals       = 0;
    c.first_w        = -1;
    c.last_refused_w = -1;
    start            = longint'(tb_if.cycle);
    forever begin
      cmd = regs.tl.push(word, model_code);
      check(model_code == 0, $sformatf(
            "%s of %0d: model expects error code %0d", drain_op_name(op), index, model_code));
      regs.doorbells++;
      regs.write(reg_addr("DOORBELL"), word, 4'(rng.next32()), resp, cmd, ORDER_TOGETHER);
      regs.tl.set_b(cmd, regs.last_b_edge, resp != RESP_OKAY);
      if (c.first_w < 0) c.first_w = regs.last_w_edge;
      if (resp == RESP_OKAY) break;
      check(resp == RESP_SLVERR, $sformatf("doorbell answered with resp %0d", resp));
      c.refusals++;
      c.last_refused_w = regs.last_w_edge;
      if (longint'(tb_if.cycle) - start > 20000) begin
        fail($sformatf("%s of %0d refused for 20000 cycles", drain_op_name(op), index));
      end
    end
    c.w_edge = regs.last_w_edge;
    c.b_edge = regs.last_b_edge;
    regs.note_command(op, index, 0, 0, r);
    if (c.refusals > 0) begin
      regs.read_named("ERROR_CODE", code_word);
      check_eq("ERROR_CODE after refused queue commands", reg_field("ERROR_CODE.CODE", code_word),
               ERR_QUEUE_FULL);
    end
  endtask

  // ==========================================================================
  // Release edges from the ports
  // ==========================================================================
  // A release falls after the last refused doorbell of the command that it
  // lets in and by the B handshake of its accepted one. It is also the edge
  // on which a forced bubble reaches the engine, which narrows the window to
  // one edge where the bubbles allow.
  function automatic void drain_release(longint lo, longint hi, output longint at_lo,
                                        output longint at_hi, output int hits);
    longint at;

    hits  = 0;
    at_lo = lo;
    at_hi = hi;
    foreach (bubble_edge[i]) begin
      at = bubble_edge[i] + longint'(DrainPortToEngine);
      if (at < lo || at > hi) continue;
      if (hits == 0) at_lo = at;
      at_hi = at;
      hits++;
    end
  endfunction

  // QUEUE_EMPTY is the only enabled interrupt while this runs
  bit     drain_irq_watch;
  longint drain_irq_edge = -1;

  always @(posedge clk_i) begin
    if (drain_irq_watch && drain_irq_edge < 0 && tb_if.irq_o === 1'b1) begin
      drain_irq_edge = longint'(tb_if.cycle);
    end
  end

  // ==========================================================================
  // Full queue, saturating keys, readback sharing the slots
  // ==========================================================================
  task automatic test_queue_drain();
    localparam int Commands = 40;
    localparam int BankRun = 6;

    macl_upd_db_t     db;
    macl_upd_status_t st;
    macl_rule_t       base         [       2];
    macl_rule_t       r;
    drain_cmd_t       cmd          [       $];
    drain_cmd_t       c;
    longint           release_lo   [Commands];
    longint           release_hi   [Commands];
    bit               release_known[Commands];
    bit               release_exact[Commands];
    int               rb_index;
    int               rb_state;
    int               bank;
    int               index;
    int               op;
    int               hits;
    int               single;
    int               unmatched;
    int               measured     [int];
    longint           longest      [int];
    int               longest_at   [int];
    int               slots_min    [int];
    int               slots_max    [int];
    longint           head_lo;
    longint           time_hi;
    longint           wait_time;
    longint           retry;
    longint           wait_max;
    longint           span_max;
    longint           retry_max;
    int               wait_at;
    int               wait_head;
    int               refused_cmds;
    longint           drain_time;
    longint           drain_limit;
    longint           rb_edge;
    longint           fill_start;

    setup_full(MODE_IPV4, MODE_IPV6);
    traffic(100, 40);
    focus_percent = 40;
    regs.b_delay_max = 1;
    cycles(100);

    // QUEUE_EMPTY alone drives irq_o
    regs.wait_idle();
    regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
    regs.write_named("IRQ_ENABLE", reg_place("IRQ.QUEUE_EMPTY", 1));
    cycles(4);
    check(tb_if.irq_o === 1'b0, "irq_o high with the queue idle and IRQ_STATUS cleared");

    // IPv6 readback, still BUSY when the queue has drained
    do rb_index = random_index(1); while (!env.rs.rule.exists(rb_index));
    regs.doorbell(OP_READ_RULE, rb_index, 0, 0, db);
    check(db.resp == RESP_OKAY, $sformatf("Read rule refused with code %0d", db.code));

    // Base rules per key type. Each command changes a few staging words, so
    // the next doorbell follows an accepted one within a few accesses.
    for (int m = 0; m < 2; m++) begin
      base[m] = env.rgen.gen_rule(macl_mode_e'(m));
      base[m].sport_use_checker = 0;
      base[m].dport_use_checker = 0;
    end
    regs.stage_rule(base[env.rs.type_of(random_index(0))]);
    cycles(40);

    bubble_edge.delete();
    bubble_watch    = 1;
    drain_irq_edge  = -1;
    drain_irq_watch = 1;
    fill_start      = longint'(tb_if.cycle);

    // Write rules in runs per bank, with a one-slot command at the fourth
    // place of a run. The command that is rung while that one is at the head
    // is in the same run and cheap to stage, so it still finds the queue full.
    for (int n = 0; n < Commands; n++) begin
      bank = (n / BankRun) % NUM_BANKS;
      do begin
        index = random_index(bank);
      end while (bank == 1 && index % int'(RulesPerModule) == rb_index % int'(RulesPerModule));
      op = int'(OP_WRITE_RULE);
      if (n % BankRun == 3 && n < Commands - DrainDepth) begin
        op = (n / BankRun) % 2 == 0 ? int'(OP_DELETE_RULE) : int'(OP_WRITE_ACTION);
      end

      r = '0;
      focus.add_index(index);
      case (op)
        int'(OP_WRITE_RULE): begin
          r                 = base[env.rs.type_of(index)];
          r.src_value[31:0] = rng.next32();
          r.dport_value     = 16'(rng.next32());
          r.action          = rng.next32();
          focus.add(r, env.rs.type_of(index));
          regs.stage_rule(r);
        end
        int'(OP_WRITE_ACTION): begin
          r.action = rng.next32();
          regs.stage_word(STG_ACTION, r.action);
        end
        default: ;
      endcase

      drain_ring(op, index, r, c);
      cmd.push_back(c);
      check(drain_irq_edge < 0, $sformatf(
            "QUEUE_EMPTY set at edge %0d while the queue was kept full", drain_irq_edge));
    end

    regs.read_status(st);
    check(
        st.rb_state == int'(RB_BUSY), $sformatf(
        "readback in state %0d before the queue drained, so it no longer shared slots", st.rb_state
        ));

    // the last QueueDepth entries drain with no doorbell behind them
    while (drain_irq_edge < 0) begin
      if (longint'(tb_if.cycle) - cmd[Commands-1].w_edge > 4000) fail("queue never drained");
      cycles(1);
    end
    drain_time  = drain_irq_edge - cmd[Commands-1].w_edge;
    drain_limit = 0;
    for (int k = Commands - DrainDepth; k < Commands; k++) begin
      drain_limit += drain_bound(cmd[k].op);
    end
    drain_irq_watch = 0;
    bubble_watch    = 0;

    // ------------------------------------------------------------------------
    // Releases, from the commands that each one let in
    // ------------------------------------------------------------------------
    single = 0;
    unmatched = 0;
    refused_cmds = 0;
    foreach (release_known[k]) begin
      release_known[k] = 0;
      release_exact[k] = 0;
    end
    for (int j = DrainDepth; j < Commands; j++) begin
      int k = j - DrainDepth;

      if (cmd[j].refusals == 0) continue;
      refused_cmds++;
      drain_release(cmd[j].last_refused_w - 1, cmd[j].b_edge, release_lo[k], release_hi[k], hits);
      release_known[k] = 1;
      release_exact[k] = hits == 1;
      if (hits == 1) single++;
      if (hits == 0) unmatched++;
    end

    // ------------------------------------------------------------------------
    // Write-back time per entry
    // ------------------------------------------------------------------------
    // An entry reaches the head at the later of its commit and the release
    // ahead of it. The earliest edge of that window gives the longest time.
    for (int k = 0; k < Commands; k++) begin
      int kind = cmd[k].op;

      if (!release_known[k] || (k > 0 && !release_known[k-1])) continue;
      head_lo = cmd[k].w_edge - 1;
      if (k > 0 && release_lo[k-1] > head_lo) head_lo = release_lo[k-1];
      time_hi = release_hi[k] - head_lo;
      if (!measured.exists(kind)) begin
        measured[kind]  = 0;
        longest[kind]   = 0;
        slots_min[kind] = 1 << 30;
        slots_max[kind] = 0;
      end
      measured[kind]++;
      if (time_hi > longest[kind]) begin
        longest[kind]    = time_hi;
        longest_at[kind] = k;
      end

      // slots between two exact releases
      if (k > 0 && release_exact[k] && release_exact[k-1]) begin
        int slots = 0;

        foreach (bubble_edge[i]) begin
          longint at = bubble_edge[i] + longint'(DrainPortToEngine);

          if (at > release_lo[k-1] && at <= release_lo[k]) slots++;
        end
        if (slots < slots_min[kind]) slots_min[kind] = slots;
        if (slots > slots_max[kind]) slots_max[kind] = slots;
      end
    end

    // ------------------------------------------------------------------------
    // QUEUE_FULL refusals
    // ------------------------------------------------------------------------
    wait_max  = 0;
    span_max  = 0;
    retry_max = 0;
    wait_at   = -1;
    wait_head = 0;
    for (int j = DrainDepth; j < Commands; j++) begin
      if (cmd[j].refusals == 0) continue;
      wait_time = cmd[j].w_edge - cmd[j].first_w;
      retry = cmd[j].w_edge - cmd[j].last_refused_w;
      if (wait_time > wait_max) begin
        wait_max  = wait_time;
        wait_at   = j;
        wait_head = cmd[j-DrainDepth].op;
      end
      if (cmd[j].last_refused_w - cmd[j].first_w > span_max) begin
        span_max = cmd[j].last_refused_w - cmd[j].first_w;
      end
      if (retry > retry_max) retry_max = retry;
    end

    // ------------------------------------------------------------------------
    // Figures
    // ------------------------------------------------------------------------
    $display(
        "[%s] %0d queue commands from edge %0d, %0d of the %0d behind a full queue refused at least once, readback of %0d sharing the slots",
        test_name, Commands, fill_start, refused_cmds, Commands - DrainDepth, rb_index);
    $display("[%s] %0d releases placed on one forced bubble, %0d on none (doorbell window kept)",
             test_name, single, unmatched);
    foreach (measured[kind]) begin
      $display(
          "[%s] MEASURED write-back %s: longest %0d cycles (entry %0d), bound %0d, over %0d entries, %0d..%0d slots between releases",
          test_name, drain_op_name(kind), longest[kind], longest_at[kind], drain_bound(kind),
          measured[kind], slots_min[kind] == 1 << 30 ? 0 : slots_min[kind], slots_max[kind]);
    end
    if (wait_at >= 0) begin
      $display(
          "[%s] MEASURED QUEUE_FULL refusal: longest %0d cycles from the first refused W to the accepted W (command %0d, %0d refusals, %s at the head), bound %0d plus one retry, longest retry %0d cycles, longest span of refusals %0d cycles",
          test_name, wait_max, wait_at, cmd[wait_at].refusals, drain_op_name(wait_head),
          drain_bound(wait_head), retry_max, span_max);
    end
    $display(
        "[%s] MEASURED drain of the full queue: %0d cycles from the W of the last command to irq_o (QUEUE_EMPTY), bound %0d",
        test_name, drain_time, drain_limit);

    // ------------------------------------------------------------------------
    // Checks against the bounds
    // ------------------------------------------------------------------------
    check(refused_cmds == Commands - DrainDepth, $sformatf(
          "%0d commands found the queue not full", Commands - DrainDepth - refused_cmds));
    check(measured.exists(int'(OP_WRITE_RULE)) && measured[int'(OP_WRITE_RULE)] >= 20,
          "too few Write rule entries measured");
    check(measured.num() >= 2, "no one-slot entry measured");
    foreach (measured[kind]) begin
      int     k = longest_at[kind];
      string  name = drain_op_name(kind);
      longint bound = drain_bound(kind);
      longint head_after = k > 0 ? release_lo[k-1] : cmd[k].w_edge - 1;

      check(longest[kind] <= bound, $sformatf(
            "%s entry %0d (index %0d, doorbell W at edge %0d) took up to %0d cycles from the head to its release, bound %0d (head after edge %0d, release by edge %0d)",
            name,
            k,
            cmd[k].index,
            cmd[k].w_edge,
            longest[kind],
            bound,
            head_after,
            release_hi[k]
            ));
    end
    for (int j = DrainDepth; j < Commands; j++) begin
      int     head_op = cmd[j-DrainDepth].op;
      string  head_name = drain_op_name(head_op);
      longint bound = drain_bound(head_op);

      if (cmd[j].refusals == 0) continue;
      wait_time = cmd[j].w_edge - cmd[j].first_w;
      retry = cmd[j].w_edge - cmd[j].last_refused_w;
      check(wait_time <= bound + retry, $sformatf(
            "command %0d (index %0d) refused from W at edge %0d to W at edge %0d, %0d cycles, with a %s at the head, bound %0d plus the %0d-cycle retry",
            j,
            cmd[j].index,
            cmd[j].first_w,
            cmd[j].w_edge,
            wait_time,
            head_name,
            bound,
            retry
            ));
    end
    check(drain_time <= drain_limit, $sformatf(
          "full queue drained %0d cycles after the W of the last command at edge %0d, bound %0d",
          drain_time,
          cmd[Commands-1].w_edge,
          drain_limit
          ));

    // ------------------------------------------------------------------------
    // Readback against the model, idle cycles let it finish
    // ------------------------------------------------------------------------
    traffic(40, 40);
    regs.wait_readback(rb_state, rb_edge);
    check(rb_state == int'(RB_DONE), $sformatf(
          "readback of %0d ended in state %0d", rb_index, rb_state));
    regs.check_readback();
    regs.release_readback();
    regs.write_named("IRQ_ENABLE", 0);
    regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
    regs.b_delay_max = 3;
    traffic(100, 40);
    cycles(200);
  endtask
