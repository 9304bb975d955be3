// ============================================================================
// kt_tod_accum_props.sv : segmented accumulator proof harness
// ============================================================================
module kt_tod_accum_props
  import kt_tod_pkg::*;
(
  input logic                               clk_i,
  input logic                               rst_ni,
  input logic         [KT_TOD_PERIOD_W-1:0] period_i,
  input logic signed  [   KT_TOD_ADJ_W-1:0] adj_i,
  input logic signed  [  KT_TOD_SLEW_W-1:0] slew_i,
  input kt_tod_step_t                       step_i,
  input logic                               load_i,
  input kt_tod_time_t                       load_time_i
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned X_W   = KT_TOD_NS_W + KT_TOD_FRAC_W;   // nanoseconds and fraction
  localparam int unsigned SUM_W = X_W + 2;                       // signed, any sum of a cycle
  localparam int unsigned LAG   = KT_TOD_OUT_LATENCY - 1;        // accumulator outputs behind

  localparam logic signed [SUM_W-1:0] NS_PER_SEC = SUM_W'(KT_TOD_NS_PER_SEC);
  localparam logic signed [SUM_W-1:0] SECOND     = NS_PER_SEC <<< KT_TOD_FRAC_W;
  // verilog_format: on

  typedef logic signed [SUM_W-1:0] sum_t;

  // Time of day of the reference, nanoseconds and fraction as one number
  typedef struct packed {
    logic [KT_TOD_SEC_W-1:0] sec;
    logic [X_W-1:0]          x;
  } ref_time_t;

  // ==========================================================================
  // Accumulators
  // ==========================================================================
  kt_tod_time_t                     tod;
  logic         [KT_TOD_TIME_W-1:0] time_bus;

  kt_tod_accum u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .period_i   (period_i),
    .adj_i      (adj_i),
    .slew_i     (slew_i),
    .step_i     (step_i),
    .load_i     (load_i),
    .load_time_i(load_time_i),
    .tod_o      (tod),
    .time_o     (time_bus)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The first cycle is in reset. The initial value exists for the solver
  // only, and later resets may come at any time. Period, adjustment and slew
  // are free over their whole ranges, so increments below zero are proved
  // too. A step and a load never meet, as the counter defers the servo step.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // verilog_format: off
  ResetFirst:   assume property (@(posedge clk_i) !first_q || !rst_ni);
  StepInRange:  assume property (@(posedge clk_i)
    !step_i.valid || ((step_i.offset <= $signed(KT_TOD_ERR_MAX))
                      && (step_i.offset >= -$signed(KT_TOD_ERR_MAX))));
  LoadNsInRange: assume property (@(posedge clk_i) !load_i || (load_time_i.ns < KT_TOD_NS_PER_SEC));
  StepOrLoad:   assume property (@(posedge clk_i) !(step_i.valid && load_i));
  // verilog_format: on

  // ==========================================================================
  // Reference
  // ==========================================================================
  // One wide sum a cycle, step included, and one wrap of whole seconds. For a
  // time of day in range this equals the two corrections of the step rule,
  // a carry or borrow for the advance and one for the step. The sum lies
  // above -2 s and below 3 s.
  sum_t increment;

  assign increment = sum_t'(period_i) + sum_t'(adj_i) + sum_t'(slew_i)
                   + (step_i.valid ? (sum_t'(step_i.offset) <<< KT_TOD_LOW_W) : '0);

  ref_time_t                     tod_q;
  logic      [KT_TOD_TACC_W-1:0] bus_q;
  ref_time_t                     tod_history_q[1:LAG];
  logic      [KT_TOD_TACC_W-1:0] bus_history_q[1:LAG];
  sum_t                          total;
  sum_t                          total_ns;
  logic      [KT_TOD_FRAC_W-1:0] total_frac;
  sum_t                          wraps;
  ref_time_t                     tod_d;

  assign total = sum_t'(tod_q.x) + increment;
  assign total_ns = total >>> KT_TOD_FRAC_W;
  assign total_frac = total[KT_TOD_FRAC_W-1:0];

  always_comb begin
    if (total_ns < -NS_PER_SEC) begin
      wraps = -2;
    end else if (total_ns < 0) begin
      wraps = -1;
    end else if (total_ns < NS_PER_SEC) begin
      wraps = 0;
    end else if (total_ns < 2 * NS_PER_SEC) begin
      wraps = 1;
    end else begin
      wraps = 2;
    end

    tod_d.sec = tod_q.sec + KT_TOD_SEC_W'(wraps);
    tod_d.x   = {KT_TOD_NS_W'(total_ns - wraps * NS_PER_SEC), total_frac};

    if (load_i) begin
      tod_d.sec = load_time_i.sec;
      tod_d.x   = {load_time_i.ns, load_time_i.frac, KT_TOD_LOW_W'(0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tod_q <= '0;
      bus_q <= '0;
      for (int k = 1; k <= LAG; k++) begin
        tod_history_q[k] <= '0;
        bus_history_q[k] <= '0;
      end
    end else begin
      tod_q            <= tod_d;
      bus_q            <= bus_q + KT_TOD_TACC_W'(period_i);
      tod_history_q[1] <= tod_q;
      bus_history_q[1] <= bus_q;
      for (int k = 2; k <= LAG; k++) begin
        tod_history_q[k] <= tod_history_q[k-1];
        bus_history_q[k] <= bus_history_q[k-1];
      end
    end
  end

  // Port view of the reference three cycles back
  kt_tod_time_t tod_expected;

  assign tod_expected = '{
      sec: tod_history_q[LAG].sec,
      ns: tod_history_q[LAG].x[X_W-1:KT_TOD_FRAC_W],
      frac: tod_history_q[LAG].x[KT_TOD_FRAC_W-1:KT_TOD_LOW_W]
    };

  // ==========================================================================
  // Properties
  // ==========================================================================
  // verilog_format: off
  TodEqualsSum: assert property (@(posedge clk_i) disable iff (!rst_ni)
    tod == tod_expected);

  TimeEqualsSum: assert property (@(posedge clk_i) disable iff (!rst_ni)
    time_bus == bus_history_q[LAG][KT_TOD_TACC_W-1:KT_TOD_LOW_W]);
  // verilog_format: on

  // ==========================================================================
  // Harness lemmas
  // ==========================================================================
  // Induction starts from any state. The lemmas pin the segments that the
  // outputs do not show to the slices of the reference at their own lag, keep
  // the reference in range, and state for each stage that the parts of an
  // increment still in flight add up to the plain increment of its cycle.
  // The stage registers then follow from the inputs within the depth of the
  // proof.
  localparam int unsigned STAGES = 3;

  sum_t increment_q[1:STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 1; k <= STAGES; k++) begin
        increment_q[k] <= '0;
      end
    end else begin
      increment_q[1] <= increment;
      for (int k = 2; k <= STAGES; k++) begin
        increment_q[k] <= increment_q[k-1];
      end
    end
  end

  // Mid stage: the increment of two cycles back, less what the low segment
  // has already taken
  sum_t mid_parts;

  assign mid_parts = sum_t'({u_dut.tod_lo_carry_q, u_dut.tod_lo_q})
                   - sum_t'(tod_history_q[2].x[KT_TOD_LOW_W-1:0])
                   + (sum_t'(u_dut.mid_inc_q) <<< KT_TOD_LOW_W)
                   + ((sum_t'(u_dut.mid_hi_inc_q) + sum_t'(u_dut.mid_step_ns_q)) <<< KT_TOD_FRAC_W)
                   - (u_dut.mid_step_back_q ? SECOND : '0);

  // Hi stage: the increment of three cycles back, less what both fraction
  // segments have already taken
  sum_t hi_parts;

  assign hi_parts = (sum_t'(u_dut.tod_mid_carry_q) <<< KT_TOD_FRAC_W)
                  + ((sum_t'(u_dut.tod_mid_q) - sum_t'(tod_history_q[3].x[KT_TOD_FRAC_W-1:KT_TOD_LOW_W]))
                     <<< KT_TOD_LOW_W)
                  + sum_t'(tod_history_q[2].x[KT_TOD_LOW_W-1:0])
                  - sum_t'(tod_history_q[3].x[KT_TOD_LOW_W-1:0])
                  + (sum_t'(u_dut.hi_inc_q[1]) <<< KT_TOD_FRAC_W)
                  - (u_dut.hi_step_back_q ? SECOND : '0);

  // Hi stage: its nanosecond sum before the wrap is that of the plain sum,
  // plus the second that a negative step borrowed
  sum_t hi_sum;
  sum_t hi_sum_expected;

  assign hi_sum = sum_t'(tod_history_q[3].x[X_W-1:KT_TOD_FRAC_W]) + sum_t'(u_dut.hi_inc_q[1])
                + sum_t'(u_dut.tod_mid_carry_q) - (u_dut.hi_step_back_q ? NS_PER_SEC : '0);
  assign hi_sum_expected = (sum_t'(tod_history_q[3].x) + increment_q[3]) >>> KT_TOD_FRAC_W;

  // Time bus: the value of one cycle back from the parts in flight
  logic [KT_TOD_TACC_W-1:0] time_parts;

  assign time_parts = (KT_TOD_TACC_W'(u_dut.time_hi_q) << 64)
                    + (KT_TOD_TACC_W'(u_dut.hi_time_top_q) << 64)
                    + (KT_TOD_TACC_W'(u_dut.time_mid_carry_q) << 64)
                    + (KT_TOD_TACC_W'(u_dut.mid_time_top_q) << 64)
                    + (KT_TOD_TACC_W'(u_dut.time_mid_q) << 32)
                    + (KT_TOD_TACC_W'(u_dut.mid_time_inc_q) << 32)
                    + (KT_TOD_TACC_W'(u_dut.time_lo_carry_q) << 32)
                    + KT_TOD_TACC_W'(u_dut.time_lo_q);

  // verilog_format: off
  ReferenceInRange: assert property (@(posedge clk_i) disable iff (!rst_ni)
    tod_q.x < X_W'(SECOND));

  TodLowSegment: assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_dut.tod_lo_q == tod_history_q[1].x[KT_TOD_LOW_W-1:0]);

  TodMidSegment: assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_dut.tod_mid_q == tod_history_q[2].x[KT_TOD_FRAC_W-1:KT_TOD_LOW_W]);

  MidStageSum: assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_dut.mid_load_q || (mid_parts == increment_q[2]));

  HiStageSum: assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_dut.hi_load_q || (hi_parts == increment_q[3]));

  HiStageNs: assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_dut.hi_load_q || (hi_sum == hi_sum_expected));

  HiWrapSpread: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_dut.hi_inc_q[0] == u_dut.hi_inc_q[1] + 32'(KT_TOD_NS_PER_SEC))
    && (u_dut.hi_inc_q[2] == u_dut.hi_inc_q[1] - 32'(KT_TOD_NS_PER_SEC))
    && (u_dut.hi_inc_q[3] == u_dut.hi_inc_q[2] - 32'(KT_TOD_NS_PER_SEC)));

  TimeLowSegment: assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_dut.time_lo_q == bus_history_q[1][31:0]);

  TimeMidSegment: assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_dut.time_mid_q == bus_history_q[2][63:32]);

  TimeInFlight: assert property (@(posedge clk_i) disable iff (!rst_ni)
    time_parts == bus_history_q[1]);
  // verilog_format: on

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // The seconds carry, wrap and borrow in the reference, the outputs show a
  // wrap of the seconds, and the time bus carries into its top segment.
  logic                               step_q;
  logic                               load_q;
  kt_tod_time_t                       tod_out_q;
  logic         [KT_TOD_PERIOD_W-1:0] period_q;
  logic                               plain_cycle;
  logic         [   KT_TOD_SEC_W-1:0] sec_before;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q    <= 1'b0;
      load_q    <= 1'b0;
      period_q  <= '0;
      tod_out_q <= '0;
    end else begin
      step_q    <= step_i.valid;
      load_q    <= load_i;
      period_q  <= period_i;
      tod_out_q <= tod;
    end
  end

  assign plain_cycle = !step_q && !load_q;
  assign sec_before  = tod_history_q[1].sec;

  // verilog_format: off
  CoverSecondCarry: cover property (@(posedge clk_i) disable iff (!rst_ni)
    plain_cycle && (tod_q.sec == sec_before + 1'b1) && (sec_before != '0));

  CoverSecondsWrap: cover property (@(posedge clk_i) disable iff (!rst_ni)
    plain_cycle && (tod_q.sec == '0) && (sec_before == '1));

  CoverBorrow: cover property (@(posedge clk_i) disable iff (!rst_ni)
    plain_cycle && (tod_q.sec == sec_before - 1'b1));

  CoverStepBack: cover property (@(posedge clk_i) disable iff (!rst_ni)
    step_q && (tod_q.sec == sec_before - 1'b1));

  CoverStepAhead: cover property (@(posedge clk_i) disable iff (!rst_ni)
    step_q && (tod_q.sec == sec_before + 1'b1) && (tod_q.x < X_W'(SECOND >>> 1)));

  CoverTimeTopCarry: cover property (@(posedge clk_i) disable iff (!rst_ni)
    bus_q[95:64] != bus_history_q[1][95:64] + 32'(period_q[67:64]));

  CoverOutputsWrap: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (tod_out_q.sec == '1) && (tod.sec == '0));
  // verilog_format: on

endmodule
