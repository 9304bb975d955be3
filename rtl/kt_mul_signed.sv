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
  // Operand split
  // ==========================================================================
  // The residence splits into two unsigned 18-bit halves and the rate ratio
  // into an unsigned low and a signed high 16-bit half, so stage 1 is four
  // 18x16 products. Stage 2 compresses them to sum and carry and resolves the
  // low half, stage 3 resolves the high half with the carry.
  // verilog_format: off
  localparam int unsigned RES_HALF_W = KT_RESMUL_W / 2;
  localparam int unsigned RR_HALF_W  = KT_RR_W / 2;
  localparam int unsigned PP_W       = RES_HALF_W + RR_HALF_W;
  localparam int unsigned LOW_W      = PP_W;
  localparam int unsigned HIGH_W     = KT_PROD_W - LOW_W;

  localparam int unsigned STAGE_OPERAND = 0;
  localparam int unsigned STAGE_PARTIAL = 1;
  localparam int unsigned STAGE_REDUCE  = 2;
  localparam int unsigned STAGE_PRODUCT = 3;
  localparam int unsigned STAGES        = 4;
  // verilog_format: on

  if (KT_RESMUL_W % 2 != 0 || KT_RR_W % 2 != 0 || HIGH_W != PP_W) begin : g_split_check
    $error("kt_mul_signed: operand widths do not split into equal halves");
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
  // Stage 1: partial products
  // ==========================================================================
  logic        [RES_HALF_W-1:0] res_low;
  logic        [RES_HALF_W-1:0] res_high;
  logic        [ RR_HALF_W-1:0] rr_low;
  logic signed [ RR_HALF_W-1:0] rr_high;
  logic signed [  RES_HALF_W:0] res_low_signed;
  logic signed [  RES_HALF_W:0] res_high_signed;

  logic        [      PP_W-1:0] pp_low_low_d;
  logic        [      PP_W-1:0] pp_high_low_d;
  logic signed [      PP_W-1:0] pp_low_high_d;
  logic signed [      PP_W-1:0] pp_high_high_d;
  logic        [      PP_W-1:0] pp_low_low_q;
  logic        [      PP_W-1:0] pp_high_low_q;
  logic signed [      PP_W-1:0] pp_low_high_q;
  logic signed [      PP_W-1:0] pp_high_high_q;

  assign res_low         = op_res_q[RES_HALF_W-1:0];
  assign res_high        = op_res_q[KT_RESMUL_W-1:RES_HALF_W];
  assign rr_low          = op_rr_q[RR_HALF_W-1:0];
  assign rr_high         = op_rr_q[KT_RR_W-1:RR_HALF_W];
  assign res_low_signed  = {1'b0, res_low};
  assign res_high_signed = {1'b0, res_high};

  assign pp_low_low_d    = res_low * rr_low;
  assign pp_high_low_d   = res_high * rr_low;
  assign pp_low_high_d   = res_low_signed * rr_high;
  assign pp_high_high_d  = res_high_signed * rr_high;

  always_ff @(posedge clk_i) begin
    if (valid_q[STAGE_OPERAND]) begin
      pp_low_low_q   <= pp_low_low_d;
      pp_high_low_q  <= pp_high_low_d;
      pp_low_high_q  <= pp_low_high_d;
      pp_high_high_q <= pp_high_high_d;
    end
  end

  // ==========================================================================
  // Stage 2: carry-save reduction and low half
  // ==========================================================================
  logic [KT_PROD_W-1:0] addend_ll;
  logic [KT_PROD_W-1:0] addend_hl;
  logic [KT_PROD_W-1:0] addend_lh;
  logic [KT_PROD_W-1:0] addend_hh;
  logic [KT_PROD_W-1:0] csa1_sum;
  logic [KT_PROD_W-1:0] csa1_carry;
  logic [KT_PROD_W-1:0] csa2_sum;
  logic [KT_PROD_W-1:0] csa2_carry;
  logic [    LOW_W : 0] low_sum;

  logic [    LOW_W-1:0] low_q;
  logic                 low_carry_q;
  logic [   HIGH_W-1:0] high_sum_q;
  logic [   HIGH_W-1:0] high_carry_q;

  // Signed partial products are sign-extended to the product width
  assign addend_ll = KT_PROD_W'(pp_low_low_q);
  assign addend_hl = KT_PROD_W'(pp_high_low_q) << RES_HALF_W;
  assign addend_lh = KT_PROD_W'(pp_low_high_q) << RR_HALF_W;
  assign addend_hh = KT_PROD_W'(pp_high_high_q) << (RES_HALF_W + RR_HALF_W);

  // Two levels of 3:2 compression
  assign csa1_sum = addend_ll ^ addend_hl ^ addend_lh;
  assign csa1_carry = ((addend_ll & addend_hl) | (addend_ll & addend_lh)
                       | (addend_hl & addend_lh)) << 1;
  assign csa2_sum = csa1_sum ^ csa1_carry ^ addend_hh;
  assign csa2_carry = ((csa1_sum & csa1_carry) | (csa1_sum & addend_hh)
                       | (csa1_carry & addend_hh)) << 1;

  assign low_sum = (LOW_W + 1)'(csa2_sum[LOW_W-1:0]) + (LOW_W + 1)'(csa2_carry[LOW_W-1:0]);

  always_ff @(posedge clk_i) begin
    if (valid_q[STAGE_PARTIAL]) begin
      low_q        <= low_sum[LOW_W-1:0];
      low_carry_q  <= low_sum[LOW_W];
      high_sum_q   <= csa2_sum[KT_PROD_W-1:LOW_W];
      high_carry_q <= csa2_carry[KT_PROD_W-1:LOW_W];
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
