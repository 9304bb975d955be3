// ============================================================================
// kt_cdc_sync.sv : two-flop level synchronizer
// ============================================================================
module kt_cdc_sync #(
  parameter int unsigned             WIDTH       = 1,
  parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [WIDTH-1:0] d_i,
  output logic [WIDTH-1:0] q_o
);

  // ==========================================================================
  // Synchronizer flops
  // ==========================================================================
  // The library synchronizer cell is placed here in place of these two flops.
  // Each bit is synchronized on its own, so d_i must carry levels or gray
  // coded bits, never a multi-bit word.
  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= RESET_VALUE;
      sync_q <= RESET_VALUE;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (WIDTH < 1) begin : g_width_check
    $error("kt_cdc_sync: WIDTH %0d is below 1", WIDTH);
  end

endmodule
