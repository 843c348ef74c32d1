// ============================================================================
// probe.svh
// Interface specification probes of the signature matcher
// ============================================================================

// -----------------------------------------------------------------------------
// Sets and loading
// -----------------------------------------------------------------------------
task automatic probe_build(int n0, int n1, int n2);
  int sizes [NUM_CLASSES];
  int added;

  sizes = '{n0, n1, n2};
  macl_sig_set_clear();
  for (int c = 0; c < NUM_CLASSES; c++) begin
    if (sizes[c] == 0) continue;
    added = macl_sig_set_generate(KIND_RANDOM, c, sizes[c], 64'(seed) * 1000 + 60 + c);
    check(added == sizes[c], $sformatf("set of class %0d not generated (%0d)", c, added));
  end
  build_tables();
endtask

// Writes value one byte lane at a time in random lane order, with random
// data in the lanes that are not strobed
task automatic probe_write_lanes(bit [11:0] addr, bit [31:0] value);
  int        order[4];
  int        pick;
  int        swap;
  bit [31:0] data;

  order = '{0, 1, 2, 3};
  for (int i = 3; i > 0; i--) begin
    pick = rng.below(i + 1);
    swap = order[i];
    order[i] = order[pick];
    order[pick] = swap;
  end
  foreach (order[i]) begin
    data = rng.next32();
    data[8*order[i]+:8] = value[8*order[i]+:8];
    regs.write(addr, data, 4'(1 << order[i]));
  end
endtask

// Loading sequence. With lanes set, seeds, counts and the staging words of
// class 0 are written byte by byte.
task automatic probe_load(bit lanes = 0, bit enable = 1);
  bit     [31:0] words[9];
  longint        s;
  int            n;

  check(regs.state == regs.STATE_STOPPED, "probe_load: matcher not stopped");
  axi.max_delay = 1;
  for (int c = 0; c < NUM_CLASSES; c++) begin
    s = macl_sig_table_seed(c);
    if (lanes) begin
      regs.write(seed_addr(c, 0), ~s[31:0]);
      regs.write(seed_addr(c, 1), ~s[63:32]);
      probe_write_lanes(seed_addr(c, 0), s[31:0]);
      probe_write_lanes(seed_addr(c, 1), s[63:32]);
    end else begin
      regs.write(seed_addr(c, 0), s[31:0]);
      regs.write(seed_addr(c, 1), s[63:32]);
    end
    n = macl_sig_table_count(c);
    if (n == 0) continue;
    for (int b = 0; b < CAPACITY[c] / 4; b++) begin
      if (lanes && c == 0) begin
        probe_write_lanes(REG_STAGE_PILOT, macl_sig_table_pilot(c, b));
        regs.write(REG_TBL_CMD, tbl_cmd(c, 0, b, 0));
      end else begin
        regs.write_pilot(c, b, 16'(macl_sig_table_pilot(c, b)));
      end
    end
    for (int i = 0; i < n; i++) begin
      for (int k = 0; k < 9; k++) words[k] = macl_sig_table_entry_word(c, i, k);
      if (lanes && c == 0) begin
        for (int k = 0; k < STAGE_WORDS; k++)
        probe_write_lanes(REG_STAGE_BYTES0 + 12'(4 * k), words[k]);
        probe_write_lanes(REG_STAGE_META, words[8]);
        regs.write(REG_TBL_CMD, tbl_cmd(c, 1, i, 0));
      end else begin
        regs.write_entry(c, i, words);
      end
    end
  end
  for (int c = 0; c < NUM_CLASSES; c++) begin
    if (lanes) begin
      regs.write(count_addr(c), 32'h0);
      probe_write_lanes(count_addr(c), macl_sig_table_count(c));
    end else begin
      regs.write(count_addr(c), macl_sig_table_count(c));
    end
  end
  cache_set();
  axi.max_delay = 3;
  if (enable) enable_matcher();
endtask

// A read whose response and data are known exactly. A refusal expected here
// is one for BUSY.
task automatic probe_read_exact(bit [11:0] addr, bit [1:0] resp_expected, bit [31:0] expected,
                                string what);
  bit [31:0] data;
  bit [ 1:0] resp;

  axi.read(addr, data, resp);
  if (resp !== resp_expected || data !== expected) begin
    port_errors++;
    $display("[%0t] REGISTER ERROR: %s: read %h gave %h resp %0d, expected %h resp %0d", $time,
             what, addr, data, resp, expected, resp_expected);
  end
  if (resp_expected == RESP_SLVERR) begin
    regs.refused++;
    regs.err_status[ERR_BUSY] = 1'b1;
  end
endtask

// -----------------------------------------------------------------------------
// Event rules from the specification
// -----------------------------------------------------------------------------
// Events are checked on the pins against rules computed from each packet as
// it was built, apart from the C model: tag, length, flags and count of the
// end event, the offsets where a match may fall, and every planted signature
// that must be found.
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
} probe_event_t;

typedef struct {
  longint serial;
  int     offset;
  int     cls;
  int     id;
} probe_plant_t;

typedef struct {
  longint                serial;
  bit [TAG_W-1:0]        tag;
  longint                length;
  bit                    framing;
  longint                limit;
  longint                last_base;
  logic [BEAT_BYTES-1:0] last_keep;
} probe_expect_t;

probe_expect_t probe_expects[$];
probe_plant_t probe_plants[$];
longint probe_serial;
bit probe_rules_on;
int probe_count;
int probe_last_offset;
int probe_last_cls;
int probe_rule_packets;
int probe_rule_matches;
int probe_plants_found;
int probe_plants_required;

function automatic void probe_rule_error(string msg);
  port_errors++;
  $display("[%0t] RULE ERROR: %s", $time, msg);
endfunction

// Offsets of signatures planted without overlap, so that none can cut another
function automatic void probe_plant(ref byte unsigned bytes[$], ref probe_plant_t plants[$],
                                    input int first, int stop, int spacing);
  int c;
  int index;
  int e;

  e = first - 1;
  forever begin
    c = pick_class(bytes.size());
    if (c < 0) return;
    index = rng.below(sig_count[c]);
    e = e + sig_len[c][index] + rng.below(spacing + 1);
    if (e >= stop || e >= bytes.size()) return;
    embed(bytes, c, index, e);
    plants.push_back('{serial: 0, offset: e, cls: c, id: macl_sig_set_id(c, index)});
  end
endfunction

// Expected outcome of a packet from Sections 4.1, 4.2 and 5.3
task automatic probe_expect(macl_sig_packet p, probe_plant_t plants[$]);
  probe_expect_t x;
  int            last;
  bit            bad;

  last = p.beats() - 1;
  x.serial = probe_serial++;
  x.tag = p.tag;
  x.limit = 64'h7FFF_FFFF;
  x.framing = 0;
  for (int b = 0; b <= last; b++) begin
    bad = (b < last) ? p.keep[b] !== '1 : !contiguous(p.keep[b]);
    if (bad && !x.framing) begin
      x.framing = 1;
      x.limit   = longint'(b) * BEAT_BYTES;
    end
  end
  x.last_base = longint'(last) * BEAT_BYTES;
  x.last_keep = p.keep[last];
  x.length = x.last_base;
  for (int i = BEAT_BYTES - 1; i >= 0; i--) begin
    if (x.last_keep[i]) begin
      x.length += i + 1;
      break;
    end
  end
  probe_expects.push_back(x);
  foreach (plants[i]) begin
    if (plants[i].offset < x.limit && plants[i].offset <= MAX_PACKET_BYTES - 1 &&
        (plants[i].offset < x.last_base || x.last_keep[plants[i].offset-x.last_base])) begin
      plants[i].serial = x.serial;
      probe_plants.push_back(plants[i]);
      probe_plants_required++;
    end
  end
  send(p);
endtask

function automatic void probe_rule_event(probe_event_t e);
  probe_expect_t x;
  int            o;
  bit            found;

  if (probe_expects.size() == 0) begin
    probe_rule_error($sformatf("event %h with no packet open", e));
    return;
  end
  x = probe_expects[0];
  if (e.is_match == e.is_end) probe_rule_error($sformatf("event %h is neither or both kinds", e));
  if (e.tag !== x.tag)
    probe_rule_error(
        $sformatf("event of packet %0d carries tag %04h, expected %04h", x.serial, e.tag, x.tag));

  // match events
  if (e.is_match) begin
    o = int'(e.offset);
    probe_rule_matches++;
    if (e.length !== 0 || e.count !== 0 || e.framing_err !== 0 || e.oversize !== 0)
      probe_rule_error($sformatf("match event %h with end fields set", e));
    if (o >= x.limit || o > MAX_PACKET_BYTES - 1 || o >= x.length ||
        (o >= x.last_base && !x.last_keep[o-x.last_base]))
      probe_rule_error($sformatf(
                       "match at offset %0d of packet %0d, where no match may fall (length %0d, framing from %0d, last keep %b)",
                       o,
                       x.serial,
                       x.length,
                       x.limit,
                       x.last_keep
                       ));
    if (o < probe_last_offset || (o == probe_last_offset && int'(e.cls) <= probe_last_cls))
      probe_rule_error($sformatf("match at offset %0d class %0d out of order", o, e.cls));
    probe_last_offset = o;
    probe_last_cls = int'(e.cls);
    if (probe_count < 65535) probe_count++;
    found = 0;
    foreach (probe_plants[i]) begin
      if (probe_plants[i].serial == x.serial && probe_plants[i].offset == o &&
          probe_plants[i].cls == int'(e.cls)) begin
        if (probe_plants[i].id != int'(e.id))
          probe_rule_error($sformatf(
                           "match at offset %0d class %0d names ID %04h, planted %04h",
                           o,
                           e.cls,
                           e.id,
                           probe_plants[i].id
                           ));
        probe_plants.delete(i);
        probe_plants_found++;
        break;
      end
    end
    return;
  end

  // end event
  if (e.cls !== 0 || e.id !== 0 || e.offset !== 0)
    probe_rule_error($sformatf("end event %h with match fields set", e));
  if (e.length !== 16'(x.length > 65535 ? 65535 : x.length) || e.framing_err !== x.framing ||
      e.oversize !== (x.length > 65535) || e.count !== 16'(probe_count))
    probe_rule_error($sformatf(
                     "end event of packet %0d: length %0d count %0d framing %0b oversize %0b, expected length %0d count %0d framing %0b oversize %0b",
                     x.serial,
                     e.length,
                     e.count,
                     e.framing_err,
                     e.oversize,
                     x.length > 65535 ? 65535 : x.length,
                     probe_count,
                     x.framing,
                     x.length > 65535
                     ));
  for (int i = probe_plants.size() - 1; i >= 0; i--) begin
    if (probe_plants[i].serial == x.serial) begin
      probe_rule_error($sformatf(
                       "signature planted at offset %0d class %0d of packet %0d missing",
                       probe_plants[i].offset,
                       probe_plants[i].cls,
                       x.serial
                       ));
      probe_plants.delete(i);
    end
  end
  void'(probe_expects.pop_front());
  probe_rule_packets++;
  probe_count = 0;
  probe_last_offset = -1;
  probe_last_cls = -1;
endfunction

task automatic probe_rule_monitor();
  probe_event_t        e;
  logic         [85:0] pins;
  bit                  taken;

  probe_rules_on = 1;
  probe_last_offset = -1;
  probe_last_cls = -1;
  forever begin
    @(negedge clk_i);
    taken = tb_if.rst_ni === 1'b1 && tb_if.evt_valid_o === 1'b1 && tb_if.evt_ready_i === 1'b1;
    pins = tb_if.evt_o;
    e = pins;
    @(posedge clk_i);
    if (taken) probe_rule_event(e);
  end
endtask

task automatic probe_rule_report();
  $display("[%s] rules: %0d packets, %0d matches, %0d of %0d planted signatures found", test_name,
           probe_rule_packets, probe_rule_matches, probe_plants_found, probe_plants_required);
  check(probe_expects.size() == 0, $sformatf(
        "%0d packets without an end event", probe_expects.size()));
  check(probe_plants_found == probe_plants_required, "planted signatures not found");
endtask

// -----------------------------------------------------------------------------
// Framing errors of every kind
// -----------------------------------------------------------------------------
function automatic logic [BEAT_BYTES-1:0] probe_bad_last_keep();
  logic [BEAT_BYTES-1:0] keep;

  case (rng.below(
      3
  ))
    // a gap above byte 0
    0: do keep = BEAT_BYTES'(rng.next32()) | 1'b1; while (contiguous(keep));
    // a run that does not start at byte 0
    1: begin
      keep = BEAT_BYTES'((1 << rng.range(1, BEAT_BYTES)) - 1);
      keep = keep << rng.range(1, BEAT_BYTES - 1);
      if (keep == '0) keep = 8'h80;
    end
    default: do keep = BEAT_BYTES'(rng.next32()); while (contiguous(keep));
  endcase
  return keep;
endfunction

function automatic logic [BEAT_BYTES-1:0] probe_bad_keep(int kind);
  logic [BEAT_BYTES-1:0] keep;

  case (kind)
    0: keep = '0;
    1: begin
      keep = '1;
      keep[rng.below(BEAT_BYTES)] = 1'b0;
    end
    default: do keep = BEAT_BYTES'(rng.next32()); while (keep == '1);
  endcase
  return keep;
endfunction

task automatic test_probe_framing_kinds();
  byte unsigned   bytes [$];
  probe_plant_t   plants[$];
  macl_sig_packet p;
  int             beats;
  int             kind;
  int             fault;
  int             last;

  probe_build(40, 40, 40);
  probe_load();
  regs.write(REG_IRQ_ENABLE, 32'h1);
  fork
    probe_rule_monitor();
  join_none
  mon.ready_percent = 80;
  for (int i = 0; i < 180; i++) begin
    kind  = i % 9;
    beats = (kind == 8) ? 1 : rng.range(3, 9);
    last  = beats - 1;
    fill_random(bytes, beats * BEAT_BYTES, 0);
    plants.delete();
    probe_plant(bytes, plants, 0, bytes.size(), 6);
    p = make_packet(bytes);
    fault = rng.below(last > 0 ? last : 1);
    case (kind)
      // contiguous last keeps, no error
      0: p.keep[last] = BEAT_BYTES'((1 << rng.below(BEAT_BYTES + 1)) - 1);
      1: p.keep[fault] = probe_bad_keep(0);
      2: p.keep[fault] = probe_bad_keep(1);
      3: p.keep[fault] = probe_bad_keep(2);
      4, 5: p.keep[last] = probe_bad_last_keep();
      6: begin
        p.keep[fault] = probe_bad_keep(rng.below(3));
        p.keep[last]  = probe_bad_last_keep();
      end
      // an error beat followed by an empty last beat
      7: begin
        p.keep[fault] = probe_bad_keep(rng.below(3));
        p.keep[last]  = '0;
      end
      default: p.keep[0] = probe_bad_last_keep();
    endcase
    probe_expect(p, plants);
  end
  drain();
  probe_rule_report();
  check(sb.framing >= 140, $sformatf("only %0d framing end events", sb.framing));
  check_counters();
  check_irq("after the framing kinds");
endtask

// -----------------------------------------------------------------------------
// Framing errors in packets near and past the length limit
// -----------------------------------------------------------------------------
// Each case gives the byte count of the beats, the beat that carries a keep
// error (-1 for none) with its keep, and the keep of the last beat.
task automatic probe_long_case(int bytes_total, int fault_beat, logic [BEAT_BYTES-1:0] fault_keep,
                               logic [BEAT_BYTES-1:0] last_keep);
  byte unsigned   bytes [$];
  probe_plant_t   plants[$];
  macl_sig_packet p;
  int             c;
  int             index;

  fill_random(bytes, bytes_total, 0);
  plants.delete();
  probe_plant(bytes, plants, 0, 65400, 4000);
  probe_plant(bytes, plants, 65440, bytes.size(), 3);
  p = make_packet(bytes);
  if (fault_beat >= 0) p.keep[fault_beat] = fault_keep;
  p.keep[p.beats()-1] = last_keep;
  probe_expect(p, plants);
  fill_random(bytes, rng.range(1, 60), 0);
  plants.delete();
  probe_plant(bytes, plants, 0, bytes.size(), 4);
  probe_expect(make_packet(bytes), plants);
endtask

task automatic test_probe_framing_long();
  int unsigned framing_before;
  int unsigned oversize_before;

  probe_build(60, 60, 60);
  probe_load();
  fork
    probe_rule_monitor();
  join_none
  mon.ready_percent = 90;

  // a last beat whose highest keep bit reaches byte 65,535 or 65,534
  probe_long_case(65536, -1, '1, 8'h80);
  probe_long_case(65536, -1, '1, 8'h40);
  probe_long_case(65536, -1, '1, 8'hC1);
  probe_long_case(65536, -1, '1, 8'hFF);
  // an error beat past the limit and in the first beat
  probe_long_case(70000, 66000 / BEAT_BYTES, 8'hFB, '1);
  probe_long_case(66000, 0, 8'h7F, '1);
  // an empty error beat below the limit, and empty last beats on either side
  probe_long_case(65536, 65520 / BEAT_BYTES, 8'h00, '1);
  probe_long_case(65544, -1, '1, 8'h00);
  probe_long_case(65536, -1, '1, 8'h00);
  drain();
  probe_rule_report();
  check(sb.framing == 6, $sformatf("%0d framing end events, expected 6", sb.framing));
  check(sb.oversize == 7, $sformatf("%0d oversize end events, expected 7", sb.oversize));
  check_counters();
endtask

// -----------------------------------------------------------------------------
// ENABLE set and cleared in adjacent writes
// -----------------------------------------------------------------------------
// Packets wait at the closed port. The packet whose first beat is taken
// between the two B responses must be accepted whole, and no packet may
// start after the clear.
task automatic test_probe_enable_pulse();
  longint started;
  int     pulses_inside;

  pulses_inside = 0;
  probe_build(24, 24, 24);
  probe_load(0, 0);
  macl_sig_model_load();
  drv.check_closed = 1;
  for (int trial = 0; trial < 16; trial++) begin
    mon.ready_percent = (trial % 4 == 3) ? 20 : 100;
    for (int i = 0; i < 3; i++) send(random_packet(16, 240, 3, 1));
    wait_cycles(8);
    check(drv.presenting && !drv.in_packet, "no beat waiting at the closed port");
    started = drv.packets_started;
    if (trial % 4 == 2) mon.hold_low = 1;

    // the pulse
    drv.check_closed = 0;
    regs.write(REG_CTRL, 32'h1, 4'hF, 1);
    repeat (trial % 6) @(posedge clk_i);
    regs.write(REG_CTRL, 32'h0, 4'hF, 1);
    drv.check_closed = 1;
    check(drv.packets_started > started, $sformatf(
          "pulse %0d: no packet started while ENABLE was set", trial));
    if (drv.in_packet) pulses_inside++;
    started = drv.packets_started;

    // the started packet is finished and the port then stays closed
    if (trial % 4 == 2) begin
      while (drv.in_packet) @(posedge clk_i);
      wait_cycles(40);
      check(sb.outstanding() > 0, "no event held at the port");
      probe_read_exact(REG_STATUS, RESP_OKAY, 32'h0, "events held after the pulse");
      probe_read_exact(count_addr(0), RESP_SLVERR, 32'h0, "events held after the pulse");
      mon.hold_low = 0;
    end
    regs.stop();
    check(drv.packets_started == started, "a packet started after ENABLE was cleared");
    regs.check_reg(count_addr(0));
  end
  $display("[%s] %0d of 16 pulses ended inside a packet", test_name, pulses_inside);
  check(pulses_inside >= 8, "too few pulses ended inside a packet");
  regs.check_reg(REG_ERR_STATUS);
  regs.write(REG_ERR_STATUS, 32'h4);

  // cleared and set again inside a long packet, which must not be cut
  drv.check_closed = 0;
  regs.write(REG_CTRL, 32'h1, 4'hF, 1);
  drain();
  for (int trial = 0; trial < 6; trial++) begin
    send(random_packet(2000, 3000, 30, 5));
    random_traffic(4, 1, 200);
    while (!(drv.in_packet && drv.beat > 20)) @(posedge clk_i);
    regs.write(REG_CTRL, 32'h0, 4'hF, 1);
    if (trial % 2 == 1) begin
      probe_read_exact(REG_STATUS, RESP_OKAY, 32'h0, "inside a packet with ENABLE clear");
      probe_read_exact(count_addr(1), RESP_SLVERR, 32'h0, "inside a packet with ENABLE clear");
    end
    check(drv.in_packet, "the long packet ended before ENABLE was set again");
    regs.write(REG_CTRL, 32'h1, 4'hF, 1);
    drain();
  end
  regs.check_reg(REG_ERR_STATUS);
  check_counters();
endtask

// -----------------------------------------------------------------------------
// AXI4-Lite progress
// -----------------------------------------------------------------------------
// The block answers within 8 cycles, so 64 cycles in which a request is
// offered or open and nothing moves on any channel is a hang. The last 64
// changes of the channels are printed before the test fails.
localparam int PROBE_RING = 64;
localparam int PROBE_TRACE = 32;

bit [9:0] probe_ring[PROBE_RING];
longint probe_ring_edge[PROBE_RING];
int probe_ring_next;

function automatic bit [9:0] probe_axi_pins();
  return {
    tb_if.s_axi_awvalid_i === 1'b1,
    tb_if.s_axi_awready_o === 1'b1,
    tb_if.s_axi_wvalid_i === 1'b1,
    tb_if.s_axi_wready_o === 1'b1,
    tb_if.s_axi_arvalid_i === 1'b1,
    tb_if.s_axi_arready_o === 1'b1,
    tb_if.s_axi_bvalid_o === 1'b1,
    tb_if.s_axi_bready_i === 1'b1,
    tb_if.s_axi_rvalid_o === 1'b1,
    tb_if.s_axi_rready_i === 1'b1
  };
endfunction

function automatic void probe_axi_print(longint at_edge, bit [9:0] pins);
  $display("  edge %0d  AW %b%b  W %b%b  AR %b%b  B %b%b  R %b%b", at_edge, pins[9], pins[8],
           pins[7], pins[6], pins[5], pins[4], pins[3], pins[2], pins[1], pins[0]);
endfunction

task automatic probe_axi_watch();
  longint       taken    [5];
  bit     [9:0] pins;
  longint       open;
  int           quiet;
  int           timeouts;
  bit     [9:0] moved;

  taken = '{default: 0};
  quiet = 0;
  timeouts = axi.errors;
  forever begin
    @(negedge clk_i);
    pins  = probe_axi_pins();

    // valid changes and handshakes, for the print
    moved = pins & {pins[8:0], 1'b0} & 10'b10_1010_1010;
    if (moved != 0 || (pins & 10'b10_1010_1010) !=
        (probe_ring[(probe_ring_next+PROBE_RING-1)%PROBE_RING] & 10'b10_1010_1010)) begin
      probe_ring[probe_ring_next%PROBE_RING] = pins;
      probe_ring_edge[probe_ring_next%PROBE_RING] = longint'(tb_if.cycle) + 1;
      probe_ring_next++;
    end
    for (int ch = 0; ch < 5; ch++) if (pins[9-2*ch] && pins[8-2*ch]) taken[ch]++;
    open = (taken[0] < taken[1] ? taken[0] : taken[1]) - taken[3] + taken[2] - taken[4];
    if ((pins[9] || pins[7] || pins[5] || open > 0) && !pins[3] && !pins[1] &&
        !(pins[9] && pins[8]) && !(pins[7] && pins[6]) && !(pins[5] && pins[4]))
      quiet++;
    else quiet = 0;
    if (quiet == PROBE_RING || axi.errors != timeouts) begin
      timeouts = axi.errors;
      $display(
          "[%s] last %0d valid changes and handshakes of the AXI channels (valid and ready of AW W AR B R), %0d AW %0d W %0d AR %0d B %0d R taken:",
          test_name, PROBE_RING, taken[0], taken[1], taken[2], taken[3], taken[4]);
      for (int k = probe_ring_next - PROBE_RING; k < probe_ring_next; k++)
      if (k >= 0) probe_axi_print(probe_ring_edge[k%PROBE_RING], probe_ring[k%PROBE_RING]);
    end
    if (quiet == PROBE_RING) begin
      fail($sformatf(
           "AXI: %0d requests open or offered and nothing answered for %0d cycles", open, PROBE_RING
           ));
    end
    @(posedge clk_i);
  end
endtask

// -----------------------------------------------------------------------------
// A CTRL write meeting a read
// -----------------------------------------------------------------------------
// The write and the read are offered on their own channels at chosen cycles.
// Where the write's address and data were both taken no later than the read,
// the write is served first and the read sees its effect. Where the read was
// taken between the write's two channels, the read is served first.
task automatic probe_race(bit [31:0] ctrl_value, bit [11:0] read_addr, int aw_at, int w_at,
                          int ar_at, output longint aw_edge, output longint w_edge,
                          output longint ar_edge, output longint b_edge, output longint r_edge,
                          output bit [1:0] b_resp, output bit [1:0] r_resp,
                          output bit [31:0] r_data);
  bit     [31:0] unused_data;
  bit     [ 1:0] unused_resp;
  bit     [ 9:0] trace       [PROBE_TRACE];
  longint        first;

  // a ready driven in the edge that ended the previous access would race
  // the master's own release of it
  @(posedge clk_i);
  first = longint'(tb_if.cycle) + 1;
  fork
    for (int i = 0; i < PROBE_TRACE; i++) begin
      @(negedge clk_i);
      trace[i] = probe_axi_pins();
      @(posedge clk_i);
    end
    begin
      repeat (aw_at) @(posedge clk_i);
      tb_if.s_axi_awvalid_i <= 1'b1;
      tb_if.s_axi_awaddr_i  <= REG_CTRL;
      axi.handshake("AW", REG_CTRL, aw_edge, unused_data, unused_resp);
      tb_if.s_axi_awvalid_i <= 1'b0;
    end
    begin
      repeat (w_at) @(posedge clk_i);
      tb_if.s_axi_wvalid_i <= 1'b1;
      tb_if.s_axi_wdata_i  <= ctrl_value;
      tb_if.s_axi_wstrb_i  <= 4'hF;
      axi.handshake("W", REG_CTRL, w_edge, unused_data, unused_resp);
      tb_if.s_axi_wvalid_i <= 1'b0;
    end
    begin
      repeat (ar_at) @(posedge clk_i);
      tb_if.s_axi_arvalid_i <= 1'b1;
      tb_if.s_axi_araddr_i  <= read_addr;
      axi.handshake("AR", read_addr, ar_edge, unused_data, unused_resp);
      tb_if.s_axi_arvalid_i <= 1'b0;
    end
    begin
      tb_if.s_axi_bready_i <= 1'b1;
      axi.handshake("B", REG_CTRL, b_edge, unused_data, b_resp);
      tb_if.s_axi_bready_i <= 1'b0;
    end
    begin
      tb_if.s_axi_rready_i <= 1'b1;
      axi.handshake("R", read_addr, r_edge, r_data, r_resp);
      tb_if.s_axi_rready_i <= 1'b0;
    end
  join
  if (b_edge > first + PROBE_TRACE / 2 || r_edge > first + PROBE_TRACE / 2) begin
    $display("[%s] AXI channels from edge %0d (valid and ready of AW W AR B R):", test_name, first);
    foreach (trace[i]) probe_axi_print(first + i, trace[i]);
  end
endtask

// Value of a read served before (old) or after (new) the CTRL write
function automatic bit [32:0] probe_race_value(bit [11:0] addr, bit enable_after, bit write_first,
                                               int unsigned count);
  bit enabled;

  enabled = write_first ? enable_after : !enable_after;
  case (addr)
    REG_CTRL:   return {1'b0, 31'h0, enabled};
    REG_STATUS: return {1'b0, 31'h0, !enabled};
    // a guarded read: bit 32 marks SLVERR
    default:    return enabled ? {1'b1, 32'h0} : {1'b0, count};
  endcase
endfunction

task automatic test_probe_enable_race();
  int offsets[12][3] = '{
      '{0, 0, 1},
      '{0, 0, 2},
      '{1, 1, 0},
      '{0, 4, 1},
      '{4, 0, 1},
      '{0, 6, 2},
      '{6, 0, 3},
      '{2, 2, 0},
      '{0, 1, 0},
      '{0, 3, 3},
      '{3, 0, 3},
      '{0, 0, 0}
  };
  bit [11:0] targets[3] = '{REG_CTRL, REG_STATUS, REG_COUNT0};
  longint aw_edge;
  longint w_edge;
  longint ar_edge;
  longint b_edge;
  longint r_edge;
  longint both;
  bit [1:0] b_resp;
  bit [1:0] r_resp;
  bit [31:0] r_data;
  bit [32:0] got;
  bit [32:0] expected;
  bit enable_after;
  bit write_first;
  bit decided;
  int write_firsts;
  int read_firsts;
  int open_cases;

  write_firsts = 0;
  read_firsts  = 0;
  open_cases   = 0;
  fork
    probe_axi_watch();
  join_none
  probe_build(16, 16, 16);
  probe_load(0, 0);
  macl_sig_model_load();
  drv.check_closed = 0;
  for (int trial = 0; trial < 72; trial++) begin
    enable_after = trial % 2 == 0;
    if (enable_after) begin
      check(regs.state == regs.STATE_STOPPED, "race trial started while not stopped");
    end else begin
      regs.write(REG_CTRL, 32'h1);
      wait_cycles(4);
    end
    probe_race(enable_after, targets[(trial/2)%3], offsets[(trial/6)%12][0],
               offsets[(trial/6)%12][1], offsets[(trial/6)%12][2], aw_edge, w_edge, ar_edge, b_edge,
               r_edge, b_resp, r_resp, r_data);
    check(b_resp == RESP_OKAY, "CTRL write refused");
    regs.apply_write(REG_CTRL, enable_after, 4'hF);
    got = {r_resp == RESP_SLVERR, r_data};
    both = aw_edge > w_edge ? aw_edge : w_edge;

    // order of service
    decided = 1;
    if (both <= ar_edge) begin
      write_first = 1;
      write_firsts++;
      if (b_edge >= r_edge)
        probe_rule_error($sformatf(
                         "trial %0d: write taken at %0d, read at %0d, but R at %0d ahead of B at %0d",
                         trial,
                         both,
                         ar_edge,
                         r_edge,
                         b_edge
                         ));
    end else if ((aw_edge < ar_edge) != (w_edge < ar_edge)) begin
      write_first = 0;
      read_firsts++;
      if (r_edge >= b_edge)
        probe_rule_error($sformatf(
                         "trial %0d: read taken at %0d between AW at %0d and W at %0d, but B at %0d ahead of R at %0d",
                         trial,
                         ar_edge,
                         aw_edge,
                         w_edge,
                         b_edge,
                         r_edge
                         ));
    end else begin
      write_first = b_edge < r_edge;
      decided = 0;
      open_cases++;
    end

    // the read's outcome, where the specification fixes it
    expected =
        probe_race_value(targets[(trial/2)%3], enable_after, write_first, macl_sig_table_count(0));
    if (!enable_after && write_first && targets[(trial/2)%3] != REG_CTRL) begin
      // STOPPED rises at a cycle of the design's choice after the clear
    end else if (decided && got !== expected) begin
      probe_rule_error($sformatf(
                       "trial %0d: read %h served %s the CTRL write of %0d gave %h resp %0d, expected %h (AW %0d W %0d AR %0d B %0d R %0d)",
                       trial,
                       targets[(trial/2)%3],
                       write_first ? "after" : "before",
                       enable_after,
                       r_data,
                       r_resp,
                       expected[31:0],
                       aw_edge,
                       w_edge,
                       ar_edge,
                       b_edge,
                       r_edge
                       ));
    end
    if (r_resp == RESP_SLVERR) begin
      regs.refused++;
      regs.err_status[ERR_BUSY] = 1'b1;
    end
    if (enable_after) begin
      regs.write(REG_COUNT0, 32'h1, 4'hF, 1);
      regs.stop();
    end else begin
      regs.stop();
      regs.check_reg(REG_COUNT0);
    end
  end
  $display("[%s] %0d races served write first, %0d read first, %0d without a fixed order",
           test_name, write_firsts, read_firsts, open_cases);
  check(write_firsts >= 12 && read_firsts >= 12, "too few races of each order");
  regs.check_reg(REG_ERR_STATUS);
  regs.write(REG_ERR_STATUS, 32'h7F);
  enable_matcher();
  random_traffic(20, 1, 200);
  drain();
endtask

// -----------------------------------------------------------------------------
// Overlapping AXI4-Lite requests
// -----------------------------------------------------------------------------
// Address, data and read channels are offered by their own processes with
// independent gaps, and the B and R channels take their responses with long
// stalls. A request that follows its predecessor without a gap keeps valid
// high, because a release and a new offer driven in one time step would
// race in the simulator. A write takes effect at the edge that presents its B response, so
// every read must return a value that its register held in some cycle from
// its address handshake to its R response.
typedef struct {
  bit [11:0] addr;
  bit [31:0] data;
  bit [3:0]  strb;
  longint    aw_edge;
  longint    w_edge;
  longint    ar_edge;
  longint    present_edge;
  bit [1:0]  resp;
  bit [31:0] rdata;
  bit        done;
} probe_req_t;

probe_req_t probe_writes[$];
probe_req_t probe_reads[$];
bit probe_waiting[longint];
int probe_stall_percent;

function automatic bit [11:0] probe_pick_addr(bit write);
  bit [11:0] rw[] = '{
      REG_STAGE_BYTES0,
      REG_STAGE_BYTES0 + 4,
      REG_STAGE_BYTES0 + 8,
      REG_STAGE_BYTES0 + 12,
      REG_STAGE_BYTES0 + 16,
      REG_STAGE_BYTES0 + 20,
      REG_STAGE_BYTES0 + 24,
      REG_STAGE_BYTES0 + 28,
      REG_STAGE_META,
      REG_STAGE_PILOT,
      REG_IRQ_ENABLE
  };
  bit [11:0] other[] = '{
      REG_ID,
      REG_STATUS,
      REG_CTRL,
      REG_CAPACITY0 + 4,
      REG_RB_META,
      12'h014,
      12'h0A1,
      12'h800,
      REG_TBL_CMD
  };

  bit [11:0] addr;

  if (rng.chance(75)) return rw[rng.below(rw.size())];
  addr = other[rng.below(other.size())];
  // a write to CTRL would start the matcher
  if (write && addr == REG_CTRL) addr = REG_PACKETS;
  return addr;
endfunction

function automatic bit [31:0] probe_mask(bit [11:0] addr);
  case (addr)
    REG_STAGE_META:  return 32'h003F_FFFF;
    REG_STAGE_PILOT: return 32'h0000_FFFF;
    REG_IRQ_ENABLE:  return 32'h0000_007F;
    default:         return 32'hFFFF_FFFF;
  endcase
endfunction

task automatic probe_aw_driver(int gap_max);
  bit     [31:0] unused_data;
  bit     [ 1:0] unused_resp;
  longint        at;
  int            gap;

  foreach (probe_writes[i]) begin
    gap = rng.chance(40) ? 0 : rng.below(gap_max + 1);
    if (gap > 0) begin
      tb_if.s_axi_awvalid_i <= 1'b0;
      tb_if.s_axi_awaddr_i  <= 12'(rng.next32());
      repeat (gap) @(posedge clk_i);
    end
    tb_if.s_axi_awvalid_i <= 1'b1;
    tb_if.s_axi_awaddr_i  <= probe_writes[i].addr;
    tb_if.s_axi_awprot_i  <= 3'(rng.next32());
    axi.handshake("AW", probe_writes[i].addr, at, unused_data, unused_resp);
    probe_writes[i].aw_edge = at;
  end
  tb_if.s_axi_awvalid_i <= 1'b0;
endtask

task automatic probe_w_driver(int gap_max);
  bit     [31:0] unused_data;
  bit     [ 1:0] unused_resp;
  longint        at;
  int            gap;

  foreach (probe_writes[i]) begin
    gap = rng.chance(40) ? 0 : rng.below(gap_max + 1);
    if (gap > 0) begin
      tb_if.s_axi_wvalid_i <= 1'b0;
      tb_if.s_axi_wdata_i  <= rng.next32();
      repeat (gap) @(posedge clk_i);
    end
    tb_if.s_axi_wvalid_i <= 1'b1;
    tb_if.s_axi_wdata_i  <= probe_writes[i].data;
    tb_if.s_axi_wstrb_i  <= probe_writes[i].strb;
    axi.handshake("W", probe_writes[i].addr, at, unused_data, unused_resp);
    probe_writes[i].w_edge = at;
  end
  tb_if.s_axi_wvalid_i <= 1'b0;
endtask

task automatic probe_ar_driver(int gap_max);
  bit     [31:0] unused_data;
  bit     [ 1:0] unused_resp;
  longint        at;
  int            gap;

  foreach (probe_reads[i]) begin
    gap = rng.chance(40) ? 0 : rng.below(gap_max + 1);
    if (gap > 0) begin
      tb_if.s_axi_arvalid_i <= 1'b0;
      tb_if.s_axi_araddr_i  <= 12'(rng.next32());
      repeat (gap) @(posedge clk_i);
    end
    tb_if.s_axi_arvalid_i <= 1'b1;
    tb_if.s_axi_araddr_i  <= probe_reads[i].addr;
    tb_if.s_axi_arprot_i  <= 3'(rng.next32());
    axi.handshake("AR", probe_reads[i].addr, at, unused_data, unused_resp);
    probe_reads[i].ar_edge = at;
  end
  tb_if.s_axi_arvalid_i <= 1'b0;
endtask

// Takes B (write set) or R responses in order, with ready stalls
task automatic probe_sink(bit write);
  int     done;
  int     total;
  int     stall;
  bit     valid;
  bit     ready;
  bit     presented;
  longint present;
  longint at_edge;

  total = write ? probe_writes.size() : probe_reads.size();
  done = 0;
  stall = 0;
  presented = 0;
  while (done < total) begin
    @(negedge clk_i);
    at_edge = longint'(tb_if.cycle) + 1;
    valid   = write ? tb_if.s_axi_bvalid_o === 1'b1 : tb_if.s_axi_rvalid_o === 1'b1;
    ready   = write ? tb_if.s_axi_bready_i === 1'b1 : tb_if.s_axi_rready_i === 1'b1;
    if (valid && !ready) probe_waiting[at_edge] = 1;
    if (valid && !presented) begin
      presented = 1;
      present   = at_edge;
    end
    if (valid && ready) begin
      if (write) begin
        probe_writes[done].present_edge = present;
        probe_writes[done].resp = tb_if.s_axi_bresp_o;
        probe_writes[done].done = 1;
      end else begin
        probe_reads[done].present_edge = present;
        probe_reads[done].resp = tb_if.s_axi_rresp_o;
        probe_reads[done].rdata = tb_if.s_axi_rdata_o;
        probe_reads[done].done = 1;
      end
      done++;
      presented = 0;
    end
    @(posedge clk_i);
    if (stall > 0) begin
      stall--;
      ready = 0;
    end else if (rng.chance(probe_stall_percent)) begin
      stall = rng.range(1, 30);
      ready = 0;
    end else begin
      ready = rng.chance(70);
    end
    if (write) tb_if.s_axi_bready_i <= ready;
    else tb_if.s_axi_rready_i <= ready;
  end
  if (write) tb_if.s_axi_bready_i <= 1'b0;
  else tb_if.s_axi_rready_i <= 1'b0;
endtask

function automatic int probe_waits(longint first, longint last);
  int n;

  n = 0;
  for (longint e = first; e <= last; e++) if (probe_waiting.exists(e)) n++;
  return n;
endfunction

task automatic probe_overlap_round(int requests, int gap_max);
  bit         [31:0] initial_value[bit [11:0]];
  bit         [31:0] value;
  bit         [31:0] care;
  bit         [31:0] held;
  bit         [31:0] m;
  bit                matched;
  int                code;
  longint            both;
  longint            span;
  longint            span_max;
  probe_req_t        r;

  // requests and the values held before them
  span_max = 0;
  probe_writes.delete();
  probe_reads.delete();
  probe_waiting.delete();
  for (int i = 0; i < requests; i++) begin
    r = '{default: 0};
    r.addr = probe_pick_addr(1);
    r.data = rng.next32();
    r.strb = rng.chance(60) ? 4'hF : 4'(rng.next32());
    if (r.addr == REG_TBL_CMD) r.strb = 4'h7;
    probe_writes.push_back(r);
    r = '{default: 0};
    r.addr = probe_pick_addr(0);
    probe_reads.push_back(r);
  end
  foreach (probe_reads[i]) begin
    regs.expect_read(probe_reads[i].addr, 1, value, care);
    initial_value[probe_reads[i].addr] = value;
  end
  foreach (probe_writes[i]) begin
    regs.expect_read(probe_writes[i].addr, 1, value, care);
    initial_value[probe_writes[i].addr] = value;
  end

  fork
    probe_aw_driver(gap_max);
    probe_w_driver(gap_max);
    probe_ar_driver(gap_max);
    probe_sink(1);
    probe_sink(0);
  join

  // responses, and the register file in the order the writes were served
  foreach (probe_writes[i]) begin
    code = regs.check_write(probe_writes[i].addr, probe_writes[i].data, probe_writes[i].strb);
    if (probe_writes[i].resp !== (code == NO_ERROR ? RESP_OKAY : RESP_SLVERR))
      probe_rule_error($sformatf(
                       "write %0d to %h: resp %0d, expected code %0d",
                       i,
                       probe_writes[i].addr,
                       probe_writes[i].resp,
                       code
                       ));
    if (code == NO_ERROR) begin
      regs.apply_write(probe_writes[i].addr, probe_writes[i].data, probe_writes[i].strb);
    end else begin
      regs.refused++;
      regs.err_status[code] = 1'b1;
    end
  end

  foreach (probe_reads[i]) begin
    r = probe_reads[i];
    code = regs.decode_read(r.addr);
    if (code != NO_ERROR) begin
      regs.refused++;
      regs.err_status[code] = 1'b1;
      if (r.resp !== RESP_SLVERR || r.rdata !== 0)
        probe_rule_error(
            $sformatf(
            "read %0d of %h: %h resp %0d, expected 0 and SLVERR", i, r.addr, r.rdata, r.resp));
    end else begin
      if (r.resp !== RESP_OKAY)
        probe_rule_error($sformatf("read %0d of %h: resp %0d", i, r.addr, r.resp));

      // values held from the address handshake to the R response
      held = initial_value[r.addr];
      foreach (probe_writes[j]) begin
        if (probe_writes[j].present_edge > r.ar_edge) break;
        if (probe_writes[j].addr == r.addr && probe_writes[j].resp == RESP_OKAY) begin
          m = strobe_mask(probe_writes[j].strb) & probe_mask(r.addr);
          held = (held & ~m) | (probe_writes[j].data & m);
        end
      end
      matched = r.rdata === held;
      foreach (probe_writes[j]) begin
        if (probe_writes[j].present_edge <= r.ar_edge) continue;
        if (probe_writes[j].present_edge > r.present_edge) break;
        if (probe_writes[j].addr == r.addr && probe_writes[j].resp == RESP_OKAY) begin
          m = strobe_mask(probe_writes[j].strb) & probe_mask(r.addr);
          held = (held & ~m) | (probe_writes[j].data & m);
          if (r.rdata === held) matched = 1;
        end
      end
      if (!matched)
        probe_rule_error($sformatf(
                         "read %0d of %h taken at edge %0d, answered at %0d: %h, a value the register never held",
                         i,
                         r.addr,
                         r.ar_edge,
                         r.present_edge,
                         r.rdata
                         ));
    end
  end

  // order of service and the response bound
  foreach (probe_writes[j]) begin
    both = probe_writes[j].aw_edge > probe_writes[j].w_edge ? probe_writes[j].aw_edge :
        probe_writes[j].w_edge;
    span = probe_writes[j].present_edge - 1 - both -
        probe_waits(both + 1, probe_writes[j].present_edge - 1);
    if (span > span_max) span_max = span;
    if (span > 8)
      probe_rule_error($sformatf(
                       "write %0d answered %0d cycles after it was taken at %0d", j, span, both));
    foreach (probe_reads[i]) begin
      if (both <= probe_reads[i].ar_edge && probe_writes[j].present_edge >= probe_reads[i].present_edge)
        probe_rule_error($sformatf(
                         "write %0d taken at %0d, read %0d taken at %0d, but R at %0d ahead of B at %0d",
                         j,
                         both,
                         i,
                         probe_reads[i].ar_edge,
                         probe_reads[i].present_edge,
                         probe_writes[j].present_edge
                         ));
      if ((probe_writes[j].aw_edge < probe_reads[i].ar_edge) !=
          (probe_writes[j].w_edge < probe_reads[i].ar_edge) &&
          probe_writes[j].aw_edge != probe_reads[i].ar_edge &&
          probe_writes[j].w_edge != probe_reads[i].ar_edge &&
          probe_reads[i].present_edge >= probe_writes[j].present_edge)
        probe_rule_error($sformatf(
                         "read %0d taken at %0d between AW at %0d and W at %0d of write %0d, but B ahead of R",
                         i,
                         probe_reads[i].ar_edge,
                         probe_writes[j].aw_edge,
                         probe_writes[j].w_edge,
                         j
                         ));
    end
  end
  foreach (probe_reads[i]) begin
    span = probe_reads[i].present_edge - 1 - probe_reads[i].ar_edge -
        probe_waits(probe_reads[i].ar_edge + 1, probe_reads[i].present_edge - 1);
    if (span > span_max) span_max = span;
    if (span > 8)
      probe_rule_error(
          $sformatf(
          "read %0d answered %0d cycles after it was taken at %0d", i, span, probe_reads[i].ar_edge
          ));
  end
  $display(
      "[%s] %0d writes and %0d reads overlapped (gaps up to %0d, stalls %0d %%), longest answer %0d cycles",
      test_name, probe_writes.size(), probe_reads.size(), gap_max, probe_stall_percent, span_max);
endtask

task automatic test_probe_axi_overlap();
  fork
    probe_axi_watch();
  join_none
  probe_build(8, 8, 8);
  probe_load(0, 0);
  regs.read_entry(1, 3);
  regs.read_pilot(2, 5);
  for (int round = 0; round < 6; round++) begin
    probe_stall_percent = (round % 3) * 6;
    probe_overlap_round(150, (round < 3) ? 3 : 14);
    regs.check_reg(REG_ERR_STATUS);
    for (int k = 0; k < STAGE_WORDS; k++) regs.check_reg(REG_STAGE_BYTES0 + 12'(4 * k));
    regs.check_reg(REG_STAGE_META);
    regs.check_reg(REG_STAGE_PILOT);
    regs.check_reg(REG_IRQ_ENABLE);
    check_irq($sformatf("after overlap round %0d", round));
  end
  regs.write(REG_ERR_STATUS, 32'h7F);
  regs.write(REG_IRQ_ENABLE, 32'h0);
  enable_matcher();
  random_traffic(20, 1, 200);
  drain();
endtask

// -----------------------------------------------------------------------------
// Strobes on counts, seeds and staging
// -----------------------------------------------------------------------------
// Seeds, counts and the class 0 tables are written byte by byte with random
// data in the lanes that are not strobed. The lookups must then use exactly
// the merged words, which traffic against the model shows.
task automatic test_probe_count_strobes();
  bit [31:0] data;

  probe_build(40, 200, 30);
  probe_load(1, 0);

  // count writes refused for a lane that is strobed, accepted for one that is not
  for (int c = 0; c < NUM_CLASSES; c++) begin
    data = rng.next32();
    data[23:16] = 8'(rng.range(1, 255));
    regs.write(count_addr(c), data, 4'h4);
    data = rng.next32();
    data[31:24] = 8'(rng.range(1, 255));
    regs.write(count_addr(c), data, 4'h8);
    data = rng.next32();
    data[15:8] = 8'h0F;
    regs.write(count_addr(c), data, 4'h2);
    data = 32'hFFFF_FFFF;
    regs.write(count_addr(c), data, 4'h0);
    data = rng.next32();
    data[31:16] = 16'h0;
    regs.write(count_addr(c), data, 4'hC);
    data = (rng.next32() & 32'hFFFF_0000) | 32'(macl_sig_table_count(c));
    regs.write(count_addr(c), data, 4'h3);
    regs.check_reg(count_addr(c));
    regs.check_reg(seed_addr(c, 0));
    regs.check_reg(seed_addr(c, 1));
  end
  regs.check_reg(REG_ERR_STATUS);
  check(regs.err_status[ERR_COUNT_RANGE], "no count write refused for its range");
  regs.write(REG_ERR_STATUS, 32'h10);
  for (int i = 0; i < 6; i++) regs.read_entry(0, rng.below(macl_sig_table_count(0)));
  regs.read_pilot(0, rng.below(CAPACITY[0] / 4));

  enable_matcher();
  mon.ready_percent = 90;
  random_traffic(120, 16, 300);
  drain();
  check(sb.match_count > 200, $sformatf("only %0d matches", sb.match_count));
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Event port held low
// -----------------------------------------------------------------------------
// A record stays in the FIFO until its last event is presented, and the
// event waiting at the port is held outside it. Once the port has been held
// low long enough for every beat in flight to land, the FIFO must hold
// exactly its 32 records and the payload port must be closed.
function automatic int probe_records_held();
  longint last;
  int     n;

  last = -1;
  n = 0;
  foreach (sb.exp_q[i]) begin
    if (sb.exp_q[i].beat_serial != last) n++;
    last = sb.exp_q[i].beat_serial;
  end
  if (tb_if.evt_valid_o === 1'b1 && sb.exp_q.size() > 0 &&
      (sb.exp_q.size() == 1 || sb.exp_q[1].beat_serial != sb.exp_q[0].beat_serial))
    n--;
  return n;
endfunction

// Beats without events pass while credits are free, so the check waits until
// pay_ready_o has stayed low for longer than a beat takes to land
task automatic probe_hold_check(string what);
  int low;

  low = 0;
  for (int i = 0; i < 20000 && low < 2 * SPEC_LATENCY; i++) begin
    @(negedge clk_i);
    low = (tb_if.pay_ready_o === 1'b0) ? low + 1 : 0;
    @(posedge clk_i);
  end
  if (probe_records_held() != RECORD_DEPTH || tb_if.pay_ready_o !== 1'b0 ||
      tb_if.pay_valid_i !== 1'b1) begin
    port_errors++;
    $display(
        "[%0t] CREDIT ERROR: %s: %0d records held with the event port low, expected %0d, pay_ready_o %b pay_valid_i %b",
        $time, what, probe_records_held(), RECORD_DEPTH, tb_if.pay_ready_o, tb_if.pay_valid_i);
  end
  $display("[%s] %s: %0d records held, %0d events waiting", test_name, what, probe_records_held(),
           sb.outstanding());
endtask

task automatic test_probe_record_hold();
  byte unsigned s              [$];
  byte unsigned bytes          [$];
  longint       accepted_prior;
  int           added;

  macl_sig_set_clear();
  for (int i = 0; i < 4; i++) s.push_back(8'h61);
  add_signature(s, 16'hA000);
  for (int c = 0; c < NUM_CLASSES; c++) begin
    added = macl_sig_set_generate(KIND_RANDOM, c, 20, 64'(seed) * 1000 + 70 + c);
    check(added == 20, "set not generated");
  end
  build_tables();
  probe_load();
  drv.outer_gap_max = 0;
  drv.inner_idle_percent = 0;

  // one-beat packets from an empty pipeline
  mon.hold_low = 1;
  wait_cycles(20);
  accepted_prior = drv.beats_accepted;
  for (int i = 0; i < 48; i++) begin
    fill_random(bytes, rng.range(1, BEAT_BYTES - 1), 0);
    send(make_packet(bytes));
  end
  probe_hold_check("one-beat packets");
  check(drv.beats_accepted - accepted_prior == RECORD_DEPTH + 1, $sformatf(
        "%0d one-beat packets taken with the event port low", drv.beats_accepted - accepted_prior));
  wait_cycles(rng.range(500, 3000));
  mon.hold_low = 0;
  drain();

  // a packet with events in every beat, held in mid-packet
  mon.hold_low = 1;
  wait_cycles(20);
  accepted_prior = drv.beats_accepted;
  send(run_packet(BEAT_BYTES * 120));
  probe_hold_check("every beat with events");
  check(drv.beats_accepted - accepted_prior == RECORD_DEPTH && drv.in_packet, $sformatf(
        "%0d beats of a long packet taken with the event port low",
        drv.beats_accepted - accepted_prior
        ));
  wait_cycles(rng.range(2000, 5000));
  mon.hold_low = 0;
  drain();

  // beats with and without events, and a hold that starts in mid-traffic
  for (int round = 0; round < 4; round++) begin
    for (int i = 0; i < 10; i++) send(random_packet(600, 1200, 20, 4));
    wait_cycles(rng.range(0, 150));
    mon.hold_low = 1;
    probe_hold_check($sformatf("hold %0d in mid-traffic", round));
    wait_cycles(rng.range(100, 3000));
    mon.hold_low = 0;
    drain();
  end
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
// Runs the probe named, known cleared for a name it does not know
task automatic run_probe_test(string name, output bit known);
  known = 1;
  case (name)
    "framing_kinds": test_probe_framing_kinds();
    "framing_long":  test_probe_framing_long();
    "enable_pulse":  test_probe_enable_pulse();
    "enable_race":   test_probe_enable_race();
    "axi_overlap":   test_probe_axi_overlap();
    "count_strobes": test_probe_count_strobes();
    "record_hold":   test_probe_record_hold();
    default:         known = 0;
  endcase
endtask
