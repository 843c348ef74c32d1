// ============================================================================
// macl_result_monitor.svh
// Result port monitor with random backpressure
// ============================================================================

  class macl_result_monitor;
    virtual macl_tb_if vif;
    macl_scoreboard    sb;
    macl_rng           rng;
    int unsigned       ready_percent   = 100;
    bit                hold_low;
    longint            last_ready_low  = -1;
    bit                stalled;
    macl_result_t      stalled_result;
    int                errors;
    int                reset_edges;
    int                max_report      = 10;

    function new(virtual macl_tb_if vif, macl_scoreboard sb, macl_rng rng);
      this.vif = vif;
      this.sb  = sb;
      this.rng = rng;
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= max_report) $display("[%0t] MONITOR ERROR: %s", $time, msg);
    endfunction

    task run();
      macl_result_t res;
      bit           in_reset;
      bit           was_in_reset;

      forever begin
        @(posedge vif.clk_i);
        in_reset = vif.rst_ni !== 1'b1;

        // No port may offer or accept a transfer in reset. The first edge
        // is skipped, because a reset held low from time 0 gives the
        // synchronized internal reset no falling edge in simulation, so the
        // flops keep their random start values until that clock edge.
        if (in_reset) begin
          reset_edges++;
          if (vif.cycle > 0 && (vif.key_ready_o !== 1'b0 || vif.res_valid_o !== 1'b0 || vif.irq_o !== 1'b0 ||
              vif.s_axi_awready_o !== 1'b0 || vif.s_axi_wready_o !== 1'b0 ||
              vif.s_axi_bvalid_o !== 1'b0 || vif.s_axi_arready_o !== 1'b0 ||
              vif.s_axi_rvalid_o !== 1'b0)) begin
            error($sformatf(
                  "edge %0d in reset: key_ready %b res_valid %b irq %b awready %b wready %b bvalid %b arready %b rvalid %b",
                  vif.cycle,
                  vif.key_ready_o,
                  vif.res_valid_o,
                  vif.irq_o,
                  vif.s_axi_awready_o,
                  vif.s_axi_wready_o,
                  vif.s_axi_bvalid_o,
                  vif.s_axi_arready_o,
                  vif.s_axi_rvalid_o
                  ));
          end
          if (!was_in_reset) sb.on_reset();
          stalled = 0;
        end else begin
          if (vif.res_ready_i !== 1'b1) last_ready_low = longint'(vif.cycle);

          res.tag    = vif.res_tag_o;
          res.ktype  = macl_mode_e'(vif.res_type_o);
          res.inner  = vif.res_inner_o;
          res.hit    = vif.res_hit_o;
          res.index  = vif.res_index_o;
          res.action = vif.res_action_o;

          if (vif.res_valid_o === 1'bx || vif.key_ready_o === 1'bx) begin
            error($sformatf(
                  "edge %0d: res_valid %b key_ready %b unknown",
                  vif.cycle,
                  vif.res_valid_o,
                  vif.key_ready_o
                  ));
          end

          // a waiting result holds still
          if (stalled) begin
            if (vif.res_valid_o !== 1'b1)
              error($sformatf("edge %0d: res_valid dropped while stalled", vif.cycle));
            else if (res !== stalled_result)
              error($sformatf("edge %0d: result changed while stalled", vif.cycle));
          end

          if (vif.res_valid_o === 1'b1 && vif.res_ready_i === 1'b1) begin
            sb.result(res, vif.cycle, last_ready_low);
          end
          stalled        = vif.res_valid_o === 1'b1 && vif.res_ready_i !== 1'b1;
          stalled_result = res;
          sb.tick(vif.cycle);
        end
        was_in_reset = in_reset;

        vif.res_ready_i <= !hold_low && rng.chance(ready_percent);
      end
    endtask
  endclass
