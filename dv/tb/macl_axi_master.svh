// ============================================================================
// macl_axi_master.svh
// AXI4-Lite master and register layer
// ============================================================================

  class macl_axi_master;
    virtual macl_tb_if        vif;
    macl_rng                  rng;
    macl_timeline             tl;
    macl_ruleset              rs;
    int unsigned              max_delay                     = 3;
    int unsigned              timeout                       = 2000;
    bit                [31:0] staging_cache[STAGING_WORDS];
    int                       errors;
    int                       doorbells;
    int                       queue_full;
    longint                   last_w_edge;
    longint                   last_b_edge;

    function new(virtual macl_tb_if vif, macl_rng rng, macl_timeline tl, macl_ruleset rs);
      this.vif = vif;
      this.rng = rng;
      this.tl  = tl;
      this.rs  = rs;
      reset_cache();
    endfunction

    function void error(string msg);
      errors++;
      $display("[%0t] AXI ERROR: %s", $time, msg);
    endfunction

    // Staging registers are 0 after reset
    function void reset_cache();
      foreach (staging_cache[i]) staging_cache[i] = '0;
    endfunction

    function int unsigned delay();
      return rng.chance(50) ? 0 : rng.below(max_delay + 1);
    endfunction

    // ------------------------------------------------------------------------
    // Channel level
    // ------------------------------------------------------------------------
    task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp,
                         input int track_cmd = 0);
      int unsigned aw_delay;
      int unsigned w_delay;
      int unsigned b_delay;
      int unsigned waited;

      aw_delay = delay();
      w_delay  = delay();
      b_delay  = rng.below(3);

      fork
        begin
          repeat (aw_delay) @(posedge vif.clk_i);
          vif.s_axi_awvalid_i <= 1'b1;
          vif.s_axi_awaddr_i  <= addr;
          vif.s_axi_awprot_i  <= 3'(rng.next32());
          waited = 0;
          forever begin
            @(posedge vif.clk_i);
            if (vif.s_axi_awready_o === 1'b1) break;
            if (++waited > timeout) begin
              error($sformatf("AW handshake timeout at %h", addr));
              break;
            end
          end
          vif.s_axi_awvalid_i <= 1'b0;
          vif.s_axi_awaddr_i  <= 12'(rng.next32());
        end
        begin
          int unsigned w_waited;

          repeat (w_delay) @(posedge vif.clk_i);
          vif.s_axi_wvalid_i <= 1'b1;
          vif.s_axi_wdata_i  <= data;
          vif.s_axi_wstrb_i  <= strb;
          w_waited = 0;
          forever begin
            @(posedge vif.clk_i);
            if (vif.s_axi_wready_o === 1'b1) break;
            if (++w_waited > timeout) begin
              error($sformatf("W handshake timeout at %h", addr));
              break;
            end
          end
          last_w_edge = longint'(vif.cycle);
          if (track_cmd > 0) tl.set_w(track_cmd, last_w_edge);
          vif.s_axi_wvalid_i <= 1'b0;
          vif.s_axi_wdata_i  <= rng.next32();
        end
      join

      repeat (b_delay) @(posedge vif.clk_i);
      vif.s_axi_bready_i <= 1'b1;
      waited = 0;
      forever begin
        @(posedge vif.clk_i);
        if (vif.s_axi_bvalid_o === 1'b1 && vif.s_axi_bready_i === 1'b1) break;
        if (++waited > timeout) begin
          error($sformatf("B timeout at %h", addr));
          break;
        end
      end
      resp        = vif.s_axi_bresp_o;
      last_b_edge = longint'(vif.cycle);
      vif.s_axi_bready_i <= 1'b0;
    endtask

    task automatic read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
      int unsigned waited;

      repeat (delay()) @(posedge vif.clk_i);
      vif.s_axi_arvalid_i <= 1'b1;
      vif.s_axi_araddr_i  <= addr;
      vif.s_axi_arprot_i  <= 3'(rng.next32());
      waited = 0;
      forever begin
        @(posedge vif.clk_i);
        if (vif.s_axi_arready_o === 1'b1) break;
        if (++waited > timeout) begin
          error($sformatf("AR handshake timeout at %h", addr));
          break;
        end
      end
      vif.s_axi_arvalid_i <= 1'b0;

      repeat (rng.below(3)) @(posedge vif.clk_i);
      vif.s_axi_rready_i <= 1'b1;
      waited = 0;
      forever begin
        @(posedge vif.clk_i);
        if (vif.s_axi_rvalid_o === 1'b1 && vif.s_axi_rready_i === 1'b1) break;
        if (++waited > timeout) begin
          error($sformatf("R timeout at %h", addr));
          break;
        end
      end
      data = vif.s_axi_rdata_o;
      resp = vif.s_axi_rresp_o;
      vif.s_axi_rready_i <= 1'b0;
    endtask

    // ------------------------------------------------------------------------
    // Register level
    // ------------------------------------------------------------------------
    task automatic write_reg(bit [11:0] addr, bit [31:0] data, bit [1:0] expect_resp = RESP_OKAY);
      bit [1:0] resp;

      write(addr, data, 4'hF, resp);
      if (resp !== expect_resp)
        error($sformatf("write %h: resp %0d, expected %0d", addr, resp, expect_resp));
    endtask

    task automatic read_reg(bit [11:0] addr, output bit [31:0] data,
                            input bit [1:0] expect_resp = RESP_OKAY);
      bit [1:0] resp;

      read(addr, data, resp);
      if (resp !== expect_resp)
        error($sformatf("read %h: resp %0d, expected %0d", addr, resp, expect_resp));
    endtask

    // Writes only the staging words that differ from what the block holds
    task automatic stage_words(bit [671:0] words);
      for (int k = 0; k < STAGING_WORDS; k++) begin
        if (words[32*k+:32] != staging_cache[k]) begin
          write_reg(REG_STAGING + 12'(4 * k), words[32*k+:32]);
          staging_cache[k] = words[32*k+:32];
          tl.set_staging(k, words[32*k+:32]);
        end
      end
    endtask

    task automatic stage_rule(macl_rule_t r);
      stage_words(rule_to_staging(r));
    endtask

    // Tracked doorbell. Returns the error code read back on SLVERR (or 0),
    // and checks it against the model where the model can decide it.
    task automatic doorbell(int op, int index, int bank, int mode, output int code);
      bit [31:0] word;
      bit [31:0] error_code;
      bit [ 1:0] resp;
      int        model_code;
      int        cmd;

      word = doorbell_word(op, index, bank, mode);
      cmd  = tl.push(word, model_code);
      doorbells++;
      write(REG_DOORBELL, word, 4'(rng.next32()), resp, cmd);
      tl.set_b(cmd, last_b_edge, resp != RESP_OKAY);

      code = 0;
      if (resp != RESP_OKAY) begin
        read_reg(REG_ERROR_CODE, error_code);
        code = int'(error_code[2:0]);
        if (code == 1) queue_full++;
      end

      if (model_code != 0 && code != model_code) begin
        error($sformatf(
              "doorbell %h: resp %0d code %0d, model expects code %0d", word, resp, code, model_code
              ));
      end else if (model_code == 0 && resp != RESP_OKAY && code != 1 && code != 2) begin
        error($sformatf("doorbell %h refused with code %0d", word, code));
      end else if (resp != RESP_OKAY && resp != RESP_SLVERR) begin
        error($sformatf("doorbell %h: resp %0d", word, resp));
      end
    endtask

    // Retries while the queue is full
    task automatic command(int op, int index, int bank, int mode);
      int code;

      for (int attempt = 0; attempt < 1000; attempt++) begin
        doorbell(op, index, bank, mode, code);
        if (code != 1) return;
        repeat (4 + rng.below(16)) @(posedge vif.clk_i);
      end
      error($sformatf("doorbell op %0d index %0d: queue stayed full", op, index));
    endtask

    task automatic write_rule(int index, macl_rule_t r);
      stage_rule(r);
      command(OP_WRITE_RULE, index, 0, 0);
      rs.add(index, r);
    endtask

    task automatic delete_rule(int index);
      command(OP_DELETE_RULE, index, 0, 0);
      rs.remove(index);
    endtask

    task automatic write_action(int index, bit [31:0] action);
      bit [671:0] words;

      for (int k = 0; k < STAGING_WORDS; k++) words[32*k+:32] = staging_cache[k];
      words[32*STG_ACTION+:32] = action;
      stage_words(words);
      command(OP_WRITE_ACTION, index, 0, 0);
      if (rs.rule.exists(index)) rs.rule[index].action = action;
    endtask

    task automatic set_bank_mode(int bank, macl_mode_e mode);
      command(OP_SET_BANK_MODE, rng.next32(), bank, int'(mode));
      rs.set_mode(bank, mode);
    endtask

    task automatic set_shadow(int dir, int number, macl_bounds_t bounds);
      write_reg((dir == 0 ? REG_SRC_SHADOW : REG_DST_SHADOW) + 12'(4 * number), bounds);
      tl.set_shadow(dir, number, bounds);
    endtask

    task automatic commit_checkers();
      command(OP_COMMIT_CHECKERS, rng.next32(), 0, 0);
    endtask

    // Shadow bounds from the rule set, then one commit
    task automatic load_bounds();
      for (int d = 0; d < 2; d++) begin
        for (int k = 0; k < NUM_CHECKERS; k++) set_shadow(d, k, rs.bounds[d][k]);
      end
      commit_checkers();
    endtask

    task automatic set_default_action(bit [31:0] action);
      write_reg(REG_DEFAULT_ACTION, action);
      tl.set_default_action(action);
    endtask

    task automatic wait_status(int bit_index, bit value, int unsigned limit = 20000);
      bit [31:0] status;

      for (int unsigned i = 0; i < limit; i++) begin
        read_reg(REG_STATUS, status);
        if (status[bit_index] == value) return;
        repeat (8) @(posedge vif.clk_i);
      end
      error($sformatf("STATUS bit %0d stayed %0d", bit_index, !value));
    endtask

    task automatic wait_init_done();
      wait_status(STATUS_INIT_DONE, 1'b1);
    endtask

    task automatic wait_idle();
      wait_status(STATUS_BUSY, 1'b0);
    endtask
  endclass
