// ============================================================================
// tb_rng.svh : seeded generator for the testbench
// ============================================================================

// Every component draws from its own generator, so the stimulus of one does
// not depend on the order in which the simulator runs the processes.
class tb_rng;
  longint unsigned state;

  function new(longint unsigned seed, int unsigned stream);
    state = seed ^ (64'(stream) * 64'hD1B5_4A32_D192_ED03);
  endfunction

  // splitmix64
  function longint unsigned next64();
    longint unsigned z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function int unsigned next32();
    longint unsigned z;
    z = next64();
    return z[63:32];
  endfunction

  function int unsigned below(int unsigned n);
    return (n == 0) ? 0 : next32() % n;
  endfunction

  function int range(int lo, int hi);
    return lo + int'(below($unsigned(hi - lo + 1)));
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function byte unsigned next8();
    return 8'(next32());
  endfunction
endclass
