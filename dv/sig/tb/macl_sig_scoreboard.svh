// ============================================================================
// macl_sig_scoreboard.svh
// Matcher events checked against the reference model
// ============================================================================

// Feeds every accepted beat to the model and checks every event handed
// over, all fields, in order, with its presentation edge.
class macl_sig_scoreboard;
  // Event fields at their bit positions in the interface specification,
  // kept apart from macl_sig_event_t so that a wrong layout of the design's
  // type shows on the pins.
  typedef struct packed {
    logic [15:0] tag;
    logic        is_match;
    logic        is_end;
    logic [1:0]  cls;
    logic [15:0] id;
    logic [15:0] offset;
    logic [15:0] length;
    logic [15:0] count;
    logic        framing_err;
    logic        oversize;
  } port_event_t;

  typedef struct {
    port_event_t evt;
    longint      beat_edge;
    bit          first_of_beat;
    longint      beat_serial;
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
    port_event_t           end_evt;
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

  // Event pins decoded field by field, bits 85 to 0
  static function port_event_t decode(logic [85:0] pins);
    port_event_t e;

    e.tag         = pins[85:70];
    e.is_match    = pins[69];
    e.is_end      = pins[68];
    e.cls         = pins[67:66];
    e.id          = pins[65:50];
    e.offset      = pins[49:34];
    e.length      = pins[33:18];
    e.count       = pins[17:2];
    e.framing_err = pins[1];
    e.oversize    = pins[0];
    return e;
  endfunction

  // Next model event, taken from the model's fields and not through the
  // design's event type
  static function int pop_model(output port_event_t e);
    int tag;
    int is_match;
    int is_end;
    int cls;
    int id;
    int offset;
    int length;
    int count;
    int framing_err;
    int oversize;
    int found;

    found = macl_sig_model_pop(tag, is_match, is_end, cls, id, offset, length, count, framing_err,
                               oversize);
    e.tag = 16'(tag);
    e.is_match = is_match[0];
    e.is_end = is_end[0];
    e.cls = 2'(cls);
    e.id = 16'(id);
    e.offset = 16'(offset);
    e.length = 16'(length);
    e.count = 16'(count);
    e.framing_err = framing_err[0];
    e.oversize = oversize[0];
    return found;
  endfunction

  static function string text(port_event_t e);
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

  // Edge by which the next event must be presented once the port is free,
  // or -1 when none is due yet. Without a prediction only end events are
  // known to be due.
  function longint due_edge();
    if (!loose) return exp_q.size() > 0 ? exp_q[0].beat_edge + SPEC_LATENCY : -1;
    foreach (loose_q[i]) begin
      if (loose_q[i].last) return loose_q[i].beat_edge + SPEC_LATENCY;
    end
    return -1;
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
    port_event_t e;
    bit          first;

    close_beat();
    macl_sig_model_beat(longint'(data), int'(keep), int'(last), int'(tag));
    if (loose) begin
      loose_beat(data, keep, last, tag, at_edge);
      return;
    end
    beat_serial++;
    first = 1;
    while (macl_sig_model_pending() > 0) begin
      void'(pop_model(e));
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
  function void loose_beat(logic [BEAT_BYTES-1:0][7:0] data, logic [BEAT_BYTES-1:0] keep, bit last,
                           bit [TAG_W-1:0] tag, longint at_edge);
    loose_beat_t b;
    port_event_t e;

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
      void'(pop_model(e));
      if (!e.is_end || !last) error($sformatf("model event off a last beat: %s", text(e)));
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

  function void loose_event(port_event_t got, longint present_edge, longint handover_edge);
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
      error($sformatf("extra event at edge %0d: %s", handover_edge, text(got)));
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
            text(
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
              text(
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
                text(
                    got
                )
                ));
        else if (!loose_entry[c].exists(
                int'(got.id)
            ) || !loose_bytes_match(
                b.packet, o, loose_entry[c][int'(got.id)]
            ))
          error($sformatf(
                "match at edge %0d names no entry held in the payload: %s", handover_edge, text(got)
                ));
        else loose_checked_matches++;
      end
      if (o < loose_last_offset || (o == loose_last_offset && c <= loose_last_cls))
        error($sformatf(
              "match at edge %0d out of order after offset %0d class %0d: %s",
              handover_edge,
              loose_last_offset,
              loose_last_cls,
              text(
                  got
              )
              ));
      loose_last_offset = o;
      loose_last_cls = c;
      if (loose_matches != '1) loose_matches++;
      match_count++;
    end else begin
      if (!b.last) begin
        error($sformatf("end event at edge %0d without a last beat: %s", handover_edge, text(got)));
      end else begin
        b.end_evt.count = 16'(loose_matches > 65535 ? 65535 : loose_matches);
        if (got !== b.end_evt)
          error($sformatf(
                "end event at edge %0d\n  got      %s\n  expected %s",
                handover_edge,
                text(
                    got
                ),
                text(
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
  function void check_timing(port_event_t got, longint beat_edge, bit first_of_beat,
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
                text(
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

  function void event_out(logic [85:0] pins, longint present_edge, longint handover_edge);
    expected_t   x;
    port_event_t got;

    got = decode(pins);
    if (loose) begin
      loose_event(got, present_edge, handover_edge);
      return;
    end
    if (exp_q.size() == 0) begin
      error($sformatf("extra event at edge %0d: %s", handover_edge, text(got)));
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
            text(
                got
            ),
            got,
            text(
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
