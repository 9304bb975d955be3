// ============================================================================
// tb_random.svh : one xorshift64 stream for a unit testbench
// ============================================================================
logic [63:0] rand_state;

`include "tb_xorshift.svh"

function automatic logic [63:0] next_random();
  return xorshift(rand_state);
endfunction

function automatic int unsigned random_below(input int unsigned limit);
  return int'(next_random() % 64'(limit));
endfunction
