// ============================================================================
// macl_sig_evt_monitor.svh
// Event port sink with random backpressure
// ============================================================================

// Event port sink with random backpressure. ready_percent is the chance of
// ready in a cycle; stall_percent starts a run of up to stall_max low cycles.
class macl_sig_evt_monitor;
  virtual macl_sig_tb_if        vif;
  macl_sig_rng                  rng;
  macl_sig_scoreboard           sb;
  int unsigned                  ready_percent  = 100;
  int unsigned                  stall_percent;
  int unsigned                  stall_max      = 40;
  bit                           hold_low;
  int unsigned                  force_ready;
  int                           errors;
  bit                           presented;
  longint                       present_edge;
  logic                  [85:0] held;
  int unsigned                  stall_left;

  // measurement window
  bit                           measure;
  longint                       m_cycles;
  longint                       m_events;
  longint                       m_valid;

  function new(virtual macl_sig_tb_if vif, macl_sig_rng rng, macl_sig_scoreboard sb);
    this.vif = vif;
    this.rng = rng;
    this.sb  = sb;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 10) $display("[%0t] EVENT PORT ERROR: %s", $time, msg);
  endfunction

  function void on_reset();
    presented  = 0;
    stall_left = 0;
  endfunction

  function void start_measure();
    measure  = 1;
    m_cycles = 0;
    m_events = 0;
    m_valid  = 0;
  endfunction

  task automatic run();
    bit     valid;
    bit     ready;
    longint at_edge;
    longint due;
    longint late_edge = -1;

    if ($bits(vif.evt_o) != 86)
      error($sformatf("evt_o is %0d bits wide, not 86", $bits(vif.evt_o)));
    vif.evt_ready_i <= 1'b0;
    forever begin
      @(negedge vif.clk_i);
      at_edge = longint'(vif.cycle) + 1;
      valid   = vif.evt_valid_o === 1'b1;
      ready   = vif.evt_ready_i === 1'b1;
      if (vif.rst_ni === 1'b1 && $isunknown(vif.evt_valid_o))
        error("evt_valid_o unknown out of reset");
      if (measure) begin
        m_cycles++;
        if (valid) m_valid++;
        if (valid && ready) m_events++;
      end
      if (valid) begin
        if (!presented) begin
          presented    = 1;
          present_edge = at_edge;
          held         = vif.evt_o;
        end else if (vif.evt_o !== held) begin
          error($sformatf("event changed while waiting, edge %0d", at_edge));
        end
        if (ready) begin
          sb.event_out(held, present_edge, at_edge);
          presented = 0;
        end
      end else if (presented && vif.rst_ni === 1'b1) begin
        error($sformatf("evt_valid_o dropped without a handshake, edge %0d", at_edge));
        presented = 0;
      end

      // due events back to back while the port is free
      due = sb.due_edge();
      if (!valid && vif.rst_ni === 1'b1 && due >= 0 && due <= at_edge && due != late_edge) begin
        late_edge = due;
        error($sformatf("event due at edge %0d not presented at edge %0d, port free", due, at_edge
              ));
      end

      @(posedge vif.clk_i);
      if (force_ready > 0) begin
        force_ready--;
        vif.evt_ready_i <= 1'b1;
      end else if (stall_left > 0) begin
        stall_left--;
        vif.evt_ready_i <= 1'b0;
      end else if (hold_low) begin
        vif.evt_ready_i <= 1'b0;
      end else if (stall_percent > 0 && rng.chance(stall_percent)) begin
        stall_left = rng.range(1, stall_max);
        vif.evt_ready_i <= 1'b0;
      end else begin
        vif.evt_ready_i <= rng.chance(ready_percent);
      end
    end
  endtask
endclass
