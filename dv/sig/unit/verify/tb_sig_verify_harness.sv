// ============================================================================
// tb_sig_verify_harness.sv
// Verify unit, stimulus and reference at one build size
// ============================================================================

`include "macl_assert.svh"

module tb_sig_verify_harness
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

  localparam int unsigned Latency = 4;
  localparam int unsigned DoneWait = 8;
  localparam int unsigned WindowBytes = HIST_BYTES + BeatBytes;

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] lanes_t;
  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0][ID_W-1:0] ids_t;

  typedef struct packed {
    lanes_t hit;
    ids_t   id;
  } expect_t;

  typedef struct {
    logic [7:0]  bytes[SIG_MAX_BYTES];
    int unsigned length;
    logic [15:0] id;
  } entry_t;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic                                                                rst_ni;
  lanes_t                                                              lookup_valid;
  logic                [  BeatBytes-1:0][NUM_CLASSES-1:0][INDEX_W-1:0] index;
  logic                [WindowBytes-1:0][            7:0]              window;
  logic                [  BeatBytes-1:0][  SIG_LEN_W-1:0]              avail;
  lanes_t                                                              hit;
  ids_t                                                                id;
  macl_sig_table_req_t                                                 table_req;
  logic                                                                table_done;
  macl_sig_entry_t                                                     entry_rdata;

  macl_sig_verify #(
      .BeatBytes     (BeatBytes),
      .Class0Capacity(Class0Capacity),
      .Class1Capacity(Class1Capacity),
      .Class2Capacity(Class2Capacity)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_valid_i(lookup_valid),
      .index_i       (index),
      .window_i      (window),
      .avail_i       (avail),
      .hit_o         (hit),
      .id_o          (id),
      .table_req_i   (table_req),
      .table_done_o  (table_done),
      .entry_rdata_o (entry_rdata)
  );

  // --------------------------------------------------------------------------
  // Classes
  // --------------------------------------------------------------------------
  function automatic int unsigned key_len(int unsigned cls);
    return (cls == 0) ? 4 : (cls == 1) ? 8 : 16;
  endfunction

  function automatic int unsigned max_len(int unsigned cls);
    return (cls == 0) ? 7 : (cls == 1) ? 15 : 32;
  endfunction

  // --------------------------------------------------------------------------
  // Bench state
  // --------------------------------------------------------------------------
  entry_t          entries    [NUM_CLASSES] [];
  bit              written    [NUM_CLASSES] [];
  expect_t         expected_q [          $];
  int unsigned     hits;
  macl_sig_entry_t entry_read;

  `include "tb_sig_lookup_bench.svh"

  // --------------------------------------------------------------------------
  // Reference compare
  // --------------------------------------------------------------------------
  // Entry byte i is the payload byte i places before the end lane.
  function automatic bit ref_hit(int unsigned lane, int unsigned cls, int unsigned idx);
    entry_t e = entries[cls][idx];
    if (e.length > int'(avail[lane])) return 1'b0;
    for (int unsigned i = 0; i < e.length; i++) begin
      if (window[HIST_BYTES+lane-i] !== e.bytes[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle: record the expectation of the inputs, then check at the next fall
  // --------------------------------------------------------------------------
  task automatic check_outputs();
    expect_t want;
    if (!rst_ni) begin
      checks++;
      if (hit !== '0) error("hit in reset");
      if (table_done !== 1'b0) error("table done in reset");
      return;
    end
    if (expected_q.size() < Latency) return;
    want = expected_q.pop_front();
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        checks++;
        if (hit[j][c] !== want.hit[j][c] || id[j][c] !== want.id[j][c]) begin
          error($sformatf(
                "lane %0d class %0d: hit %b id %h expected hit %b id %h",
                j,
                c,
                hit[j][c],
                id[j][c],
                want.hit[j][c],
                want.id[j][c]
                ));
        end
      end
    end
  endtask

  task automatic cycle();
    expect_t want;
    want = '0;
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (lookup_valid[j][c]) begin
          int unsigned idx = int'(index[j][c]);
          if (!written[c][idx]) error($sformatf("lookup of unwritten entry %0d class %0d", idx, c));
          lookups++;
          if (ref_hit(j, c, idx)) begin
            want.hit[j][c] = 1'b1;
            want.id[j][c]  = entries[c][idx].id;
            hits++;
          end
        end
      end
    end
    if (rst_ni) expected_q.push_back(want);
    @(negedge clk_i);
    check_outputs();
  endtask

  task automatic idle_inputs();
    lookup_valid = '0;
    table_req    = '0;
  endtask

  // --------------------------------------------------------------------------
  // Table port
  // --------------------------------------------------------------------------
  function automatic void capture_read();
    entry_read = entry_rdata;
  endfunction

  task automatic table_op(input bit write, input int unsigned cls, input int unsigned idx,
                          input entry_t e);
    macl_sig_table_req_t request = '0;
    request.valid     = 1'b1;
    request.write     = write;
    request.table_sel = SIG_TABLE_ENTRY;
    request.cls       = CLASS_W'(cls);
    request.index     = INDEX_W'(idx);
    request.pilot     = $urandom;
    for (int unsigned i = 0; i < SIG_MAX_BYTES; i++) request.entry.bytes[i] = e.bytes[i];
    request.entry.length = SIG_LEN_W'(e.length);
    request.entry.id     = e.id;
    table_access(request, $sformatf("class %0d entry %0d", cls, idx));
    if (write) begin
      entries[cls][idx] = e;
      written[cls][idx] = 1'b1;
    end
  endtask

  // Bytes above the class's longest signature are written random and ignored
  function automatic entry_t random_entry(int unsigned cls);
    entry_t e;
    for (int unsigned i = 0; i < SIG_MAX_BYTES; i++) e.bytes[i] = 8'($urandom);
    e.length = $urandom_range(max_len(cls), key_len(cls));
    e.id     = 16'($urandom);
    return e;
  endfunction

  task automatic write_entry(input int unsigned cls, input int unsigned idx, input entry_t e);
    table_op(1'b1, cls, idx, e);
  endtask

  task automatic read_entry(input int unsigned cls, input int unsigned idx);
    entry_t e;
    e = random_entry(cls);
    entry_read = 'x;
    table_op(1'b0, cls, idx, e);
    e = entries[cls][idx];
    checks++;
    for (int unsigned i = 0; i < SIG_MAX_BYTES; i++) begin
      logic [7:0] want = (i < max_len(cls)) ? e.bytes[i] : 8'h00;
      if (entry_read.bytes[i] !== want) begin
        error($sformatf(
              "readback class %0d entry %0d byte %0d: %h expected %h",
              cls,
              idx,
              i,
              entry_read.bytes[i],
              want
              ));
      end
    end
    if (entry_read.length !== SIG_LEN_W'(e.length) || entry_read.id !== e.id) begin
      error($sformatf(
            "readback class %0d entry %0d: length %0d id %h expected %0d %h",
            cls,
            idx,
            entry_read.length,
            entry_read.id,
            e.length,
            e.id
            ));
    end
  endtask

  // Pilot requests belong to the index unit
  task automatic foreign_request();
    other_table_request(SIG_TABLE_PILOT, 1);
  endtask

  task automatic load_all();
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned k = 0; k < capacity(c); k++) write_entry(c, k, random_entry(c));
    end
  endtask

  // --------------------------------------------------------------------------
  // Windows
  // --------------------------------------------------------------------------
  task automatic random_window();
    for (int unsigned b = 0; b < WindowBytes; b++) window[b] = 8'($urandom);
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      avail[j] = ($urandom_range(3) == 0) ? SIG_LEN_W'($urandom_range(SIG_MAX_BYTES)) :
          SIG_LEN_W'(SIG_MAX_BYTES);
    end
  endtask

  // Entry bytes placed so that the entry ends at the lane
  task automatic plant(input int unsigned lane, input int unsigned cls, input int unsigned idx);
    entry_t e = entries[cls][idx];
    for (int unsigned i = 0; i < e.length; i++) window[HIST_BYTES+lane-i] = e.bytes[i];
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  task automatic traffic(input int unsigned cycles, input int unsigned density);
    int unsigned plants;
    for (int unsigned n = 0; n < cycles; n++) begin
      random_window();
      table_req = '0;
      for (int unsigned j = 0; j < BeatBytes; j++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          lookup_valid[j][c] = ($urandom_range(99) < density);
          index[j][c]        = INDEX_W'($urandom_range(capacity(c) - 1));
        end
      end
      // planted matches, later ones may overwrite earlier ones
      plants = $urandom_range(BeatBytes);
      repeat (plants) begin
        int unsigned j;
        int unsigned c;
        int unsigned k;
        int unsigned i;
        j = $urandom_range(BeatBytes - 1);
        c = $urandom_range(NUM_CLASSES - 1);
        k = int'(index[j][c]);
        plant(j, c, k);
        if ($urandom_range(3) == 0) begin
          i = $urandom_range(entries[c][k].length - 1);
          window[HIST_BYTES+j-i] ^= 8'($urandom_range(255, 1));
        end
      end
      cycle();
    end
    idle(Latency + 1);
  endtask

  // One lookup whose outcome the bench states, checked against the reference
  task automatic directed(input int unsigned lane, input int unsigned cls, input int unsigned idx,
                          input bit want_hit);
    idle_inputs();
    lookup_valid[lane][cls] = 1'b1;
    index[lane][cls]        = INDEX_W'(idx);
    checks++;
    if (ref_hit(lane, cls, idx) != want_hit) begin
      error($sformatf("bench built lane %0d class %0d with the wrong outcome", lane, cls));
    end
    cycle();
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // Every class, length and lane: match, length at the limit, one short,
  // a one-byte near miss and a changed byte just outside the length
  task automatic test_sweep();
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned len = key_len(c); len <= max_len(c); len++) begin
        int unsigned idx = $urandom_range(capacity(c) - 1);
        entry_t e = random_entry(c);
        e.length = len;
        idle(Latency);
        write_entry(c, idx, e);
        for (int unsigned j = 0; j < BeatBytes; j++) begin
          int unsigned i = $urandom_range(len - 1);
          random_window();
          avail[j] = SIG_LEN_W'(SIG_MAX_BYTES);
          plant(j, c, idx);
          directed(j, c, idx, 1'b1);
          avail[j] = SIG_LEN_W'(len);
          directed(j, c, idx, 1'b1);
          avail[j] = SIG_LEN_W'(len - 1);
          directed(j, c, idx, 1'b0);
          avail[j] = SIG_LEN_W'(SIG_MAX_BYTES);
          window[HIST_BYTES+j-i] ^= 8'($urandom_range(255, 1));
          directed(j, c, idx, 1'b0);
          plant(j, c, idx);
          if (HIST_BYTES + j >= len) begin
            window[HIST_BYTES+j-len] ^= 8'($urandom_range(255, 1));
            directed(j, c, idx, 1'b1);
          end
        end
      end
    end
    idle(Latency + 1);
  endtask

  task automatic test_random();
    load_all();
    for (int unsigned round = 0; round < 8; round++) begin
      traffic($urandom_range(1000, 300), $urandom_range(100, 10));
      repeat (8) begin
        int unsigned c = $urandom_range(NUM_CLASSES - 1);
        read_entry(c, $urandom_range(capacity(c) - 1));
      end
      repeat (8) begin
        int unsigned c = $urandom_range(NUM_CLASSES - 1);
        write_entry(c, $urandom_range(capacity(c) - 1), random_entry(c));
      end
      if ($urandom_range(1)) foreign_request();
    end
  endtask

  task automatic test_readback();
    load_all();
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned k = 0; k < capacity(c); k++) read_entry(c, k);
    end
    repeat (4) foreign_request();
    traffic(50, 50);
  endtask

  // First access after a reset, a read or a write
  task automatic access_after_reset(input bit read);
    if (read) begin
      read_entry(2, $urandom_range(capacity(2) - 1));
    end else begin
      write_entry(0, $urandom_range(capacity(0) - 1), random_entry(0));
    end
  endtask

  task automatic test_reset();
    load_all();
    reset_rounds();
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    string test_name;
    start_bench();
    hits   = 0;
    window = '0;
    avail  = '0;
    index  = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      entries[c] = new[capacity(c)];
      written[c] = new[capacity(c)];
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";

    leave_first_reset();

    case (test_name)
      "sweep":    test_sweep();
      "random":   test_random();
      "readback": test_readback();
      "reset":    test_reset();
      default:    error($sformatf("unknown test %s", test_name));
    endcase
    idle(Latency + 2);

    if (hits == 0 || hits == lookups) error("no hit or no miss was checked");
    $display("%s: %0d checks, %0d lookups, %0d hits, %0d errors", Label, checks, lookups, hits,
             errors);
    done_o = 1'b1;
  end

endmodule
