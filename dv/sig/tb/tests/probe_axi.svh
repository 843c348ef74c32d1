// ============================================================================
// probe_axi.svh
// AXI4-Lite progress and overlap probes
// ============================================================================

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
