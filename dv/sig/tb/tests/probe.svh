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

`include "tests/probe_framing.svh"
`include "tests/probe_axi.svh"
`include "tests/probe_control.svh"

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
