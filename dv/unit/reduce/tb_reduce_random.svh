// ============================================================================
// tb_reduce_random.svh
// Seeded random source of the reduction harnesses
// ============================================================================

  // The including harness declares vector_t and RandomWords and seeds rng_q
  longint unsigned rng_q;

  function automatic int unsigned rand32();
    rng_q ^= rng_q >> 12;
    rng_q ^= rng_q << 25;
    rng_q ^= rng_q >> 27;
    return 32'((rng_q * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function automatic vector_t random_bits();
    logic [RandomWords*32-1:0] wide;
    for (int i = 0; i < RandomWords; i++) wide[i*32+:32] = rand32();
    return wide[$bits(vector_t)-1:0];
  endfunction

  // Density 2^-shift per bit
  function automatic vector_t sparse_bits(int unsigned shift);
    vector_t v = '1;
    for (int unsigned k = 0; k < shift; k++) v &= random_bits();
    return v;
  endfunction
