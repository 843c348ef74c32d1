// ============================================================================
// tb_sig_hash_harness.sv
// Hash unit against the C reference at one beat width
// ============================================================================

module tb_sig_hash_harness
  import macl_sig_pkg::*;
#(
    parameter int unsigned BeatBytes = 8
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned checks_o
);

  localparam int unsigned WindowBytes = HIST_BYTES + BeatBytes;
  localparam int unsigned KeyBits = 8 * class_key_len(NUM_CLASSES - 1);

  import "DPI-C" function void macl_sig_hash_ref(
    input bit [KeyBits-1:0] key,
    input int length,
    input longint seed,
    output int crc_a,
    output int crc_b,
    output int hash_a,
    output int hash_b
  );
  import "DPI-C" function int macl_sig_hash_ref_selftest();

  typedef logic [BeatBytes-1:0][NUM_CLASSES-1:0] lane_class_t;

  typedef struct {
    lane_class_t                        valid;
    logic [WindowBytes-1:0][7:0]        window;
    logic [NUM_CLASSES-1:0][SEED_W-1:0] seed;
  } beat_t;

  // Vectors of the interface specification, Section 6.2
  typedef struct {
    string             key;
    int unsigned       cls;
    logic [SEED_W-1:0] seed;
    logic [HASH_W-1:0] crc_a;
    logic [HASH_W-1:0] crc_b;
    logic [HASH_W-1:0] hash_a;
    logic [HASH_W-1:0] hash_b;
  } vector_t;

  localparam int unsigned NumVectors = 4;

  vector_t vectors[NumVectors];

  initial begin
    vectors[0] = '{"abcd", 0, 64'h0, 32'hED82CD11, 32'h92C80A31, 32'hEE8EEC97, 32'h1AF44D14};
    vectors[1] = '{
        "abcd",
        0,
        64'h0123456789ABCDEF,
        32'hED82CD11,
        32'h92C80A31,
        32'h90297431,
        32'h6FEC58B9
    };
    vectors[2] = '{"GET /cgi", 1, 64'h0, 32'hAA85C52B, 32'hAB9BABDE, 32'hDA5DC2C3, 32'h2AA11787};
    vectors[3] = '{
        "0123456789abcdef",
        2,
        64'hFEDCBA9876543210,
        32'h68C4F033,
        32'h42D3119E,
        32'h1FFCAEC7,
        32'hA82F207F
    };
  end

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------
  logic                                              rst_n;
  logic           [NUM_CLASSES-1:0][     SEED_W-1:0] seed;
  lane_class_t                                       key_valid;
  logic           [WindowBytes-1:0][            7:0] window;
  lane_class_t                                       key_valid_out;
  macl_sig_hash_t [  BeatBytes-1:0][NUM_CLASSES-1:0] hash_out;

  macl_sig_hash #(
      .BeatBytes(BeatBytes)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .key_valid_i(key_valid),
      .window_i   (window),
      .key_valid_o(key_valid_out),
      .hash_o     (hash_out)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  int vector_hits = 0;

  function automatic bit [KeyBits-1:0] key_bits(beat_t beat, int unsigned lane, int unsigned cls);
    bit          [KeyBits-1:0] key;
    int unsigned               length;
    length = class_key_len(cls);
    key    = '0;
    for (int unsigned i = 0; i < length; i++) begin
      key[8*i+:8] = beat.window[HIST_BYTES+lane-length+1+i];
    end
    return key;
  endfunction

  task automatic check_output(beat_t expected);
    int crc_a;
    int crc_b;
    int hash_a;
    int hash_b;

    if (key_valid_out !== expected.valid) begin
      errors++;
      $display("ERROR %0d-byte beats: key_valid_o %h, expected %h", BeatBytes, key_valid_out,
               expected.valid);
      return;
    end
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (expected.valid[j][c]) begin
          macl_sig_hash_ref(key_bits(expected, j, c), class_key_len(c), expected.seed[c], crc_a,
                            crc_b, hash_a, hash_b);
          checks++;
          if (hash_out[j][c].ha !== 32'(hash_a) || hash_out[j][c].hb !== 32'(hash_b)) begin
            errors++;
            if (errors < 20) begin
              $display("ERROR %0d-byte beats: lane %0d class %0d hash %h %h, expected %h %h",
                       BeatBytes, j, c, hash_out[j][c].ha, hash_out[j][c].hb, hash_a, hash_b);
            end
          end
          foreach (vectors[v]) begin
            if (c == vectors[v].cls && expected.seed[c] == vectors[v].seed && key_bits(
                    expected, j, c
                ) == vector_key(
                    vectors[v].key
                )) begin
              vector_hits++;
              if (hash_out[j][c].ha !== vectors[v].hash_a
                  || hash_out[j][c].hb !== vectors[v].hash_b) begin
                errors++;
                $display("ERROR %0d-byte beats: vector '%s' lane %0d hash %h %h, expected %h %h",
                         BeatBytes, vectors[v].key, j, hash_out[j][c].ha, hash_out[j][c].hb,
                         vectors[v].hash_a, vectors[v].hash_b);
              end
            end
          end
        end
      end
    end
  endtask

  function automatic bit [KeyBits-1:0] vector_key(string text);
    bit [KeyBits-1:0] key = '0;
    for (int i = 0; i < text.len(); i++) key[8*i+:8] = text[i];
    return key;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Inputs change at the falling edge. The unit's outputs at a falling edge
  // belong to the inputs driven three falling edges earlier.
  beat_t pipe[HASH_STAGES];
  beat_t current;

  function automatic beat_t idle_beat();
    beat_t beat;
    beat.valid  = '0;
    beat.window = '0;
    beat.seed   = '0;
    return beat;
  endfunction

  task automatic step(beat_t beat, bit in_reset = 1'b0);
    @(negedge clk_i);
    if (rst_n) check_output(pipe[HASH_STAGES-1]);
    for (int i = HASH_STAGES - 1; i > 0; i--) pipe[i] = pipe[i-1];
    key_valid = beat.valid;
    window    = beat.window;
    seed      = beat.seed;
    current   = beat;
    if (in_reset) current.valid = '0;
    pipe[0] = current;
  endtask

  function automatic beat_t random_beat(int unsigned density,
                                        logic [NUM_CLASSES-1:0][SEED_W-1:0] seeds);
    beat_t beat;
    for (int i = 0; i < WindowBytes; i++) beat.window[i] = 8'($urandom);
    for (int j = 0; j < BeatBytes; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        beat.valid[j][c] = ($urandom_range(99) < density);
      end
    end
    beat.seed = seeds;
    return beat;
  endfunction

  function automatic logic [NUM_CLASSES-1:0][SEED_W-1:0] random_seeds();
    logic [NUM_CLASSES-1:0][SEED_W-1:0] seeds;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      case ($urandom_range(
          3
      ))
        0:       seeds[c] = '0;
        1:       seeds[c] = '1;
        default: seeds[c] = {$urandom, $urandom};
      endcase
    end
    return seeds;
  endfunction

  task automatic reset_unit(int unsigned cycles);
    @(negedge clk_i);
    rst_n = 1'b0;
    for (int i = 0; i < HASH_STAGES; i++) pipe[i] = idle_beat();
    repeat (cycles) step(random_beat(50, random_seeds()), 1'b1);
    @(negedge clk_i);
    rst_n     = 1'b1;
    key_valid = '0;
    for (int i = 0; i < HASH_STAGES; i++) pipe[i] = idle_beat();
  endtask

  // Seeds change only with nothing in flight, as while the matcher is stopped
  task automatic drain(logic [NUM_CLASSES-1:0][SEED_W-1:0] seeds);
    beat_t beat = idle_beat();
    beat.seed = seeds;
    repeat (HASH_STAGES + 1) step(beat);
  endtask

  // Each vector ends at every lane in turn, the other lanes random
  task automatic run_vectors();
    logic        [NUM_CLASSES-1:0][SEED_W-1:0] seeds;
    beat_t                                     beat;
    int unsigned                               length;

    foreach (vectors[v]) begin
      seeds = random_seeds();
      seeds[vectors[v].cls] = vectors[v].seed;
      drain(seeds);
      for (int unsigned j = 0; j < BeatBytes; j++) begin
        beat   = random_beat(60, seeds);
        length = vectors[v].key.len();
        for (int unsigned i = 0; i < length; i++) begin
          beat.window[HIST_BYTES+j-length+1+i] = vectors[v].key[i];
        end
        beat.valid[j][vectors[v].cls] = 1'b1;
        step(beat);
      end
    end
    drain(random_seeds());
  endtask

  task automatic run_random(int unsigned beats, bit with_reset);
    logic        [NUM_CLASSES-1:0][SEED_W-1:0] seeds;
    int unsigned                               density;

    seeds = random_seeds();
    drain(seeds);
    for (int unsigned n = 0; n < beats; n++) begin
      if ($urandom_range(199) == 0) begin
        seeds = random_seeds();
        drain(seeds);
      end
      if (with_reset && $urandom_range(149) == 0) begin
        reset_unit($urandom_range(1, 3));
        drain(seeds);
      end
      case ($urandom_range(
          3
      ))
        0:       density = 0;
        1:       density = 100;
        default: density = $urandom_range(10, 90);
      endcase
      step(random_beat(density, seeds));
    end
    drain(seeds);
  endtask

  initial begin
    string test;
    done_o    = 1'b0;
    rst_n     = 1'b0;
    key_valid = '0;
    window    = '0;
    seed      = '0;
    for (int i = 0; i < HASH_STAGES; i++) pipe[i] = idle_beat();
    if (!$value$plusargs("TEST=%s", test)) test = "";

    if (macl_sig_hash_ref_selftest() != 0) begin
      errors++;
      $display("ERROR reference fails its own check values");
    end

    reset_unit(3);
    case (test)
      "vectors": begin
        run_vectors();
        if (vector_hits != NumVectors * BeatBytes) begin
          errors++;
          $display("ERROR %0d-byte beats: %0d vector checks, expected %0d", BeatBytes, vector_hits,
                   NumVectors * BeatBytes);
        end
      end
      "random": run_random(3000, 1'b0);
      "reset":  run_random(3000, 1'b1);
      "sbox":   ;
      default: begin
        errors++;
        $display("ERROR unknown test '%s'", test);
      end
    endcase

    done_o = 1'b1;
  end

  assign errors_o = errors;
  assign checks_o = checks;

endmodule
