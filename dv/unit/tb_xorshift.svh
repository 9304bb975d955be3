// ============================================================================
// tb_xorshift.svh : xorshift64 step shared by the unit testbenches
// ============================================================================
// Included inside a testbench module. Each testbench keeps its own state
// variables, so its stimulus is the same in every simulator.
function automatic logic [63:0] xorshift(inout logic [63:0] state);
  state = state ^ (state << 13);
  state = state ^ (state >> 7);
  state = state ^ (state << 17);
  return state;
endfunction
