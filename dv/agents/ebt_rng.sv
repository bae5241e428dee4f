// ebt_rng: seeded pseudo-random source of the testbench (xorshift64*), used instead of
// randomize() so that per-beat decisions stay fast and every run is reproducible by +seed.
class ebt_rng;
  local bit [63:0] state;

  function new(longint unsigned seed);
    state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    if (state == 0) state = 64'h1;
    void'(next64());
  endfunction

  function bit [63:0] next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned next32();
    bit [63:0] v;
    v = next64();
    return v[63:32];
  endfunction

  // Uniform in [lo, hi] (inclusive); returns lo when hi <= lo.
  function int unsigned range(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + (next32() % (hi - lo + 1));
  endfunction

  // True with probability pct / 100.
  function bit chance(int unsigned pct);
    return (next32() % 100) < pct;
  endfunction
endclass
