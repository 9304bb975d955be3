// ============================================================================
// kt_tod_accum.sv : segmented time-of-day and time bus accumulators
// ============================================================================
module kt_tod_accum
  import kt_tod_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic         [KT_TOD_PERIOD_W-1:0] period_i,
  input  logic signed  [   KT_TOD_ADJ_W-1:0] adj_i,
  input  logic signed  [  KT_TOD_SLEW_W-1:0] slew_i,
  input  kt_tod_step_t                       step_i,
  input  logic                               load_i,
  input  kt_tod_time_t                       load_time_i,
  output kt_tod_time_t                       tod_o,
  output logic         [  KT_TOD_TIME_W-1:0] time_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  // The time of day is split at fraction bit 32 and at the nanoseconds, and
  // the time bus at bits 32 and 64. Segment k works on the increment of
  // cycle m in cycle m + 1 + k, and its carry is registered into segment
  // k + 1. The seconds follow the nanoseconds in the same cycle.
  // verilog_format: off
  localparam int unsigned LO_W        = KT_TOD_LOW_W;                      // 32
  localparam int unsigned MID_W       = KT_TOD_OFRAC_W;                    // 16
  localparam int unsigned SEG_W       = 32;
  localparam int unsigned LO_CARRY_W  = 2;                                 // four addends
  localparam int unsigned MID_SUM_W   = MID_W + 3;                         // five addends
  localparam int unsigned MID_CARRY_W = MID_SUM_W - MID_W;
  localparam int unsigned NS_SUM_W    = 32;
  localparam int unsigned PERIOD_HI_W = KT_TOD_PERIOD_W - KT_TOD_FRAC_W;   // 20
  localparam int unsigned TIME_TOP_W  = KT_TOD_PERIOD_W - 2 * SEG_W;       // 4
  localparam int unsigned STEP_NS_W   = KT_TOD_ERR_W - KT_TOD_OFRAC_W;     // 32

  // Nanosecond sums leave one wrap back to two wraps forward, so four
  // candidates are formed, candidate j for j - 1 wraps.
  localparam int unsigned NUM_WRAPS   = 4;

  localparam logic signed [NS_SUM_W-1:0] NS_PER_SEC = NS_SUM_W'(KT_TOD_NS_PER_SEC);
  // verilog_format: on

  typedef logic signed [NS_SUM_W-1:0] ns_sum_t;

  // ==========================================================================
  // Lo stage: increment of cycle m, in cycle m + 1
  // ==========================================================================
  logic         [KT_TOD_PERIOD_W-1:0] lo_period_q;
  logic signed  [   KT_TOD_ADJ_W-1:0] lo_adj_q;
  logic signed  [  KT_TOD_SLEW_W-1:0] lo_slew_q;
  kt_tod_step_t                       lo_step_q;
  logic                               lo_load_q;
  kt_tod_time_t                       lo_load_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_period_q <= '0;
      lo_adj_q    <= '0;
      lo_slew_q   <= '0;
      lo_step_q   <= '0;
      lo_load_q   <= 1'b0;
    end else begin
      lo_period_q <= period_i;
      lo_adj_q    <= adj_i;
      lo_slew_q   <= slew_i;
      lo_step_q   <= step_i;
      lo_load_q   <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lo_load_time_q <= load_time_i;
  end

  // Time of day, fraction bits 31:0
  logic [           LO_W-1:0] tod_lo_q;
  logic [     LO_CARRY_W-1:0] tod_lo_carry_q;
  logic [LO_W+LO_CARRY_W-1:0] tod_lo_sum;

  assign tod_lo_sum = (LO_W + LO_CARRY_W)'(tod_lo_q)
                    + (LO_W + LO_CARRY_W)'(lo_period_q[LO_W-1:0])
                    + (LO_W + LO_CARRY_W)'(lo_adj_q[LO_W-1:0])
                    + (LO_W + LO_CARRY_W)'(lo_slew_q[LO_W-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tod_lo_q       <= '0;
      tod_lo_carry_q <= '0;
    end else if (lo_load_q) begin
      tod_lo_q       <= '0;
      tod_lo_carry_q <= '0;
    end else begin
      tod_lo_q       <= tod_lo_sum[LO_W-1:0];
      tod_lo_carry_q <= tod_lo_sum[LO_W+:LO_CARRY_W];
    end
  end

  // Time bus, bits 31:0
  logic [SEG_W-1:0] time_lo_q;
  logic             time_lo_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_lo_q       <= '0;
      time_lo_carry_q <= 1'b0;
    end else begin
      {time_lo_carry_q, time_lo_q} <= (SEG_W + 1)'(time_lo_q) + (SEG_W + 1)'(lo_period_q[SEG_W-1:0]);
    end
  end

  // Increments of the upper segments. The step offset is split into its
  // fraction bits and a nanosecond part taken into [0, 10^9) with one second
  // borrowed, so the nanosecond sum stays within one wrap back and two ahead.
  localparam int unsigned TOP_W = KT_TOD_ADJ_W - KT_TOD_FRAC_W;

  logic signed [STEP_NS_W-1:0] lo_step_ns;
  logic                        lo_step_back;
  ns_sum_t                     lo_step_ns_wrapped;
  logic        [MID_SUM_W-1:0] lo_mid_inc;
  logic signed [    TOP_W-1:0] lo_adj_top;
  logic signed [    TOP_W-1:0] lo_slew_top;
  ns_sum_t                     lo_hi_inc;

  assign lo_step_ns   = lo_step_q.offset[KT_TOD_ERR_W-1:KT_TOD_OFRAC_W];
  assign lo_step_back = lo_step_q.valid && lo_step_ns[STEP_NS_W-1];

  always_comb begin
    if (!lo_step_q.valid) begin
      lo_step_ns_wrapped = '0;
    end else if (lo_step_back) begin
      lo_step_ns_wrapped = ns_sum_t'(lo_step_ns) + NS_PER_SEC;
    end else begin
      lo_step_ns_wrapped = ns_sum_t'(lo_step_ns);
    end
  end

  assign lo_mid_inc = MID_SUM_W'(lo_period_q[LO_W+:MID_W])
                    + MID_SUM_W'(lo_adj_q[LO_W+:MID_W])
                    + MID_SUM_W'(lo_slew_q[LO_W+:MID_W])
                    + MID_SUM_W'(lo_step_q.valid ? lo_step_q.offset[MID_W-1:0] : '0);

  assign lo_adj_top = lo_adj_q[KT_TOD_ADJ_W-1:KT_TOD_FRAC_W];
  assign lo_slew_top = lo_slew_q[KT_TOD_SLEW_W-1:KT_TOD_FRAC_W];

  assign lo_hi_inc = ns_sum_t'(lo_period_q[KT_TOD_FRAC_W+:PERIOD_HI_W])
                   + ns_sum_t'(lo_adj_top) + ns_sum_t'(lo_slew_top);

  // ==========================================================================
  // Mid stage, cycle m + 2
  // ==========================================================================
  logic         [ MID_SUM_W-1:0] mid_inc_q;
  ns_sum_t                       mid_hi_inc_q;
  ns_sum_t                       mid_step_ns_q;
  logic                          mid_step_back_q;
  logic         [     SEG_W-1:0] mid_time_inc_q;
  logic         [TIME_TOP_W-1:0] mid_time_top_q;
  logic                          mid_load_q;
  kt_tod_time_t                  mid_load_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_inc_q       <= '0;
      mid_hi_inc_q    <= '0;
      mid_step_ns_q   <= '0;
      mid_step_back_q <= 1'b0;
      mid_time_inc_q  <= '0;
      mid_time_top_q  <= '0;
      mid_load_q      <= 1'b0;
    end else begin
      mid_inc_q       <= lo_mid_inc;
      mid_hi_inc_q    <= lo_hi_inc;
      mid_step_ns_q   <= lo_step_ns_wrapped;
      mid_step_back_q <= lo_step_back;
      mid_time_inc_q  <= lo_period_q[SEG_W+:SEG_W];
      mid_time_top_q  <= lo_period_q[2*SEG_W+:TIME_TOP_W];
      mid_load_q      <= lo_load_q;
    end
  end

  always_ff @(posedge clk_i) begin
    mid_load_time_q <= lo_load_time_q;
  end

  // Time of day, fraction bits 47:32
  logic [      MID_W-1:0] tod_mid_q;
  logic [MID_CARRY_W-1:0] tod_mid_carry_q;
  logic [  MID_SUM_W-1:0] tod_mid_sum;

  assign tod_mid_sum = MID_SUM_W'(tod_mid_q) + mid_inc_q + MID_SUM_W'(tod_lo_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tod_mid_q       <= '0;
      tod_mid_carry_q <= '0;
    end else if (mid_load_q) begin
      tod_mid_q       <= mid_load_time_q.frac;
      tod_mid_carry_q <= '0;
    end else begin
      tod_mid_q       <= tod_mid_sum[MID_W-1:0];
      tod_mid_carry_q <= tod_mid_sum[MID_W+:MID_CARRY_W];
    end
  end

  // Time bus, bits 63:32
  logic [SEG_W-1:0] time_mid_q;
  logic             time_mid_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_mid_q       <= '0;
      time_mid_carry_q <= 1'b0;
    end else begin
      {time_mid_carry_q, time_mid_q} <= (SEG_W + 1)'(time_mid_q) + (SEG_W + 1)'(mid_time_inc_q)
                                      + (SEG_W + 1)'(time_lo_carry_q);
    end
  end

  // Nanosecond increment less each number of wraps. The reset value is that
  // of a zero increment, so the first cycle out of reset does not wrap.
  ns_sum_t hi_inc[NUM_WRAPS];

  function automatic ns_sum_t wrap_offset(input int j);
    return -(ns_sum_t'(j - 1) * NS_PER_SEC);
  endfunction

  for (genvar j = 0; j < NUM_WRAPS; j++) begin : g_wrap_inc
    assign hi_inc[j] = mid_hi_inc_q + mid_step_ns_q + wrap_offset(j);
  end

  // ==========================================================================
  // Hi stage, cycle m + 3
  // ==========================================================================
  ns_sum_t                    hi_inc_q       [NUM_WRAPS];
  logic                       hi_step_back_q;
  logic    [  TIME_TOP_W-1:0] hi_time_top_q;
  logic                       hi_load_q;
  logic    [ KT_TOD_NS_W-1:0] hi_load_ns_q;
  logic    [KT_TOD_SEC_W-1:0] hi_load_sec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < NUM_WRAPS; j++) begin
        hi_inc_q[j] <= wrap_offset(j);
      end
      hi_step_back_q <= 1'b0;
      hi_time_top_q  <= '0;
      hi_load_q      <= 1'b0;
    end else begin
      for (int j = 0; j < NUM_WRAPS; j++) begin
        hi_inc_q[j] <= hi_inc[j];
      end
      hi_step_back_q <= mid_step_back_q;
      hi_time_top_q  <= mid_time_top_q;
      hi_load_q      <= mid_load_q;
    end
  end

  always_ff @(posedge clk_i) begin
    hi_load_ns_q  <= mid_load_time_q.ns;
    hi_load_sec_q <= mid_load_time_q.sec;
  end

  // Nanoseconds by carry select. Candidates fall with the number of wraps,
  // and the right one is the last that is not negative. Candidate 0 is
  // taken without a test, because the sum never falls a second below zero.
  ns_sum_t                    ns_candidate[NUM_WRAPS];
  logic    [   NUM_WRAPS-1:0] ns_fits;
  logic    [ KT_TOD_NS_W-1:0] ns_next;
  logic    [KT_TOD_SEC_W-1:0] sec_option  [NUM_WRAPS];
  logic    [KT_TOD_SEC_W-1:0] sec_next;
  logic    [ KT_TOD_NS_W-1:0] tod_ns_q;
  logic    [KT_TOD_SEC_W-1:0] tod_sec_q;

  for (genvar j = 0; j < NUM_WRAPS; j++) begin : g_wrap
    assign ns_candidate[j] = ns_sum_t'(tod_ns_q) + hi_inc_q[j] + ns_sum_t'(tod_mid_carry_q);
    assign ns_fits[j] = !ns_candidate[j][NS_SUM_W-1];
    assign sec_option[j] = tod_sec_q + KT_TOD_SEC_W'(j) - KT_TOD_SEC_W'(1 + hi_step_back_q);
  end

  always_comb begin
    ns_next  = ns_candidate[0][KT_TOD_NS_W-1:0];
    sec_next = sec_option[0];
    for (int j = 1; j < NUM_WRAPS; j++) begin
      if (ns_fits[j]) begin
        ns_next  = ns_candidate[j][KT_TOD_NS_W-1:0];
        sec_next = sec_option[j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tod_ns_q  <= '0;
      tod_sec_q <= '0;
    end else if (hi_load_q) begin
      tod_ns_q  <= hi_load_ns_q;
      tod_sec_q <= hi_load_sec_q;
    end else begin
      tod_ns_q  <= ns_next;
      tod_sec_q <= sec_next;
    end
  end

  // Time bus, bits 95:64
  logic [SEG_W-1:0] time_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_hi_q <= '0;
    end else begin
      time_hi_q <= time_hi_q + SEG_W'(hi_time_top_q) + SEG_W'(time_mid_carry_q);
    end
  end

  // ==========================================================================
  // Realignment
  // ==========================================================================
  logic [MID_W-1:0] tod_frac_q;
  logic [SEG_W-1:0] time_mid_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tod_frac_q     <= '0;
      time_mid_out_q <= '0;
    end else begin
      tod_frac_q     <= tod_mid_q;
      time_mid_out_q <= time_mid_q;
    end
  end

  assign tod_o  = '{sec: tod_sec_q, ns: tod_ns_q, frac: tod_frac_q};
  assign time_o = {time_hi_q, time_mid_out_q};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off
  `KT_ASSERT(NsBelowSecond, tod_ns_q < KT_TOD_NS_PER_SEC)
  `KT_ASSERT(NsSumAboveMinusSecond, !ns_fits[1] |-> ns_fits[0])
  `KT_ASSERT(NsCandidateInRange, ns_next < KT_TOD_NS_PER_SEC)
  `KT_ASSERT(LoadNsInRange, load_i |-> (load_time_i.ns < KT_TOD_NS_PER_SEC))
  `KT_ASSERT(StepBelowSecond,
             step_i.valid |-> ((step_i.offset <= $signed(KT_TOD_ERR_MAX))
                               && (step_i.offset >= -$signed(KT_TOD_ERR_MAX))))
  `KT_ASSERT(StepAndLoadApart, !(step_i.valid && load_i))
  `KT_ASSERT_KNOWN(TodKnown, tod_o)
  `KT_ASSERT_KNOWN(TimeKnown, time_o)
  // verilog_format: on

endmodule
