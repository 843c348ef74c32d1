// ============================================================================
// tb_prio_enc_harness.sv
// Stimulus and reference for one priority encoder
// ============================================================================

module tb_prio_enc_harness #(
    parameter int unsigned Width  = 64,
    parameter int unsigned Stages = 4
) (
    input  logic clk_i,
    output logic done_o,
    output logic ran_o,
    output int   errors_o
);

  localparam int unsigned IndexW = $clog2(Width);
  localparam int unsigned History = 32;
  localparam int unsigned RandomWords = (Width + 31) / 32;
  localparam int unsigned MaxReports = 10;

  typedef logic [Width-1:0] vector_t;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic                 rst_n;
  vector_t              bits;
  logic                 hit;
  logic    [IndexW-1:0] index;

  macl_prio_enc #(
      .Width (Width),
      .Stages(Stages)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .bits_i (bits),
      .hit_o  (hit),
      .index_o(index)
  );

  // --------------------------------------------------------------------------
  // Random source
  // --------------------------------------------------------------------------
  `include "dv/unit/reduce/tb_reduce_random.svh"

  function automatic vector_t lowest_at(int unsigned position);
    vector_t ones = '1;
    vector_t v = random_bits() & (ones << position);
    v[position] = 1'b1;
    return v;
  endfunction

  function automatic vector_t random_vector();
    case (rand32() % 8)
      0: return '0;
      1: return '1;
      2: return vector_t'(1) << (rand32() % Width);
      3: return lowest_at(rand32() % Width);
      4: return sparse_bits(1);
      5: return sparse_bits(3);
      6: return sparse_bits(6);
      default: return vector_t'(1) << (Width - 1);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  function automatic int lowest(vector_t v);
    for (int i = 0; i < Width; i++) if (v[i]) return i;
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Edge and reset bookkeeping
  // --------------------------------------------------------------------------
  // Cycle c follows edge c. Inputs change and outputs are compared on the
  // falling edge. Bits driven in cycle n are expected in cycle n + Stages
  // unless rst_n was low on one of edges n+1 to n+Stages.
  int unsigned edge_q = 0;
  int unsigned last_low_edge = 0;

  always @(posedge clk_i) begin
    edge_q = edge_q + 1;
    if (!rst_n) last_low_edge = edge_q;
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  string       test;
  int unsigned seed;
  vector_t     sent           [History];
  int unsigned directed_count;
  int unsigned random_count;
  int unsigned reset_permille;
  int unsigned reset_left;
  int unsigned generated;

  function automatic vector_t directed_vector(int unsigned step);
    if (step < 4) return '0;
    step -= 4;
    if (step < Width) return vector_t'(1) << step;
    step -= Width;
    if (step < Width) return lowest_at(step);
    step -= Width;
    if (step == 0) return '1;
    return '0;
  endfunction

  task automatic check_output(int unsigned cycle);
    int      n = int'(cycle) - int'(Stages);
    bit      killed = (n < 1) || (last_low_edge >= n + 1);
    vector_t expect_bits = killed ? '0 : sent[n%History];
    int      expect_row = lowest(expect_bits);
    bit      expect_hit = expect_row >= 0;
    bit      bad = (hit !== expect_hit) || (expect_hit && index !== IndexW'(expect_row));

    if (!bad) return;
    errors_o++;
    if (errors_o > MaxReports) return;
    $display("ERROR prio_enc Width %0d test %s seed %0d cycle %0d: bits %h%s", Width, test, seed,
             n, expect_bits, killed ? " (dropped by reset)" : "");
    $display("  expected hit %0d index %0d, got hit %0d index %0d", expect_hit,
             expect_hit ? expect_row : 0, hit, index);
  endtask

  initial begin : main
    rst_n = 1'b0;
    bits = '0;
    done_o = 1'b0;
    ran_o = 1'b0;
    errors_o = 0;
    if (!$value$plusargs("TEST=%s", test)) test = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_q = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 16) ^ 64'(Width);
    if (rng_q == 0) rng_q = 1;

    directed_count = 0;
    random_count   = 0;
    reset_permille = 0;
    case (test)
      "prio_single": directed_count = 2 * Width + 8;
      "prio_random": random_count = 20000;
      "prio_reset": begin
        random_count   = 20000;
        reset_permille = 15;
      end
      default: ;
    endcase

    if (directed_count + random_count != 0) begin
      ran_o = 1'b1;
      reset_left = 4;
      generated = 0;

      while (generated < directed_count + random_count + Stages + 2 && errors_o < 50) begin
        @(negedge clk_i);
        check_output(edge_q);

        // Reset schedule, one value per edge
        if (reset_left > 0) begin
          reset_left--;
          if (reset_left == 0) rst_n = 1'b1;
        end else if (reset_permille != 0 && (rand32() % 1000) < reset_permille) begin
          rst_n = 1'b0;
          reset_left = 1 + rand32() % 8;
        end

        if (generated < directed_count) bits = directed_vector(generated);
        else if (generated < directed_count + random_count) bits = random_vector();
        else bits = '0;
        sent[edge_q%History] = bits;
        if (rst_n) generated++;
      end
    end

    done_o = 1'b1;
  end

endmodule
