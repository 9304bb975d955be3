// ============================================================================
// kt_corr_adder.sv : correctionField extraction, signed add and check
// ============================================================================
module kt_corr_adder
  import kt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Old correctionField, beats c-1 and c, and the delta variant
  input logic                 capture_i,
  input logic [          2:0] lane_i,
  input logic                 sync_i,
  input logic [KT_DATA_W-1:0] head_data_i,
  input logic [KT_DATA_W-1:0] tail_data_i,

  // Delta holding register, read in both stages
  input logic                    start_i,
  input logic    [KT_CORR_W-1:0] delta_e2e_i,
  input kt_res_t                 delta_e2e_res_i,
  input logic    [KT_CORR_W-1:0] delta_sync_i,
  input kt_res_t                 delta_sync_res_i,

  // Sum and its check
  input  logic                 check_i,
  output logic [KT_CORR_W-1:0] old_o,
  output logic                 ready_o,
  output logic [KT_CORR_W-1:0] new_o,
  output logic                 overflow_o,
  output logic                 mismatch_o
);

  `include "kt_assert.svh"

  // verilog_format: off
  localparam int unsigned HALF_W   = KT_CORR_W / 2;
  localparam int unsigned BYTES    = KT_CORR_W / 8;
  localparam int unsigned WINDOW_W = 2 * KT_DATA_W;
  // verilog_format: on

  // ==========================================================================
  // Extraction of the old value and its residue
  // ==========================================================================
  logic    [ WINDOW_W-1:0] window;
  logic    [KT_CORR_W-1:0] field_lanes;
  logic    [KT_CORR_W-1:0] old_d;
  logic    [KT_CORR_W-1:0] old_q;
  kt_res_t                 old_res_q;

  // The field starts at lane_i of beat c-1 and runs on into beat c
  assign window      = {tail_data_i, head_data_i};
  assign field_lanes = KT_CORR_W'(window >> {lane_i, 3'b000});

  // Lane order to big-endian
  always_comb begin
    for (int i = 0; i < BYTES; i++) begin
      old_d[8*i+:8] = field_lanes[8*(BYTES-1-i)+:8];
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      old_q     <= old_d;
      old_res_q <= kt_res_s(KT_RESV_W'(old_d), KT_CORR_W);
    end
  end

  assign old_o = old_q;

  // ==========================================================================
  // Operand selection
  // ==========================================================================
  // An incoming maximum must leave unchanged and uncounted, so the sum takes
  // the old value and the prediction leaves out the delta. The old value is
  // chosen after the adders to keep the compare off the carry chain. The high
  // stage takes the delta variant from a register of its own, because one
  // select for all 64 bits fans out ahead of both carry chains.
  logic                    high_q;
  logic                    sync_q;
  logic                    high_sync_q;
  logic                    ready_q;
  logic                    keep_max;
  logic    [KT_CORR_W-1:0] delta;
  kt_res_t                 delta_res;

  assign keep_max = (old_q == KT_CORR_MAX);

  assign delta[HALF_W-1:0] = sync_q ? delta_sync_i[HALF_W-1:0] : delta_e2e_i[HALF_W-1:0];
  assign delta[KT_CORR_W-1:HALF_W] = high_sync_q ? delta_sync_i[KT_CORR_W-1:HALF_W]
                                                 : delta_e2e_i[KT_CORR_W-1:HALF_W];

  always_comb begin
    delta_res = sync_q ? delta_sync_res_i : delta_e2e_res_i;
    if (keep_max) begin
      delta_res = '0;
    end
  end

  // ==========================================================================
  // Two 32-bit stages
  // ==========================================================================
  logic    [    HALF_W:0] low_sum;
  logic    [    HALF_W:0] high_sum;
  logic                   carry_q;
  logic    [KT_SUM_W-1:0] sum_d;
  logic    [KT_SUM_W-1:0] sum_q;
  kt_res_t                pred_q;

  // Low halves with the carry out, then the sign-extended high halves
  assign low_sum = {1'b0, old_q[HALF_W-1:0]} + {1'b0, delta[HALF_W-1:0]};
  assign high_sum = {old_q[KT_CORR_W-1], old_q[KT_CORR_W-1:HALF_W]}
                  + {delta[KT_CORR_W-1], delta[KT_CORR_W-1:HALF_W]}
                  + (HALF_W + 1)'(carry_q);

  always_comb begin
    sum_d = sum_q;
    if (start_i) begin
      sum_d[HALF_W-1:0] = keep_max ? old_q[HALF_W-1:0] : low_sum[HALF_W-1:0];
    end
    if (high_q) begin
      sum_d[KT_SUM_W-1:HALF_W] = keep_max ? {old_q[KT_CORR_W-1], old_q[KT_CORR_W-1:HALF_W]}
                                          : high_sum;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q <= sum_d;
    if (start_i) begin
      carry_q <= low_sum[HALF_W];
      pred_q  <= kt_res_add(old_res_q, delta_res);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q      <= 1'b0;
      sync_q      <= 1'b0;
      high_sync_q <= 1'b0;
      ready_q     <= 1'b0;
    end else begin
      high_q  <= start_i;
      ready_q <= high_q || (ready_q && !start_i);
      if (capture_i) begin
        sync_q <= sync_i;
      end
      if (start_i) begin
        high_sync_q <= sync_q;
      end
    end
  end

  // ==========================================================================
  // Saturation and correction check
  // ==========================================================================
  assign ready_o    = ready_q;
  assign overflow_o = sum_q[KT_SUM_W-1] != sum_q[KT_SUM_W-2];
  assign new_o      = overflow_o ? KT_CORR_MAX : sum_q[KT_CORR_W-1:0];

  kt_residue_check #(
      .WIDTH (KT_SUM_W),
      .SIGNED(1'b1)
  ) u_check (
    .value_i   (sum_q),
    .expected_i(pred_q),
    .enable_i  (check_i),
    .mismatch_o(mismatch_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `KT_ASSERT(StagesApart, start_i |-> !high_q)
  `KT_ASSERT(CaptureNotDuringAdd, capture_i |-> !start_i && !high_q)
  // The next frame may start in the last cycle a sum is checked, because its
  // low half is written only at the end of that cycle.
  `KT_ASSERT(CheckOnCompleteSum, check_i |-> ready_q)
  `KT_ASSERT(LowOperandsKnown, start_i |-> !$isunknown({old_q, delta}))
  `KT_ASSERT(HighOperandsKnown, high_q |-> !$isunknown({old_q, delta, carry_q}))
  `KT_ASSERT_KNOWN(ControlKnown, {capture_i, start_i, check_i, high_q, ready_q})
  `KT_ASSERT_KNOWN(MismatchKnown, mismatch_o)
  `KT_COVER(CoverOverflow, check_i && overflow_o)
  `KT_COVER(CoverKeepMax, start_i && keep_max)
  `KT_COVER(CoverSync, start_i && sync_q)

endmodule
