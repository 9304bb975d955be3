// ============================================================================
// kt_tod_servo.sv : phase and frequency servo of the time of day
// ============================================================================
module kt_tod_servo
  import kt_tod_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  kt_tod_cfg_t                         cfg_i,
  input  logic           [KT_TOD_LIMIT_W-1:0] freq_limit_i,
  input  kt_tod_sample_t                      pps_sample_i,
  input  logic                                pps_missing_i,
  input  kt_tod_sample_t                      sw_sample_i,
  input  kt_tod_event_t                       event_i,
  input  logic                                clear_i,
  output logic signed    [  KT_TOD_ADJ_W-1:0] adj_o,
  output kt_tod_step_t                        step_o,
  output logic                                busy_o,
  output kt_tod_state_e                       state_o,
  output logic signed    [  KT_TOD_ERR_W-1:0] sample_o,
  output logic signed    [  KT_TOD_ADJ_W-1:0] integ_o,
  output logic           [  KT_TOD_CNT_W-1:0] steps_o,
  output logic           [  KT_TOD_CNT_W-1:0] clamps_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned COUNT_W    = $clog2(KT_TOD_SERVO_BUSY + 1);
  localparam int unsigned MAG_W      = KT_TOD_STEP_TH_W;
  localparam int unsigned LIMB_W     = KT_TOD_MANT_W;
  localparam int unsigned PP_W       = 2 * LIMB_W;
  localparam int unsigned PROD_W     = KT_TOD_ADJ_W;
  localparam int unsigned WIDE_W     = PROD_W + 32;
  localparam int unsigned SUM_W      = KT_TOD_ADJ_W + 2;

  // Busy-time schedule: the cycle s + N in which each step runs
  localparam logic [COUNT_W-1:0] STAGE_CLAMP       = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] STAGE_NEGATE      = COUNT_W'(2);
  localparam logic [COUNT_W-1:0] STAGE_DECIDE      = COUNT_W'(3);
  localparam logic [COUNT_W-1:0] STAGE_STATE       = COUNT_W'(4);
  localparam logic [COUNT_W-1:0] STAGE_INTEG_SUM   = COUNT_W'(7);
  localparam logic [COUNT_W-1:0] STAGE_INTEG_CLAMP = COUNT_W'(8);
  localparam logic [COUNT_W-1:0] STAGE_ADJ_SUM     = COUNT_W'(9);
  localparam logic [COUNT_W-1:0] STAGE_ADJ_CLAMP   = COUNT_W'(10);
  localparam logic [COUNT_W-1:0] STAGE_COMMIT      = COUNT_W'(KT_TOD_SERVO_BUSY);

  localparam logic signed [KT_TOD_ERR_W-1:0] ERR_MAX = KT_TOD_ERR_MAX;
  localparam logic signed [KT_TOD_ERR_W-1:0] ERR_MIN = -KT_TOD_ERR_MAX;
  localparam logic signed [PROD_W-1:0]       SAT_MAX = {1'b0, {(PROD_W - 1) {1'b1}}};
  localparam logic signed [PROD_W-1:0]       SAT_MIN = -SAT_MAX;

  localparam logic [KT_TOD_LOCK_CNT_W-1:0] LOCK_MAX  = '1;
  localparam logic [KT_TOD_CNT_W-1:0]      COUNT_MAX = '1;
  // verilog_format: on

  if (KT_TOD_ERR_W != 3 * LIMB_W) begin : g_limb_check
    $error("kt_tod_servo: the sample is not three mantissa-wide limbs");
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic kt_tod_servo_mode_e mode_class(input kt_tod_servo_mode_e mode);
    case (mode)
      KT_TOD_SERVO_PPS:      return KT_TOD_SERVO_PPS;
      KT_TOD_SERVO_SOFTWARE: return KT_TOD_SERVO_SOFTWARE;
      default:               return KT_TOD_SERVO_OFF;
    endcase
  endfunction

  // Clamp to [-limit, limit], with a flag when the value was outside
  function automatic logic [KT_TOD_ADJ_W:0] clamp_limit(input logic signed [SUM_W-1:0] value,
                                                        input logic [KT_TOD_LIMIT_W-1:0] limit);
    logic signed [SUM_W-1:0] high;
    logic signed [SUM_W-1:0] low;
    high = SUM_W'(limit);
    low  = -high;
    if (value > high) begin
      return {1'b1, high[KT_TOD_ADJ_W-1:0]};
    end else if (value < low) begin
      return {1'b1, low[KT_TOD_ADJ_W-1:0]};
    end
    return {1'b0, value[KT_TOD_ADJ_W-1:0]};
  endfunction

  // ==========================================================================
  // Sample intake
  // ==========================================================================
  // The operands and the state before the sample are loaded in every idle
  // cycle and held through the busy time, so the late sample valid only
  // starts the count and never enables this wide load.
  kt_tod_servo_mode_e                         mode_in;
  logic                                       take;
  logic                                       sample_arrives;
  logic               [          COUNT_W-1:0] count_q;
  logic                                       idle;
  logic                                       commit;

  logic signed        [     KT_TOD_ERR_W-1:0] err_raw_q;
  kt_tod_gain_t                               ki_q;
  kt_tod_gain_t                               kp_q;
  kt_tod_step_mode_e                          step_mode_q;
  logic               [ KT_TOD_STEP_TH_W-1:0] step_threshold_q;
  logic               [  KT_TOD_THRESH_W-1:0] lock_threshold_q;
  logic               [  KT_TOD_THRESH_W-1:0] unlock_threshold_q;
  logic               [KT_TOD_LOCK_CNT_W-1:0] lock_target_q;
  logic               [   KT_TOD_LIMIT_W-1:0] limit_q;
  kt_tod_state_e                              state_before_q;
  logic               [KT_TOD_LOCK_CNT_W-1:0] lock_before_q;
  logic signed        [     KT_TOD_ADJ_W-1:0] integ_before_q;
  logic signed        [     KT_TOD_ADJ_W-1:0] adj_before_q;
  kt_tod_servo_mode_e                         mode_before_q;

  kt_tod_state_e                              state_q;
  logic               [KT_TOD_LOCK_CNT_W-1:0] lock_q;
  logic signed        [     KT_TOD_ADJ_W-1:0] integ_q;
  logic signed        [     KT_TOD_ADJ_W-1:0] adj_q;
  kt_tod_servo_mode_e                         mode_q;

  assign mode_in = mode_class(cfg_i.servo_mode);
  assign idle = (count_q == '0);
  assign commit = (count_q == STAGE_COMMIT);
  assign sample_arrives = ((mode_in == KT_TOD_SERVO_PPS) && pps_sample_i.valid)
                    || ((mode_in == KT_TOD_SERVO_SOFTWARE) && sw_sample_i.valid);
  assign take = idle && sample_arrives;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (take || !idle) begin
      count_q <= commit ? '0 : count_q + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (idle) begin
      err_raw_q          <= (mode_in == KT_TOD_SERVO_PPS) ? pps_sample_i.err : sw_sample_i.err;
      ki_q               <= cfg_i.ki;
      kp_q               <= cfg_i.kp;
      step_mode_q        <= cfg_i.step_mode;
      step_threshold_q   <= cfg_i.step_threshold;
      lock_threshold_q   <= cfg_i.lock_threshold;
      unlock_threshold_q <= cfg_i.unlock_threshold;
      lock_target_q      <= (cfg_i.lock_count == '0) ? KT_TOD_LOCK_CNT_W'(1) : cfg_i.lock_count;
      limit_q            <= freq_limit_i;
      state_before_q     <= state_q;
      lock_before_q      <= lock_q;
      integ_before_q     <= integ_q;
      adj_before_q       <= adj_q;
      mode_before_q      <= mode_q;
    end
  end

  // ==========================================================================
  // Sample clamp, negation and magnitude
  // ==========================================================================
  logic signed [KT_TOD_ERR_W-1:0] err_q;
  logic signed [KT_TOD_ERR_W-1:0] neg_q;
  logic        [       MAG_W-1:0] mag_q;

  always_ff @(posedge clk_i) begin
    if (count_q == STAGE_CLAMP) begin
      if (err_raw_q > ERR_MAX) begin
        err_q <= ERR_MAX;
      end else if (err_raw_q < ERR_MIN) begin
        err_q <= ERR_MIN;
      end else begin
        err_q <= err_raw_q;
      end
    end
    if (count_q == STAGE_NEGATE) begin
      neg_q <= -err_q;
      mag_q <= err_q[KT_TOD_ERR_W-1] ? MAG_W'(-err_q) : MAG_W'(err_q);
    end
  end

  // ==========================================================================
  // Step decision, lock count and state
  // ==========================================================================
  logic                                  step_allowed;
  logic                                  step_d;
  logic                                  stepped_q;
  logic                                  below_lock_q;
  logic                                  above_unlock_q;
  logic                                  step_valid_q;
  logic          [KT_TOD_LOCK_CNT_W-1:0] lock_counted;
  kt_tod_state_e                         new_state_q;
  logic          [KT_TOD_LOCK_CNT_W-1:0] new_lock_q;

  always_comb begin
    case (step_mode_q)
      KT_TOD_STEP_ALWAYS:   step_allowed = 1'b1;
      KT_TOD_STEP_UNLOCKED: step_allowed = (state_before_q != KT_TOD_STATE_LOCKED);
      default:              step_allowed = 1'b0;
    endcase
  end

  assign step_d = step_allowed && (mag_q > step_threshold_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= (count_q == STAGE_DECIDE) && step_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_q == STAGE_DECIDE) begin
      stepped_q      <= step_d;
      below_lock_q   <= (mag_q < MAG_W'(lock_threshold_q));
      above_unlock_q <= (mag_q > MAG_W'(unlock_threshold_q));
    end
  end

  assign lock_counted = !below_lock_q ? '0
                      : (lock_before_q == LOCK_MAX) ? LOCK_MAX
                      : lock_before_q + KT_TOD_LOCK_CNT_W'(1);

  always_ff @(posedge clk_i) begin
    if (count_q == STAGE_STATE) begin
      if (stepped_q) begin
        new_state_q <= KT_TOD_STATE_ACQUIRING;
        new_lock_q  <= '0;
      end else begin
        new_lock_q <= lock_counted;
        if (state_before_q == KT_TOD_STATE_LOCKED) begin
          new_state_q <= above_unlock_q ? KT_TOD_STATE_TRACKING : KT_TOD_STATE_LOCKED;
        end else begin
          new_state_q <= (lock_counted >= lock_target_q) ? KT_TOD_STATE_LOCKED
                                                         : KT_TOD_STATE_TRACKING;
        end
      end
    end
  end

  assign step_o = '{valid: step_valid_q, offset: neg_q};

  // ==========================================================================
  // Gain terms
  // ==========================================================================
  // One multiplier serves both gains: the integral term enters in the decide
  // cycle and the proportional term one cycle behind it. The product is
  // formed from three 16-bit limbs of x, then scaled by the signed shift.
  kt_tod_gain_t                      gain;
  logic         [          PP_W-1:0] pp_low_q;
  logic         [          PP_W-1:0] pp_mid_q;
  logic signed  [          PP_W-1:0] pp_high_q;
  logic signed  [KT_TOD_SHIFT_W-1:0] pp_shift_q;
  logic signed  [        PROD_W-1:0] prod_q;
  logic signed  [KT_TOD_SHIFT_W-1:0] prod_shift_q;
  logic signed  [        WIDE_W-1:0] wide;
  logic                              wide_over;
  logic         [               5:0] right;
  logic signed  [        PROD_W-1:0] shifted_q;
  logic                              round_q;
  logic                              sat_high_q;
  logic                              sat_low_q;
  logic signed  [        PROD_W-1:0] scale_q;
  logic signed  [        PROD_W-1:0] scale_p_q;

  assign gain = (count_q == STAGE_DECIDE) ? ki_q : kp_q;

  always_ff @(posedge clk_i) begin
    pp_low_q   <= PP_W'(neg_q[LIMB_W-1:0]) * PP_W'(gain.mantissa);
    pp_mid_q   <= PP_W'(neg_q[2*LIMB_W-1:LIMB_W]) * PP_W'(gain.mantissa);
    pp_high_q  <= PP_W'($signed(neg_q[3*LIMB_W-1:2*LIMB_W])) * $signed(PP_W'(gain.mantissa));
    pp_shift_q <= gain.shift;
  end

  // Products
  always_ff @(posedge clk_i) begin
    prod_q <= $signed({pp_high_q, pp_low_q}) + $signed({{LIMB_W{1'b0}}, pp_mid_q, {LIMB_W{1'b0}}});
    prod_shift_q <= pp_shift_q;
  end

  // Shift. A right shift by k rounds half up by adding bit k - 1 of the
  // product, which equals adding 2^(k-1) before the shift.
  assign wide      = WIDE_W'(prod_q) <<< prod_shift_q[KT_TOD_SHIFT_W-2:0];
  assign wide_over = (wide[WIDE_W-1:PROD_W-1] != {(WIDE_W - PROD_W + 1) {wide[WIDE_W-1]}});
  assign right     = 6'(-prod_shift_q);

  always_ff @(posedge clk_i) begin
    if (prod_shift_q[KT_TOD_SHIFT_W-1]) begin
      shifted_q  <= prod_q >>> right;
      round_q    <= prod_q[right-6'd1];
      sat_high_q <= 1'b0;
      sat_low_q  <= 1'b0;
    end else begin
      shifted_q  <= wide[PROD_W-1:0];
      round_q    <= 1'b0;
      sat_high_q <= wide_over && !wide[WIDE_W-1];
      sat_low_q  <= wide[WIDE_W-1] && (wide_over || (wide[PROD_W-2:0] == '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (sat_high_q) begin
      scale_q <= SAT_MAX;
    end else if (sat_low_q) begin
      scale_q <= SAT_MIN;
    end else begin
      scale_q <= shifted_q + PROD_W'(round_q);
    end
    if (count_q == STAGE_INTEG_CLAMP) begin
      scale_p_q <= scale_q;
    end
  end

  // ==========================================================================
  // Integrator and adjustment
  // ==========================================================================
  logic signed [       SUM_W-1:0] integ_sum_q;
  logic signed [       SUM_W-1:0] adj_sum_q;
  logic        [  KT_TOD_ADJ_W:0] integ_clamped;
  logic        [  KT_TOD_ADJ_W:0] adj_clamped;
  logic signed [KT_TOD_ADJ_W-1:0] new_integ_q;
  logic signed [KT_TOD_ADJ_W-1:0] new_adj_q;
  logic                           integ_hit_q;
  logic                           adj_hit_q;

  assign integ_clamped = clamp_limit(integ_sum_q, limit_q);
  assign adj_clamped   = clamp_limit(adj_sum_q, limit_q);

  always_ff @(posedge clk_i) begin
    if (count_q == STAGE_INTEG_SUM) begin
      integ_sum_q <= SUM_W'(integ_before_q) + SUM_W'(scale_q);
    end
    if (count_q == STAGE_INTEG_CLAMP) begin
      new_integ_q <= integ_clamped[KT_TOD_ADJ_W-1:0];
      integ_hit_q <= integ_clamped[KT_TOD_ADJ_W];
    end
    if (count_q == STAGE_ADJ_SUM) begin
      adj_sum_q <= SUM_W'(new_integ_q) + SUM_W'(scale_p_q);
    end
    if (count_q == STAGE_ADJ_CLAMP) begin
      new_adj_q <= adj_clamped[KT_TOD_ADJ_W-1:0];
      adj_hit_q <= adj_clamped[KT_TOD_ADJ_W];
    end
  end

  // ==========================================================================
  // Events collected in the busy time
  // ==========================================================================
  // Step or load events and missing pulses from the sample cycle to the last
  // busy cycle act at its end, after the sample's own change.
  logic event_now;
  logic missing_now;
  logic event_seen_q;
  logic missing_seen_q;

  assign event_now = event_i.step || event_i.load;
  assign missing_now = pps_missing_i && (mode_in == KT_TOD_SERVO_PPS)
                    && (state_q != KT_TOD_STATE_OFF);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_seen_q   <= 1'b0;
      missing_seen_q <= 1'b0;
    end else if (idle) begin
      event_seen_q   <= event_now;
      missing_seen_q <= missing_now;
    end else begin
      event_seen_q   <= event_seen_q || event_now;
      missing_seen_q <= missing_seen_q || missing_now;
    end
  end

  // ==========================================================================
  // State in use
  // ==========================================================================
  // Outside the busy time a step or load event, a missing pulse and a mode
  // change act in that order. A sample holds them back with the rest of its
  // cycle, and at the end of the busy time they act on the sample's change.
  // Only the limit clamp acts in every cycle.
  logic                                       apply;
  logic                                       sample_base;
  kt_tod_servo_mode_e                         mode_from;
  logic                                       turn_off;
  logic                                       turn_on;
  logic                                       switch_mode;
  logic                                       apply_event;
  logic                                       apply_missing;
  logic signed        [     KT_TOD_ADJ_W-1:0] base_integ;
  logic signed        [     KT_TOD_ADJ_W-1:0] base_adj;
  logic               [       KT_TOD_ADJ_W:0] integ_held;
  logic               [       KT_TOD_ADJ_W:0] adj_held;
  logic               [       KT_TOD_ADJ_W:0] manual;
  kt_tod_state_e                              state_d;
  logic               [KT_TOD_LOCK_CNT_W-1:0] lock_d;
  logic signed        [     KT_TOD_ADJ_W-1:0] integ_d;
  logic signed        [     KT_TOD_ADJ_W-1:0] adj_d;

  assign apply = (idle && !take) || commit;
  assign mode_from = commit ? mode_before_q : mode_q;
  assign turn_off = apply && (mode_in == KT_TOD_SERVO_OFF);
  assign turn_on = apply && (mode_from == KT_TOD_SERVO_OFF) && (mode_in != KT_TOD_SERVO_OFF);
  assign switch_mode   = apply && (mode_from != KT_TOD_SERVO_OFF)
                      && (mode_in != KT_TOD_SERVO_OFF) && (mode_from != mode_in);
  assign apply_event = apply && (event_now || (commit && event_seen_q));
  assign apply_missing = apply && (missing_now || (commit && missing_seen_q));

  assign sample_base = commit && !stepped_q;
  assign base_integ = !commit ? integ_q : sample_base ? new_integ_q : integ_before_q;
  assign base_adj = !commit ? adj_q : sample_base ? new_adj_q : adj_before_q;

  assign integ_held = clamp_limit(SUM_W'(base_integ), freq_limit_i);
  assign adj_held = clamp_limit(SUM_W'(base_adj), freq_limit_i);
  assign manual = clamp_limit(SUM_W'($signed(cfg_i.freq_adj)), freq_limit_i);

  always_comb begin
    state_d = commit ? new_state_q : state_q;
    lock_d  = commit ? new_lock_q : lock_q;
    if (apply_event) begin
      lock_d = '0;
      if (state_d == KT_TOD_STATE_LOCKED) begin
        state_d = KT_TOD_STATE_TRACKING;
      end
    end
    if (apply_missing) begin
      state_d = KT_TOD_STATE_HOLDOVER;
      lock_d  = '0;
    end
    if (turn_off) begin
      state_d = KT_TOD_STATE_OFF;
      lock_d  = '0;
    end else if (turn_on || switch_mode) begin
      state_d = KT_TOD_STATE_ACQUIRING;
      lock_d  = '0;
    end
  end

  always_comb begin
    if (turn_off) begin
      integ_d = '0;
      adj_d   = manual[KT_TOD_ADJ_W-1:0];
    end else if (turn_on) begin
      integ_d = manual[KT_TOD_ADJ_W-1:0];
      adj_d   = manual[KT_TOD_ADJ_W-1:0];
    end else begin
      integ_d = integ_held[KT_TOD_ADJ_W-1:0];
      adj_d   = apply_missing ? integ_held[KT_TOD_ADJ_W-1:0] : adj_held[KT_TOD_ADJ_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= KT_TOD_STATE_OFF;
      lock_q  <= '0;
      integ_q <= '0;
      adj_q   <= '0;
      mode_q  <= KT_TOD_SERVO_OFF;
    end else begin
      state_q <= state_d;
      lock_q  <= lock_d;
      integ_q <= integ_d;
      adj_q   <= adj_d;
      if (apply) begin
        mode_q <= mode_in;
      end
    end
  end

  // ==========================================================================
  // Last sample and counters
  // ==========================================================================
  logic signed [KT_TOD_ERR_W-1:0] sample_q;
  logic        [KT_TOD_CNT_W-1:0] steps_q;
  logic        [KT_TOD_CNT_W-1:0] clamps_q;
  logic                           count_step;
  logic                           count_clamp;

  assign count_step  = commit && stepped_q;
  assign count_clamp = commit && !stepped_q && (integ_hit_q || adj_hit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      steps_q  <= '0;
      clamps_q <= '0;
    end else begin
      if (commit) begin
        sample_q <= err_q;
      end
      if (clear_i) begin
        steps_q  <= '0;
        clamps_q <= '0;
      end else begin
        if (count_step && (steps_q != COUNT_MAX)) begin
          steps_q <= steps_q + KT_TOD_CNT_W'(1);
        end
        if (count_clamp && (clamps_q != COUNT_MAX)) begin
          clamps_q <= clamps_q + KT_TOD_CNT_W'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign adj_o    = adj_q;
  assign busy_o   = !idle;
  assign state_o  = state_q;
  assign sample_o = sample_q;
  assign integ_o  = integ_q;
  assign steps_o  = steps_q;
  assign clamps_o = clamps_q;

  // The limit comes in use as freq_limit_i, and the clamps of the state in use
  // are not counted
  logic unused_inputs;
  assign unused_inputs = ^{event_i.offset, cfg_i.period, cfg_i.freq_limit, cfg_i.pps_out_enable,
                           cfg_i.pps_filter, cfg_i.pps_comp, cfg_i.pps_window, cfg_i.pps_holdoff,
                           cfg_i.pps_timeout, cfg_i.pps_out_lead, cfg_i.pps_out_width,
                           integ_held[KT_TOD_ADJ_W], adj_held[KT_TOD_ADJ_W], manual[KT_TOD_ADJ_W]};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off
  `KT_ASSERT(BusyAfterTake, take |=> busy_o)
  `KT_ASSERT(BusyLength, (busy_o && !$past(busy_o)) |-> $past(take))
  `KT_ASSERT(BusyEnds, commit |=> !busy_o)
  `KT_ASSERT(StepInBusyTime, step_o.valid |-> (count_q == STAGE_DECIDE + COUNT_W'(1)))
  `KT_ASSERT(StepIsLegal, step_o.valid |-> ((step_o.offset <= ERR_MAX) && (step_o.offset >= ERR_MIN)))
  `KT_ASSERT(AdjWithinLimit, ($signed({1'b0, $past(freq_limit_i)}) >= adj_q) && (-$signed({1'b0, $past(freq_limit_i)}) <= adj_q))
  `KT_ASSERT(IntegWithinLimit, ($signed({1'b0, $past(freq_limit_i)}) >= integ_q) && (-$signed({1'b0, $past(freq_limit_i)}) <= integ_q))
  `KT_ASSERT(OffWithMode, (state_q == KT_TOD_STATE_OFF) == (mode_q == KT_TOD_SERVO_OFF))
  `KT_ASSERT(IntegZeroWhenOff, (state_q == KT_TOD_STATE_OFF) |-> (integ_q == '0))
  `KT_ASSERT(StateHeldInBusyTime, !$past(apply) |-> ($stable(state_q) && $stable(lock_q) && $stable(mode_q)))
  `KT_ASSERT(CounterStep, !$past(clear_i) |-> ((steps_q - $past(steps_q)) <= KT_TOD_CNT_W'(1)))
  `KT_ASSERT(ClearedToZero, $past(clear_i) |-> ((steps_q == '0) && (clamps_q == '0)))
  `KT_ASSERT_KNOWN(AdjKnown, adj_o)
  `KT_ASSERT_KNOWN(StepKnown, step_o.valid)
  `KT_ASSERT_KNOWN(StateKnown, {busy_o, state_o, integ_o, sample_o, steps_o, clamps_o})
  `KT_ASSERT_ALWAYS(QuietInReset, !rst_ni |-> (!step_o.valid && !busy_o && (adj_o == '0)))

  `KT_COVER(SampleWhileBusy, busy_o && sample_arrives)
  `KT_COVER(EventInBusyTime, busy_o && event_now)
  `KT_COVER(MissingInBusyTime, busy_o && missing_now)
  `KT_COVER(ModeChangeAtCommit, commit && (mode_in != mode_before_q))
  `KT_COVER(ClampCounted, count_clamp)
  // verilog_format: on

endmodule
