// ============================================================================
// kt_residence.sv : residence, rate-ratio scaling and delta holding register
// ============================================================================
module kt_residence
  import kt_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      ctx_valid_i,
  input  kt_ctx_t                   ctx_i,
  input  logic                      release_i,
  input  logic     [  KT_TAG_W-1:0] release_tag_i,
  output kt_hold_t                  hold_o,
  output logic                      hold_mismatch_o,
  output logic     [KT_CHK_DELTA:0] ev_residue_err_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Widths and stages
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned LOW_SUM_W   = KT_RESLOW_W + 2;
  localparam int unsigned HIGH_W      = KT_TIME_W - KT_RESLOW_W;
  localparam int unsigned HIGH_DIFF_W = HIGH_W + 1;
  localparam int unsigned HIGH_SUM_W  = HIGH_W + 2;
  localparam int unsigned WHOLE_W     = HIGH_SUM_W + KT_RESLOW_W;
  localparam int unsigned SCALED_W    = KT_PROD_W - KT_RR_FRAC + 1;
  localparam int unsigned DELTA_W     = KT_LINK_W + 2;
  localparam int unsigned REMAINDER_W = KT_RR_FRAC;

  // Cycles after admission, the context arrives in the first
  localparam int unsigned STAGE_RANGE   = 2;
  localparam int unsigned STAGE_PREDICT = 3;
  localparam int unsigned STAGE_PRODUCT = 6;
  localparam int unsigned STAGE_DELTA   = KT_DELTA_CYCLE - 1;

  localparam kt_res_t RESIDUE_2_64 = kt_res_pow2(KT_TIME_W);
  localparam kt_res_t RESIDUE_2_40 = kt_res_pow2(KT_RR_FRAC - 1);
  // verilog_format: on

  // The other delta operands are at least two bits narrower than the link
  // delay, which keeps the delta sum inside DELTA_W signed bits.
  if (KT_RESMUL_W > KT_LINK_W - 2 || KT_ASYM_W > KT_LINK_W - 2
      || SCALED_W > KT_LINK_W - 2) begin : g_delta_width_check
    $error("kt_residence: delta operands too wide for DELTA_W");
  end

  logic    [KT_DELTA_CYCLE-1:STAGE_RANGE] stage_valid_q;

  // ==========================================================================
  // Cycle a+1: low residence, upper difference, residues of the context
  // ==========================================================================
  logic    [               LOW_SUM_W-1:0] low_sum;
  logic    [             HIGH_DIFF_W-1:0] high_diff;
  logic    [             KT_RESLOW_W-1:0] residence_q;
  logic    [                         1:0] low_carry_q;
  logic    [             HIGH_DIFF_W-1:0] high_diff_q;
  kt_res_t                                departure_res_q;
  kt_res_t                                ingress_res_q;
  kt_res_t                                link_res_q;
  kt_res_t                                asym_res_q;

  // The low sum lies in (-2^40, 2^41), so its two top bits are the signed
  // carry into bit 40.
  assign low_sum = LOW_SUM_W'(ctx_i.departure[KT_RESLOW_W-1:0])
                 - LOW_SUM_W'(ctx_i.ingress[KT_RESLOW_W-1:0])
                 + LOW_SUM_W'(ctx_i.latency);

  // The low carry settles last in this cycle, so it is added to the upper
  // difference only in a+2.
  assign high_diff = HIGH_DIFF_W'(ctx_i.departure[KT_TIME_W-1:KT_RESLOW_W])
                   - HIGH_DIFF_W'(ctx_i.ingress[KT_TIME_W-1:KT_RESLOW_W]);

  always_ff @(posedge clk_i) begin
    if (ctx_valid_i) begin
      residence_q     <= low_sum[KT_RESLOW_W-1:0];
      low_carry_q     <= low_sum[LOW_SUM_W-1:KT_RESLOW_W];
      high_diff_q     <= high_diff;
      departure_res_q <= kt_res_u(KT_RESV_W'(ctx_i.departure));
      ingress_res_q   <= kt_res_u(KT_RESV_W'(ctx_i.ingress));
      link_res_q      <= kt_res_u(KT_RESV_W'(ctx_i.link_delay));
      asym_res_q      <= kt_res_s(KT_RESV_W'(ctx_i.asym), KT_ASYM_W);
    end
  end

  // ==========================================================================
  // Cycle a+2: range check, residence check, multiplier operands
  // ==========================================================================
  logic    [HIGH_SUM_W-1:0] upper;
  logic    [   WHOLE_W-1:0] whole;
  logic    [           1:0] wrap;
  logic                     in_range;
  kt_res_t                  base_pred;
  kt_res_t                  residence_pred;
  logic                     residence_mismatch;

  logic                     in_range_q;
  kt_res_t                  residence_pred_q;
  logic                     residence_err_q;

  // departure - ingress + latency is exactly upper * 2^40 + residence_q, with
  // upper in [-2^24, 2^24]. The range decision and the residence check both
  // read this integer, so an upset that moves a frame across the range limit
  // is a residence mismatch. The check needs no wrap term.
  assign upper    = HIGH_SUM_W'($signed(high_diff_q)) + HIGH_SUM_W'($signed(low_carry_q));
  assign whole    = {upper, residence_q};

  assign in_range = (upper[HIGH_W-1:0] == '0) && (residence_q[KT_RESLOW_W-1:KT_RESMUL_W] == '0);

  // A residence that is in range has an upper part of -2^24, 0 or +2^24, so
  // its two top bits give the wrap of the time bus as -1, 0 or +1 times 2^64.
  assign wrap     = upper[HIGH_SUM_W-1:HIGH_W];

  always_comb begin
    base_pred = kt_res_add(kt_res_sub(departure_res_q, ingress_res_q), ctx_i.latency_res);
    case (wrap)
      2'b11:   residence_pred = kt_res_add(base_pred, RESIDUE_2_64);
      2'b01:   residence_pred = kt_res_sub(base_pred, RESIDUE_2_64);
      default: residence_pred = base_pred;
    endcase
  end

  kt_residue_check #(
    .WIDTH (WHOLE_W),
    .SIGNED(1'b1)
  ) u_check_residence (
    .value_i   (whole),
    .expected_i(base_pred),
    .enable_i  (stage_valid_q[STAGE_RANGE]),
    .mismatch_o(residence_mismatch)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_range_q      <= 1'b0;
      residence_err_q <= 1'b0;
    end else if (stage_valid_q[STAGE_RANGE]) begin
      in_range_q      <= in_range;
      residence_err_q <= residence_mismatch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[STAGE_RANGE]) begin
      residence_pred_q <= residence_pred;
    end
  end

  // ==========================================================================
  // Cycles a+3 to a+5: multiplier, product prediction
  // ==========================================================================
  logic    [KT_PROD_W-1:0] product;
  logic                    product_valid;
  kt_res_t                 product_pred_q;

  kt_mul_signed u_mul (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (stage_valid_q[STAGE_RANGE]),
    .res_i    (residence_q[KT_RESMUL_W-1:0]),
    .rr_i     (ctx_i.rate_ratio),
    .product_o(product),
    .valid_o  (product_valid)
  );

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[STAGE_PREDICT]) begin
      product_pred_q <= kt_res_mul(residence_pred_q, ctx_i.rate_ratio_res);
    end
  end

  // ==========================================================================
  // Cycle a+6: product check, rounded scaled term
  // ==========================================================================
  logic    [   SCALED_W-2:0] product_top;
  logic    [   SCALED_W-1:0] scaled_d;
  logic    [REMAINDER_W-1:0] remainder;
  kt_res_t                   remainder_res;
  kt_res_t                   scaled_pred_d;
  logic                      product_mismatch;

  logic    [   SCALED_W-1:0] scaled_q;
  kt_res_t                   scaled_pred_q;
  logic                      product_err_q;

  kt_residue_check #(
    .WIDTH (KT_PROD_W),
    .SIGNED(1'b1)
  ) u_check_product (
    .value_i   (product),
    .expected_i(product_pred_q),
    .enable_i  (product_valid && in_range_q),
    .mismatch_o(product_mismatch)
  );

  // floor((P + 2^40) / 2^41) is the top of P plus its bit 40, and the bits
  // dropped by the shift are D = (P + 2^40) mod 2^41.
  assign product_top = product[KT_PROD_W-1:KT_RR_FRAC];
  assign scaled_d    = SCALED_W'($signed(product_top)) + SCALED_W'(product[KT_RR_FRAC-1]);
  assign remainder   = {!product[KT_RR_FRAC-1], product[KT_RR_FRAC-2:0]};

  // 2^41 * scaled = P + 2^40 - D. Dividing by 2^41 modulo 2^n - 1 is a
  // rotation of the n-bit residue.
  always_comb begin
    kt_res_t numerator;
    remainder_res = kt_res_u(KT_RESV_W'(remainder));
    numerator     = kt_res_sub(kt_res_add(product_pred_q, RESIDUE_2_40), remainder_res);
    scaled_pred_d = divide_pow2(numerator, KT_RR_FRAC);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_err_q <= 1'b0;
    end else if (product_valid) begin
      product_err_q <= product_mismatch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_valid) begin
      scaled_q      <= scaled_d;
      scaled_pred_q <= scaled_pred_d;
    end
  end

  // ==========================================================================
  // Cycle a+7: delta variants into the holding register
  // ==========================================================================
  logic     [DELTA_W-1:0] delta_e2e;
  logic     [DELTA_W-1:0] delta_sync;
  kt_res_t                delta_e2e_res;
  kt_res_t                delta_sync_res;
  kt_hold_t               hold_d;
  kt_hold_t               hold_q;
  logic                   hold_load;

  assign hold_load      = stage_valid_q[STAGE_DELTA];

  assign delta_e2e      = DELTA_W'(residence_q[KT_RESMUL_W-1:0]) + DELTA_W'($signed(scaled_q));
  assign delta_sync     = delta_e2e + DELTA_W'(ctx_i.link_delay) + DELTA_W'($signed(ctx_i.asym));

  assign delta_e2e_res  = kt_res_add(residence_pred_q, scaled_pred_q);
  assign delta_sync_res = kt_res_add(kt_res_add(delta_e2e_res, link_res_q), asym_res_q);

  always_comb begin
    hold_d = hold_q;
    if (hold_load) begin
      hold_d.valid          = 1'b1;
      hold_d.tag            = ctx_i.tag;
      hold_d.mode           = ctx_i.mode;
      hold_d.in_range       = in_range_q;
      hold_d.check_err      = residence_err_q || product_err_q;
      hold_d.delta_e2e      = KT_CORR_W'($signed(delta_e2e));
      hold_d.delta_e2e_res  = delta_e2e_res;
      hold_d.delta_sync     = KT_CORR_W'($signed(delta_sync));
      hold_d.delta_sync_res = delta_sync_res;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_d;
    end
  end

  assign hold_o = hold_q;

  // ==========================================================================
  // Cycle a+8 on: delta check while held
  // ==========================================================================
  logic hold_check_enable;
  logic e2e_mismatch;
  logic sync_mismatch;
  logic delta_reported_q;
  logic hold_live_q;

  // The hold is checked only until its frame's last beat has left the
  // editor, because a mismatch after that could no longer stomp the frame.
  assign hold_check_enable = hold_q.valid && hold_q.in_range && hold_live_q;

  kt_residue_check #(
    .WIDTH (KT_CORR_W),
    .SIGNED(1'b1)
  ) u_check_delta_e2e (
    .value_i   (hold_q.delta_e2e),
    .expected_i(hold_q.delta_e2e_res),
    .enable_i  (hold_check_enable),
    .mismatch_o(e2e_mismatch)
  );

  kt_residue_check #(
    .WIDTH (KT_CORR_W),
    .SIGNED(1'b1)
  ) u_check_delta_sync (
    .value_i   (hold_q.delta_sync),
    .expected_i(hold_q.delta_sync_res),
    .enable_i  (hold_check_enable),
    .mismatch_o(sync_mismatch)
  );

  assign hold_mismatch_o = e2e_mismatch || sync_mismatch;

  // ==========================================================================
  // Stage valids and events
  // ==========================================================================
  logic [KT_CHK_DELTA:0] residue_err_d;
  logic [KT_CHK_DELTA:0] residue_err_q;

  always_comb begin
    residue_err_d                   = '0;
    residue_err_d[KT_CHK_RESIDENCE] = residence_mismatch;
    residue_err_d[KT_CHK_PRODUCT]   = product_mismatch;
    residue_err_d[KT_CHK_DELTA]     = hold_mismatch_o && !delta_reported_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q    <= '0;
      delta_reported_q <= 1'b0;
      hold_live_q      <= 1'b0;
      residue_err_q    <= '0;
    end else begin
      if (hold_load) begin
        hold_live_q <= 1'b1;
      end else if (release_i && (release_tag_i == hold_q.tag)) begin
        hold_live_q <= 1'b0;
      end
      stage_valid_q    <= {stage_valid_q[KT_DELTA_CYCLE-2:STAGE_RANGE], ctx_valid_i};
      delta_reported_q <= !hold_load && (delta_reported_q || hold_mismatch_o);
      residue_err_q    <= residue_err_d;
    end
  end

  assign ev_residue_err_o = residue_err_q;

  // ==========================================================================
  // Residue helper
  // ==========================================================================
  // Multiplying by 2^-k modulo 2^n - 1 rotates the n-bit residue right by
  // k mod n places. Normalized codes stay normalized.
  function automatic kt_res_t divide_pow2(input kt_res_t value, input int unsigned k);
    kt_res_t result;
    result.r3  = 2'({value.r3, value.r3} >> (k % 2));
    result.r7  = 3'({value.r7, value.r7} >> (k % 3));
    result.r31 = 5'({value.r31, value.r31} >> (k % 5));
    return result;
  endfunction

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // Admissions are at least seven cycles apart, so one frame at most is in
  // the pipeline and the context stays put while it is.
  `KT_ASSERT(OneContextPerStage, ctx_valid_i |-> stage_valid_q == '0)
  `KT_ASSERT(ContextHeldInFlight, (|stage_valid_q) |-> $stable(ctx_i))
  `KT_ASSERT(ProductWithStage, product_valid == stage_valid_q[STAGE_PRODUCT])
  `KT_ASSERT(LowCarryAboveMinusTwo, stage_valid_q[STAGE_RANGE] |-> low_carry_q != 2'b10)
  `KT_ASSERT(HoldNextFrameOnly, hold_load && hold_q.valid |-> ctx_i.tag != hold_q.tag)
  `KT_ASSERT(HoldFrameFieldsKept, !hold_load |=> $stable({hold_q.valid, hold_q.tag, hold_q.mode,
                                                          hold_q.in_range, hold_q.check_err}))
  `KT_ASSERT_KNOWN(HoldValidKnown, hold_o.valid)
  `KT_ASSERT_KNOWN(EventsKnown, ev_residue_err_o)
  `KT_ASSERT_KNOWN(MismatchKnown, hold_mismatch_o)
  `KT_ASSERT(ContextKnown, ctx_valid_i |-> !$isunknown(ctx_i))
  `KT_ASSERT(HoldKnown, hold_o.valid |-> !$isunknown(hold_o))
  `KT_COVER(WrapDown, stage_valid_q[STAGE_RANGE] && in_range && wrap == 2'b11)
  `KT_COVER(WrapUp, stage_valid_q[STAGE_RANGE] && in_range && wrap == 2'b01)
  `KT_COVER(OutOfRange, stage_valid_q[STAGE_RANGE] && !in_range)

endmodule
