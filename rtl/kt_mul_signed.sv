// ============================================================================
// kt_mul_signed.sv : pipelined unsigned by signed residence multiplier
// ============================================================================
module kt_mul_signed
  import kt_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   valid_i,
  input  logic [KT_RESMUL_W-1:0] res_i,
  input  logic [    KT_RR_W-1:0] rr_i,
  output logic [  KT_PROD_W-1:0] product_o,
  output logic                   valid_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Stages
  // ==========================================================================
  // Stage 1 forms one row per rate-ratio bit (the residence masked by that
  // bit) and compresses the rows to sum and carry, stage 2 resolves the low
  // half and stage 3 the high half with the carry. The sign bit of the rate
  // ratio weighs -2^31, so its row is complemented and the +1 of the
  // complement is a row of its own. The rows are built by hand so that no
  // carry chain follows the fan-out of the operand bits in stage 1.
  // verilog_format: off
  localparam int unsigned ROWS   = KT_RR_W + 1;
  localparam int unsigned NODES  = 3 * ROWS - 4;
  localparam int unsigned LOW_W  = KT_PROD_W / 2;
  localparam int unsigned HIGH_W = KT_PROD_W - LOW_W;

  localparam int unsigned STAGE_OPERAND = 0;
  localparam int unsigned STAGE_PARTIAL = 1;
  localparam int unsigned STAGE_REDUCE  = 2;
  localparam int unsigned STAGE_PRODUCT = 3;
  localparam int unsigned STAGES        = 4;
  // verilog_format: on

  if (KT_PROD_W != KT_RESMUL_W + KT_RR_W) begin : g_width_check
    $error("kt_mul_signed: product width is not the sum of the operand widths");
  end

  logic [     STAGES-1:0] valid_q;

  // ==========================================================================
  // Operand registers
  // ==========================================================================
  logic [KT_RESMUL_W-1:0] op_res_q;
  logic [    KT_RR_W-1:0] op_rr_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      op_res_q <= res_i;
      op_rr_q  <= rr_i;
    end
  end

  // ==========================================================================
  // Stage 1: rows and carry-save tree
  // ==========================================================================
  logic [KT_PROD_W-1:0] node            [NODES];
  logic [KT_PROD_W-1:0] partial_sum_q;
  logic [KT_PROD_W-1:0] partial_carry_q;

  // Sum and carry of a 3:2 compressor, carry already weighted
  function automatic logic [2*KT_PROD_W-1:0] compress(
      input logic [KT_PROD_W-1:0] a, input logic [KT_PROD_W-1:0] b, input logic [KT_PROD_W-1:0] c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  // The nodes form a queue: each compressor takes the three oldest and
  // appends its sum and carry, which reduces the rows level by level.
  always_comb begin
    for (int bit_index = 0; bit_index < KT_RR_W - 1; bit_index++) begin
      node[bit_index] = KT_PROD_W'(op_res_q & {KT_RESMUL_W{op_rr_q[bit_index]}}) << bit_index;
    end
    node[KT_RR_W-1] = KT_PROD_W'(~{1'b0, op_res_q & {KT_RESMUL_W{op_rr_q[KT_RR_W-1]}}})
                   << (KT_RR_W - 1);
    node[KT_RR_W] = KT_PROD_W'(1) << (KT_RR_W - 1);

    for (int step = 0; step < ROWS - 2; step++) begin
      {node[ROWS+2*step+1], node[ROWS+2*step]} =
          compress(node[3*step], node[3*step+1], node[3*step+2]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[STAGE_OPERAND]) begin
      partial_sum_q   <= node[NODES-2];
      partial_carry_q <= node[NODES-1];
    end
  end

  // ==========================================================================
  // Stage 2: low half
  // ==========================================================================
  logic [ LOW_W : 0] low_sum;

  logic [ LOW_W-1:0] low_q;
  logic              low_carry_q;
  logic [HIGH_W-1:0] high_sum_q;
  logic [HIGH_W-1:0] high_carry_q;

  assign low_sum = (LOW_W + 1)'(partial_sum_q[LOW_W-1:0])
                 + (LOW_W + 1)'(partial_carry_q[LOW_W-1:0]);

  always_ff @(posedge clk_i) begin
    if (valid_q[STAGE_PARTIAL]) begin
      low_q        <= low_sum[LOW_W-1:0];
      low_carry_q  <= low_sum[LOW_W];
      high_sum_q   <= partial_sum_q[KT_PROD_W-1:LOW_W];
      high_carry_q <= partial_carry_q[KT_PROD_W-1:LOW_W];
    end
  end

  // ==========================================================================
  // Stage 3: high half
  // ==========================================================================
  logic [   HIGH_W-1:0] high_result;
  logic [KT_PROD_W-1:0] product_q;

  assign high_result = high_sum_q + high_carry_q + HIGH_W'(low_carry_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[STAGE_REDUCE]) begin
      product_q <= {high_result, low_q};
    end
  end

  assign product_o = product_q;

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[STAGE_PRODUCT];

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `KT_ASSERT(ProductLatency, valid_i |-> ##STAGES valid_o)
  `KT_ASSERT(ProductFromOperands, valid_o |-> $past(valid_i, STAGES))
  `KT_ASSERT_KNOWN(ValidKnown, valid_o)
  `KT_ASSERT(OperandsKnown, valid_i |-> !$isunknown({res_i, rr_i}))
  `KT_ASSERT(ProductKnown, valid_o |-> !$isunknown(product_o))
  `KT_COVER(BackToBack, valid_i && valid_q[STAGE_OPERAND])

endmodule
