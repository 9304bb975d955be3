// ============================================================================
// kt_residue_check.sv : residue comparator modulo 3, 7 and 31
// ============================================================================
module kt_residue_check
  import kt_pkg::*;
#(
  parameter int unsigned WIDTH  = 64,
  parameter bit          SIGNED = 1'b0
) (
  input  logic    [WIDTH-1:0] value_i,
  input  kt_res_t             expected_i,
  input  logic                enable_i,
  output logic                mismatch_o
);

  `include "kt_assert.svh"

  if (WIDTH < 2 || WIDTH > KT_RESV_W) begin : g_width_check
    $error("kt_residue_check: WIDTH %0d is outside 2 .. %0d", WIDTH, KT_RESV_W);
  end

  kt_res_t actual;
  kt_res_t expected;

  // Residue of the value
  always_comb begin
    if (SIGNED) begin
      actual = kt_res_s(KT_RESV_W'(value_i), WIDTH);
    end else begin
      actual = kt_res_u(KT_RESV_W'(value_i));
    end
  end

  // All ones is the second code of zero in end-around arithmetic, so it is
  // folded to zero before the compare.
  always_comb begin
    expected = expected_i;
    if (&expected_i.r3) begin
      expected.r3 = '0;
    end
    if (&expected_i.r7) begin
      expected.r7 = '0;
    end
    if (&expected_i.r31) begin
      expected.r31 = '0;
    end
  end

  assign mismatch_o = enable_i && (actual != expected);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef KT_NO_ASSERT
  // The leaf has no clock, so its check is a deferred immediate assertion.
  always_comb begin
    if (enable_i === 1'b1) begin
      ValueKnown :
      assert final (!$isunknown(value_i) && !$isunknown(expected_i))
      else $error("%m: compared value or prediction has an unknown bit");
    end
  end
`endif

endmodule
