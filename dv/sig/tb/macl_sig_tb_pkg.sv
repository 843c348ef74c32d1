// ============================================================================
// macl_sig_tb_pkg.sv
// Signature matcher testbench classes
// ============================================================================
//
// Every component samples the interface at the falling edge, which gives the
// values that the next rising edge uses, and drives with nonblocking
// assignments right after a rising edge. An edge number is the interface's
// cycle counter at that falling edge plus one.

package macl_sig_tb_pkg;

  import macl_sig_pkg::*;
  import macl_sig_model_pkg::*;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CTRL = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_ERR_STATUS = 12'h00C;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam bit [11:0] REG_PACKETS = 12'h020;
  localparam bit [11:0] REG_MATCHES = 12'h024;
  localparam bit [11:0] REG_FRAMING = 12'h028;
  localparam bit [11:0] REG_CAPACITY0 = 12'h030;
  localparam bit [11:0] REG_COUNT0 = 12'h040;
  localparam bit [11:0] REG_SEED0_LO = 12'h050;
  localparam bit [11:0] REG_TBL_CMD = 12'h080;
  localparam bit [11:0] REG_STAGE_BYTES0 = 12'h0A0;
  localparam bit [11:0] REG_STAGE_META = 12'h0C0;
  localparam bit [11:0] REG_STAGE_PILOT = 12'h0C4;
  localparam bit [11:0] REG_RB_BYTES0 = 12'h0E0;
  localparam bit [11:0] REG_RB_META = 12'h100;
  localparam bit [11:0] REG_RB_PILOT = 12'h104;

  localparam bit [31:0] ID_VALUE = 32'h4D53_0100;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  localparam int ERR_FRAMING = 0;
  localparam int ERR_OVERSIZE = 1;
  localparam int ERR_BUSY = 2;
  localparam int ERR_ENTRY_LENGTH = 3;
  localparam int ERR_COUNT_RANGE = 4;
  localparam int ERR_INDEX_RANGE = 5;
  localparam int ERR_DECODE = 6;
  localparam int ERR_BITS = 7;
  localparam int NO_ERROR = -1;

  localparam int STAGE_WORDS = 8;

  // Specified figures
  localparam int unsigned SPEC_LATENCY = 16;
  localparam int unsigned SPEC_SLACK = 16;

  localparam int unsigned CAPACITY[NUM_CLASSES] = '{
      CLASS0_CAPACITY,
      CLASS1_CAPACITY,
      CLASS2_CAPACITY
  };
  localparam int unsigned MIN_LEN[NUM_CLASSES] = '{4, 8, 16};
  localparam int unsigned MAX_LEN[NUM_CLASSES] = '{7, 15, 32};

  function automatic bit [11:0] count_addr(int cls);
    return REG_COUNT0 + 12'(4 * cls);
  endfunction

  function automatic bit [11:0] seed_addr(int cls, bit high);
    return REG_SEED0_LO + 12'(8 * cls) + (high ? 12'h4 : 12'h0);
  endfunction

  function automatic bit [31:0] tbl_cmd(int cls, bit entry, int index, bit read);
    return {7'h0, read, 7'h0, entry, 2'b00, 2'(cls), 1'b0, 11'(index)};
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic string event_str(macl_sig_event_t e);
    if (e.is_end && !e.is_match)
      return $sformatf(
          "end tag %04h length %0d count %0d framing %0b oversize %0b",
          e.tag,
          e.length,
          e.count,
          e.framing_err,
          e.oversize
      );
    if (e.is_match && !e.is_end)
      return $sformatf("match tag %04h class %0d id %04h offset %0d", e.tag, e.cls, e.id, e.offset);
    return $sformatf("malformed %h", e);
  endfunction

  // ==========================================================================
  // macl_sig_rng
  // ==========================================================================
  // SplitMix64, for bulk data on a fixed seed
  class macl_sig_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h243F6A8885A308D3;
    endfunction

    function bit [63:0] next64();
      bit [63:0] z;

      state = state + 64'h9E3779B97F4A7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
      z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
      return z ^ (z >> 31);
    endfunction

    function bit [31:0] next32();
      bit [63:0] z;

      z = next64();
      return z[63:32];
    endfunction

    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return next32() % n;
    endfunction

    function int unsigned range(int unsigned lo, int unsigned hi);
      return lo + below(hi - lo + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // ==========================================================================
  // macl_sig_packet
  // ==========================================================================
  // A packet as beats on the port. gap[b] idle cycles come before beat b.
  class macl_sig_packet;
    bit          [     TAG_W-1:0]      tag;
    logic        [BEAT_BYTES-1:0][7:0] data[$];
    logic        [BEAT_BYTES-1:0]      keep[$];
    int unsigned                       gap [$];

    function new(bit [TAG_W-1:0] tag);
      this.tag = tag;
    endfunction

    function int beats();
      return data.size();
    endfunction

    function void add_beat(logic [BEAT_BYTES-1:0][7:0] d, logic [BEAT_BYTES-1:0] k,
                           int unsigned idle = 0);
      data.push_back(d);
      keep.push_back(k);
      gap.push_back(idle);
    endfunction

    // Full beats and a last beat with a contiguous keep. A length that fills
    // its last beat gets an extra empty last beat when empty_last is set.
    function void from_bytes(byte unsigned bytes[$], bit empty_last = 0);
      logic [BEAT_BYTES-1:0][7:0] d;
      logic [BEAT_BYTES-1:0]      k;
      int                         n;

      n = bytes.size();
      for (int b = 0; b * BEAT_BYTES < n || b == 0; b++) begin
        d = '0;
        k = '0;
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (b * BEAT_BYTES + i < n) begin
            d[i] = bytes[b*BEAT_BYTES+i];
            k[i] = 1'b1;
          end
        end
        add_beat(d, k);
      end
      if (empty_last && n > 0 && n % BEAT_BYTES == 0) add_beat('0, '0);
    endfunction
  endclass

  // ==========================================================================
  // macl_sig_scoreboard
  // ==========================================================================
  // Feeds every accepted beat to the model and checks every event handed
  // over, all fields, in order, with its presentation edge.
  class macl_sig_scoreboard;
    typedef struct {
      macl_sig_event_t evt;
      longint          beat_edge;
      bit              first_of_beat;
      longint          beat_serial;
    } expected_t;

    expected_t   exp_q           [$];
    longint      beat_serial;
    longint      last_handover;
    int          errors;
    int          checked;
    int unsigned packets;
    int unsigned match_count;
    int unsigned framing;
    int unsigned oversize;
    bit          sticky_framing;
    bit          sticky_oversize;
    int          max_errors           = 10;

    // latency of events that found the port free
    int unsigned latency_checked;
    int unsigned latency_min;
    int unsigned latency_max;

    // event excess over runs of accepted beats (window of the driver)
    bit          excess_track;
    longint      excess_run;
    longint      excess_max;
    int unsigned beat_events;
    bit          beat_open;

    // Framing-only checking for tables that hold no built set. Match events
    // cannot be predicted, so each is placed on the beat that holds its
    // offset and checked against what every match must satisfy.
    typedef struct {
      longint                beat_edge;
      longint                packet;
      bit [TAG_W-1:0]        tag;
      int unsigned           base;
      logic [BEAT_BYTES-1:0] keep;
      bit                    last;
      bit                    framing;
      bit                    seen;
      macl_sig_event_t       end_evt;
    } loose_beat_t;

    bit                       loose;
    loose_beat_t              loose_q               [          $];
    longint                   loose_packet;
    int unsigned              loose_offset;
    bit           [TAG_W-1:0] loose_tag;
    bit                       loose_framing;
    int unsigned              loose_ends;
    byte unsigned             loose_bytes[longint]                     [$];
    int unsigned              loose_count           [NUM_CLASSES];
    bit           [    287:0] loose_entry           [NUM_CLASSES][int];
    longint                   loose_event_packet;
    int                       loose_last_offset;
    int                       loose_last_cls;
    int unsigned              loose_matches;
    int unsigned              loose_checked_matches;

    function new();
      on_reset();
      latency_min = '1;
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= max_errors) $display("[%0t] SCOREBOARD ERROR: %s", $time, msg);
    endfunction

    function void on_reset();
      exp_q.delete();
      last_handover = -1;
      packets = 0;
      match_count = 0;
      framing = 0;
      oversize = 0;
      sticky_framing = 0;
      sticky_oversize = 0;
      loose_q.delete();
      loose_bytes.delete();
      loose_offset = 0;
      loose_framing = 0;
      loose_ends = 0;
      loose_event_packet = -1;
      close_beat();
      macl_sig_model_reset();
    endfunction

    function int outstanding();
      return loose ? loose_ends : exp_q.size();
    endfunction

    // Kadane over (events - 1) of each beat
    function void close_beat();
      if (beat_open && excess_track) begin
        excess_run = (excess_run > 0 ? excess_run : 0) + longint'(beat_events) - 1;
        if (excess_run > excess_max) excess_max = excess_run;
      end
      beat_open   = 0;
      beat_events = 0;
    endfunction

    function void start_excess();
      excess_track = 1;
      excess_run   = 0;
      excess_max   = 0;
    endfunction

    function void beat_accepted(logic [BEAT_BYTES-1:0][7:0] data, logic [BEAT_BYTES-1:0] keep,
                                bit last, bit [TAG_W-1:0] tag, longint at_edge);
      macl_sig_event_t e;
      bit              first;

      close_beat();
      macl_sig_model_beat(longint'(data), int'(keep), int'(last), int'(tag));
      if (loose) begin
        loose_beat(data, keep, last, tag, at_edge);
        return;
      end
      beat_serial++;
      first = 1;
      while (macl_sig_model_pending() > 0) begin
        void'(pop_event(e));
        exp_q.push_back('{evt: e, beat_edge: at_edge, first_of_beat: first,
                        beat_serial: beat_serial});
        first = 0;
        beat_events++;
      end
      beat_open = 1;
    endfunction

    // ------------------------------------------------------------------------
    // Framing-only mode
    // ------------------------------------------------------------------------
    function void loose_beat(logic [BEAT_BYTES-1:0][7:0] data, logic [BEAT_BYTES-1:0] keep,
                             bit last, bit [TAG_W-1:0] tag, longint at_edge);
      loose_beat_t     b;
      macl_sig_event_t e;

      if (loose_offset == 0) begin
        loose_packet++;
        loose_framing = 0;
      end
      if (last ? ((keep + 1'b1) & keep) != 0 : keep != '1) loose_framing = 1;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        if (loose_offset + i < MAX_PACKET_BYTES) loose_bytes[loose_packet].push_back(data[i]);
      end
      if (loose_offset == 0) loose_tag = tag;
      b = '{
          beat_edge: at_edge,
          packet: loose_packet,
          tag: loose_tag,
          base: loose_offset,
          keep: keep,
          last: last,
          framing: loose_framing,
          seen: 0,
          end_evt: '0
      };
      // the model holds no signature, so it yields the end event alone
      while (macl_sig_model_pending() > 0) begin
        void'(pop_event(e));
        if (!e.is_end || !last) error($sformatf("model event off a last beat: %s", event_str(e)));
        b.end_evt = e;
      end
      loose_q.push_back(b);
      if (last) begin
        loose_ends++;
        loose_offset = 0;
      end else begin
        loose_offset += BEAT_BYTES;
      end
    endfunction

    function bit loose_bytes_match(longint packet, int e, bit [287:0] entry);
      int length;

      length = int'(entry[272+:6]);
      if (length == 0 || length > e + 1) return 0;
      for (int i = 0; i < length; i++) begin
        if (loose_bytes[packet][e-i] != entry[8*i+:8]) return 0;
      end
      return 1;
    endfunction

    function void loose_event(macl_sig_event_t got, longint present_edge, longint handover_edge);
      loose_beat_t b;
      int          o;
      int          c;

      checked++;
      if (got.is_match == got.is_end) begin
        error($sformatf("malformed event at edge %0d: %h", handover_edge, got));
        return;
      end
      o = int'(got.offset);

      // beats that can hold no further event
      while (loose_q.size() > 0 && !loose_q[0].last &&
             (got.is_end || o >= int'(loose_q[0].base) + BEAT_BYTES))
      void'(loose_q.pop_front());
      if (loose_q.size() == 0) begin
        error($sformatf("extra event at edge %0d: %s", handover_edge, event_str(got)));
        last_handover = handover_edge;
        return;
      end
      b = loose_q[0];
      if (b.packet != loose_event_packet) begin
        loose_event_packet = b.packet;
        loose_last_offset  = -1;
        loose_last_cls     = -1;
        loose_matches      = 0;
      end
      if (got.tag !== b.tag)
        error($sformatf(
              "event at edge %0d carries tag %04h, packet tag %04h (%s)",
              handover_edge,
              got.tag,
              b.tag,
              event_str(
                  got
              )
              ));

      if (got.is_match) begin
        c = int'(got.cls);
        if (o < int'(b.base) || o >= int'(b.base) + BEAT_BYTES) begin
          error($sformatf(
                "match at edge %0d outside its beat (offsets %0d up): %s",
                handover_edge,
                b.base,
                event_str(
                    got
                )
                ));
        end else begin
          if (!b.keep[o%BEAT_BYTES] || b.framing || o > MAX_PACKET_BYTES - 1 || c > 2 ||
              loose_count[c] == 0 || o < int'(MIN_LEN[c]) - 1)
            error($sformatf(
                  "match at edge %0d not allowed: keep %b framing %0b class count %0d (%s)",
                  handover_edge,
                  b.keep,
                  b.framing,
                  c > 2 ? 0 : loose_count[c],
                  event_str(
                      got
                  )
                  ));
          else if (!loose_entry[c].exists(
                  int'(got.id)
              ) || !loose_bytes_match(
                  b.packet, o, loose_entry[c][int'(got.id)]
              ))
            error($sformatf(
                  "match at edge %0d names no entry held in the payload: %s",
                  handover_edge,
                  event_str(
                      got
                  )
                  ));
          else loose_checked_matches++;
        end
        if (o < loose_last_offset || (o == loose_last_offset && c <= loose_last_cls))
          error($sformatf(
                "match at edge %0d out of order after offset %0d class %0d: %s",
                handover_edge,
                loose_last_offset,
                loose_last_cls,
                event_str(
                    got
                )
                ));
        loose_last_offset = o;
        loose_last_cls = c;
        if (loose_matches != '1) loose_matches++;
        match_count++;
      end else begin
        if (!b.last) begin
          error($sformatf(
                "end event at edge %0d without a last beat: %s", handover_edge, event_str(got)));
        end else begin
          b.end_evt.count = COUNT_W'(loose_matches > 65535 ? 65535 : loose_matches);
          if (got !== b.end_evt)
            error($sformatf(
                  "end event at edge %0d\n  got      %s\n  expected %s",
                  handover_edge,
                  event_str(
                      got
                  ),
                  event_str(
                      b.end_evt
                  )
                  ));
        end
        packets++;
        if (got.framing_err) begin
          framing++;
          sticky_framing = 1;
        end
        if (got.oversize) begin
          oversize++;
          sticky_oversize = 1;
        end
      end

      check_timing(got, b.beat_edge, !b.seen, present_edge, handover_edge);
      loose_q[0].seen = 1;
      if (got.is_end && b.last) begin
        void'(loose_q.pop_front());
        loose_bytes.delete(b.packet);
        loose_ends--;
        loose_event_packet = -1;
      end
    endfunction

    // Timing of Section 5.4
    function void check_timing(macl_sig_event_t got, longint beat_edge, bit first_of_beat,
                               longint present_edge, longint handover_edge);
      longint      due;
      int unsigned latency;

      due = beat_edge + SPEC_LATENCY;
      if (present_edge < due)
        error($sformatf(
              "event %0d presented at edge %0d, before edge %0d (beat at %0d)",
              checked,
              present_edge,
              due,
              beat_edge
              ));
      if (first_of_beat) begin
        if (last_handover < due) begin
          latency = int'(present_edge - beat_edge);
          latency_checked++;
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (present_edge != due)
            error($sformatf(
                  "event %0d: latency %0d with the port free, specified %0d (%s)",
                  checked,
                  latency,
                  SPEC_LATENCY,
                  event_str(
                      got
                  )
                  ));
        end
      end else if (present_edge != last_handover + 1) begin
        error($sformatf(
              "event %0d of the same beat presented at edge %0d, previous handed over at %0d",
              checked,
              present_edge,
              last_handover
              ));
      end
      last_handover = handover_edge;
    endfunction

    function void event_out(macl_sig_event_t got, longint present_edge, longint handover_edge);
      expected_t x;

      if (loose) begin
        loose_event(got, present_edge, handover_edge);
        return;
      end
      if (exp_q.size() == 0) begin
        error($sformatf("extra event at edge %0d: %s", handover_edge, event_str(got)));
        last_handover = handover_edge;
        return;
      end
      x = exp_q.pop_front();
      checked++;
      if (got !== x.evt)
        error($sformatf(
              "event %0d at edge %0d\n  got      %s (%h)\n  expected %s (%h)",
              checked,
              handover_edge,
              event_str(
                  got
              ),
              got,
              event_str(
                  x.evt
              ),
              x.evt
              ));

      check_timing(got, x.beat_edge, x.first_of_beat, present_edge, handover_edge);

      if (x.evt.is_end) begin
        packets++;
        if (x.evt.framing_err) begin
          framing++;
          sticky_framing = 1;
        end
        if (x.evt.oversize) begin
          oversize++;
          sticky_oversize = 1;
        end
      end
      if (x.evt.is_match) match_count++;
    endfunction

    function void report(string name);
      $display("[%s] %0d events checked (%0d packets, %0d matches), %0d missing, %0d errors", name,
               checked, packets, match_count, exp_q.size(), errors);
      if (latency_checked > 0)
        $display(
            "[%s] latency: %0d events found the port free, %0d to %0d cycles (specified %0d)",
            name,
            latency_checked,
            latency_min,
            latency_max,
            SPEC_LATENCY
        );
    endfunction
  endclass

  // ==========================================================================
  // macl_sig_pay_driver
  // ==========================================================================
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
          sb.beat_accepted(cur.data[beat], cur.keep[beat], beat == cur.beats() - 1, cur.tag,
                           at_edge);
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

  // ==========================================================================
  // macl_sig_evt_monitor
  // ==========================================================================
  // Event port sink with random backpressure. ready_percent is the chance of
  // ready in a cycle; stall_percent starts a run of up to stall_max low cycles.
  class macl_sig_evt_monitor;
    virtual macl_sig_tb_if vif;
    macl_sig_rng           rng;
    macl_sig_scoreboard    sb;
    int unsigned           ready_percent  = 100;
    int unsigned           stall_percent;
    int unsigned           stall_max      = 40;
    bit                    hold_low;
    int unsigned           force_ready;
    int                    errors;
    bit                    presented;
    longint                present_edge;
    macl_sig_event_t       held;
    int unsigned           stall_left;

    // measurement window
    bit                    measure;
    longint                m_cycles;
    longint                m_events;
    longint                m_valid;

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

  // ==========================================================================
  // macl_sig_axi_master
  // ==========================================================================
  // AXI4-Lite master with random channel delays and AW/W order
  class macl_sig_axi_master;
    virtual macl_sig_tb_if vif;
    macl_sig_rng           rng;
    int unsigned           max_delay    = 3;
    int unsigned           zero_percent = 60;
    int unsigned           timeout      = 5000;
    int                    errors;
    longint                aw_edge;
    longint                w_edge;
    longint                b_edge;
    longint                ar_edge;
    longint                r_edge;
    longint                accesses;

    function new(virtual macl_sig_tb_if vif, macl_sig_rng rng);
      this.vif = vif;
      this.rng = rng;
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= 10) $display("[%0t] AXI ERROR: %s", $time, msg);
    endfunction

    function int unsigned delay();
      if (max_delay == 0 || rng.chance(zero_percent)) return 0;
      return rng.below(max_delay + 1);
    endfunction

    function void drive_idle();
      vif.s_axi_awvalid_i <= 1'b0;
      vif.s_axi_wvalid_i  <= 1'b0;
      vif.s_axi_bready_i  <= 1'b0;
      vif.s_axi_arvalid_i <= 1'b0;
      vif.s_axi_rready_i  <= 1'b0;
    endfunction

    // Waits for the handshake of one channel and returns its edge. B and R
    // also return the response and data sampled in the handshake cycle.
    task automatic handshake(string channel, bit [11:0] addr, output longint at,
                             output bit [31:0] data, output bit [1:0] resp);
      int unsigned waited;
      bit          hs;

      waited = 0;
      data   = 'x;
      resp   = 2'b11;
      forever begin
        @(negedge vif.clk_i);
        case (channel)
          "AW": hs = vif.s_axi_awready_o === 1'b1;
          "W":  hs = vif.s_axi_wready_o === 1'b1;
          "AR": hs = vif.s_axi_arready_o === 1'b1;
          "B": begin
            hs   = vif.s_axi_bvalid_o === 1'b1;
            resp = vif.s_axi_bresp_o;
          end
          default: begin
            hs   = vif.s_axi_rvalid_o === 1'b1;
            data = vif.s_axi_rdata_o;
            resp = vif.s_axi_rresp_o;
          end
        endcase
        at = longint'(vif.cycle) + 1;
        @(posedge vif.clk_i);
        if (hs) break;
        if (++waited > timeout) begin
          error($sformatf(
                "%s %s at %h",
                channel,
                (channel == "B" || channel == "R") ? "timeout" : "handshake timeout",
                addr
                ));
          break;
        end
      end
    endtask

    task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp,
                         input bit no_delay = 0);
      int unsigned aw_delay;
      int unsigned w_delay;
      int unsigned b_delay;
      bit [31:0] unused_data;

      aw_delay = no_delay ? 0 : delay();
      w_delay  = no_delay ? 0 : delay();
      b_delay  = no_delay ? 0 : delay();
      accesses++;

      fork
        begin
          bit [31:0] aw_data;
          bit [ 1:0] aw_resp;

          repeat (aw_delay) @(posedge vif.clk_i);
          vif.s_axi_awvalid_i <= 1'b1;
          vif.s_axi_awaddr_i  <= addr;
          vif.s_axi_awprot_i  <= 3'(rng.next32());
          handshake("AW", addr, aw_edge, aw_data, aw_resp);
          vif.s_axi_awvalid_i <= 1'b0;
          vif.s_axi_awaddr_i  <= 12'(rng.next32());
        end
        begin
          bit [31:0] w_data;
          bit [ 1:0] w_resp;

          repeat (w_delay) @(posedge vif.clk_i);
          vif.s_axi_wvalid_i <= 1'b1;
          vif.s_axi_wdata_i  <= data;
          vif.s_axi_wstrb_i  <= strb;
          handshake("W", addr, w_edge, w_data, w_resp);
          vif.s_axi_wvalid_i <= 1'b0;
          vif.s_axi_wdata_i  <= rng.next32();
          vif.s_axi_wstrb_i  <= 4'(rng.next32());
        end
      join

      repeat (b_delay) @(posedge vif.clk_i);
      vif.s_axi_bready_i <= 1'b1;
      handshake("B", addr, b_edge, unused_data, resp);
      vif.s_axi_bready_i <= 1'b0;
    endtask

    task automatic read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                        input bit no_delay = 0);
      bit [31:0] unused_data;
      bit [ 1:0] unused_resp;

      accesses++;
      repeat (no_delay ? 0 : delay()) @(posedge vif.clk_i);
      vif.s_axi_arvalid_i <= 1'b1;
      vif.s_axi_araddr_i  <= addr;
      vif.s_axi_arprot_i  <= 3'(rng.next32());
      handshake("AR", addr, ar_edge, unused_data, unused_resp);
      vif.s_axi_arvalid_i <= 1'b0;
      vif.s_axi_araddr_i  <= 12'(rng.next32());

      repeat (no_delay ? 0 : delay()) @(posedge vif.clk_i);
      vif.s_axi_rready_i <= 1'b1;
      handshake("R", addr, r_edge, data, resp);
      vif.s_axi_rready_i <= 1'b0;
    endtask
  endclass

  // ==========================================================================
  // macl_sig_regs
  // ==========================================================================
  // Register accesses checked against a prediction from the specification:
  // response, refusal bit and read data. The tables written through the
  // front door are kept for readback checks.
  class macl_sig_regs;
    typedef enum int {
      STATE_STOPPED,
      STATE_RUNNING,
      STATE_UNKNOWN
    } state_e;

    macl_sig_axi_master         axi;
    macl_sig_scoreboard         sb;
    macl_sig_pay_driver         drv;
    state_e                     state;
    int                         errors;
    longint                     refused;

    // register shadow
    bit                 [ 31:0] ctrl;
    bit                 [ 31:0] irq_enable;
    bit                 [ 31:0] err_status;
    bit                 [ 31:0] count          [NUM_CLASSES];
    bit                 [ 63:0] seed           [NUM_CLASSES];
    bit                 [ 31:0] stage_bytes    [STAGE_WORDS];
    bit                 [ 31:0] stage_meta;
    bit                 [ 31:0] stage_pilot;
    bit                 [ 31:0] rb_bytes       [STAGE_WORDS];
    bit                 [ 31:0] rb_meta;
    bit                 [ 31:0] rb_pilot;
    bit                         rb_entry_known;
    bit                         rb_pilot_known;

    // tables as written: pilot word, or entry words 0 to 8
    bit                 [ 31:0] pilot_table    [NUM_CLASSES][int];
    bit                 [287:0] entry_table    [NUM_CLASSES][int];
    bit                 [  1:0] poll_resp;

    function new(macl_sig_axi_master axi, macl_sig_scoreboard sb, macl_sig_pay_driver drv);
      this.axi = axi;
      this.sb  = sb;
      this.drv = drv;
      on_reset();
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= 20) $display("[%0t] REGISTER ERROR: %s", $time, msg);
    endfunction

    // Tables keep their contents over a reset
    function void on_reset();
      state      = STATE_STOPPED;
      ctrl       = '0;
      irq_enable = '0;
      err_status = '0;
      foreach (count[c]) count[c] = '0;
      foreach (seed[c]) seed[c] = '0;
      foreach (stage_bytes[k]) stage_bytes[k] = '0;
      stage_meta     = '0;
      stage_pilot    = '0;
      rb_entry_known = 0;
      rb_pilot_known = 0;
    endfunction

    function bit quiet();
      return drv.idle() && !drv.in_packet && sb.outstanding() == 0;
    endfunction

    function bit [31:0] err_expected();
      return err_status | {30'h0, sb.sticky_oversize, sb.sticky_framing};
    endfunction

    // ------------------------------------------------------------------------
    // Prediction
    // ------------------------------------------------------------------------
    function int decode_write(bit [11:0] addr, bit [3:0] strb);
      if (addr == REG_CTRL || addr == REG_ERR_STATUS || addr == REG_IRQ_ENABLE) return NO_ERROR;
      if (addr >= REG_COUNT0 && addr <= REG_COUNT0 + 8 && addr[1:0] == 0) return NO_ERROR;
      if (addr >= REG_SEED0_LO && addr <= REG_SEED0_LO + 20 && addr[1:0] == 0) return NO_ERROR;
      if (addr == REG_TBL_CMD) return (strb == 4'hF) ? NO_ERROR : ERR_DECODE;
      if (addr >= REG_STAGE_BYTES0 && addr <= REG_STAGE_PILOT && addr[1:0] == 0) return NO_ERROR;
      return ERR_DECODE;
    endfunction

    function int decode_read(bit [11:0] addr);
      case (addr)
        REG_ID, REG_CTRL, REG_STATUS, REG_ERR_STATUS, REG_IRQ_ENABLE, REG_PACKETS, REG_MATCHES,
            REG_FRAMING, REG_CAPACITY0, REG_CAPACITY0 + 4, REG_CAPACITY0 + 8, REG_STAGE_META,
            REG_STAGE_PILOT, REG_RB_META, REG_RB_PILOT:
        return NO_ERROR;
        default: ;
      endcase
      if (addr >= REG_COUNT0 && addr <= REG_COUNT0 + 8 && addr[1:0] == 0) return NO_ERROR;
      if (addr >= REG_SEED0_LO && addr <= REG_SEED0_LO + 20 && addr[1:0] == 0) return NO_ERROR;
      if (addr >= REG_STAGE_BYTES0 && addr < REG_STAGE_META && addr[1:0] == 0) return NO_ERROR;
      if (addr >= REG_RB_BYTES0 && addr < REG_RB_META && addr[1:0] == 0) return NO_ERROR;
      return ERR_DECODE;
    endfunction

    function bit guarded(bit [11:0] addr);
      return addr == REG_TBL_CMD || (addr >= REG_COUNT0 && addr <= REG_COUNT0 + 8) ||
          (addr >= REG_SEED0_LO && addr <= REG_SEED0_LO + 20);
    endfunction

    function int check_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      int                 code;
      int                 cls;
      int                 index;
      bit          [31:0] merged;
      int unsigned        length;

      code = decode_write(addr, strb);
      if (code != NO_ERROR) return code;
      if (guarded(addr) && state != STATE_STOPPED) return ERR_BUSY;
      if (addr == REG_TBL_CMD) begin
        cls   = int'(data[13:12]);
        index = int'(data[10:0]);
        if (cls == 3) return ERR_INDEX_RANGE;
        if (index >= (data[16] ? CAPACITY[cls] : CAPACITY[cls] / 4)) return ERR_INDEX_RANGE;
        length = stage_meta[21:16];
        if (!data[24] && data[16] && (length < MIN_LEN[cls] || length > MAX_LEN[cls]))
          return ERR_ENTRY_LENGTH;
      end
      if (addr >= REG_COUNT0 && addr <= REG_COUNT0 + 8) begin
        cls = int'((addr - REG_COUNT0) >> 2);
        merged = (count[cls] & ~strobe_mask(strb)) | (data & strobe_mask(strb));
        if (merged > CAPACITY[cls]) return ERR_COUNT_RANGE;
      end
      return NO_ERROR;
    endfunction

    function void apply_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] m;
      int        cls;
      int        index;
      int        k;

      m = strobe_mask(strb);
      case (addr)
        REG_CTRL: begin
          ctrl = ((ctrl & ~m) | (data & m)) & 32'h1;
          if (ctrl[0]) state = STATE_RUNNING;
          else if (state == STATE_RUNNING) state = STATE_UNKNOWN;
        end
        REG_ERR_STATUS: begin
          err_status &= ~(data & m);
          if (data[ERR_FRAMING] && strb[0]) sb.sticky_framing = 0;
          if (data[ERR_OVERSIZE] && strb[0]) sb.sticky_oversize = 0;
        end
        REG_IRQ_ENABLE:  irq_enable = ((irq_enable & ~m) | (data & m)) & 32'h7F;
        REG_STAGE_META:  stage_meta = ((stage_meta & ~m) | (data & m)) & 32'h003F_FFFF;
        REG_STAGE_PILOT: stage_pilot = ((stage_pilot & ~m) | (data & m)) & 32'h0000_FFFF;
        REG_TBL_CMD: begin
          cls   = int'(data[13:12]);
          index = int'(data[10:0]);
          if (data[24]) begin
            if (data[16]) begin
              rb_entry_known = entry_table[cls].exists(index);
              if (rb_entry_known) begin
                for (k = 0; k < STAGE_WORDS; k++) rb_bytes[k] = entry_table[cls][index][32*k+:32];
                rb_meta = entry_table[cls][index][256+:32];
              end
            end else begin
              rb_pilot_known = pilot_table[cls].exists(index);
              if (rb_pilot_known) rb_pilot = pilot_table[cls][index];
            end
          end else if (data[16]) begin
            // bytes at and above the class's max are not stored
            for (k = 0; k < STAGE_WORDS; k++) begin
              for (int b = 0; b < 4; b++) begin
                entry_table[cls][index][32*k+8*b+:8] =
                    (4 * k + b < MAX_LEN[cls]) ? stage_bytes[k][8*b+:8] : 8'h00;
              end
            end
            entry_table[cls][index][256+:32] = stage_meta;
          end else begin
            pilot_table[cls][index] = stage_pilot;
          end
        end
        default: begin
          if (addr >= REG_COUNT0 && addr <= REG_COUNT0 + 8) begin
            cls = int'((addr - REG_COUNT0) >> 2);
            count[cls] = ((count[cls] & ~m) | (data & m)) & 32'h0FFF;
          end else if (addr >= REG_SEED0_LO && addr <= REG_SEED0_LO + 20) begin
            cls = int'((addr - REG_SEED0_LO) >> 3);
            if (addr[2]) seed[cls][63:32] = (seed[cls][63:32] & ~m) | (data & m);
            else seed[cls][31:0] = (seed[cls][31:0] & ~m) | (data & m);
          end else if (addr >= REG_STAGE_BYTES0 && addr < REG_STAGE_META) begin
            k = int'((addr - REG_STAGE_BYTES0) >> 2);
            stage_bytes[k] = (stage_bytes[k] & ~m) | (data & m);
          end
        end
      endcase
    endfunction

    // Read data and the bits that can be predicted
    function void expect_read(bit [11:0] addr, bit is_quiet, output bit [31:0] value,
                              output bit [31:0] care);
      int cls;

      value = '0;
      care  = '1;
      case (addr)
        REG_ID: value = ID_VALUE;
        REG_CTRL: value = ctrl;
        REG_STATUS: begin
          value = {31'h0, state == STATE_STOPPED};
          if (state == STATE_UNKNOWN) care = 32'hFFFF_FFFE;
        end
        REG_ERR_STATUS: begin
          value = err_expected();
          if (!is_quiet) care = 32'hFFFF_FFFC;
        end
        REG_IRQ_ENABLE: value = irq_enable;
        REG_PACKETS: begin
          value = sb.packets;
          if (!is_quiet) care = '0;
        end
        REG_MATCHES: begin
          value = sb.match_count;
          if (!is_quiet) care = '0;
        end
        REG_FRAMING: begin
          value = sb.framing;
          if (!is_quiet) care = '0;
        end
        REG_STAGE_META: value = stage_meta;
        REG_STAGE_PILOT: value = stage_pilot;
        REG_RB_META: begin
          value = rb_meta;
          if (!rb_entry_known) care = '0;
        end
        REG_RB_PILOT: begin
          value = rb_pilot;
          if (!rb_pilot_known) care = '0;
        end
        default: begin
          if (addr >= REG_CAPACITY0 && addr <= REG_CAPACITY0 + 8) begin
            value = CAPACITY[(addr-REG_CAPACITY0)>>2];
          end else if (addr >= REG_COUNT0 && addr <= REG_COUNT0 + 8) begin
            value = count[(addr-REG_COUNT0)>>2];
          end else if (addr >= REG_SEED0_LO && addr <= REG_SEED0_LO + 20) begin
            cls   = int'((addr - REG_SEED0_LO) >> 3);
            value = addr[2] ? seed[cls][63:32] : seed[cls][31:0];
          end else if (addr >= REG_STAGE_BYTES0 && addr < REG_STAGE_META) begin
            value = stage_bytes[(addr-REG_STAGE_BYTES0)>>2];
          end else if (addr >= REG_RB_BYTES0 && addr < REG_RB_META) begin
            value = rb_bytes[(addr-REG_RB_BYTES0)>>2];
            if (!rb_entry_known) care = '0;
          end
        end
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // Checked accesses
    // ------------------------------------------------------------------------
    task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                         input bit no_delay = 0);
      bit     [1:0] resp;
      int           code;
      state_e       prior;

      prior = state;
      code  = check_write(addr, data, strb);
      axi.write(addr, data, strb, resp, no_delay);
      if (prior == STATE_UNKNOWN && guarded(addr)) begin
        error($sformatf("write %h issued while the stopped state is not known", addr));
        return;
      end
      if (code == NO_ERROR) begin
        if (resp !== RESP_OKAY)
          error($sformatf(
                "write %h data %h strb %h: resp %0d, expected OKAY", addr, data, strb, resp));
        apply_write(addr, data, strb);
      end else begin
        refused++;
        if (resp !== RESP_SLVERR)
          error($sformatf(
                "write %h data %h strb %h: resp %0d, expected SLVERR (bit %0d)",
                addr,
                data,
                strb,
                resp,
                code
                ));
        err_status[code] = 1'b1;
      end
    endtask

    task automatic read(bit [11:0] addr, output bit [31:0] data, input bit no_delay = 0);
      bit [ 1:0] resp;
      bit [31:0] value;
      bit [31:0] care;
      int        code;
      bit        was_quiet;

      code = decode_read(addr);
      if (code == NO_ERROR && guarded(addr) && state != STATE_STOPPED) code = ERR_BUSY;
      was_quiet = quiet();
      expect_read(addr, was_quiet, value, care);
      axi.read(addr, data, resp, no_delay);
      if (!quiet()) begin
        expect_read(addr, 0, value, care);
      end
      if (state == STATE_UNKNOWN && guarded(addr)) begin
        error($sformatf("read %h issued while the stopped state is not known", addr));
        return;
      end
      if (code == NO_ERROR) begin
        if (resp !== RESP_OKAY) error($sformatf("read %h: resp %0d, expected OKAY", addr, resp));
        else if ((data & care) !== (value & care))
          error($sformatf("read %h: %h, expected %h (mask %h)", addr, data, value, care));
      end else begin
        refused++;
        if (resp !== RESP_SLVERR)
          error($sformatf("read %h: resp %0d, expected SLVERR (bit %0d)", addr, resp, code));
        if (data !== 32'h0) error($sformatf("refused read %h returned %h, expected 0", addr, data));
        err_status[code] = 1'b1;
      end
    endtask

    task automatic check_reg(bit [11:0] addr);
      bit [31:0] data;

      read(addr, data);
    endtask

    // Clears ENABLE and polls STOPPED
    task automatic stop(int unsigned limit = 200000);
      bit [31:0] status;

      write(REG_CTRL, 32'h0);
      for (int unsigned i = 0; i < limit; i++) begin
        axi.read(REG_STATUS, status, poll_resp);
        if (status[0] && (sb.outstanding() > 0 || drv.in_packet))
          error($sformatf(
                "STATUS.STOPPED with %0d events outstanding, inside a packet %0b",
                sb.outstanding(),
                drv.in_packet
                ));
        if (status[0]) begin
          state = STATE_STOPPED;
          return;
        end
      end
      error("STATUS.STOPPED never rose");
    endtask

    task automatic start();
      write(REG_CTRL, 32'h1);
    endtask

    // Staging words that differ from the shadow, then the command
    task automatic stage_entry(bit [31:0] words[9]);
      for (int k = 0; k < STAGE_WORDS; k++) begin
        if (words[k] != stage_bytes[k]) write(REG_STAGE_BYTES0 + 12'(4 * k), words[k]);
      end
      if (words[8] != stage_meta) write(REG_STAGE_META, words[8]);
    endtask

    task automatic write_entry(int cls, int index, bit [31:0] words[9]);
      stage_entry(words);
      write(REG_TBL_CMD, tbl_cmd(cls, 1, index, 0));
    endtask

    task automatic write_pilot(int cls, int bucket, bit [15:0] pilot);
      if (pilot != stage_pilot[15:0]) write(REG_STAGE_PILOT, {16'h0, pilot});
      write(REG_TBL_CMD, tbl_cmd(cls, 0, bucket, 0));
    endtask

    // Readback of one entry or pilot, checked against what was written
    task automatic read_entry(int cls, int index);
      bit [31:0] data;

      write(REG_TBL_CMD, tbl_cmd(cls, 1, index, 1));
      for (int k = 0; k < STAGE_WORDS; k++) read(REG_RB_BYTES0 + 12'(4 * k), data);
      read(REG_RB_META, data);
      read(REG_RB_PILOT, data);
    endtask

    task automatic read_pilot(int cls, int bucket);
      bit [31:0] data;

      write(REG_TBL_CMD, tbl_cmd(cls, 0, bucket, 1));
      read(REG_RB_PILOT, data);
      read(REG_RB_META, data);
      read(REG_RB_BYTES0, data);
    endtask
  endclass

endpackage
