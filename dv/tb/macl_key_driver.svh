// ============================================================================
// macl_key_driver.svh
// Upstream parser model on the key port
// ============================================================================

  class macl_key_driver;
    virtual macl_tb_if             vif;
    macl_key_gen                   gen;
    macl_scoreboard                sb;
    macl_rng                       rng;
    macl_key_item_t                queue            [$];
    macl_key_item_t                current;
    bit                            have;
    bit                            enable;
    int unsigned                   valid_percent         = 100;
    // Chance that a key refused on an edge is withdrawn and replaced, to
    // show that only a handshake takes a key. Off by default.
    int unsigned                   withdraw_percent      = 0;
    longint                        withdrawn;
    longint                        keys_left             = 0;
    logic              [TAG_W-1:0] next_tag;
    longint                        accepted;
    longint                        last_accept_edge;

    // throughput over 16-cycle windows while measure is set
    bit                            measure;
    longint                        measured_cycles;
    longint                        measured_keys;
    longint                        measured_bubbles;
    int                            min_window;
    bit                [     15:0] window;
    int                            window_fill;

    function new(virtual macl_tb_if vif, macl_key_gen gen, macl_scoreboard sb, macl_rng rng);
      this.vif = vif;
      this.gen = gen;
      this.sb  = sb;
      this.rng = rng;
      next_tag = TAG_W'(rng.next32());
      clear_measure();
    endfunction

    function void clear_measure();
      measured_cycles  = 0;
      measured_keys    = 0;
      measured_bubbles = 0;
      min_window       = 16;
      window           = '0;
      window_fill      = 0;
    endfunction

    function void push(macl_key_item_t item);
      queue.push_back(item);
    endfunction

    function bit idle();
      return !have && queue.size() == 0 && (!enable || keys_left == 0);
    endfunction

    task run();
      bit taken;

      have = 0;
      forever begin
        @(posedge vif.clk_i);
        taken = vif.key_valid_i === 1'b1 && vif.key_ready_o === 1'b1;
        if (taken) begin
          sb.key_accepted(current, vif.cycle);
          accepted++;
          last_accept_edge = longint'(vif.cycle);
          have = 0;
        end

        if (measure) begin
          measured_cycles++;
          if (taken) measured_keys++;
          if (vif.key_valid_i && !vif.key_ready_o) measured_bubbles++;
          window = {window[14:0], taken};
          if (window_fill < 16) window_fill++;
          if (window_fill == 16 && $countones(window) < min_window) min_window = $countones(window);
        end

        if (have && !taken && withdraw_percent > 0 && vif.key_valid_i === 1'b1 && rng.chance(
                withdraw_percent
            )) begin
          have = 0;
          withdrawn++;
        end

        if (!have) begin
          if (queue.size() > 0) begin
            current = queue.pop_front();
            have    = 1;
          end else if (enable && keys_left != 0 && rng.chance(valid_percent)) begin
            current = gen.next();
            have    = 1;
            if (keys_left > 0) keys_left--;
          end
          if (have) begin
            current.tag = next_tag;
            next_tag    = next_tag + 1'b1;
          end
        end

        vif.key_valid_i <= have;
        if (have) begin
          vif.key_data_i  <= current.data;
          vif.key_type_i  <= current.ktype;
          vif.key_inner_i <= current.inner;
          vif.key_tag_i   <= current.tag;
        end else begin
          vif.key_data_i  <= {rng.bits128(), rng.bits128(), rng.next64()};
          vif.key_type_i  <= rng.chance(50);
          vif.key_inner_i <= rng.chance(50);
          vif.key_tag_i   <= TAG_W'(rng.next32());
        end
      end
    endtask
  endclass
