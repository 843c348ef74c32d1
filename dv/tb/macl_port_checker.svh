// ============================================================================
// macl_port_checker.svh
// Cycle-exact checker of the key and result ports
// ============================================================================

  // Cycle-exact check of key_ready_o and res_valid_o from the port history
  // alone. With updates_expected clear no forced bubble may appear, so
  // key_ready_o must equal "intake open and a credit free" in every cycle.
  // With it set a drop with a free credit counts as a forced bubble, and two
  // of them must be at least BubbleSpacing edges apart.
  class macl_port_checker;
    virtual macl_tb_if vif;
    bit                enable;
    bit                intake_open             = 1;
    bit                updates_expected;
    int                errors;
    int                max_report              = 10;
    longint            accepted_at        [$];
    longint            last_bubble             = -1000;
    longint            cycles_checked;
    longint            bubbles;
    longint            credit_stops;
    longint            waiting_offers;
    int                max_in_flight;
    // The block stays in reset for two edges after rst_ni rises
    bit                reset_checks;
    int                edges_since_release     = 1000;
    longint            release_checks;

    function new(virtual macl_tb_if vif);
      this.vif = vif;
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= max_report) $display("[%0t] PORT ERROR: %s", $time, msg);
    endfunction

    function void clear();
      accepted_at.delete();
      last_bubble = -1000;
    endfunction

    task run();
      longint edge_now;
      bit     credit_free;
      bit     head_due;
      bit     key_taken;
      bit     result_taken;

      forever begin
        @(posedge vif.clk_i);
        edge_now = longint'(vif.cycle);
        if (vif.rst_ni !== 1'b1) begin
          clear();
          edges_since_release = 0;
          continue;
        end
        if (edges_since_release < 2) begin
          edges_since_release++;
          if (reset_checks) begin
            release_checks++;
            if (vif.key_ready_o !== 1'b0 || vif.res_valid_o !== 1'b0 || vif.irq_o !== 1'b0 ||
                vif.s_axi_awready_o !== 1'b0 || vif.s_axi_wready_o !== 1'b0 ||
                vif.s_axi_bvalid_o !== 1'b0 || vif.s_axi_arready_o !== 1'b0 ||
                vif.s_axi_rvalid_o !== 1'b0) begin
              error($sformatf(
                    "edge %0d, %0d after rst_ni rose: a ready or valid output is high while the block is in reset",
                    edge_now,
                    edges_since_release
                    ));
            end
          end
        end
        key_taken    = vif.key_valid_i === 1'b1 && vif.key_ready_o === 1'b1;
        result_taken = vif.res_valid_o === 1'b1 && vif.res_ready_i === 1'b1;

        if (enable) begin
          cycles_checked++;
          credit_free = accepted_at.size() < RESULT_DEPTH;
          head_due    = accepted_at.size() > 0 && accepted_at[0] + LATENCY <= edge_now;

          // key_ready_o against the credits left after the previous edge
          if (vif.key_ready_o === 1'b1 && !(credit_free && intake_open)) begin
            error($sformatf(
                  "edge %0d: key_ready high with %0d keys in flight, intake %0b",
                  edge_now,
                  accepted_at.size(),
                  intake_open
                  ));
          end else if (vif.key_ready_o !== 1'b1 && credit_free && intake_open) begin
            if (!updates_expected) begin
              error($sformatf(
                    "edge %0d: key_ready low with %0d keys in flight and no update work",
                    edge_now,
                    accepted_at.size()
                    ));
            end else if (edge_now - last_bubble < BUBBLE_SPACING) begin
              error($sformatf(
                    "edge %0d: forced bubble %0d edges after the previous one",
                    edge_now,
                    edge_now - last_bubble
                    ));
            end
            bubbles++;
            last_bubble = edge_now;
          end
          if (!credit_free) credit_stops++;

          // a result is offered exactly when the oldest one is due
          if (vif.res_valid_o === 1'b1 && !head_due) begin
            error($sformatf(
                  "edge %0d: res_valid high with no result due (%0d in flight)",
                  edge_now,
                  accepted_at.size()
                  ));
          end else if (vif.res_valid_o !== 1'b1 && head_due) begin
            error($sformatf(
                  "edge %0d: result of the key accepted on edge %0d not offered",
                  edge_now,
                  accepted_at[0]
                  ));
          end
          if (head_due && accepted_at[0] + LATENCY < edge_now) waiting_offers++;
        end

        if (result_taken && accepted_at.size() > 0) void'(accepted_at.pop_front());
        if (key_taken) accepted_at.push_back(edge_now);
        if (accepted_at.size() > max_in_flight) max_in_flight = accepted_at.size();
      end
    endtask

    function void report(string name);
      $display(
          "[%s] port checks: %0d cycles, %0d with every credit taken, %0d forced bubbles, %0d results offered late by backpressure, up to %0d keys in flight, %0d edges checked just after reset, %0d errors",
          name, cycles_checked, credit_stops, bubbles, waiting_offers, max_in_flight,
          release_checks, errors);
    endfunction
  endclass
