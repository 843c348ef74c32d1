// ============================================================================
// tb_sig_index_harness.sv
// Index unit, stimulus and reference at one build size
// ============================================================================

`include "macl_assert.svh"

module tb_sig_index_harness
  import macl_sig_pkg::*;
#(
    parameter int unsigned BeatBytes      = 8,
    parameter int unsigned Class0Capacity = 1024,
    parameter int unsigned Class1Capacity = 2048,
    parameter int unsigned Class2Capacity = 1024,
    parameter string       Label          = "shipped"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned checks_o
);

  localparam int unsigned Latency = 5;
  localparam int unsigned DoneWait = 8;

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] lanes_t;
  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0][INDEX_W-1:0] indices_t;

  typedef struct packed {
    lanes_t   valid;
    indices_t index;
  } expect_t;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic                                                   rst_ni;
  logic                [NUM_CLASSES-1:0][     SIZE_W-1:0] count;
  lanes_t                                                 key_valid;
  macl_sig_hash_t      [  BeatBytes-1:0][NUM_CLASSES-1:0] hash;
  lanes_t                                                 lookup_valid;
  indices_t                                               index;
  macl_sig_table_req_t                                    table_req;
  logic                                                   table_done;
  logic                [    PILOT_W-1:0]                  pilot_rdata;

  macl_sig_index #(
      .BeatBytes     (BeatBytes),
      .Class0Capacity(Class0Capacity),
      .Class1Capacity(Class1Capacity),
      .Class2Capacity(Class2Capacity)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .count_i       (count),
      .key_valid_i   (key_valid),
      .hash_i        (hash),
      .lookup_valid_o(lookup_valid),
      .index_o       (index),
      .table_req_i   (table_req),
      .table_done_o  (table_done),
      .pilot_rdata_o (pilot_rdata)
  );

  // --------------------------------------------------------------------------
  // Reference of the index computation
  // --------------------------------------------------------------------------
  function automatic int unsigned buckets(int unsigned cls);
    return capacity(cls) / 4;
  endfunction

  function automatic int unsigned bucket_of(int unsigned cls, logic [HASH_W-1:0] ha);
    int unsigned bits = 0;
    while ((1 << bits) < buckets(cls)) bits++;
    if (bits == 0) return 0;
    return int'(ha >> (32 - bits));
  endfunction

  function automatic int unsigned ref_index(logic [HASH_W-1:0] ha, logic [HASH_W-1:0] hb,
                                            logic [PILOT_W-1:0] pilot, int unsigned n);
    longint unsigned f1, f2, d0, d1, v;
    f1 = longint'(ha) % 65536;
    f2 = (longint'(hb) % 65536) | 1;
    d0 = longint'(pilot) % 256;
    d1 = longint'(pilot) / 256;
    v  = (f1 + d0 * f2 + 256 * d1) % 65536;
    return int'((v * n) / 65536);
  endfunction

  // --------------------------------------------------------------------------
  // Bench state
  // --------------------------------------------------------------------------
  logic        [PILOT_W-1:0] pilots     [NUM_CLASSES] [];
  bit                        written    [NUM_CLASSES] [];
  int unsigned               counts     [NUM_CLASSES];
  expect_t                   expected_q [          $];
  logic        [PILOT_W-1:0] pilot_read;

  `include "tb_sig_lookup_bench.svh"

  // --------------------------------------------------------------------------
  // Cycle: check the outputs, then apply the next inputs
  // --------------------------------------------------------------------------
  task automatic check_outputs();
    expect_t want;
    if (!rst_ni) begin
      checks++;
      if (lookup_valid !== '0) error("lookup valid in reset");
      if (table_done !== 1'b0) error("table done in reset");
      return;
    end
    if (expected_q.size() < Latency) return;
    want = expected_q.pop_front();
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        checks++;
        if (lookup_valid[j][c] !== want.valid[j][c]) begin
          error($sformatf(
                "lane %0d class %0d: lookup valid %b expected %b",
                j,
                c,
                lookup_valid[j][c],
                want.valid[j][c]
                ));
        end else if (want.valid[j][c] && index[j][c] !== want.index[j][c]) begin
          error($sformatf(
                "lane %0d class %0d: index %0d expected %0d", j, c, index[j][c], want.index[j][c]));
        end
      end
    end
  endtask

  // Inputs are applied after a falling edge and sampled at the next rise
  task automatic cycle();
    expect_t want;
    want = '0;
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (key_valid[j][c] && counts[c] != 0) begin
          int unsigned b = bucket_of(c, hash[j][c].ha);
          want.valid[j][c] = 1'b1;
          want.index[j][c] =
              INDEX_W'(ref_index(hash[j][c].ha, hash[j][c].hb, pilots[c][b], counts[c]));
          if (!written[c][b]) error($sformatf("lookup of unwritten bucket %0d class %0d", b, c));
          lookups++;
        end
      end
    end
    if (rst_ni) expected_q.push_back(want);
    @(negedge clk_i);
    check_outputs();
  endtask

  task automatic idle_inputs();
    key_valid = '0;
    table_req = '0;
  endtask

  // --------------------------------------------------------------------------
  // Table port
  // --------------------------------------------------------------------------
  function automatic void capture_read();
    pilot_read = pilot_rdata;
  endfunction

  // Entry bits are ignored by the index unit
  function automatic macl_sig_entry_t random_entry_bits();
    return {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
  endfunction

  task automatic table_op(input bit write, input int unsigned cls, input int unsigned bucket,
                          input logic [PILOT_W-1:0] pilot);
    macl_sig_table_req_t request = '0;
    request.valid     = 1'b1;
    request.write     = write;
    request.table_sel = SIG_TABLE_PILOT;
    request.cls       = CLASS_W'(cls);
    request.index     = INDEX_W'(bucket);
    request.pilot     = pilot;
    request.entry     = random_entry_bits();
    table_access(request, $sformatf("class %0d bucket %0d", cls, bucket));
    if (write) begin
      pilots[cls][bucket]  = pilot;
      written[cls][bucket] = 1'b1;
    end
  endtask

  task automatic write_pilot(input int unsigned cls, input int unsigned bucket,
                             input logic [PILOT_W-1:0] pilot);
    table_op(1'b1, cls, bucket, pilot);
  endtask

  task automatic read_pilot(input int unsigned cls, input int unsigned bucket);
    pilot_read = 'x;
    table_op(1'b0, cls, bucket, $urandom);
    checks++;
    if (pilot_read !== pilots[cls][bucket]) begin
      error($sformatf(
            "readback class %0d bucket %0d: %h expected %h",
            cls,
            bucket,
            pilot_read,
            pilots[cls][bucket]
            ));
    end
  endtask

  // Entry requests belong to the verify unit
  task automatic foreign_request();
    other_table_request(SIG_TABLE_ENTRY, 4);
  endtask

  function automatic logic [PILOT_W-1:0] random_pilot();
    case ($urandom_range(
        7
    ))
      0:       return '0;
      1:       return '1;
      2:       return PILOT_W'($urandom_range(255));
      default: return PILOT_W'($urandom);
    endcase
  endfunction

  task automatic load_all();
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned b = 0; b < buckets(c); b++) begin
        write_pilot(c, b, random_pilot());
      end
    end
  endtask

  // Counts change only with nothing in flight
  task automatic set_counts(input int unsigned n0, input int unsigned n1, input int unsigned n2);
    idle(Latency + 1);
    counts[0] = n0;
    counts[1] = n1;
    counts[2] = n2;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) count[c] = SIZE_W'(counts[c]);
    idle(2);
  endtask

  function automatic int unsigned pick_count(int unsigned cls, int unsigned kind);
    case (kind % 5)
      0:       return 0;
      1:       return 1;
      2:       return capacity(cls);
      3:       return capacity(cls) - 1;
      default: return $urandom_range(capacity(cls), 1);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  // Some hashes are steered so that v lands on 0 or 65,535 for the pilot
  // that the bench holds for their bucket.
  function automatic macl_sig_hash_t random_hash(int unsigned cls);
    macl_sig_hash_t h;
    h.ha = $urandom;
    h.hb = $urandom;
    if ($urandom_range(7) == 0) begin
      logic [PILOT_W-1:0] p = pilots[cls][bucket_of(cls, h.ha)];
      longint unsigned f2 = (longint'(h.hb) % 65536) | 1;
      longint unsigned base = (longint'(p % 256) * f2 + 256 * longint'(p / 256)) % 65536;
      longint unsigned target = ($urandom_range(1) == 0) ? 0 : 65535;
      h.ha[15:0] = 16'((target + 65536 - base) % 65536);
    end
    return h;
  endfunction

  task automatic traffic(input int unsigned cycles, input int unsigned density);
    for (int unsigned n = 0; n < cycles; n++) begin
      for (int unsigned j = 0; j < BeatBytes; j++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          key_valid[j][c] = ($urandom_range(99) < density);
          hash[j][c]      = random_hash(c);
        end
      end
      table_req = '0;
      cycle();
    end
    idle(Latency + 1);
  endtask

  task automatic random_readback(input int unsigned reads);
    repeat (reads) begin
      int unsigned c = $urandom_range(NUM_CLASSES - 1);
      read_pilot(c, $urandom_range(buckets(c) - 1));
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // Key "abcd" with seed 0 from the interface specification, Section 6.3
  task automatic test_spec_vector();
    load_all();
    if (Class0Capacity != 1024) begin
      $display("%s: spec vector needs 256 buckets, checked against the reference only", Label);
    end
    write_pilot(0, bucket_of(0, 32'hEE8EEC97), 16'h0102);
    set_counts((capacity(0) >= 1000) ? 1000 : capacity(0), capacity(1), capacity(2));
    idle_inputs();
    key_valid[0][0] = 1'b1;
    hash[0][0].ha   = 32'hEE8EEC97;
    hash[0][0].hb   = 32'h1AF44D14;
    cycle();
    idle_inputs();
    repeat (Latency - 1) cycle();
    if (Class0Capacity == 1024) begin
      checks++;
      if (bucket_of(0, 32'hEE8EEC97) != 238) error("reference bucket differs from 238");
      if (lookup_valid[0][0] !== 1'b1 || index[0][0] !== INDEX_W'(530)) begin
        error($sformatf(
              "spec vector: valid %b index %0d, expected index 530", lookup_valid[0][0], index[0][0]
              ));
      end
    end
    idle(4);
    traffic(200, 30);
  endtask

  task automatic test_random();
    load_all();
    for (int unsigned round = 0; round < 10; round++) begin
      set_counts(pick_count(0, $urandom), pick_count(1, $urandom), pick_count(2, $urandom));
      traffic($urandom_range(1500, 300), $urandom_range(100, 5));
      random_readback(8);
      // rewrite a few buckets between phases
      repeat (8) begin
        int unsigned c = $urandom_range(NUM_CLASSES - 1);
        write_pilot(c, $urandom_range(buckets(c) - 1), random_pilot());
      end
      if ($urandom_range(1)) foreign_request();
    end
  endtask

  task automatic test_counts();
    load_all();
    for (int unsigned kind = 0; kind < 5; kind++) begin
      set_counts(pick_count(0, kind), pick_count(1, kind + 1), pick_count(2, kind + 2));
      traffic(150, 100);
    end
  endtask

  task automatic test_readback();
    load_all();
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned b = 0; b < buckets(c); b++) read_pilot(c, b);
    end
    repeat (4) foreign_request();
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned b = 0; b < buckets(c); b++) read_pilot(c, b);
    end
  endtask

  // A single lookup per lane and class, timed by edge count
  task automatic test_latency();
    load_all();
    set_counts(capacity(0), capacity(1), capacity(2));
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        int unsigned seen_at;
        idle_inputs();
        key_valid[j][c] = 1'b1;
        hash[j][c]      = random_hash(c);
        cycle();
        idle_inputs();
        seen_at = (lookup_valid[j][c] === 1'b1) ? 1 : 0;
        for (int unsigned n = 2; n <= Latency + 3; n++) begin
          cycle();
          if (lookup_valid[j][c] === 1'b1 && seen_at == 0) seen_at = n;
        end
        checks++;
        if (seen_at != Latency) begin
          error($sformatf("lane %0d class %0d: valid after %0d edges", j, c, seen_at));
        end
      end
    end
  endtask

  // First access after a reset, a read or a write
  task automatic access_after_reset(input bit read);
    if (read) begin
      read_pilot(0, $urandom_range(buckets(0) - 1));
    end else begin
      write_pilot(1, $urandom_range(buckets(1) - 1), random_pilot());
    end
  endtask

  // Reset in mid-traffic, then a table access and traffic right after it
  task automatic test_reset();
    load_all();
    set_counts(capacity(0), pick_count(1, 4), pick_count(2, 4));
    reset_rounds();
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    string test_name;
    start_bench();
    count = '0;
    hash  = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      pilots[c]  = new[buckets(c)];
      written[c] = new[buckets(c)];
      counts[c]  = 0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";

    leave_first_reset();

    case (test_name)
      "spec_vector": test_spec_vector();
      "random":      test_random();
      "counts":      test_counts();
      "readback":    test_readback();
      "latency":     test_latency();
      "reset":       test_reset();
      default:       error($sformatf("unknown test %s", test_name));
    endcase
    idle(Latency + 2);

    if (lookups == 0 && test_name != "readback") error("no lookup was checked");
    $display("%s: %0d checks, %0d lookups, %0d errors", Label, checks, lookups, errors);
    done_o = 1'b1;
  end

endmodule
