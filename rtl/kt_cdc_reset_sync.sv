// ============================================================================
// kt_cdc_reset_sync.sv : reset synchronizer, asynchronous assertion
// ============================================================================
module kt_cdc_reset_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Release chain
  // ==========================================================================
  // rst_ni clears both flops at once, and a one shifts through them after
  // its release, so rst_no rises on the second rising edge of clk_i.
  kt_cdc_sync #(
    .WIDTH      (1),
    .RESET_VALUE(1'b0)
  ) u_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (1'b1),
    .q_o   (rst_no)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `KT_ASSERT(ReleaseAfterTwoEdges, $rose(rst_no) |-> $past(rst_ni, 2))

endmodule
