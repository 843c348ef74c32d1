// ============================================================================
// macl_sig_pay_driver.svh
// Payload port driver with idle gaps
// ============================================================================

// Payload source with idle gaps inside and between packets. With
// check_closed set, pay_ready_o must stay low outside a packet.
class macl_sig_pay_driver;
  virtual macl_sig_tb_if vif;
  macl_sig_rng           rng;
  macl_sig_scoreboard    sb;
  macl_sig_packet        q                  [$];
  macl_sig_packet        cur;
  int                    beat;
  int unsigned           wait_cycles;
  bit                    presenting;
  bit                    in_packet;
  int unsigned           inner_idle_percent;
  int unsigned           outer_gap_max;
  bit                    check_closed;
  int                    errors;
  longint                beats_accepted;
  longint                packets_started;

  // measurement window
  bit                    measure;
  longint                m_cycles;
  longint                m_beats;
  longint                m_stalls;
  longint                m_first_stall;
  longint                m_first_beat_edge;
  longint                m_last_beat_edge;

  function new(virtual macl_sig_tb_if vif, macl_sig_rng rng, macl_sig_scoreboard sb);
    this.vif = vif;
    this.rng = rng;
    this.sb  = sb;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 10) $display("[%0t] PAYLOAD ERROR: %s", $time, msg);
  endfunction

  function void push(macl_sig_packet p);
    q.push_back(p);
  endfunction

  function bit idle();
    return q.size() == 0 && cur == null;
  endfunction

  function void start_measure();
    measure = 1;
    m_cycles = 0;
    m_beats = 0;
    m_stalls = 0;
    m_first_stall = -1;
    m_first_beat_edge = -1;
    m_last_beat_edge = -1;
  endfunction

  // Drops every packet, for a reset
  function void flush();
    q.delete();
    cur = null;
    presenting = 0;
    in_packet = 0;
    wait_cycles = 0;
    vif.pay_valid_i <= 1'b0;
  endfunction

  function void drive_idle();
    vif.pay_valid_i <= 1'b0;
    vif.pay_data_i  <= {rng.next64()};
    vif.pay_keep_i  <= BEAT_BYTES'(rng.next32());
    vif.pay_last_i  <= rng.chance(50);
    vif.pay_tag_i   <= 16'(rng.next32());
  endfunction

  task automatic run();
    bit     valid;
    bit     ready;
    bit     fire;
    longint at_edge;

    drive_idle();
    forever begin
      @(negedge vif.clk_i);
      at_edge = longint'(vif.cycle) + 1;
      valid   = vif.pay_valid_i === 1'b1;
      ready   = vif.pay_ready_o === 1'b1;
      fire    = valid && ready;
      if (vif.rst_ni === 1'b1 && $isunknown(vif.pay_ready_o))
        error("pay_ready_o unknown out of reset");
      if (check_closed && !in_packet && ready)
        error($sformatf("pay_ready_o high at edge %0d while stopped", at_edge));
      if (measure && valid) begin
        m_cycles++;
        if (!ready) begin
          m_stalls++;
          if (m_first_stall < 0) m_first_stall = m_beats;
        end
      end

      @(posedge vif.clk_i);
      if (fire && cur != null) begin
        sb.beat_accepted(cur.data[beat], cur.keep[beat], beat == cur.beats() - 1, cur.tag, at_edge);
        beats_accepted++;
        if (measure) begin
          m_beats++;
          if (m_first_beat_edge < 0) m_first_beat_edge = at_edge;
          m_last_beat_edge = at_edge;
        end
        if (beat == 0) packets_started++;
        in_packet  = beat != cur.beats() - 1;
        presenting = 0;
        beat++;
        if (beat == cur.beats()) begin
          cur = null;
          if (q.size() > 0 && outer_gap_max > 0) wait_cycles = rng.below(outer_gap_max + 1);
        end else begin
          wait_cycles = cur.gap[beat];
        end
      end
      if (presenting) continue;

      if (cur == null && q.size() > 0 && wait_cycles == 0) begin
        cur = q.pop_front();
        beat = 0;
        wait_cycles = cur.gap[0];
      end
      if (cur == null || wait_cycles > 0 || (beat > 0 && inner_idle_percent > 0 && rng.chance(
              inner_idle_percent
          ))) begin
        if (wait_cycles > 0) wait_cycles--;
        drive_idle();
      end else begin
        vif.pay_valid_i <= 1'b1;
        vif.pay_data_i  <= cur.data[beat];
        vif.pay_keep_i  <= cur.keep[beat];
        vif.pay_last_i  <= beat == cur.beats() - 1;
        vif.pay_tag_i   <= (beat == 0) ? cur.tag : 16'(rng.next32());
        presenting = 1;
      end
    end
  endtask
endclass
