// ============================================================================
// tb_residue.svh : 128-bit residue model of unit testbenches
// ============================================================================
// Included inside a testbench module that imports kt_pkg.
localparam int unsigned WIDE_W = 128;

typedef logic signed [WIDE_W-1:0] wide_t;

function automatic int unsigned model_mod(input wide_t value, input int unsigned modulus);
  wide_t remainder;
  remainder = value % wide_t'(modulus);
  if (remainder < 0) begin
    remainder = remainder + wide_t'(modulus);
  end
  return int'(remainder);
endfunction

function automatic kt_res_t model_res(input wide_t value);
  kt_res_t result;
  result.r3  = 2'(model_mod(value, 3));
  result.r7  = 3'(model_mod(value, 7));
  result.r31 = 5'(model_mod(value, 31));
  return result;
endfunction
