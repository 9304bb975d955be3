// ============================================================================
// kt_csum_repair.sv : incremental UDP checksum update
// ============================================================================
module kt_csum_repair
  import kt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Old checksum, beat c-2
  input logic                 capture_i,
  input logic [          1:0] word_i,
  input logic [KT_DATA_W-1:0] data_i,

  // Old and new correctionField
  input logic                 start_i,
  input logic                 ipv4_i,
  input logic [KT_CORR_W-1:0] old_i,
  input logic [KT_CORR_W-1:0] new_i,

  output logic [KT_CSUM_W-1:0] csum_o,
  output logic                 valid_o
);

  `include "kt_assert.svh"

  localparam int unsigned WORDS = KT_CORR_W / KT_CSUM_W;
  localparam int unsigned TERMS = 2 * WORDS + 1;
  localparam int unsigned RAW_W = KT_CSUM_W + $clog2(TERMS);

  // ==========================================================================
  // Old checksum, big-endian in two lanes
  // ==========================================================================
  logic [KT_CSUM_W-1:0] word_lanes;
  logic [KT_CSUM_W-1:0] hc_q;

  assign word_lanes = data_i[KT_CSUM_W*word_i+:KT_CSUM_W];

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      hc_q <= {word_lanes[7:0], word_lanes[15:8]};
    end
  end

  // ==========================================================================
  // First stage, sum of ~HC, ~m and m'
  // ==========================================================================
  logic [KT_CSUM_W-1:0] terms       [TERMS];
  logic [    RAW_W-1:0] raw_d;
  logic [    RAW_W-1:0] raw_q;
  logic                 keep_zero_q;

  // Complements are taken at 16 bits, before the terms are widened
  always_comb begin
    terms[0] = ~hc_q;
    for (int i = 0; i < WORDS; i++) begin
      terms[1+i]       = ~old_i[KT_CSUM_W*i+:KT_CSUM_W];
      terms[1+WORDS+i] = new_i[KT_CSUM_W*i+:KT_CSUM_W];
    end
    raw_d = '0;
    for (int i = 0; i < TERMS; i++) begin
      raw_d = raw_d + RAW_W'(terms[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      raw_q       <= raw_d;
      keep_zero_q <= ipv4_i && (hc_q == '0);
    end
  end

  // ==========================================================================
  // Second stage, end-around carry, complement and zero rules
  // ==========================================================================
  logic [  KT_CSUM_W:0] fold_once;
  logic [KT_CSUM_W-1:0] fold_twice;
  logic [KT_CSUM_W-1:0] result;
  logic [KT_CSUM_W-1:0] csum_d;
  logic [KT_CSUM_W-1:0] csum_q;

  // The first fold leaves a carry only when its low part is small, so the
  // second fold cannot carry again.
  assign fold_once = {1'b0, raw_q[KT_CSUM_W-1:0]} + (KT_CSUM_W + 1)'(raw_q[RAW_W-1:KT_CSUM_W]);
  assign fold_twice = fold_once[KT_CSUM_W-1:0] + KT_CSUM_W'(fold_once[KT_CSUM_W]);
  assign result = ~fold_twice;

  // An IPv4 checksum of zero means that none was sent, so it stays zero. A
  // computed zero is sent as all ones.
  always_comb begin
    if (keep_zero_q) begin
      csum_d = '0;
    end else if (result == '0) begin
      csum_d = '1;
    end else begin
      csum_d = result;
    end
  end

  logic stage2_q;
  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_q <= 1'b0;
      valid_q  <= 1'b0;
    end else begin
      stage2_q <= start_i;
      valid_q  <= stage2_q || (valid_q && !start_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage2_q) begin
      csum_q <= csum_d;
    end
  end

  assign csum_o  = csum_q;
  assign valid_o = valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `KT_ASSERT(StagesApart, start_i |-> !stage2_q)
  `KT_ASSERT(CaptureBeforeStart, capture_i |-> !start_i)
  `KT_ASSERT(OperandsKnown, start_i |-> !$isunknown({hc_q, old_i, new_i, ipv4_i}))
  `KT_ASSERT(NoSecondCarry, stage2_q |-> fold_twice >= fold_once[KT_CSUM_W-1:0])
  `KT_ASSERT(ZeroOnlyKept, valid_q && (csum_q == '0) |-> keep_zero_q)
  `KT_ASSERT_KNOWN(ControlKnown, {capture_i, start_i, stage2_q, valid_q})
  `KT_COVER(CoverKeepZero, stage2_q && keep_zero_q)
  `KT_COVER(CoverZeroToOnes, stage2_q && !keep_zero_q && result == '0)

endmodule
