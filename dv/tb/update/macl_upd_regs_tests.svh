// ============================================================================
// macl_upd_regs_tests.svh
// Register, AXI and reset tests of the update bench
// ============================================================================

  // ==========================================================================
  // Raw AXI channels
  // ==========================================================================
  // The register layer runs one transfer at a time. These tasks drive one
  // channel each, so a test can offer a second transfer early or leave a
  // response waiting across a reset.
  localparam int unsigned RawTimeout = 4000;

  typedef struct {
    bit [1:0] resp;
    longint   aw_edge;
    longint   w_edge;
    longint   offer_edge;
    longint   b_edge;
  } raw_write_t;

  typedef struct {
    logic [31:0] data;
    bit [1:0]    resp;
    longint      ar_edge;
    longint      offer_edge;
    longint      r_edge;
  } raw_read_t;

  task automatic raw_aw(bit [11:0] addr, int unsigned delay, output longint at_edge);
    int unsigned waited;

    repeat (delay) @(posedge clk_i);
    tb_if.s_axi_awvalid_i <= 1'b1;
    tb_if.s_axi_awaddr_i  <= addr;
    tb_if.s_axi_awprot_i  <= 3'(rng.next32());
    waited = 0;
    do begin
      @(posedge clk_i);
      if (++waited > RawTimeout) fail($sformatf("AW handshake timeout at %h", addr));
    end while (tb_if.s_axi_awready_o !== 1'b1);
    at_edge = longint'(tb_if.cycle);
    tb_if.s_axi_awvalid_i <= 1'b0;
    tb_if.s_axi_awaddr_i  <= 12'(rng.next32());
  endtask

  task automatic raw_w(bit [31:0] data, bit [3:0] strb, int unsigned delay, output longint at_edge);
    int unsigned waited;

    repeat (delay) @(posedge clk_i);
    tb_if.s_axi_wvalid_i <= 1'b1;
    tb_if.s_axi_wdata_i  <= data;
    tb_if.s_axi_wstrb_i  <= strb;
    waited = 0;
    do begin
      @(posedge clk_i);
      if (++waited > RawTimeout) fail($sformatf("W handshake timeout, data %h", data));
    end while (tb_if.s_axi_wready_o !== 1'b1);
    at_edge = longint'(tb_if.cycle);
    tb_if.s_axi_wvalid_i <= 1'b0;
    tb_if.s_axi_wdata_i  <= rng.next32();
  endtask

  task automatic raw_ar(bit [11:0] addr, int unsigned delay, output longint at_edge);
    int unsigned waited;

    repeat (delay) @(posedge clk_i);
    tb_if.s_axi_arvalid_i <= 1'b1;
    tb_if.s_axi_araddr_i  <= addr;
    tb_if.s_axi_arprot_i  <= 3'(rng.next32());
    waited = 0;
    do begin
      @(posedge clk_i);
      if (++waited > RawTimeout) fail($sformatf("AR handshake timeout at %h", addr));
    end while (tb_if.s_axi_arready_o !== 1'b1);
    at_edge = longint'(tb_if.cycle);
    tb_if.s_axi_arvalid_i <= 1'b0;
    tb_if.s_axi_araddr_i  <= 12'(rng.next32());
  endtask

  // BREADY stays low for hold edges after BVALID is first offered
  task automatic raw_b(int unsigned hold, output bit [1:0] resp, output longint offer_edge,
                       output longint at_edge);
    int unsigned waited;

    offer_edge = -1;
    tb_if.s_axi_bready_i <= (hold == 0);
    waited = 0;
    forever begin
      @(posedge clk_i);
      if (tb_if.s_axi_bvalid_o === 1'b1) begin
        if (offer_edge < 0) offer_edge = longint'(tb_if.cycle);
        if (tb_if.s_axi_bready_i === 1'b1) break;
        if (longint'(tb_if.cycle) - offer_edge + 1 >= longint'(hold)) tb_if.s_axi_bready_i <= 1'b1;
      end
      if (++waited > RawTimeout) fail("B response timeout");
    end
    resp    = tb_if.s_axi_bresp_o;
    at_edge = longint'(tb_if.cycle);
    tb_if.s_axi_bready_i <= 1'b0;
  endtask

  // RREADY stays low for hold edges after RVALID is first offered
  task automatic raw_r(int unsigned hold, output logic [31:0] data, output bit [1:0] resp,
                       output longint offer_edge, output longint at_edge);
    int unsigned waited;

    offer_edge = -1;
    tb_if.s_axi_rready_i <= (hold == 0);
    waited = 0;
    forever begin
      @(posedge clk_i);
      if (tb_if.s_axi_rvalid_o === 1'b1) begin
        if (offer_edge < 0) offer_edge = longint'(tb_if.cycle);
        if (tb_if.s_axi_rready_i === 1'b1) break;
        if (longint'(tb_if.cycle) - offer_edge + 1 >= longint'(hold)) tb_if.s_axi_rready_i <= 1'b1;
      end
      if (++waited > RawTimeout) fail("R response timeout");
    end
    data    = tb_if.s_axi_rdata_o;
    resp    = tb_if.s_axi_rresp_o;
    at_edge = longint'(tb_if.cycle);
    tb_if.s_axi_rready_i <= 1'b0;
  endtask

  task automatic raw_write_request(bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                                   int unsigned aw_delay, int unsigned w_delay,
                                   output raw_write_t wr);
    longint aw_edge;
    longint w_edge;

    fork
      raw_aw(addr, aw_delay, aw_edge);
      raw_w(data, strb, w_delay, w_edge);
    join
    wr.aw_edge    = aw_edge;
    wr.w_edge     = w_edge;
    wr.offer_edge = -1;
    wr.b_edge     = -1;
    wr.resp       = '0;
  endtask

  task automatic raw_write_response(int unsigned hold, inout raw_write_t wr);
    bit     [1:0] resp;
    longint       offer_edge;
    longint       b_edge;

    raw_b(hold, resp, offer_edge, b_edge);
    wr.resp       = resp;
    wr.offer_edge = offer_edge;
    wr.b_edge     = b_edge;
  endtask

  task automatic raw_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, int unsigned aw_delay,
                           int unsigned w_delay, int unsigned hold, output raw_write_t wr);
    raw_write_request(addr, data, strb, aw_delay, w_delay, wr);
    raw_write_response(hold, wr);
  endtask

  task automatic raw_read(bit [11:0] addr, int unsigned ar_delay, int unsigned hold,
                          output raw_read_t rd);
    logic   [31:0] data;
    bit     [ 1:0] resp;
    longint        ar_edge;
    longint        offer_edge;
    longint        r_edge;

    raw_ar(addr, ar_delay, ar_edge);
    raw_r(hold, data, resp, offer_edge, r_edge);
    rd.data       = data;
    rd.resp       = resp;
    rd.ar_edge    = ar_edge;
    rd.offer_edge = offer_edge;
    rd.r_edge     = r_edge;
  endtask

  // ==========================================================================
  // Shared checks
  // ==========================================================================
  // key_ready_o and irq_o as sampled at every edge while trace_on is set
  bit trace_on;
  bit trace_ready[longint];
  bit trace_irq  [longint];

  always @(posedge clk_i) begin
    if (trace_on) begin
      trace_ready[longint'(tb_if.cycle)] = tb_if.key_ready_o === 1'b1;
      trace_irq[longint'(tb_if.cycle)]   = tb_if.irq_o === 1'b1;
    end
  end

  // Edge at which a traced output first shows new_level, or -1. The output
  // must hold old_level up to that edge and new_level from it on.
  task automatic trace_change(bit use_irq, longint from, longint to, bit old_level, bit new_level,
                              string what, output longint at_edge);
    bit level;

    at_edge = -1;
    for (longint e = from; e <= to; e++) begin
      if (use_irq ? !trace_irq.exists(e) : !trace_ready.exists(e)) begin
        fail($sformatf("%s: edge %0d not traced", what, e));
      end
      level = use_irq ? trace_irq[e] : trace_ready[e];
      if (at_edge < 0 && level != old_level) at_edge = e;
      if (at_edge >= 0 && level != new_level) begin
        fail($sformatf(
             "%s: %s %0b at edge %0d, expected %0b from edge %0d on",
             what,
             use_irq ? "irq_o" : "key_ready_o",
             level,
             e,
             new_level,
             at_edge
             ));
      end
    end
    if (old_level != new_level && at_edge < 0) begin
      fail($sformatf(
           "%s: %s still %0b at edge %0d", what, use_irq ? "irq_o" : "key_ready_o", old_level, to));
    end
  endtask

  // Staging words whose every bit is a field
  function automatic int full_staging_word();
    int word;

    word = rng.below(STAGING_WORDS - 2);
    return (word >= STG_PROTO) ? STG_ACTION : word;
  endfunction

  // A read racing a write of the same register: the value before up to the
  // W handshake, the value after once the B handshake has passed
  task automatic check_race(string what, raw_read_t rd, raw_write_t wr, bit [31:0] mask,
                            bit [31:0] old_value, bit [31:0] new_value, inout int decided);
    string text;

    text = $sformatf(
        "%s: read with AR at edge %0d, write W %0d B %0d, got %h, before %h, after %h",
        what,
        rd.ar_edge,
        wr.w_edge,
        wr.b_edge,
        rd.data,
        old_value & mask,
        new_value & mask
    );
    check(rd.resp == RESP_OKAY && !$isunknown(rd.data), {text, ": response"});
    check((rd.data & ~mask) == 0, {text, ": reserved bits set"});
    if (rd.ar_edge <= wr.w_edge) begin
      check((rd.data & mask) == (old_value & mask), text);
      decided++;
    end else if (rd.ar_edge > wr.b_edge) begin
      check((rd.data & mask) == (new_value & mask), text);
      decided++;
    end else begin
      check((rd.data & mask) == (old_value & mask) || (rd.data & mask) == (new_value & mask), text);
    end
  endtask

  // Every staging word reads as last written by the test
  task automatic check_staging(string what);
    bit [31:0] value;

    for (int k = 0; k < STAGING_WORDS; k++) begin
      regs.read_reg(staging_addr(k), value);
      if (value !== regs.staging[k]) begin
        fail($sformatf("%s: staging word %0d reads %h, written %h", what, k, value, regs.staging[k]
             ));
      end
    end
  endtask

  task automatic check_errors(string what, bit [31:0] error_bits, int code);
    bit [31:0] value;

    regs.read_named("ERROR", value);
    check_eq({what, ": ERROR"}, value, error_bits);
    regs.read_named("ERROR_CODE", value);
    check_eq({what, ": ERROR_CODE"}, value, code);
  endtask

  // Every staging word non-zero, reserved bits 0
  task automatic stage_nonzero();
    bit [31:0] value;

    for (int k = 0; k < STAGING_WORDS; k++) begin
      case (k)
        STG_PROTO:       value = macl_regs_proto(1 + rng.below(255), 1 + rng.below(255));
        STG_CHECKER_SEL: value = macl_regs_checker_sel(1, rng.below(16), 1, rng.below(16));
        default:         value = rng.next32() | 32'h1;
      endcase
      regs.stage_word(k, value, 1);
    end
  endtask

  // Readback registers answer OKAY with known data in every state
  task automatic check_rb_known(string what, int count);
    raw_read_t rd;
    int        word;

    for (int i = 0; i < count; i++) begin
      word = (count >= STAGING_WORDS) ? i % STAGING_WORDS : rng.below(STAGING_WORDS);
      raw_read(staging_addr(word, 1), rng.below(3), rng.below(4), rd);
      check(rd.resp == RESP_OKAY, $sformatf(
            "%s: readback word %0d answered %0d", what, word, rd.resp));
      check(!$isunknown(rd.data), $sformatf("%s: readback word %0d reads %h", what, word, rd.data));
    end
  endtask

  // Rules written through the doorbell, keys aimed at them
  task automatic load_rules(int count, output int written[$]);
    macl_upd_db_t db;
    macl_rule_t   r;
    int           index;

    written.delete();
    for (int i = 0; i < count; i++) begin
      do index = random_index(i % NUM_BANKS, i < count / 2); while (env.rs.rule.exists(index));
      r = env.rgen.gen_rule(env.rs.type_of(index));
      focus.add(r, env.rs.type_of(index));
      regs.write_rule(index, r, db);
      check(db.resp == RESP_OKAY, $sformatf(
            "Write rule of %0d refused with code %0d", index, db.code));
      written.push_back(index);
    end
  endtask

  task automatic expect_refusal(int op, int index, int bank, int mode, int code, string what);
    macl_upd_db_t db;

    regs.doorbell(op, index, bank, mode, db);
    check(db.resp == RESP_SLVERR && db.code == code, $sformatf(
          "%s: resp %0d code %0d, expected SLVERR code %0d", what, db.resp, db.code, code));
  endtask

  // Release written with a random word and random strobes, which it ignores
  task automatic write_release();
    bit [31:0] data;

    data = rng.next32() | reg_place("RB_CTRL.RELEASE", 1);
    regs.write_reg(reg_addr("RB_CTRL"), data, RESP_OKAY, macl_upd_order_e'(rng.below(4)),
                   4'(rng.next32()));
  endtask

  task automatic rb_state(output int state, output bit [31:0] raw);
    regs.read_named("RB_STATUS", raw);
    state = int'(reg_field("RB_STATUS.STATE", raw));
  endtask

  // ==========================================================================
  // ERROR_CODE, ERROR and staging around every doorbell kind
  // ==========================================================================
  task automatic test_error_code();
    macl_upd_db_t        db;
    bit           [31:0] error_bits;
    bit           [31:0] value;
    int                  code;
    int                  index;
    int                  state;
    int                  written     [$];
    int                  queued;
    longint              at_edge;
    macl_rule_t          action_only;

    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    load_rules(8, written);
    regs.wait_idle();
    traffic(60, 30);
    stage_nonzero();
    error_bits = 0;
    code       = 0;
    check_errors("after start-up", error_bits, code);

    // a refusal records its code
    expect_refusal(0 == rng.below(2) ? 0 : 7 + rng.below(9), rng.below(4096), rng.below(2),
                   rng.below(2), ERR_BAD_OPCODE, "unknown opcode");
    error_bits |= macl_regs_error_bit(ERR_BAD_OPCODE);
    code = ERR_BAD_OPCODE;
    check_errors("unknown opcode", error_bits, code);
    check_staging("after a refused doorbell");

    // clearing ERROR and IRQ_STATUS leaves the code
    regs.write_reg(reg_addr("ERROR"), reg_const("ERROR_ALL"), RESP_OKAY,
                   macl_upd_order_e'(rng.below(4)), 4'hF);
    error_bits = 0;
    check_errors("ERROR cleared", error_bits, code);
    regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
    check_errors("IRQ_STATUS cleared", error_bits, code);

    // accepted doorbells leave it
    index = written[rng.below(written.size())];
    regs.write_action(index, rng.next32(), db);
    check(db.resp == RESP_OKAY, "Write action refused");
    check_errors("accepted Write action", error_bits, code);
    check_staging("after Write action");

    // SLVERR for other reasons leaves both
    regs.write_reg(reg_addr("ID"), rng.next32(), RESP_SLVERR);
    regs.write_reg(reg_addr("RB_STATUS"), rng.next32(), RESP_SLVERR);
    regs.write_reg(12'h3F0, rng.next32(), RESP_SLVERR);
    regs.write_reg(reg_addr("ERROR_CODE"), 32'h7, RESP_SLVERR);
    regs.write_reg(reg_addr("DOORBELL") + 12'h2, macl_regs_doorbell(14, 0, 0, 0), RESP_SLVERR);
    regs.read_reg(12'h7F8, value, RESP_SLVERR);
    regs.read_reg(reg_addr("ERROR_CODE") + 12'h1, value, RESP_SLVERR);
    check_errors("accesses answered SLVERR", error_bits, code);

    do index = random_usable(); while (env.rs.rule.exists(index));
    regs.doorbell(OP_WRITE_RULE, index, rng.below(2), rng.below(2), db);
    check(db.resp == RESP_OKAY, "Write rule refused");
    check_errors("accepted Write rule", error_bits, code);
    check_staging("after Write rule");

    index = written[rng.below(written.size())];
    regs.delete_rule(index, db);
    check(db.resp == RESP_OKAY, "Delete rule refused");
    check_errors("accepted Delete rule", error_bits, code);
    check_staging("after Delete rule");

    // shadow bounds keep their values after the commit as well
    begin
      macl_bounds_t bounds;
      int           dir;
      int           number;

      dir    = rng.below(2);
      number = rng.below(NUM_CHECKERS);
      bounds = env.rs.bounds[dir][number];
      bounds.upper = bounds.upper + 16'd1;
      regs.set_shadow(dir, number, bounds);
      regs.commit_checkers(db);
      check(db.resp == RESP_OKAY, "Commit checkers refused");
      for (int d = 0; d < 2; d++) begin
        for (int k = 0; k < NUM_CHECKERS; k++) begin
          regs.read_reg(reg_addr(d == 0 ? "SRC_SHADOW" : "DST_SHADOW", k), value);
          check_eq($sformatf("shadow %0d/%0d after Commit checkers", d, k), value, macl_regs_bounds(
                   int'(regs.shadow[d][k].lower), int'(regs.shadow[d][k].upper)));
        end
      end
    end
    check_errors("accepted Commit checkers", error_bits, code);
    check_staging("after Commit checkers");

    regs.set_bank_mode(1, MODE_IPV6, db);
    check(db.resp == RESP_OKAY, "Set bank mode refused");
    check_errors("accepted Set bank mode", error_bits, code);
    check_staging("after Set bank mode");

    // Read rule, then a second one refused while busy
    index = written[0];
    regs.doorbell(OP_READ_RULE, index, rng.below(2), rng.below(2), db);
    check(db.resp == RESP_OKAY, "Read rule refused");
    check_errors("accepted Read rule", error_bits, code);
    expect_refusal(OP_READ_RULE, random_index(0), 0, 0, ERR_READBACK_BUSY, "Read rule while busy");
    error_bits |= macl_regs_error_bit(ERR_READBACK_BUSY);
    code = ERR_READBACK_BUSY;
    check_errors("Read rule while busy", error_bits, code);
    check_staging("after READBACK_BUSY");

    // module 1 of the IPv6 bank
    expect_refusal(OP_WRITE_RULE, index_of(1, 1, rng.below(RulesPerModule)), 0, 0, ERR_BAD_INDEX,
                   "Write rule to module 1 of an IPv6 bank");
    error_bits |= macl_regs_error_bit(ERR_BAD_INDEX);
    code = ERR_BAD_INDEX;
    check_errors("bad index", error_bits, code);
    check_staging("after BAD_INDEX");

    regs.wait_readback(state, at_edge);
    check(state == int'(RB_DONE), $sformatf("readback ended in state %0d", state));
    regs.check_readback();
    regs.release_readback();
    check_errors("readback released", error_bits, code);

    // W1C of one bit leaves the others
    regs.write_named("ERROR", macl_regs_error_bit(ERR_READBACK_BUSY));
    error_bits &= ~macl_regs_error_bit(ERR_READBACK_BUSY);
    check_errors("one ERROR bit cleared", error_bits, code);

    // queue full under saturating keys; the staged rule serves every write
    traffic(100, 30);
    regs.wait_idle();
    cycles(50);
    queued = 0;
    for (int i = 0; i < int'(QUEUE_DEPTH); i++) begin
      index = random_index(0);
      regs.doorbell(OP_WRITE_RULE, index, 0, 0, db);
      check(db.resp == RESP_OKAY, $sformatf("Write rule %0d of the burst refused", i));
      queued++;
    end
    regs.doorbell(OP_DELETE_RULE, random_index(0), 0, 0, db);
    check(db.resp == RESP_SLVERR && db.code == int'(ERR_QUEUE_FULL), $sformatf(
          "Delete rule with four Write rules queued: resp %0d code %0d", db.resp, db.code));
    error_bits |= macl_regs_error_bit(ERR_QUEUE_FULL);
    code = ERR_QUEUE_FULL;

    // commands that need no entry are taken with the queue full
    regs.doorbell(OP_COMMIT_CHECKERS, rng.below(4096), rng.below(2), rng.below(2), db);
    check(db.resp == RESP_OKAY, "Commit checkers refused with the queue full");
    regs.doorbell(OP_READ_RULE, written[2], 0, 0, db);
    check(db.resp == RESP_OKAY, "Read rule refused with the queue full");
    check_errors("queue full", error_bits, code);
    check_staging("after QUEUE_FULL");

    regs.write_named("ERROR", reg_const("ERROR_ALL"));
    error_bits = 0;
    check_errors("ERROR cleared after QUEUE_FULL", error_bits, code);
    // another row, so the readback is not superseded
    regs.wait_queue_empty();
    do index = random_index(0); while (index % RulesPerModule == written[2] % RulesPerModule);
    action_only        = '0;
    action_only.action = regs.staging[STG_ACTION];
    regs.doorbell(OP_WRITE_ACTION, index, 0, 0, db);
    check(db.resp == RESP_OKAY, "Write action refused after the queue drained");
    regs.note_command(OP_WRITE_ACTION, index, 0, 0, action_only);
    check_errors("accepted Write action after QUEUE_FULL", error_bits, code);

    regs.wait_readback(state, at_edge);
    check(state == int'(RB_DONE), $sformatf("readback ended in state %0d", state));
    regs.check_readback();
    regs.release_readback();
    regs.wait_idle();
    check_errors("end", error_bits, code);
    check_staging("end");
    $display("[%s] ERROR_CODE held over %0d accepted doorbells and SLVERR accesses, %0d refusals",
             test_name, regs.doorbells - regs.refusals(ERR_QUEUE_FULL) - regs.refusals(
             ERR_READBACK_BUSY) - regs.refusals(ERR_BAD_INDEX) - regs.refusals(ERR_BAD_OPCODE),
             regs.refusals(ERR_QUEUE_FULL) + regs.refusals(ERR_READBACK_BUSY) + regs.refusals(
             ERR_BAD_INDEX) + regs.refusals(ERR_BAD_OPCODE));
  endtask

  // ==========================================================================
  // Readback states, STATUS.BUSY and RB_STATE, RELEASE outside DONE
  // ==========================================================================
  // RELEASE in IDLE changes nothing
  task automatic release_in_idle(string what);
    bit [31:0] rb_first;
    bit [31:0] rb_second;
    bit [31:0] value;
    int        state;

    regs.write_named("IRQ_STATUS", reg_place("IRQ.RB_DONE", 1));
    rb_state(state, rb_first);
    check_eq({what, ": STATE before RELEASE"}, state, RB_IDLE);
    for (int i = 0; i < 3; i++) begin
      write_release();
      rb_state(state, rb_second);
      check_eq({what, ": RB_STATUS after RELEASE in IDLE"}, rb_second, rb_first);
    end
    regs.read_named("IRQ_STATUS", value);
    check_eq({what, ": IRQ_STATUS.RB_DONE after RELEASE in IDLE"}, reg_field("IRQ.RB_DONE", value),
             0);
    regs.read_named("STATUS", value);
    check_eq({what, ": STATUS.RB_STATE in IDLE"}, reg_field("STATUS.RB_STATE", value), RB_IDLE);
  endtask

  task automatic test_readback_states();
    macl_upd_db_t            db;
    macl_upd_status_t        st;
    macl_rule_t              r;
    bit               [31:0] rb_first;
    bit               [31:0] rb_second;
    bit               [31:0] value;
    int                      written       [$];
    int                      index;
    int                      other;
    int                      state;
    int                      state_before;
    int                      state_after;
    int                      busy_reads;
    int                      level_reads;
    int                      busy_rb_reads;
    bit                      released;
    longint                  start;
    longint                  at_edge;

    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    load_rules(10, written);
    regs.wait_idle();
    traffic(100, 30);
    cycles(50);

    // IDLE
    check_rb_known("IDLE", STAGING_WORDS);
    release_in_idle("after start-up");

    // BUSY follows the queue
    do index = random_index(1); while (env.rs.rule.exists(index));
    r = env.rgen.gen_rule(env.rs.type_of(index));
    focus.add(r, env.rs.type_of(index));
    regs.write_rule(index, r, db);
    check(db.resp == RESP_OKAY, "Write rule refused");
    written.push_back(index);
    level_reads = 0;
    start = longint'(tb_if.cycle);
    do begin
      regs.read_status(st);
      if (st.queue_level > 0) begin
        level_reads++;
        check(st.busy, $sformatf("STATUS %h: BUSY 0 with QUEUE_LEVEL %0d", st.raw, st.queue_level));
      end
      check(longint'(tb_if.cycle) - start < 5000, "queue did not drain");
    end while (st.queue_level > 0);
    check(!st.busy && st.rb_state == int'(RB_IDLE), $sformatf(
          "STATUS %h with the queue empty and no readback", st.raw));
    check(level_reads > 3, $sformatf("only %0d STATUS reads saw the Write rule queued", level_reads
          ));

    // BUSY and RB_STATE while a readback runs with the queue empty
    regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
    index = written[0];
    regs.doorbell(OP_READ_RULE, index, rng.below(2), rng.below(2), db);
    check(db.resp == RESP_OKAY, "Read rule refused");
    busy_reads    = 0;
    busy_rb_reads = 0;
    released      = 0;
    start         = longint'(tb_if.cycle);
    do begin
      rb_state(state_before, rb_first);
      regs.read_status(st);
      rb_state(state_after, rb_second);
      if (state_before == int'(RB_BUSY) && state_after == int'(RB_BUSY)) begin
        busy_reads++;
        check(st.busy && st.rb_state == int'(RB_BUSY), $sformatf(
              "STATUS %h while RB_STATUS read BUSY before and after", st.raw));
      end else begin
        check(st.rb_state == state_before || st.rb_state == state_after, $sformatf(
              "STATUS.RB_STATE %0d between RB_STATUS states %0d and %0d",
              st.rb_state,
              state_before,
              state_after
              ));
      end
      if (state_after == int'(RB_BUSY)) begin
        check_rb_known("BUSY", 1);
        busy_rb_reads++;
        if (busy_reads == 4 && !released) begin
          write_release();
          released = 1;
          rb_state(state, rb_second);
          check(state == int'(RB_BUSY) || state == int'(RB_DONE), $sformatf(
                "RELEASE in BUSY moved STATE to %0d", state));
        end
      end
      check(longint'(tb_if.cycle) - start < 60000, "readback still BUSY");
      cycles(rng.below(40));
    end while (state_after == int'(RB_BUSY));
    check_eq("STATE after BUSY", state_after, RB_DONE);
    check(busy_reads >= 4 && released, $sformatf("only %0d reads inside BUSY", busy_reads));

    // DONE
    regs.read_status(st);
    check_eq("STATUS.RB_STATE in DONE", st.rb_state, RB_DONE);
    check_eq("STATUS.BUSY in DONE with the queue empty", st.busy, st.queue_level > 0);
    regs.read_named("IRQ_STATUS", value);
    check_eq("IRQ_STATUS.RB_DONE after DONE", reg_field("IRQ.RB_DONE", value), 1);
    regs.check_readback(rng.below(4));
    check_rb_known("DONE", 4);
    regs.write_reg(reg_addr("RB_CTRL"), reg_place("RB_CTRL.RELEASE", 1), RESP_OKAY,
                   macl_upd_order_e'(rng.below(4)), 4'b0000);
    rb_state(state, value);
    check_eq("STATE after RELEASE with no strobes", state, RB_IDLE);
    regs.read_status(st);
    check_eq("STATUS.RB_STATE after RELEASE", st.rb_state, RB_IDLE);
    check_rb_known("IDLE after RELEASE", 4);
    release_in_idle("after a release");
    regs.read_rule(written[1], state);
    check_eq("Read rule after RELEASE in IDLE", state, RB_DONE);

    // SUPERSEDED by a Write rule of the same bank and row
    for (int n = 0; n < 2; n++) begin
      do index = random_index(0); while (!env.rs.rule.exists(index));
      other = (n == 0) ? index : index ^ int'(RulesPerModule);
      regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
      regs.doorbell(OP_READ_RULE, index, rng.below(2), rng.below(2), db);
      check(db.resp == RESP_OKAY, "Read rule refused");
      r = env.rgen.gen_rule(MODE_IPV4);
      focus.add_index(other);
      focus.add(r, MODE_IPV4);
      regs.write_rule(other, r, db);
      check(db.resp == RESP_OKAY, "superseding Write rule refused");
      regs.wait_readback(state, at_edge);
      check_eq("STATE after a younger Write rule of the same row", state, RB_SUPERSEDED);
      regs.read_status(st);
      check_eq("STATUS.RB_STATE in SUPERSEDED", st.rb_state, RB_SUPERSEDED);
      regs.read_named("IRQ_STATUS", value);
      check_eq("IRQ_STATUS.RB_DONE after SUPERSEDED", reg_field("IRQ.RB_DONE", value), 1);
      check_rb_known("SUPERSEDED", 6);

      regs.write_named("ERROR", reg_const("ERROR_ALL"));
      expect_refusal(OP_READ_RULE, index, 0, 0, ERR_READBACK_BUSY, "Read rule in SUPERSEDED");
      regs.read_named("ERROR", value);
      check_eq("ERROR after Read rule in SUPERSEDED", value, macl_regs_error_bit(ERR_READBACK_BUSY
               ));
      rb_state(state, value);
      check_eq("STATE after a refused Read rule", state, RB_SUPERSEDED);

      write_release();
      rb_state(state, value);
      check_eq("STATE after RELEASE in SUPERSEDED", state, RB_IDLE);
      regs.read_status(st);
      check_eq("STATUS.RB_STATE after RELEASE in SUPERSEDED", st.rb_state, RB_IDLE);

      regs.read_rule(index, state);
      check_eq("Read rule retried after SUPERSEDED", state, RB_DONE);
    end
    $display(
        "[%s] %0d STATUS reads with the queue busy, %0d inside a readback BUSY, %0d readback registers read in BUSY",
        test_name, level_reads, busy_reads, busy_rb_reads);
  endtask

  // ==========================================================================
  // Reset against waiting responses and half-done writes, reset values
  // ==========================================================================
  // Asserted between edges; every control output must fall at once
  task automatic reset_now(int unsigned edges, string what);
    @(posedge clk_i);
    #0.3 tb_if.rst_ni = 1'b0;
    #0.2;
    check(
        tb_if.key_ready_o === 1'b0 && tb_if.res_valid_o === 1'b0 && tb_if.irq_o === 1'b0 &&
          tb_if.s_axi_awready_o === 1'b0 && tb_if.s_axi_wready_o === 1'b0 &&
          tb_if.s_axi_bvalid_o === 1'b0 && tb_if.s_axi_arready_o === 1'b0 &&
          tb_if.s_axi_rvalid_o === 1'b0,
        $sformatf(
        "%s: outputs key_ready %b res_valid %b irq %b awready %b wready %b bvalid %b arready %b rvalid %b right after rst_ni fell",
        what,
        tb_if.key_ready_o,
        tb_if.res_valid_o,
        tb_if.irq_o,
        tb_if.s_axi_awready_o,
        tb_if.s_axi_wready_o,
        tb_if.s_axi_bvalid_o,
        tb_if.s_axi_arready_o,
        tb_if.s_axi_rvalid_o
        ));
    repeat (edges) @(posedge clk_i);
    clear_model_state();
  endtask

  task automatic wait_init(string what);
    longint at_edge;

    regs.wait_status("STATUS.INIT_DONE", 1, 2000, at_edge);
    check(regs.errors == 0, {what, ": INIT_DONE did not rise"});
  endtask

  // Queue, readback and errors as left by a reset
  task automatic check_idle_after_reset(string what);
    macl_upd_status_t st;

    regs.read_status(st);
    check(st.queue_level == 0 && !st.busy && st.rb_state == int'(RB_IDLE), $sformatf(
          "%s: STATUS %h", what, st.raw));
    check_errors(what, 0, 0);
  endtask

  task automatic check_reset_values(string what);
    bit        [31:0] value;
    bit        [11:0] addr;
    string            names [7];
    raw_read_t        rd;

    names = '{
        "CTRL",
        "ERROR",
        "ERROR_CODE",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "DEFAULT_ACTION",
        "RB_STATUS"
    };
    foreach (names[i]) begin
      addr = reg_addr(names[i]);
      regs.read_reg(addr, value);
      check_eq({what, ": ", names[i]}, value, reg_const({names[i], "_RESET"}));
    end
    regs.read_named("ID", value);
    check_eq({what, ": ID"}, value, reg_const("ID_VALUE"));
    regs.read_named("CONFIG", value);
    check_eq({what, ": CONFIG"}, value, reg_place("CONFIG.LOG2_RULES", $clog2(RulesPerModule)
             ) | reg_place("CONFIG.V4_STRIDES", V4Strides) | reg_place(
             "CONFIG.V6_STRIDES", V6Strides) | reg_place("CONFIG.QUEUE_DEPTH", QUEUE_DEPTH
             ) | reg_place("CONFIG.BUBBLE_SPACING", BUBBLE_SPACING));
    regs.read_named("STATUS", value);
    check_eq({what, ": STATUS"}, value, reg_place("STATUS.INIT_DONE", 1));
    regs.read_named("DOORBELL", value);
    check_eq({what, ": DOORBELL"}, value, 0);
    regs.read_named("RB_CTRL", value);
    check_eq({what, ": RB_CTRL"}, value, 0);
    for (int k = 0; k < STAGING_WORDS; k++) begin
      regs.read_reg(staging_addr(k), value);
      check_eq($sformatf("%s: staging word %0d", what, k), value, 0);
    end
    for (int k = 0; k < NUM_CHECKERS; k++) begin
      regs.read_named("SRC_SHADOW", value, k);
      check_eq($sformatf("%s: SRC_SHADOW%0d", what, k), value, 0);
      regs.read_named("DST_SHADOW", value, k);
      check_eq($sformatf("%s: DST_SHADOW%0d", what, k), value, 0);
      regs.read_named("SRC_ACTIVE", value, k);
      check_eq($sformatf("%s: SRC_ACTIVE%0d", what, k), value, 0);
      regs.read_named("DST_ACTIVE", value, k);
      check_eq($sformatf("%s: DST_ACTIVE%0d", what, k), value, 0);
    end
    check_rb_known(what, STAGING_WORDS);
    check(tb_if.irq_o === 1'b0, {what, ": irq_o high"});
  endtask

  // No B or R may appear without a new request
  task automatic watch_no_response(int unsigned edges, string what);
    tb_if.s_axi_bready_i <= 1'b1;
    tb_if.s_axi_rready_i <= 1'b1;
    repeat (edges) begin
      @(posedge clk_i);
      check(tb_if.s_axi_bvalid_o !== 1'b1 && tb_if.s_axi_rvalid_o !== 1'b1, $sformatf(
            "%s: bvalid %b rvalid %b at edge %0d with no transfer open",
            what,
            tb_if.s_axi_bvalid_o,
            tb_if.s_axi_rvalid_o,
            tb_if.cycle
            ));
    end
    tb_if.s_axi_bready_i <= 1'b0;
    tb_if.s_axi_rready_i <= 1'b0;
  endtask

  task automatic wait_offered(bit want_b, bit want_r, string what);
    for (int i = 0; i < 40; i++) begin
      if ((!want_b || tb_if.s_axi_bvalid_o === 1'b1) && (!want_r || tb_if.s_axi_rvalid_o === 1'b1))
        return;
      @(posedge clk_i);
    end
    fail($sformatf(
         "%s: response not offered (bvalid %b rvalid %b)",
         what,
         tb_if.s_axi_bvalid_o,
         tb_if.s_axi_rvalid_o
         ));
  endtask

  task automatic sync_staging(int word, bit [31:0] value);
    regs.staging[word] = value;
    env.axi.staging_cache[word] = value;
    env.tl.set_staging(word, value);
  endtask

  task automatic test_reset_regs();
    macl_upd_db_t            db;
    macl_upd_status_t        st;
    macl_rule_t              r;
    raw_write_t              wr;
    raw_read_t               rd;
    bit               [31:0] word;
    bit               [31:0] value;
    bit               [ 1:0] resp;
    int                      written    [$];
    int                      index;
    int                      cmd;
    int                      code;
    int                      state;
    int                      stage;
    longint                  ar_edge;
    longint                  w_edge;
    longint                  offer_edge;
    longint                  b_edge;

    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    load_rules(8, written);
    regs.wait_idle();
    traffic(100, 30);
    cycles(50);

    // 1: Write rule doorbell waiting for BREADY, a read waiting for RREADY,
    // results waiting for res_ready_i
    index = random_index(0, 1);
    while (env.rs.rule.exists(index)) index = random_index(0, 1);
    r = env.rgen.gen_rule(MODE_IPV4);
    focus.add(r, MODE_IPV4);
    regs.stage_rule(r);
    word = macl_regs_doorbell(OP_WRITE_RULE, index, 0, 0);
    cmd  = env.tl.push(word, code);
    raw_write_request(reg_addr("DOORBELL"), word, 4'hF, rng.below(3), rng.below(3), wr);
    env.tl.set_w(cmd, wr.w_edge);
    raw_ar(reg_addr("ERROR_CODE"), rng.below(3), ar_edge);
    env.mon.hold_low = 1;
    wait_offered(1, 1, "reset 1");
    cycles(20 + rng.below(10));
    check(
        tb_if.s_axi_bvalid_o === 1'b1 && tb_if.s_axi_rvalid_o === 1'b1 &&
          tb_if.res_valid_o === 1'b1,
        "reset 1: B, R and a result not all waiting");
    reset_now(2 + rng.below(4), "reset 1");
    env.mon.hold_low = 0;
    focus.add(r, MODE_IPV4);
    fork
      watch_no_response(64, "after reset 1");
      begin
        #0.1;
        release_reset();
      end
    join
    wait_init("reset 1");
    check_idle_after_reset("reset 1");
    regs.read_rule(index, state, 0);
    check_eq("reset 1: readback state", state, RB_DONE);
    rb_state(state, value);
    check_eq("reset 1: RULE_VALID of the abandoned Write rule", reg_field(
             "RB_STATUS.RULE_VALID", value), 0);
    regs.release_readback();
    cycles(300);

    // 2: AW of a doorbell taken, its W never offered; W first after reset
    raw_aw(reg_addr("DOORBELL"), rng.below(3), ar_edge);
    cycles(rng.below(4));
    check(tb_if.s_axi_bvalid_o !== 1'b1, "reset 2: B offered with no W");
    reset_now(2 + rng.below(4), "reset 2");
    stage = full_staging_word();
    word  = macl_regs_doorbell(OP_WRITE_RULE, random_index(0), 0, 0);
    release_reset();
    fork
      begin
        raw_w(word, 4'hF, 0, w_edge);
        raw_aw(staging_addr(stage), rng.below(3), ar_edge);
        raw_b(rng.below(3), resp, offer_edge, b_edge);
      end
      raw_read(reg_addr("ID"), 0, rng.below(3), rd);
    join
    check(resp == RESP_OKAY, $sformatf("reset 2: staging write answered %0d", resp));
    check(rd.resp == RESP_OKAY && rd.data === reg_const("ID_VALUE"), $sformatf(
          "reset 2: ID read in the first cycle after reset: resp %0d data %h", rd.resp, rd.data));
    sync_staging(stage, word);
    wait_init("reset 2");
    regs.read_reg(staging_addr(stage), value);
    check_eq("reset 2: staging word written W first after reset", value, word);
    check_idle_after_reset("reset 2");
    cycles(200);

    // 3: W of a doorbell taken, its AW never offered; AW first after reset
    word = macl_regs_doorbell(OP_DELETE_RULE, random_index(0), 0, 0);
    raw_w(word, 4'hF, rng.below(3), w_edge);
    cycles(rng.below(4));
    check(tb_if.s_axi_bvalid_o !== 1'b1, "reset 3: B offered with no AW");
    reset_now(2 + rng.below(4), "reset 3");
    stage = full_staging_word();
    value = rng.next32();
    release_reset();
    fork
      raw_write(staging_addr(stage), value, 4'hF, 0, 1 + rng.below(3), rng.below(3), wr);
      raw_read(reg_addr("STATUS"), 0, rng.below(3), rd);
    join
    check(wr.resp == RESP_OKAY, $sformatf("reset 3: staging write answered %0d", wr.resp));
    check(rd.resp == RESP_OKAY && !$isunknown(rd.data), $sformatf(
          "reset 3: STATUS read in the first cycle after reset: resp %0d data %h", rd.resp, rd.data
          ));
    sync_staging(stage, value);
    wait_init("reset 3");
    regs.read_reg(staging_addr(stage), word);
    check_eq("reset 3: staging word written AW first after reset", word, value);
    check_idle_after_reset("reset 3");
    cycles(200);

    // 4: every register away from its reset value, queue and readback busy,
    // CTRL write waiting for BREADY, results waiting
    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    for (int d = 0; d < 2; d++) begin
      for (int k = 0; k < NUM_CHECKERS; k++) begin
        macl_bounds_t bounds;

        bounds.lower = 16'(1 + rng.below(60000));
        bounds.upper = 16'(rng.next32()) | 16'h1;
        regs.set_shadow(d, k, bounds);
      end
    end
    regs.set_bank_mode(1, MODE_IPV6, db);
    load_rules(6, written);
    traffic(0);
    drain();
    regs.set_default_action(rng.next32() | 32'h1);
    traffic(100, 30);
    stage_nonzero();
    regs.write_named("IRQ_ENABLE", reg_const("IRQ_ALL"));
    expect_refusal(15, 0, 0, 0, ERR_BAD_OPCODE, "reset 4: unknown opcode");
    regs.doorbell(OP_READ_RULE, written[0], 0, 0, db);
    check(db.resp == RESP_OKAY, "reset 4: Read rule refused");
    for (int i = 0; i < int'(QUEUE_DEPTH); i++) begin
      regs.doorbell(OP_WRITE_RULE, random_index(0), 0, 0, db);
      check(db.resp == RESP_OKAY || db.code == int'(ERR_QUEUE_FULL), "reset 4: Write rule refused");
    end
    regs.read_status(st);
    check(st.queue_level > 0 && st.rb_state != int'(RB_IDLE) && st.bank_mode[1] == MODE_IPV6,
          $sformatf("reset 4: STATUS %h before the reset", st.raw));
    env.mon.hold_low = 1;
    raw_write_request(reg_addr("CTRL"), 0, 4'hF, rng.below(3), rng.below(3), wr);
    wait_offered(1, 0, "reset 4");
    cycles(rng.below(6));
    check(tb_if.irq_o === 1'b1 && tb_if.res_valid_o === 1'b1 && tb_if.s_axi_bvalid_o === 1'b1,
          "reset 4: irq_o, a result and B not all pending");
    reset_now(2 + rng.below(4), "reset 4");
    env.mon.hold_low = 0;
    release_reset();
    raw_read(reg_addr("CTRL"), 0, rng.below(3), rd);
    check(rd.resp == RESP_OKAY && rd.data === reg_const("CTRL_RESET"), $sformatf(
          "reset 4: CTRL read in the first cycle after reset: resp %0d data %h", rd.resp, rd.data));
    wait_init("reset 4");
    check_reset_values("reset 4");

    // QUEUE_EMPTY is not set by the reset emptying the queue
    trace_irq.delete();
    trace_on = 1;
    cycles(300);
    trace_on = 0;
    foreach (trace_irq[e]) check(!trace_irq[e], $sformatf("irq_o high at edge %0d after reset", e));
    regs.read_named("IRQ_STATUS", value);
    check_eq("IRQ_STATUS 300 cycles after reset", value, 0);
    check_errors("reset 4, 300 cycles later", 0, 0);
    regs.read_named("STATUS", value);
    check_eq("STATUS 300 cycles after reset", value, reg_place("STATUS.INIT_DONE", 1));
    $display("[%s] four resets: B and R waiting, AW alone, W alone, every register changed",
             test_name);
  endtask

  // ==========================================================================
  // A second write or read offered before the first response
  // ==========================================================================
  int unsigned axi_order_reused;
  int          axi_order_used   [int];

  task automatic second_write(int kind);
    raw_write_t         wr1;
    raw_write_t         wr2;
    raw_read_t          rd;
    bit          [11:0] addr1;
    bit          [11:0] addr2;
    bit          [31:0] data1;
    bit          [31:0] data2;
    bit          [31:0] old1;
    bit          [31:0] old2;
    bit          [31:0] value;
    bit          [ 3:0] strb1;
    bit          [ 3:0] strb2;
    bit          [ 1:0] expect1;
    bit          [ 1:0] expect2;
    int                 word1;
    int                 word2;
    int                 index;
    int                 cmd;
    int                 model_code;
    int unsigned        hold1;
    bit                 requested;
    bit                 answered;
    bit          [11:0] read_only  [5];

    read_only = '{reg_addr("ID"), reg_addr("CONFIG"), reg_addr("RB_STATUS"), 12'h3F0, 12'h156};
    strb1 = 4'(rng.next32());
    strb2 = 4'(rng.next32());
    data1 = rng.next32();
    data2 = rng.next32();
    expect1 = RESP_OKAY;
    expect2 = RESP_OKAY;
    word1 = full_staging_word();
    word2 = word1;
    case (kind)
      0: begin
        addr1 = staging_addr(word1);
        addr2 = addr1;
      end
      1: begin
        addr1   = read_only[rng.below(5)];
        expect1 = RESP_SLVERR;
        addr2   = staging_addr(word2);
      end
      default: begin
        word1 = STG_ACTION;
        addr1 = staging_addr(word1);
        strb1 = 4'hF;
        do
        index = env.rs.by_type[MODE_IPV4][rng.below(env.rs.by_type[MODE_IPV4].size())];
        while (axi_order_used.exists(
            index
        ) && axi_order_used.size() < env.rs.by_type[MODE_IPV4].size());
        if (axi_order_used.exists(index)) axi_order_reused++;
        axi_order_used[index] = 1;
        addr2 = reg_addr("DOORBELL");
        data2 = macl_regs_doorbell(OP_WRITE_ACTION, index, rng.below(2), rng.below(2));
      end
    endcase
    old1 = regs.staging[word1];
    old2 = regs.staging[word2];
    hold1 = 12 + rng.below(16);
    requested = 0;
    answered = 0;

    // Keys keep flowing while B is held back, so results leave ahead of the
    // held response.
    traffic(70, 0);
    fork
      begin
        raw_write_request(addr1, data1, strb1, rng.below(3), rng.below(3), wr1);
        requested = 1;
        raw_write_response(hold1, wr1);
        answered = 1;
      end
      begin
        while (!requested) @(posedge clk_i);
        repeat (rng.below(3)) @(posedge clk_i);
        if (kind == 2) begin
          env.tl.set_staging(STG_ACTION, data1);
          cmd = env.tl.push(data2, model_code);
        end
        raw_write_request(addr2, data2, strb2, rng.below(3), rng.below(3), wr2);
        if (kind == 2) env.tl.set_w(cmd, wr2.w_edge);
        while (!answered) @(posedge clk_i);
        traffic(70, 0);
        raw_write_response(rng.below(4), wr2);
        if (kind == 2) env.tl.set_b(cmd, wr2.b_edge, wr2.resp != RESP_OKAY);
      end
      begin
        while (!requested) @(posedge clk_i);
        raw_read(reg_addr("ID"), rng.below(3), rng.below(2), rd);
      end
    join

    check(wr2.aw_edge >= wr1.b_edge && wr2.w_edge >= wr1.b_edge, $sformatf(
          "second write to %h: AW at edge %0d, W at edge %0d, before the B handshake of the first at edge %0d",
          addr2,
          wr2.aw_edge,
          wr2.w_edge,
          wr1.b_edge
          ));
    check(wr1.b_edge - wr1.offer_edge == longint'(hold1), "BREADY hold of the first write");
    check(rd.r_edge < wr1.b_edge && rd.resp == RESP_OKAY && rd.data === reg_const("ID_VALUE"),
          $sformatf(
          "ID read while B waited: R at edge %0d, B at edge %0d, resp %0d data %h",
          rd.r_edge,
          wr1.b_edge,
          rd.resp,
          rd.data
          ));
    check(wr1.resp == expect1, $sformatf(
          "first write to %h answered %0d, expected %0d", addr1, wr1.resp, expect1));
    case (kind)
      0: begin
        value = strobe_merge(strobe_merge(old1, data1, strb1), data2, strb2);
        check(wr2.resp == RESP_OKAY, "second write answered SLVERR");
        regs.read_reg(addr2, old2);
        check_eq($sformatf("staging word %0d after two writes", word2), old2, value);
        sync_staging(word2, value);
      end
      1: begin
        value = strobe_merge(old2, data2, strb2);
        check(wr2.resp == RESP_OKAY, "second write answered SLVERR");
        regs.read_reg(addr2, old2);
        check_eq($sformatf("staging word %0d after a refused write", word2), old2, value);
        sync_staging(word2, value);
      end
      default: begin
        macl_rule_t action_only;

        sync_staging(STG_ACTION, data1);
        check(wr2.resp == RESP_OKAY, "Write action behind a held B refused");
        if (wr2.resp == RESP_OKAY) begin
          action_only        = '0;
          action_only.action = data1;
          regs.note_command(OP_WRITE_ACTION, index, 0, 0, action_only);
          usb.action_from[index] = wr2.b_edge;
          usb.action_need[index] = data1;
        end
      end
    endcase
  endtask

  task automatic second_read();
    raw_read_t          rd1;
    raw_read_t          rd2;
    raw_write_t         wr;
    bit          [11:0] addr1;
    bit          [11:0] addr2;
    bit          [31:0] expect1;
    bit          [31:0] expect2;
    bit          [ 1:0] resp2;
    bit          [31:0] data;
    int                 word1;
    int                 word2;
    int                 word3;
    int unsigned        hold1;
    bit                 requested;
    bit                 answered;

    word1 = full_staging_word();
    do word2 = full_staging_word(); while (word2 == word1);
    do word3 = full_staging_word(); while (word3 == word1 || word3 == word2);
    if (rng.chance(30)) begin
      addr1   = reg_addr("ID");
      expect1 = reg_const("ID_VALUE");
    end else begin
      addr1   = staging_addr(word1);
      expect1 = regs.staging[word1];
    end
    if (rng.chance(30)) begin
      addr2   = 12'h3F4;
      expect2 = 0;
      resp2   = RESP_SLVERR;
    end else begin
      addr2   = staging_addr(word2);
      expect2 = regs.staging[word2];
      resp2   = RESP_OKAY;
    end
    data = rng.next32();
    hold1 = 12 + rng.below(16);
    requested = 0;
    answered = 0;

    fork
      begin
        logic   [31:0] rdata;
        bit     [ 1:0] rresp;
        longint        offer_edge;
        longint        r_edge;
        longint        ar_edge;

        raw_ar(addr1, rng.below(3), ar_edge);
        requested = 1;
        raw_r(hold1, rdata, rresp, offer_edge, r_edge);
        rd1.ar_edge = ar_edge;
        rd1.data = rdata;
        rd1.resp = rresp;
        rd1.offer_edge = offer_edge;
        rd1.r_edge = r_edge;
        answered = 1;
      end
      begin
        logic   [31:0] rdata;
        bit     [ 1:0] rresp;
        longint        offer_edge;
        longint        r_edge;
        longint        ar_edge;

        while (!requested) @(posedge clk_i);
        repeat (rng.below(3)) @(posedge clk_i);
        raw_ar(addr2, 0, ar_edge);
        while (!answered) @(posedge clk_i);
        raw_r(rng.below(3), rdata, rresp, offer_edge, r_edge);
        rd2.ar_edge = ar_edge;
        rd2.data = rdata;
        rd2.resp = rresp;
        rd2.offer_edge = offer_edge;
        rd2.r_edge = r_edge;
      end
      begin
        while (!requested) @(posedge clk_i);
        raw_write(staging_addr(word3), data, 4'hF, rng.below(2), rng.below(2), rng.below(2), wr);
      end
    join

    check(rd2.ar_edge >= rd1.r_edge, $sformatf(
          "second read of %h: AR at edge %0d, before the R handshake of the first at edge %0d",
          addr2,
          rd2.ar_edge,
          rd1.r_edge
          ));
    check(rd1.r_edge - rd1.offer_edge == longint'(hold1), "RREADY hold of the first read");
    check(rd1.resp == RESP_OKAY && rd1.data === expect1, $sformatf(
          "first read of %h: resp %0d data %h, expected %h", addr1, rd1.resp, rd1.data, expect1));
    check(rd2.resp == resp2 && rd2.data === expect2, $sformatf(
          "second read of %h: resp %0d data %h, expected resp %0d data %h",
          addr2,
          rd2.resp,
          rd2.data,
          resp2,
          expect2
          ));
    check(wr.b_edge < rd1.r_edge && wr.resp == RESP_OKAY, $sformatf(
          "write while R waited: B at edge %0d, R at edge %0d, resp %0d",
          wr.b_edge,
          rd1.r_edge,
          wr.resp
          ));
    sync_staging(word3, data);
    regs.read_reg(staging_addr(word3), expect1);
    check_eq("staging word written while R waited", expect1, data);
  endtask

  task automatic test_axi_order();
    int written[$];

    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    load_rules(16, written);
    regs.wait_idle();
    traffic(70, 0);
    focus_percent = 60;
    axi_order_reused = 0;
    for (int n = 0; n < 64; n++) begin
      if (n % 4 == 3) second_read();
      else second_write(n % 4);
      cycles(rng.below(8));
    end
    regs.wait_idle();
    cycles(200);
    $display(
        "[%s] 48 writes and 16 reads offered before the response of the one ahead, %0d Write action indices reused, %0d directed action checks",
        test_name, axi_order_reused, usb.directed_checked);
    check(usb.directed_checked > 0, "no key hit an index written behind a held B");
  endtask

  // ==========================================================================
  // Register writes against key_ready_o, irq_o and racing reads
  // ==========================================================================
  task automatic test_write_timing();
    raw_write_t          wr;
    raw_read_t           rd;
    macl_upd_db_t        db;
    bit           [31:0] data;
    bit           [31:0] old_value;
    bit           [31:0] new_value;
    bit           [31:0] mask;
    bit           [31:0] enable;
    bit           [31:0] cmd_error;
    bit           [ 3:0] strb;
    bit           [11:0] addr;
    bit                  level;
    bit                  new_level;
    longint              from;
    longint              to;
    longint              change;
    int                  decided;
    int                  written   [$];
    int                  offsets   [int];
    int                  word;
    int                  cmd;
    int                  code;
    string               what;

    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    load_rules(8, written);
    regs.wait_idle();
    decided = 0;

    // CTRL.INTAKE_EN reaches key_ready_o in the cycle B is first offered.
    // With the engine idle and results taken at once, key_ready_o is
    // INTAKE_EN itself.
    traffic(100, 30);
    cycles(40);
    trace_ready.delete();
    trace_on = 1;
    cycles(2);
    from  = longint'(tb_if.cycle);
    level = 1;
    for (int i = 0; i < 24; i++) begin
      new_level = rng.chance(80) ? !level : level;
      data      = rng.next32();
      data[0]   = new_level;
      strb      = 4'(rng.next32()) | 4'h1;
      raw_write(reg_addr("CTRL"), data, strb, rng.below(4), rng.below(4), rng.chance(50
                ) ? 0 : rng.below(10), wr);
      check(wr.resp == RESP_OKAY, "CTRL write refused");
      cycles(4 + rng.below(8));
      to = longint'(tb_if.cycle) - 1;
      what = $sformatf(
          "CTRL write %0d (W %0d, B first offered %0d, B %0d)",
          i,
          wr.w_edge,
          wr.offer_edge,
          wr.b_edge
      );
      trace_change(0, from, to, level, new_level, what, change);
      if (level != new_level) begin
        check(change == wr.offer_edge, $sformatf("%s: key_ready_o changed at edge %0d", what, change
              ));
      end
      level = new_level;
      from  = to + 1;
    end
    trace_on = 0;
    if (!level) regs.write_named("CTRL", reg_place("CTRL.INTAKE_EN", 1));
    cycles(40);

    // IRQ_ENABLE against a set CMD_ERROR: irq_o follows the register by one
    // cycle, and the register changes between the W and B handshakes
    traffic(60, 30);
    cmd_error = reg_place("IRQ.CMD_ERROR", 1);
    regs.write_named("IRQ_ENABLE", 0);
    regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
    expect_refusal(8 + rng.below(8), rng.below(4096), 0, 0, ERR_BAD_OPCODE, "unknown opcode");
    regs.read_named("IRQ_STATUS", data);
    check_eq("IRQ_STATUS after an unknown opcode", data, cmd_error);
    enable = 0;
    level  = 0;
    trace_irq.delete();
    trace_on = 1;
    cycles(2);
    from = longint'(tb_if.cycle);
    for (int i = 0; i < 20; i++) begin
      data      = (rng.next32() & ~cmd_error) | ((enable & cmd_error) ^ cmd_error);
      strb      = 4'(rng.next32()) | 4'h1;
      new_value = strobe_merge(enable, data, strb) & reg_const("IRQ_ALL");
      new_level = (new_value & cmd_error) != 0;
      fork
        raw_write(reg_addr("IRQ_ENABLE"), data, strb, rng.below(3), rng.below(3), rng.below(8), wr);
        raw_read(reg_addr("IRQ_ENABLE"), rng.below(8), rng.below(3), rd);
      join
      check(wr.resp == RESP_OKAY, "IRQ_ENABLE write refused");
      check_race($sformatf("IRQ_ENABLE write %0d", i), rd, wr, reg_const("IRQ_ALL"), enable,
                 new_value, decided);
      cycles(4 + rng.below(6));
      to   = longint'(tb_if.cycle) - 1;
      what = $sformatf("IRQ_ENABLE write %0d (W %0d, B %0d)", i, wr.w_edge, wr.b_edge);
      trace_change(1, from, to, level, new_level, what, change);
      if (level != new_level) begin
        check(change >= wr.w_edge + 2 && change <= wr.b_edge + 2, $sformatf(
              "%s: irq_o changed at edge %0d", what, change));
        offsets[int'(change-wr.w_edge)] = 1;
      end
      enable = new_value;
      level  = new_level;
      from   = to + 1;
    end
    trace_on = 0;

    // CMD_ERROR set by a refused doorbell and cleared by W1C, irq_o enabled
    regs.write_named("IRQ_ENABLE", cmd_error);
    regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
    regs.write_named("ERROR", reg_const("ERROR_ALL"));
    trace_irq.delete();
    trace_on = 1;
    cycles(4);
    from  = longint'(tb_if.cycle);
    level = 0;
    for (int i = 0; i < 16; i++) begin
      // set, sometimes twice in a row
      for (int j = 0; j < ((i % 3 == 2) ? 2 : 1); j++) begin
        data = macl_regs_doorbell(rng.chance(50) ? 0 : 7 + rng.below(9), rng.below(4096),
                                  rng.below(2), rng.below(2));
        cmd = env.tl.push(data, code);
        fork
          begin
            raw_write_request(reg_addr("DOORBELL"), data, 4'(rng.next32()), rng.below(3), rng.below(
                              3), wr);
            env.tl.set_w(cmd, wr.w_edge);
            raw_write_response(rng.below(10), wr);
            env.tl.set_b(cmd, wr.b_edge, wr.resp != RESP_OKAY);
          end
          raw_read(reg_addr("IRQ_STATUS"), rng.below(10), rng.below(3), rd);
        join
        check(wr.resp == RESP_SLVERR, "unknown opcode accepted");
        check(rd.resp == RESP_OKAY, "IRQ_STATUS read refused");
        if (rd.ar_edge > wr.b_edge) begin
          check((rd.data & cmd_error) != 0, $sformatf(
                "IRQ_STATUS %h read with AR at edge %0d after the B handshake at %0d of a refused doorbell",
                rd.data,
                rd.ar_edge,
                wr.b_edge
                ));
          decided++;
        end
        cycles(4 + rng.below(6));
        to   = longint'(tb_if.cycle) - 1;
        what = $sformatf("refused doorbell %0d.%0d (W %0d, B %0d)", i, j, wr.w_edge, wr.b_edge);
        trace_change(1, from, to, level, 1, what, change);
        if (level == 0) begin
          check(change >= wr.w_edge + 2 && change <= wr.b_edge + 2, $sformatf(
                "%s: irq_o rose at edge %0d", what, change));
          offsets[int'(change-wr.w_edge)] = 1;
          $display("[%s] irq_o rose %0d edges after W, %0d after B first offered", test_name,
                   change - wr.w_edge, change - wr.offer_edge);
        end
        level = 1;
        from  = to + 1;
      end

      // clear with a racing read of IRQ_STATUS
      strb = 4'(rng.next32()) | 4'h1;
      data = rng.next32() | cmd_error;
      fork
        raw_write(reg_addr("IRQ_STATUS"), data, strb, rng.below(3), rng.below(3), rng.below(10),
                  wr);
        raw_read(reg_addr("IRQ_STATUS"), rng.below(8), rng.below(3), rd);
      join
      check(wr.resp == RESP_OKAY, "IRQ_STATUS write refused");
      check_race($sformatf("IRQ_STATUS clear %0d", i), rd, wr, reg_const("IRQ_ALL"), cmd_error, 0,
                 decided);
      cycles(4 + rng.below(6));
      to   = longint'(tb_if.cycle) - 1;
      what = $sformatf("CMD_ERROR clear %0d (W %0d, B %0d)", i, wr.w_edge, wr.b_edge);
      trace_change(1, from, to, 1, 0, what, change);
      check(change >= wr.w_edge + 2 && change <= wr.b_edge + 2, $sformatf(
            "%s: irq_o fell at edge %0d", what, change));
      offsets[int'(change-wr.w_edge)] = 1;
      level = 0;
      from = to + 1;
    end
    trace_on = 0;
    regs.write_named("IRQ_ENABLE", 0);
    regs.write_named("ERROR", reg_const("ERROR_ALL"));

    // reads racing writes of DEFAULT_ACTION, shadow bounds, IRQ_ENABLE and
    // CTRL; no key is in flight, so the model may take the default at once
    traffic(0);
    drain();
    for (int i = 0; i < 48; i++) begin
      word = rng.below(4);
      case (word)
        0: begin
          addr = reg_addr("DEFAULT_ACTION");
          mask = '1;
        end
        1: begin
          addr = reg_addr(rng.chance(50) ? "SRC_SHADOW" : "DST_SHADOW", rng.below(NUM_CHECKERS));
          mask = '1;
        end
        2: begin
          addr = reg_addr("IRQ_ENABLE");
          mask = reg_const("IRQ_ALL");
        end
        default: begin
          addr = reg_addr("CTRL");
          mask = macl_regs_field_mask("CTRL.INTAKE_EN");
        end
      endcase
      regs.read_reg(addr, old_value);
      data = rng.next32();
      strb = 4'(rng.next32()) | 4'h1;
      new_value = strobe_merge(old_value, data, strb) & mask;
      fork
        raw_write(addr, data, strb, rng.below(3), rng.below(3), rng.below(12), wr);
        raw_read(addr, rng.below(10), rng.below(3), rd);
      join
      check(wr.resp == RESP_OKAY, $sformatf("write of %h refused", addr));
      check_race($sformatf("register %h", addr), rd, wr, mask, old_value, new_value, decided);
      regs.read_reg(addr, data);
      check_eq($sformatf("register %h after the race", addr), data, new_value);
      if (word == 0) env.tl.set_default_action(new_value);
      if (word == 1) begin
        int dir;
        int number;

        dir = (addr >= reg_addr("DST_SHADOW", 0)) ? 1 : 0;
        number = int'(addr - reg_addr(dir == 0 ? "SRC_SHADOW" : "DST_SHADOW", 0)) / 4;
        regs.shadow[dir][number] = new_value;
        env.tl.set_shadow(dir, number, new_value);
      end
    end
    regs.write_named("CTRL", reg_place("CTRL.INTAKE_EN", 1));
    regs.write_named("IRQ_ENABLE", 0);
    traffic(60, 30);
    cycles(300);
    begin
      string text;

      text = "";
      foreach (offsets[k]) text = {text, $sformatf(" %0d", k)};
      $display("[%s] MEASURED irq_o change after the W handshake of its write, in edges:%s",
               test_name, text);
    end
    $display("[%s] %0d racing reads decided by the W or B handshake", test_name, decided);
    check(decided >= 20, "too few racing reads fell outside the W to B window");
  endtask

  // ==========================================================================
  // BAD_INDEX for an index of 4R or more (reduced builds)
  // ==========================================================================
  task automatic test_index_range();
    macl_upd_db_t            db;
    macl_upd_status_t        st;
    macl_upd_status_t        st_after;
    bit               [31:0] rb_before;
    bit               [31:0] rb_after;
    bit               [31:0] value;
    int                      written   [$];
    int                      ops       [4];
    int                      op;
    int                      live;
    int                      bad;
    int                      state;
    int                      aliased;
    longint                  at_edge;

    if (NumRules >= 4096) fail("index_range needs a build with fewer than 4,096 rules");
    ops = '{OP_WRITE_RULE, OP_DELETE_RULE, OP_WRITE_ACTION, OP_READ_RULE};
    env.rgen.gen_bounds(env.rs);
    regs.load_bounds(env.rs.bounds);
    load_rules(12, written);
    regs.wait_idle();
    traffic(70, 30);
    focus_percent = 60;
    stage_nonzero();
    aliased = 0;
    for (int n = 0; n < 24; n++) begin
      op   = ops[n%4];
      live = written[rng.below(written.size())];
      if (rng.chance(50)) begin
        bad = int'(NumRules) * (1 + int'(rng.below(4096 / NumRules - 1))) + live;
        aliased++;
      end else begin
        bad = int'(NumRules) + int'(rng.below(4096 - NumRules));
      end

      // some passes with a readback held in DONE
      if (n % 3 == 1) begin
        regs.doorbell(OP_READ_RULE, written[rng.below(written.size())], 0, 0, db);
        check(db.resp == RESP_OKAY, "Read rule refused");
        regs.wait_readback(state, at_edge);
        check_eq("readback state", state, RB_DONE);
      end
      regs.wait_queue_empty();
      regs.write_named("ERROR", reg_const("ERROR_ALL"));
      regs.write_named("IRQ_STATUS", reg_const("IRQ_ALL"));
      regs.read_status(st);
      regs.read_named("RB_STATUS", rb_before);

      expect_refusal(op, bad, rng.below(2), rng.below(2), ERR_BAD_INDEX, $sformatf(
                     "opcode %0d on index %0d", op, bad));
      check_errors($sformatf("opcode %0d on index %0d", op, bad), macl_regs_error_bit(ERR_BAD_INDEX
                   ), ERR_BAD_INDEX);
      regs.read_named("IRQ_STATUS", value);
      check_eq("IRQ_STATUS.CMD_ERROR after BAD_INDEX", reg_field("IRQ.CMD_ERROR", value), 1);
      regs.read_status(st_after);
      check_eq("QUEUE_LEVEL after BAD_INDEX", st_after.queue_level, 0);
      check_eq("RB_STATE after BAD_INDEX", st_after.rb_state, st.rb_state);
      regs.read_named("RB_STATUS", rb_after);
      check_eq("RB_STATUS after BAD_INDEX", rb_after, rb_before);
      if (st.rb_state == int'(RB_DONE)) begin
        regs.check_readback();
        regs.release_readback();
      end
      if (n % 6 == 5) check_staging($sformatf("after BAD_INDEX on %0d", bad));
    end

    // a full queue does not hide BAD_INDEX
    regs.write_named("ERROR", reg_const("ERROR_ALL"));
    for (int i = 0; i < int'(QUEUE_DEPTH); i++) begin
      regs.doorbell(OP_WRITE_RULE, random_index(1), 0, 0, db);
      check(db.resp == RESP_OKAY, $sformatf("Write rule %0d of the burst refused", i));
    end
    expect_refusal(ops[rng.below(3)], int'(NumRules) + int'(rng.below(4096 - NumRules)), 0, 0,
                   ERR_BAD_INDEX, "queue command on a bad index with the queue full");
    regs.read_status(st);
    check(st.queue_level <= int'(QUEUE_DEPTH), "QUEUE_LEVEL above QueueDepth");

    // commands that ignore INDEX take any value
    regs.doorbell(OP_COMMIT_CHECKERS, int'(NumRules) + int'(rng.below(4096 - NumRules)), 0, 0, db);
    check(db.resp == RESP_OKAY, "Commit checkers with an index of 4R or more refused");
    regs.wait_idle();
    check_staging("end");

    // rules sharing the low index bits are untouched
    foreach (written[i]) begin
      if (i >= 6) break;
      regs.read_rule(written[i], state);
      check_eq("readback of a rule aliased by a bad index", state, RB_DONE);
      check_eq("model valid bit of an untouched rule", regs.rb_flags[0], 1);
    end
    $display("[%s] 24 doorbells on indices of 4R or more (%0d aliasing a live rule) refused",
             test_name, aliased);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task automatic run_regs_test(string name);
    case (name)
      "error_code":      test_error_code();
      "readback_states": test_readback_states();
      "reset_regs":      test_reset_regs();
      "axi_order":       test_axi_order();
      "write_timing":    test_write_timing();
      "index_range":     test_index_range();
      default:           fail($sformatf("unknown test %s", name));
    endcase
  endtask
