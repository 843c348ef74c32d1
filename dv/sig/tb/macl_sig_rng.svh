// ============================================================================
// macl_sig_rng.svh
// SplitMix64 generator for bench data
// ============================================================================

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
