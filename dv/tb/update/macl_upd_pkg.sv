// ============================================================================
// macl_upd_pkg.sv
// Register layer and update scoreboard of the update bench
// ============================================================================

package macl_upd_pkg;

  import macl_pkg::*;
  import macl_model_pkg::*;
  import macl_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Register header through DPI
  // --------------------------------------------------------------------------
  import "DPI-C" function int macl_regs_offset(
    input string name,
    input int    k
  );
  import "DPI-C" function int unsigned macl_regs_field_mask(input string name);
  import "DPI-C" function int macl_regs_field_shift(input string name);
  import "DPI-C" function int unsigned macl_regs_constant(
    input  string name,
    output int    found
  );
  import "DPI-C" function int unsigned macl_regs_doorbell(
    input int opcode,
    input int index,
    input int bank,
    input int mode
  );
  import "DPI-C" function int unsigned macl_regs_ports(
    input int sport,
    input int dport
  );
  import "DPI-C" function int unsigned macl_regs_proto(
    input int value,
    input int mask
  );
  import "DPI-C" function int unsigned macl_regs_checker_sel(
    input int sport_use,
    input int sport_checker,
    input int dport_use,
    input int dport_checker
  );
  import "DPI-C" function int unsigned macl_regs_bounds(
    input int lower,
    input int upper
  );
  import "DPI-C" function int unsigned macl_regs_error_bit(input int code);
  import "DPI-C" function int macl_regs_rule_index(
    input int bank,
    input int module_sel,
    input int row,
    input int log2_rules
  );

  // A name the header lacks stops the test, because its check cannot run
  function automatic void die(string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "TEST FAILED: %s", msg);
  endfunction

  function automatic bit [11:0] reg_addr(string name, int k = 0);
    int offset;

    offset = macl_regs_offset(name, k);
    if (offset < 0 || offset >= 4096 || offset % 4 != 0) begin
      die($sformatf("register header: no usable offset for %s[%0d] (%0d)", name, k, offset));
    end
    return 12'(offset);
  endfunction

  function automatic int unsigned reg_field(string name, bit [31:0] value);
    int unsigned mask;
    int          shift;

    mask  = macl_regs_field_mask(name);
    shift = macl_regs_field_shift(name);
    if (mask == 0 || shift < 0) die($sformatf("register header: no field %s", name));
    return (value & mask) >> shift;
  endfunction

  function automatic bit [31:0] reg_place(string name, int unsigned value);
    int unsigned mask;
    int          shift;

    mask  = macl_regs_field_mask(name);
    shift = macl_regs_field_shift(name);
    if (mask == 0 || shift < 0) die($sformatf("register header: no field %s", name));
    return (value << shift) & mask;
  endfunction

  function automatic int unsigned reg_const(string name);
    int          found;
    int unsigned value;

    value = macl_regs_constant(name, found);
    if (found == 0) die($sformatf("register header: no constant %s", name));
    return value;
  endfunction

  // Register value after a write with byte strobes
  function automatic bit [31:0] strobe_merge(bit [31:0] old_value, bit [31:0] data,
                                             bit [3:0] strb);
    bit [31:0] value;

    value = old_value;
    for (int i = 0; i < 4; i++) if (strb[i]) value[8*i+:8] = data[8*i+:8];
    return value;
  endfunction

  // Staging word k of the model lives at the register named here
  function automatic bit [11:0] staging_addr(int word, bit readback = 0);
    string prefix;

    prefix = readback ? "RB_" : "";
    case (word)
      0, 1, 2, 3:     return reg_addr({prefix, "SRC_VALUE"}, word);
      4, 5, 6, 7:     return reg_addr({prefix, "SRC_MASK"}, word - 4);
      8, 9, 10, 11:   return reg_addr({prefix, "DST_VALUE"}, word - 8);
      12, 13, 14, 15: return reg_addr({prefix, "DST_MASK"}, word - 12);
      16:             return reg_addr({prefix, "PORT_VALUE"});
      17:             return reg_addr({prefix, "PORT_MASK"});
      18:             return reg_addr({prefix, "PROTO"});
      19:             return reg_addr({prefix, "CHECKER_SEL"});
      default:        return reg_addr({prefix, "ACTION"});
    endcase
  endfunction

  // Staging words of a rule, encoded with the header's helpers
  function automatic void rule_words(macl_rule_t r, output bit [31:0] words[STAGING_WORDS]);
    for (int k = 0; k < 4; k++) begin
      words[STG_SRC_VALUE+k] = r.src_value[32*k+:32];
      words[STG_SRC_MASK+k]  = r.src_mask[32*k+:32];
      words[STG_DST_VALUE+k] = r.dst_value[32*k+:32];
      words[STG_DST_MASK+k]  = r.dst_mask[32*k+:32];
    end
    words[STG_PORT_VALUE] = macl_regs_ports(int'(r.sport_value), int'(r.dport_value));
    words[STG_PORT_MASK] = macl_regs_ports(int'(r.sport_mask), int'(r.dport_mask));
    words[STG_PROTO] = macl_regs_proto(int'(r.proto_value), int'(r.proto_mask));
    words[STG_CHECKER_SEL] = macl_regs_checker_sel(
        int'(r.sport_use_checker),
        int'(r.sport_checker),
        int'(r.dport_use_checker),
        int'(r.dport_checker)
    );
    words[STG_ACTION] = r.action;
  endfunction

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef enum int {
    ORDER_RANDOM   = 0,
    ORDER_AW_FIRST = 1,
    ORDER_W_FIRST  = 2,
    ORDER_TOGETHER = 3
  } macl_upd_order_e;

  typedef struct {
    int         queue_level;
    bit         busy;
    bit         init_done;
    int         rb_state;
    macl_mode_e bank_mode[NUM_BANKS];
    bit [31:0]  raw;
  } macl_upd_status_t;

  typedef struct {
    bit [1:0] resp;
    int       code;
    int       cmd;
    longint   w_edge;
    longint   b_edge;
  } macl_upd_db_t;

  typedef bit [31:0] macl_upd_word_t;
  typedef bit [11:0] macl_upd_addr_t;
  typedef bit [3:0] macl_upd_strb_t;
  typedef macl_upd_word_t macl_upd_words_t[STAGING_WORDS];
  typedef macl_upd_addr_t macl_upd_addrs_t[STAGING_WORDS];
  typedef macl_bounds_t macl_upd_bounds_t[2][NUM_CHECKERS];
  typedef bit [32*STAGING_WORDS-1:0] macl_upd_fields_t;

  typedef struct {
    macl_result_t got;
    longint       at_edge;
    bit           strict;
  } macl_upd_held_t;

  // ==========================================================================
  // macl_upd_regs
  // ==========================================================================
  // Register accesses by header name. Doorbells keep the shared timeline in
  // step exactly as the environment's own master does.
  class macl_upd_regs;
    virtual macl_tb_if vif;
    macl_axi_master    axi;
    macl_timeline      tl;
    macl_ruleset       rs;
    macl_rng           rng;
    int                errors;
    int                max_report       = 20;
    int unsigned       timeout          = 4000;
    int unsigned       rb_limit         = 60000;
    bit                wr_busy;
    bit                rd_busy;
    longint            last_ar_edge;
    longint            last_aw_edge;
    longint            last_w_edge;
    longint            last_b_edge;
    macl_upd_words_t   staging;
    macl_upd_bounds_t  shadow;

    // pacing limits; stress replaces the environment master by the paced one
    bit                stress;
    int unsigned       gap_max          = 6;
    int unsigned       b_delay_max      = 3;
    int unsigned       r_pacing         = 0;

    // doorbell statistics
    int                doorbells;
    int                refused[int];
    longint            commit_min;
    longint            commit_max;
    longint            longest_refusal;

    // readback expected at the last accepted Read rule
    int                rb_index;
    int                rb_flags;
    macl_mode_e        rb_mode;
    macl_upd_fields_t  rb_fields;

    function new(virtual macl_tb_if vif, macl_axi_master axi, macl_timeline tl, macl_ruleset rs,
                 macl_rng rng);
      this.vif = vif;
      this.axi = axi;
      this.tl  = tl;
      this.rs  = rs;
      this.rng = rng;
      reset_cache();
      clear_stats();
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= max_report) $display("[%0t] REGS ERROR: %s", $time, msg);
    endfunction

    function void clear_stats();
      doorbells = 0;
      refused.delete();
      commit_min      = 64'h7FFFFFFFFFFFFFFF;
      commit_max      = 0;
      longest_refusal = 0;
    endfunction

    function int refusals(int code);
      return refused.exists(code) ? refused[code] : 0;
    endfunction

    // Staging, shadow bounds and the checkers of the rule set are 0 after reset
    function void reset_cache();
      foreach (staging[k]) staging[k] = '0;
      foreach (shadow[d, k]) shadow[d][k] = '0;
      axi.reset_cache();
    endfunction

    // ------------------------------------------------------------------------
    // Channel level
    // ------------------------------------------------------------------------
    // Write with the channel order given. Delays count edges before valid.
    task automatic write_ordered(bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                                 int unsigned aw_delay, int unsigned w_delay, int unsigned b_delay,
                                 output bit [1:0] resp, input int track_cmd = 0);
      longint      aw_edge;
      longint      w_edge;
      longint      b_edge;
      int unsigned waited_aw;
      int unsigned waited_w;

      fork
        begin
          repeat (aw_delay) @(posedge vif.clk_i);
          vif.s_axi_awvalid_i <= 1'b1;
          vif.s_axi_awaddr_i  <= addr;
          vif.s_axi_awprot_i  <= 3'(rng.next32());
          waited_aw = 0;
          do begin
            @(posedge vif.clk_i);
            if (++waited_aw > timeout) begin
              error($sformatf("AW handshake timeout at %h", addr));
              break;
            end
          end while (vif.s_axi_awready_o !== 1'b1);
          aw_edge = longint'(vif.cycle);
          vif.s_axi_awvalid_i <= 1'b0;
          vif.s_axi_awaddr_i  <= 12'(rng.next32());
        end
        begin
          repeat (w_delay) @(posedge vif.clk_i);
          vif.s_axi_wvalid_i <= 1'b1;
          vif.s_axi_wdata_i  <= data;
          vif.s_axi_wstrb_i  <= strb;
          waited_w = 0;
          do begin
            @(posedge vif.clk_i);
            if (++waited_w > timeout) begin
              error($sformatf("W handshake timeout at %h", addr));
              break;
            end
          end while (vif.s_axi_wready_o !== 1'b1);
          w_edge = longint'(vif.cycle);
          if (track_cmd > 0) tl.set_w(track_cmd, w_edge);
          vif.s_axi_wvalid_i <= 1'b0;
          vif.s_axi_wdata_i  <= rng.next32();
        end
      join

      repeat (b_delay) @(posedge vif.clk_i);
      vif.s_axi_bready_i <= 1'b1;
      begin
        int unsigned       waited;
        bit          [1:0] first_resp;
        bit                seen;

        waited = 0;
        seen   = 0;
        forever begin
          @(posedge vif.clk_i);
          if (vif.s_axi_bvalid_o === 1'b1) begin
            if (!seen) first_resp = vif.s_axi_bresp_o;
            else if (vif.s_axi_bresp_o !== first_resp)
              error($sformatf("BRESP changed while valid at %h", addr));
            seen = 1;
            if (vif.s_axi_bready_i === 1'b1) break;
          end
          if (++waited > timeout) begin
            error($sformatf("B timeout at %h", addr));
            break;
          end
        end
      end
      resp   = vif.s_axi_bresp_o;
      b_edge = longint'(vif.cycle);
      vif.s_axi_bready_i <= 1'b0;
      last_aw_edge = aw_edge;
      last_w_edge  = w_edge;
      last_b_edge  = b_edge;
    endtask

    // Read with AR and R pacing; data must hold still while R waits
    task automatic read_paced(bit [11:0] addr, int unsigned ar_delay, int unsigned r_delay,
                              output bit [31:0] data, output bit [1:0] resp);
      longint        ar_edge;
      int            waited;
      bit            seen;
      bit     [31:0] first_data;
      bit     [ 1:0] first_resp;

      repeat (ar_delay) @(posedge vif.clk_i);
      vif.s_axi_arvalid_i <= 1'b1;
      vif.s_axi_araddr_i  <= addr;
      vif.s_axi_arprot_i  <= 3'(rng.next32());
      waited = 0;
      do begin
        @(posedge vif.clk_i);
        if (++waited > int'(timeout)) begin
          error($sformatf("AR handshake timeout at %h", addr));
          break;
        end
      end while (vif.s_axi_arready_o !== 1'b1);
      ar_edge = longint'(vif.cycle);
      last_ar_edge = ar_edge;
      vif.s_axi_arvalid_i <= 1'b0;
      vif.s_axi_araddr_i  <= 12'(rng.next32());

      waited = 0;
      seen   = 0;
      forever begin
        if (waited >= r_delay) vif.s_axi_rready_i <= 1'b1;
        @(posedge vif.clk_i);
        if (vif.s_axi_rvalid_o === 1'b1) begin
          if (!seen) begin
            first_data = vif.s_axi_rdata_o;
            first_resp = vif.s_axi_rresp_o;
          end else if (vif.s_axi_rdata_o !== first_data || vif.s_axi_rresp_o !== first_resp) begin
            error($sformatf("R payload changed while valid at %h", addr));
          end
          seen = 1;
          if (vif.s_axi_rready_i === 1'b1) break;
        end
        if (++waited > int'(timeout)) begin
          error($sformatf("R timeout at %h", addr));
          break;
        end
      end
      data = vif.s_axi_rdata_o;
      resp = vif.s_axi_rresp_o;
      vif.s_axi_rready_i <= 1'b0;
    endtask

    task automatic lock_write();
      while (wr_busy) @(posedge vif.clk_i);
      wr_busy = 1;
    endtask

    task automatic lock_read();
      while (rd_busy) @(posedge vif.clk_i);
      rd_busy = 1;
    endtask

    task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp,
                         input int track_cmd = 0, input macl_upd_order_e order = ORDER_RANDOM);
      int unsigned gap;

      lock_write();
      if (stress && order == ORDER_RANDOM) order = macl_upd_order_e'(1 + rng.below(3));
      gap = 1 + rng.below(gap_max);
      case (order)
        ORDER_AW_FIRST:
        write_ordered(addr, data, strb, 0, gap, rng.below(b_delay_max), resp, track_cmd);
        ORDER_W_FIRST:
        write_ordered(addr, data, strb, gap, 0, rng.below(b_delay_max), resp, track_cmd);
        ORDER_TOGETHER:
        write_ordered(addr, data, strb, 0, 0, rng.below(b_delay_max), resp, track_cmd);
        default: begin
          axi.write(addr, data, strb, resp, track_cmd);
          last_w_edge = axi.last_w_edge;
          last_b_edge = axi.last_b_edge;
        end
      endcase
      wr_busy = 0;
    endtask

    task automatic read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                        input int unsigned pacing = 0);
      lock_read();
      if (stress && pacing == 0) pacing = r_pacing;
      if (pacing == 0) axi.read(addr, data, resp);
      else read_paced(addr, rng.below(pacing + 1), rng.below(pacing + 1), data, resp);
      rd_busy = 0;
    endtask

    task automatic write_reg(
        bit [11:0] addr, bit [31:0] data, input bit [1:0] expect_resp = RESP_OKAY,
        input macl_upd_order_e order = ORDER_RANDOM, input bit [3:0] strb = 4'hF);
      bit [1:0] resp;

      write(addr, data, strb, resp, 0, order);
      if (resp !== expect_resp) begin
        error($sformatf("write %h <= %h: resp %0d, expected %0d", addr, data, resp, expect_resp));
      end
    endtask

    task automatic read_reg(bit [11:0] addr, output bit [31:0] data,
                            input bit [1:0] expect_resp = RESP_OKAY, input int unsigned pacing = 0);
      bit [1:0] resp;

      read(addr, data, resp, pacing);
      if (resp !== expect_resp) begin
        error($sformatf("read %h: resp %0d, expected %0d", addr, resp, expect_resp));
      end
    endtask

    task automatic read_named(string name, output bit [31:0] data, input int k = 0);
      read_reg(reg_addr(name, k), data);
    endtask

    task automatic write_named(string name, bit [31:0] data, input int k = 0);
      write_reg(reg_addr(name, k), data);
    endtask

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    task automatic read_status(output macl_upd_status_t st);
      bit [31:0] value;

      read_named("STATUS", value);
      st.raw          = value;
      st.queue_level  = int'(reg_field("STATUS.QUEUE_LEVEL", value));
      st.busy         = 1'(reg_field("STATUS.BUSY", value));
      st.init_done    = 1'(reg_field("STATUS.INIT_DONE", value));
      st.rb_state     = int'(reg_field("STATUS.RB_STATE", value));
      st.bank_mode[0] = macl_mode_e'(reg_field("STATUS.BANK0_MODE", value));
      st.bank_mode[1] = macl_mode_e'(reg_field("STATUS.BANK1_MODE", value));
      if (st.queue_level > int'(QUEUE_DEPTH) ||
          st.busy != (st.queue_level > 0 || st.rb_state == int'(RB_BUSY))) begin
        error($sformatf("STATUS %h: BUSY does not follow QUEUE_LEVEL and RB_STATE", value));
      end
    endtask

    task automatic wait_status(string field, int unsigned value, int unsigned limit = 20000,
                               output longint at_edge);
      bit [31:0] raw;
      longint    start;

      start = longint'(vif.cycle);
      forever begin
        read_named("STATUS", raw);
        if (reg_field(field, raw) == value) break;
        if (longint'(vif.cycle) - start > longint'(limit)) begin
          error($sformatf(
                "%s stayed %0d for %0d cycles, expected %0d",
                field,
                reg_field(
                    field, raw
                ),
                limit,
                value
                ));
          break;
        end
      end
      at_edge = longint'(vif.cycle);
    endtask

    task automatic wait_queue_empty(int unsigned limit = 20000);
      longint at_edge;

      wait_status("STATUS.QUEUE_LEVEL", 0, limit, at_edge);
    endtask

    task automatic wait_idle(int unsigned limit = 80000);
      longint at_edge;

      wait_status("STATUS.BUSY", 0, limit, at_edge);
    endtask

    // ------------------------------------------------------------------------
    // Staging and checkers
    // ------------------------------------------------------------------------
    task automatic stage_word(int word, bit [31:0] value, bit force_write = 0);
      if (!force_write && staging[word] == value) return;
      write_reg(staging_addr(word), value);
      staging[word] = value;
      axi.staging_cache[word] = value;
      tl.set_staging(word, value);
    endtask

    task automatic stage_rule(macl_rule_t r);
      bit [31:0] words[STAGING_WORDS];

      rule_words(r, words);
      for (int k = 0; k < STAGING_WORDS; k++) stage_word(k, words[k]);
    endtask

    task automatic set_shadow(int dir, int number, macl_bounds_t bounds);
      write_reg(reg_addr(dir == 0 ? "SRC_SHADOW" : "DST_SHADOW", number), macl_regs_bounds(
                int'(bounds.lower), int'(bounds.upper)));
      shadow[dir][number] = bounds;
      tl.set_shadow(dir, number, bounds);
    endtask

    // Lookups in flight see the old default until the write, so callers
    // change it only with no key in flight.
    task automatic set_default_action(bit [31:0] action);
      write_named("DEFAULT_ACTION", action);
      tl.set_default_action(action);
    endtask

    // ------------------------------------------------------------------------
    // Doorbells
    // ------------------------------------------------------------------------
    // Rings one doorbell, returns the response and the error code read back
    // on SLVERR. The code is checked against the model where the model can
    // decide it.
    task automatic doorbell(int op, int index, int bank, int mode, output macl_upd_db_t db,
                            input macl_upd_order_e order = ORDER_RANDOM);
      doorbell_word(macl_regs_doorbell(op, index, bank, mode), db, order);
    endtask

    // Any DOORBELL word, reserved bits included
    task automatic doorbell_word(bit [31:0] word, output macl_upd_db_t db,
                                 input macl_upd_order_e order = ORDER_RANDOM);
      bit         [ 31:0] code_word;
      int                 model_code;
      int                 cmd;
      int                 flags;
      int                 op;
      int                 index;
      bit         [671:0] fields;
      macl_mode_e         mode_now;

      op    = int'(reg_field("DOORBELL.OPCODE", word));
      index = int'(reg_field("DOORBELL.INDEX", word));
      cmd   = tl.push(word, model_code);
      if (op == int'(OP_READ_RULE)) begin
        flags = macl_model_readback(tl.at(cmd), index & (rs.num_rules() - 1), fields);
        mode_now = macl_mode_e
            '(macl_model_bank_mode(tl.at(cmd), rs.bank_of(index & (rs.num_rules() - 1))));
      end
      doorbells++;
      write(reg_addr("DOORBELL"), word, 4'(rng.next32()), db.resp, cmd, order);
      tl.set_b(cmd, last_b_edge, db.resp != RESP_OKAY);
      db.cmd    = cmd;
      db.w_edge = last_w_edge;
      db.b_edge = last_b_edge;
      db.code   = 0;

      if (db.resp == RESP_OKAY) begin
        if (last_b_edge - last_w_edge < commit_min) commit_min = last_b_edge - last_w_edge;
        if (last_b_edge - last_w_edge > commit_max) commit_max = last_b_edge - last_w_edge;
        if (op == int'(OP_READ_RULE)) begin
          rb_index  = index;
          rb_flags  = flags;
          rb_fields = fields;
          rb_mode   = mode_now;
        end
      end else begin
        read_named("ERROR_CODE", code_word);
        db.code = int'(reg_field("ERROR_CODE.CODE", code_word));
        if (refused.exists(db.code)) refused[db.code]++;
        else refused[db.code] = 1;
      end

      if (db.resp != RESP_OKAY && db.resp != RESP_SLVERR) begin
        error($sformatf("doorbell %h: resp %0d", word, db.resp));
      end else if (model_code != 0 && db.code != model_code) begin
        error($sformatf(
              "doorbell %h: resp %0d code %0d, model expects code %0d",
              word,
              db.resp,
              db.code,
              model_code
              ));
      end else if (model_code == 0 && db.resp != RESP_OKAY) begin
        if (!((db.code == int'(ERR_QUEUE_FULL) && op inside {1, 2, 3, 5}) ||
              (db.code == int'(ERR_READBACK_BUSY) && op == 6))) begin
          error($sformatf("doorbell %h refused with code %0d", word, db.code));
        end
      end
    endtask

    // Model bookkeeping of the ruleset used by the key generator
    function void note_command(int op, int index, int bank, int mode, macl_rule_t r);
      case (op)
        1: rs.add(index, r);
        2: rs.remove(index);
        3: if (rs.rule.exists(index)) rs.rule[index].action = r.action;
        4: rs.bounds = shadow;
        5: rs.set_mode(bank, macl_mode_e'(mode));
        default: ;
      endcase
      rs.refresh();
    endfunction

    // Retries while the queue is full and measures the longest refusal
    task automatic command(int op, int index, int bank, int mode, output macl_upd_db_t db,
                           input macl_rule_t r = '0, input int unsigned attempts = 400);
      longint first_refusal;

      first_refusal = -1;
      for (int unsigned attempt = 0; attempt < attempts; attempt++) begin
        doorbell(op, index, bank, mode, db);
        if (db.resp == RESP_OKAY) begin
          if (first_refusal >= 0 && db.w_edge - first_refusal > longest_refusal) begin
            longest_refusal = db.w_edge - first_refusal;
          end
          note_command(op, index, bank, mode, r);
          return;
        end
        if (db.code != int'(ERR_QUEUE_FULL)) return;
        if (first_refusal < 0) first_refusal = db.w_edge;
        repeat (2 + rng.below(8)) @(posedge vif.clk_i);
      end
      error($sformatf("doorbell op %0d index %0d: queue stayed full", op, index));
    endtask

    task automatic write_rule(int index, macl_rule_t r, output macl_upd_db_t db);
      stage_rule(r);
      command(OP_WRITE_RULE, index, rng.below(2), rng.below(2), db, r);
    endtask

    task automatic delete_rule(int index, output macl_upd_db_t db);
      command(OP_DELETE_RULE, index, rng.below(2), rng.below(2), db);
    endtask

    task automatic write_action(int index, bit [31:0] action, output macl_upd_db_t db);
      macl_rule_t r;

      stage_word(STG_ACTION, action);
      r        = '0;
      r.action = action;
      command(OP_WRITE_ACTION, index, rng.below(2), rng.below(2), db, r);
    endtask

    task automatic set_bank_mode(int bank, macl_mode_e mode, output macl_upd_db_t db);
      command(OP_SET_BANK_MODE, rng.below(4096), bank, int'(mode), db);
    endtask

    task automatic commit_checkers(output macl_upd_db_t db);
      command(OP_COMMIT_CHECKERS, rng.below(4096), rng.below(2), rng.below(2), db);
    endtask

    task automatic load_bounds(macl_bounds_t bounds[2][NUM_CHECKERS]);
      macl_upd_db_t db;

      for (int d = 0; d < 2; d++) begin
        for (int k = 0; k < NUM_CHECKERS; k++) set_shadow(d, k, bounds[d][k]);
      end
      commit_checkers(db);
    endtask

    // ------------------------------------------------------------------------
    // Readback
    // ------------------------------------------------------------------------
    task automatic wait_readback(output int state, output longint at_edge,
                                 input int unsigned poll = 32);
      bit [31:0] value;
      longint    start;

      start = longint'(vif.cycle);
      forever begin
        read_named("RB_STATUS", value);
        state = int'(reg_field("RB_STATUS.STATE", value));
        if (state != int'(RB_BUSY)) break;
        if (longint'(vif.cycle) - start > longint'(rb_limit)) begin
          error($sformatf("readback of %0d still BUSY after %0d cycles", rb_index, rb_limit));
          break;
        end
        repeat (poll) @(posedge vif.clk_i);
      end
      at_edge = longint'(vif.cycle);
    endtask

    // Compares every readback register with the model, in random order and
    // with the read pacing given
    task automatic check_readback(int unsigned pacing = 0);
      bit [31:0] value;
      int        order [$];
      int        word;

      read_named("RB_STATUS", value);
      if (reg_field("RB_STATUS.STATE", value) != RB_DONE) begin
        error($sformatf(
              "readback of %0d: STATE %0d, expected DONE",
              rb_index,
              reg_field(
                  "RB_STATUS.STATE", value
              )
              ));
      end
      if (reg_field("RB_STATUS.RULE_VALID", value) != rb_flags[0]) begin
        error($sformatf(
              "readback of %0d: RULE_VALID %0d, model %0d",
              rb_index,
              reg_field(
                  "RB_STATUS.RULE_VALID", value
              ),
              rb_flags[0]
              ));
      end
      if (reg_field("RB_STATUS.MODE", value) != int'(rb_mode)) begin
        error($sformatf(
              "readback of %0d: MODE %0d, model %0d",
              rb_index,
              reg_field(
                  "RB_STATUS.MODE", value
              ),
              rb_mode
              ));
      end
      if (reg_field("RB_STATUS.INDEX", value) != rb_index) begin
        error($sformatf("readback of %0d: INDEX %0d", rb_index, reg_field("RB_STATUS.INDEX", value)
              ));
      end

      for (int k = 0; k < STAGING_WORDS; k++) order.push_back(k);
      order.shuffle();
      foreach (order[i]) begin
        word = order[i];
        read_reg(staging_addr(word, 1), value, RESP_OKAY, pacing);
        if (word == STG_ACTION ? rb_flags[2] : rb_flags[1]) begin
          if (value !== rb_fields[32*word+:32]) begin
            error($sformatf(
                  "readback of %0d: word %0d reads %h, model %h",
                  rb_index,
                  word,
                  value,
                  rb_fields[32*word+:32]
                  ));
          end
        end
      end
    endtask

    task automatic release_readback();
      bit [31:0] value;

      write_reg(reg_addr("RB_CTRL"), reg_place("RB_CTRL.RELEASE", 1), RESP_OKAY, ORDER_RANDOM,
                4'(rng.next32()));
      read_named("RB_STATUS", value);
      if (reg_field("RB_STATUS.STATE", value) != RB_IDLE) begin
        error($sformatf("RB_STATUS.STATE %0d after RELEASE", reg_field("RB_STATUS.STATE", value)));
      end
    endtask

    // Read rule, wait for its end, check against the model and release.
    // state returns the final STATE, or -code when the doorbell was refused.
    task automatic read_rule(int index, output int state, input bit do_release = 1,
                             input int unsigned pacing = 0);
      macl_upd_db_t db;
      longint       at_edge;

      doorbell(OP_READ_RULE, index, rng.below(2), rng.below(2), db);
      if (db.resp != RESP_OKAY) begin
        state = -db.code;
        return;
      end
      wait_readback(state, at_edge);
      if (state == int'(RB_DONE)) check_readback(pacing);
      if (do_release && state != int'(RB_BUSY)) release_readback();
    endtask
  endclass

  // ==========================================================================
  // macl_upd_scoreboard
  // ==========================================================================
  // Watches the ports on its own and replays every committed doorbell and
  // register write into its own model timeline. Each result must equal the
  // first match after a prefix of the commands: every command with its B
  // handshake (or W handshake 300 cycles) on or before the acceptance edge,
  // none with its W handshake after the next edge, and prefixes never
  // shrinking in acceptance order. A result waits while a doorbell it might
  // see has no response yet.
  class macl_upd_scoreboard;
    virtual macl_tb_if vif;
    macl_timeline      tl;
    string             name;
    macl_pending_t     pending          [$];
    macl_upd_held_t    held             [$];
    int                lower_k;
    longint            last_ready_low        = -1;
    int                errors;
    int                max_report            = 10;

    // statistics
    longint            checked;
    longint            hits;
    longint            strict_checked;
    longint            strict_failed;
    longint            latency_min;
    longint            latency_max;
    longint            early_seen;
    longint            commit_min;
    longint            commit_max;
    int                commits;
    int                refusals;
    int                b_late;
    int unsigned       b_limit               = 8;
    bit                check_b_latency       = 1;

    // write channel in progress
    bit                have_aw;
    bit                have_w;
    bit                pushed;
    macl_upd_addr_t    aw_addr;
    macl_upd_word_t    w_data;
    macl_upd_strb_t    w_strb;
    longint            w_edge;
    longint            aw_edge;
    longint            first_bvalid;
    int                cur_cmd;

    // directed checks independent of the model
    longint            forbid_from[int];
    longint            action_from[int];
    macl_upd_word_t    action_need[int];
    longint            directed_checked;

    // states around watched doorbells, to count keys that depend on them
    chandle            watch_pre        [$];
    chandle            watch_post       [$];
    longint            watch_w          [$];
    longint            watch_sensitive;

    // DEFAULT_ACTION writes still visible to a key in flight, oldest first
    longint            default_w        [$];
    longint            default_b        [$];
    macl_upd_word_t    default_value    [$];
    macl_upd_word_t    default_base;
    longint            default_misses;
    longint            default_open;
    longint            default_early;

    // keys racing a Write rule that is not yet written back
    int                race_index;
    longint            race_from             = -1;
    longint            race_to               = -1;
    chandle            race_pre;
    chandle            race_post;
    longint            race_beat;
    longint            race_lost;

    macl_upd_addr_t    off_doorbell;
    macl_upd_addr_t    off_default;
    macl_upd_addrs_t   off_staging;
    macl_upd_addr_t    off_shadow       [2];

    function new(virtual macl_tb_if vif, int unsigned rules_per_module, string name);
      this.vif = vif;
      this.name = name;
      tl = new(rules_per_module);
      off_doorbell = reg_addr("DOORBELL");
      off_default = reg_addr("DEFAULT_ACTION");
      for (int k = 0; k < STAGING_WORDS; k++) off_staging[k] = staging_addr(k);
      off_shadow[0] = reg_addr("SRC_SHADOW", 0);
      off_shadow[1] = reg_addr("DST_SHADOW", 0);
      clear_stats();
    endfunction

    function void clear_stats();
      checked          = 0;
      hits             = 0;
      strict_checked   = 0;
      strict_failed    = 0;
      latency_min      = 64'h7FFFFFFFFFFFFFFF;
      latency_max      = 0;
      early_seen       = 0;
      commit_min       = 64'h7FFFFFFFFFFFFFFF;
      commit_max       = 0;
      commits          = 0;
      refusals         = 0;
      b_late           = 0;
      directed_checked = 0;
      watch_sensitive  = 0;
      default_misses   = 0;
      default_open     = 0;
      default_early    = 0;
      race_beat        = 0;
      race_lost        = 0;
    endfunction

    // Counts keys accepted 300 to 2,300 cycles after the W handshake whose
    // result differs with and without the command
    function void watch(chandle pre, chandle post, longint at_w);
      watch_pre.push_back(macl_model_copy(pre));
      watch_post.push_back(macl_model_copy(post));
      watch_w.push_back(at_w);
    endfunction

    function void unwatch();
      foreach (watch_pre[i]) begin
        macl_model_free(watch_pre[i]);
        macl_model_free(watch_post[i]);
      end
      watch_pre.delete();
      watch_post.delete();
      watch_w.delete();
    endfunction

    function void count_sensitive(macl_pending_t p);
      int          hit_pre;
      int          hit_post;
      int          index_pre;
      int          index_post;
      int unsigned action_pre;
      int unsigned action_post;

      foreach (watch_w[i]) begin
        if (p.at_edge >= watch_w[i] + 300 && p.at_edge < watch_w[i] + 2300) begin
          hit_pre = macl_model_lookup(watch_pre[i], p.item.data, int'(p.item.ktype), index_pre,
                                      action_pre);
          hit_post = macl_model_lookup(watch_post[i], p.item.data, int'(p.item.ktype), index_post,
                                       action_post);
          if (hit_pre != hit_post || index_pre != index_post || action_pre != action_post) begin
            watch_sensitive++;
          end
        end
      end
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= max_report) $display("[%0t] UPDATE SCOREBOARD ERROR: %s", $time, msg);
    endfunction

    function int outstanding();
      return pending.size();
    endfunction

    function void on_reset();
      unwatch();
      race_end();
      default_w.delete();
      default_b.delete();
      default_value.delete();
      default_base = '0;
      pending.delete();
      held.delete();
      tl.reset();
      lower_k = 0;
      have_aw = 0;
      have_w  = 0;
      pushed  = 0;
      forbid_from.delete();
      action_from.delete();
      action_need.delete();
    endfunction

    // Backdoor preload, applied to every held state
    function void backdoor_rule(int index, macl_rule_t r, bit valid);
      tl.backdoor_rule(index, r, valid);
    endfunction

    // ------------------------------------------------------------------------
    // Register effects at the B handshake
    // ------------------------------------------------------------------------
    function void apply_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, longint now);
      chandle now_state;

      now_state = tl.last();
      for (int k = 0; k < STAGING_WORDS; k++) begin
        if (addr == off_staging[k]) begin
          tl.set_staging(k, strobe_merge(macl_model_get_staging(now_state, k), data, strb));
          return;
        end
      end
      for (int d = 0; d < 2; d++) begin
        if (addr >= off_shadow[d] && addr < off_shadow[d] + 12'(4 * NUM_CHECKERS)) begin
          int number = int'(addr - off_shadow[d]) / 4;

          tl.set_shadow(d, number, strobe_merge(macl_model_shadow_bounds(now_state, d, number), data, strb
                        ));
          return;
        end
      end
      if (addr == off_default) begin
        default_w.push_back(w_edge);
        default_b.push_back(now);
        default_value.push_back(strobe_merge(default_now(), data, strb));
      end
    endfunction

    function void sample_write(longint now);
      bit [1:0] resp;
      int       code;

      // The B handshake of one write and the AW or W handshake of the next
      // may share an edge, so the response is taken first.
      if (vif.s_axi_bvalid_o === 1'b1) begin
        if (!(have_aw && have_w)) error($sformatf("BVALID at edge %0d before AW and W", now));
        if (first_bvalid < 0) begin
          first_bvalid = now;
          // counted from the later of the AW and W handshakes, because the
          // slave cannot answer before both
          if (check_b_latency && pushed && cur_cmd > 0 &&
              now - (aw_edge > w_edge ? aw_edge : w_edge) > longint'(b_limit)) begin
            b_late++;
            error($sformatf(
                  "doorbell %h: BVALID %0d cycles after W (AW at %0d, W at %0d), limit %0d",
                  w_data,
                  now - w_edge,
                  aw_edge,
                  w_edge,
                  b_limit
                  ));
          end
        end
        if (vif.s_axi_bready_i === 1'b1 && have_aw && have_w) begin
          resp = vif.s_axi_bresp_o;
          if (cur_cmd > 0) begin
            tl.set_b(cur_cmd, now, resp != RESP_OKAY);
            if (resp == RESP_OKAY) begin
              commits++;
              if (now - w_edge < commit_min) commit_min = now - w_edge;
              if (now - w_edge > commit_max) commit_max = now - w_edge;
            end else begin
              refusals++;
            end
          end else if (resp == RESP_OKAY) begin
            apply_write(aw_addr, w_data, w_strb, now);
          end
          have_aw = 0;
          have_w  = 0;
          pushed  = 0;
        end
      end

      if (vif.s_axi_awvalid_i === 1'b1 && vif.s_axi_awready_o === 1'b1) begin
        if (have_aw) error($sformatf("second AW at edge %0d before B", now));
        have_aw = 1;
        aw_addr = vif.s_axi_awaddr_i;
        aw_edge = now;
      end
      if (vif.s_axi_wvalid_i === 1'b1 && vif.s_axi_wready_o === 1'b1) begin
        if (have_w) error($sformatf("second W at edge %0d before B", now));
        have_w       = 1;
        w_data       = vif.s_axi_wdata_i;
        w_strb       = vif.s_axi_wstrb_i;
        w_edge       = now;
        first_bvalid = -1;
      end
      if (have_aw && have_w && !pushed) begin
        pushed  = 1;
        cur_cmd = 0;
        if (aw_addr == off_doorbell) begin
          cur_cmd = tl.push(w_data, code);
          tl.set_w(cur_cmd, w_edge);
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Keys and results
    // ------------------------------------------------------------------------
    // A result may see a doorbell whose W came by the edge after its key, or
    // a DEFAULT_ACTION write whose W came fewer than 16 edges after it. It
    // waits until the response of that write is known.
    function bit resolvable(longint at_edge);
      return !(have_w && w_edge < at_edge + LATENCY);
    endfunction

    // ------------------------------------------------------------------------
    // Default action window
    // ------------------------------------------------------------------------
    function macl_upd_word_t default_now();
      return default_value.size() > 0 ? default_value[default_value.size()-1] : default_base;
    endfunction

    function macl_upd_word_t default_of(int k);
      return k < 0 ? default_base : default_value[k];
    endfunction

    // A key accepted 16 or more edges before the W handshake of a write sees
    // the value before it, a key accepted after its B handshake the value
    // after it. The model states take the admissible value that the result
    // carries, or the oldest one, before the result is checked.
    function void default_for(macl_pending_t p, macl_result_t got);
      int             lo;
      int             hi;
      macl_upd_word_t value;

      lo = -1;
      hi = -1;
      foreach (default_w[i]) begin
        if (default_b[i] < p.at_edge) lo = i;
        if (default_w[i] < p.at_edge + LATENCY) hi = i;
      end
      value = default_of(lo);
      if (!got.hit) begin
        default_misses++;
        if (hi > lo) default_open++;
        for (int k = lo + 1; k <= hi; k++) begin
          if (got.action === default_of(k)) begin
            value = default_of(k);
            default_early++;
            break;
          end
        end
      end
      tl.set_default_action(value);
    endfunction

    // Writes that every key still to be checked sees are folded into the base
    function void default_prune(longint first_edge);
      while (default_b.size() > 0 && default_b[0] < first_edge) begin
        default_base = default_value.pop_front();
        void'(default_w.pop_front());
        void'(default_b.pop_front());
      end
    endfunction

    // ------------------------------------------------------------------------
    // Override candidate against table hits
    // ------------------------------------------------------------------------
    // Keys accepted in [from, to) are served by the override of a Write rule
    // at index, whose tables are not yet written. pre and post are the
    // states without and with the command.
    function void race_start(int index, chandle pre, chandle post, longint from, longint to);
      race_end();
      race_index = index;
      race_pre   = macl_model_copy(pre);
      race_post  = macl_model_copy(post);
      race_from  = from;
      race_to    = to;
    endfunction

    function void race_end();
      if (race_from < 0) return;
      macl_model_free(race_pre);
      macl_model_free(race_post);
      race_from = -1;
    endfunction

    // The candidate beats a table hit at a higher index, or loses to one at
    // a lower index while it matches too
    function void race_count(macl_pending_t p, macl_result_t got);
      int          hit_pre;
      int          index_pre;
      int unsigned action_pre;

      if (race_from < 0 || p.at_edge < race_from || p.at_edge >= race_to || !got.hit) return;
      if (macl_model_rule_matches(
              race_post, race_index, p.item.data, int'(p.item.ktype)
          ) == 0) begin
        return;
      end
      hit_pre = macl_model_lookup(race_pre, p.item.data, int'(p.item.ktype), index_pre, action_pre);
      if (int'(got.index) == race_index && hit_pre != 0 && index_pre > race_index) race_beat++;
      if (int'(got.index) < race_index) race_lost++;
    endfunction

    // Prefix of commands whose W handshake is 300 or more cycles old
    function int target_seen(longint at_edge);
      int k;

      k = tl.base;
      foreach (tl.cmd_w[i]) begin
        if (tl.cmd_w[i] >= 0 && tl.cmd_w[i] + 300 <= at_edge) k = tl.base + i + 1;
        else break;
      end
      return k;
    endfunction

    function void check(macl_pending_t p, macl_upd_held_t h, longint now);
      int                  lo;
      int                  hi;
      int                  lo_spec;
      longint              latency;
      macl_result_t        got;
      macl_prefix_search_t search;

      got = h.got;
      checked++;
      if (got.hit) hits++;

      lo_spec = tl.min_seen(p.at_edge);
      lo      = lo_spec;
      if (target_seen(p.at_edge) > lo) lo = target_seen(p.at_edge);
      if (lower_k > lo) lo = lower_k;
      hi     = tl.max_seen(p.at_edge);
      search = search_prefixes(tl, p.item, got, lo, hi);
      if (!search.echo_ok) error(echo_error(checked, got, p.item));
      if (search.missing >= 0) error($sformatf("prefix %0d no longer held", search.missing));
      if (search.found < 0) begin
        error($sformatf(
              "tag %0d %s accepted at edge %0d: got hit %0d index %0d action %h, expected hit %0d index %0d action %h (prefixes %0d..%0d, earlier keys saw %0d)",
              p.item.tag,
              p.item.ktype == MODE_IPV6 ? "v6" : "v4",
              p.at_edge,
              got.hit,
              got.index,
              got.action,
              search.exp_hit,
              search.exp_index,
              search.exp_action,
              lo,
              hi,
              lower_k
              ));
      end else begin
        lower_k = search.found;
        if (search.found > lo_spec && search.found > tl.base &&
            tl.cmd_b[search.found-tl.base-1] > p.at_edge) begin
          early_seen++;
        end
      end

      if (watch_w.size() > 0) count_sensitive(p);

      // model-independent checks of directed tests
      if (got.hit && forbid_from.exists(
              int'(got.index)
          ) && p.at_edge >= forbid_from[int'(got.index)]) begin
        error($sformatf(
              "tag %0d accepted at edge %0d hit index %0d, which no longer matches",
              p.item.tag,
              p.at_edge,
              got.index
              ));
      end
      if (got.hit && action_from.exists(
              int'(got.index)
          ) && p.at_edge >= action_from[int'(got.index)]) begin
        directed_checked++;
        if (got.action !== action_need[int'(got.index)]) begin
          error($sformatf(
                "tag %0d hit index %0d with action %h, expected %h",
                p.item.tag,
                got.index,
                got.action,
                action_need[int'(got.index)]
                ));
        end
      end

      latency = now - longint'(p.at_edge);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      if (h.strict) begin
        strict_checked++;
        if (latency != LATENCY) begin
          strict_failed++;
          error($sformatf(
                "tag %0d accepted at edge %0d: latency %0d with res_ready high",
                p.item.tag,
                p.at_edge,
                latency
                ));
        end
      end else if (latency < LATENCY) begin
        error($sformatf("tag %0d: latency %0d below %0d", p.item.tag, latency, LATENCY));
      end
    endfunction

    function void process(longint now);
      int     floor_k;
      longint first_edge;

      while (held.size() > 0 && pending.size() > 0) begin
        macl_pending_t  p;
        macl_upd_held_t h;

        if (!resolvable(pending[0].at_edge)) break;
        p = pending.pop_front();
        h = held.pop_front();
        default_for(p, h.got);
        check(p, h, h.at_edge);
        race_count(p, h.got);
      end

      first_edge = (pending.size() > 0) ? pending[0].at_edge : now;
      default_prune(first_edge);
      floor_k = tl.min_seen(first_edge);
      if (floor_k < lower_k) floor_k = lower_k;
      tl.prune(floor_k);
    endfunction

    task run();
      bit     in_reset;
      longint now;

      in_reset = 1;
      forever begin
        @(posedge vif.clk_i);
        now = longint'(vif.cycle);
        if (vif.rst_ni !== 1'b1) begin
          if (!in_reset) on_reset();
          in_reset = 1;
          continue;
        end
        in_reset = 0;

        sample_write(now);

        if (vif.key_valid_i === 1'b1 && vif.key_ready_o === 1'b1) begin
          macl_pending_t p;

          p.item.data      = vif.key_data_i;
          p.item.ktype     = macl_mode_e'(vif.key_type_i);
          p.item.inner     = vif.key_inner_i;
          p.item.tag       = vif.key_tag_i;
          p.item.check_exp = 0;
          p.item.exp_hit   = 0;
          p.item.exp_index = 0;
          p.at_edge        = now;
          pending.push_back(p);
        end

        if (vif.res_ready_i !== 1'b1) last_ready_low = now;
        if (vif.res_valid_o === 1'b1 && vif.res_ready_i === 1'b1) begin
          macl_upd_held_t h;

          if (held.size() >= pending.size()) begin
            error($sformatf("result at edge %0d with no key in flight", now));
          end else begin
            h.got.tag    = vif.res_tag_o;
            h.got.ktype  = macl_mode_e'(vif.res_type_o);
            h.got.inner  = vif.res_inner_o;
            h.got.hit    = vif.res_hit_o;
            h.got.index  = vif.res_index_o;
            h.got.action = vif.res_action_o;
            h.at_edge    = now;
            h.strict     = last_ready_low < longint'(pending[held.size()].at_edge);
            held.push_back(h);
          end
        end

        process(now);
      end
    endtask

    function void report();
      $display(
          "[%s] update scoreboard: %0d results (%0d hits), %0d errors, latency %0d..%0d, %0d of %0d res_ready-high keys at 16, %0d keys saw a command before its B, %0d doorbells committed (W to B %0d..%0d cycles), %0d refused, %0d directed action checks",
          name, checked, hits, errors, (checked > 0) ? latency_min : 0, latency_max,
          strict_checked - strict_failed, strict_checked, early_seen, commits,
          (commits > 0) ? commit_min : 0, commit_max, refusals, directed_checked);
      if (default_misses > 0) begin
        $display(
            "[%s] default action: %0d misses, %0d inside a write window, %0d of them with the new value",
            name, default_misses, default_open, default_early);
      end
    endfunction
  endclass

  // ==========================================================================
  // macl_upd_focus
  // ==========================================================================
  // Keys aimed at rules that are being changed, old and new
  class macl_upd_focus;
    macl_rng     rng;
    macl_ruleset rs;
    macl_ruleset scratch;
    macl_key_gen kgen;
    macl_rule_t  target_rule[$];
    macl_mode_e  target_mode[$];
    int unsigned max_targets     = 16;

    function new(macl_rng rng, macl_ruleset rs, macl_rule_gen rgen);
      this.rng = rng;
      this.rs  = rs;
      scratch  = new(rs.rules_per_module);
      kgen     = new(rng, scratch, rgen);
    endfunction

    function void clear();
      target_rule.delete();
      target_mode.delete();
    endfunction

    function void add(macl_rule_t r, macl_mode_e mode);
      target_rule.push_back(r);
      target_mode.push_back(mode);
      while (target_rule.size() > max_targets) begin
        void'(target_rule.pop_front());
        void'(target_mode.pop_front());
      end
    endfunction

    // Old rule at index, before a command changes it
    function void add_index(int index);
      if (rs.rule.exists(index)) add(rs.rule[index], rs.type_of(index));
    endfunction

    function bit empty();
      return target_rule.size() == 0;
    endfunction

    function macl_key_item_t key_for(macl_rule_t r, macl_mode_e mode, bit mutate);
      scratch.bounds  = rs.bounds;
      scratch.mode[0] = mode;
      scratch.rule.delete();
      scratch.add(0, r);
      return kgen.from_rule(0, mutate);
    endfunction

    function macl_key_item_t next();
      int pick;

      pick = rng.below(target_rule.size());
      return key_for(target_rule[pick], target_mode[pick], rng.chance(20));
    endfunction
  endclass

endpackage
