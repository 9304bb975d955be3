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

function automatic logic chance_per_mille(input int unsigned per_mille);
  return random_below(1000) < per_mille;
endfunction

function automatic logic [63:0] random_bits(input int unsigned width);
  logic [63:0] value;
  value = next_random();
  if (width < 64) begin
    value = value & ((64'd1 << width) - 64'd1);
  end
  return value;
endfunction
