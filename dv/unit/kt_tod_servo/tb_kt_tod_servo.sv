// ============================================================================
// tb_kt_tod_servo.sv : servo unit test against a cycle reference
// ============================================================================
module tb_kt_tod_servo;
  import kt_tod_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam string       TB_NAME         = "tb_kt_tod_servo";
  localparam int unsigned PHASE_CYCLES    = 40_000;
  localparam int unsigned BUSY_CYCLES     = KT_TOD_SERVO_BUSY;
  localparam int unsigned STEP_CYCLE      = 4;
  localparam int unsigned LOCK_MAX        = 255;
  // verilog_format: on

  typedef logic signed [127:0] wide_t;

  localparam wide_t ERR_LIMIT = wide_t'(KT_TOD_ERR_MAX);
  localparam wide_t SAT_LIMIT = (wide_t'(1) <<< 63) - 1;
  localparam wide_t LIMIT_MAX = (wide_t'(1) <<< 63) - 1;

  // Stimulus profile of one phase
  typedef struct {
    string       name;
    int unsigned sample_per_mille;   // a sample offered in a cycle
    int unsigned event_per_mille;    // step or load events
    int unsigned missing_per_mille;  // missing pulses
    int unsigned mode_per_mille;     // changes of the servo mode
    int unsigned limit_per_mille;    // changes of the limit
    int unsigned config_per_mille;   // changes of gains, thresholds and the rest
    int unsigned clear_per_mille;    // counter clears
    int unsigned reset_per_mille;    // time-domain resets
    bit          lock_friendly;      // small errors and wide lock thresholds
    bit          extremes;           // saturating gains and limits
  } profile_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                                clk_i;
  logic                                rst_ni;
  kt_tod_cfg_t                         cfg;
  logic           [KT_TOD_LIMIT_W-1:0] limit;
  kt_tod_sample_t                      pps_sample;
  logic                                pps_missing;
  kt_tod_sample_t                      sw_sample;
  kt_tod_event_t                       tod_event;
  logic                                clear;
  logic signed    [  KT_TOD_ADJ_W-1:0] adj;
  kt_tod_step_t                        step;
  logic                                busy;
  kt_tod_state_e                       state;
  logic signed    [  KT_TOD_ERR_W-1:0] last_sample;
  logic signed    [  KT_TOD_ADJ_W-1:0] integ;
  logic           [  KT_TOD_CNT_W-1:0] steps;
  logic           [  KT_TOD_CNT_W-1:0] clamps;

  kt_tod_servo u_servo (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg),
    .freq_limit_i (limit),
    .pps_sample_i (pps_sample),
    .pps_missing_i(pps_missing),
    .sw_sample_i  (sw_sample),
    .event_i      (tod_event),
    .clear_i      (clear),
    .adj_o        (adj),
    .step_o       (step),
    .busy_o       (busy),
    .state_o      (state),
    .sample_o     (last_sample),
    .integ_o      (integ),
    .steps_o      (steps),
    .clamps_o     (clamps)
  );

  `include "tb_unit.svh"
  `include "tb_random.svh"

  // ==========================================================================
  // Reference of section 27
  // ==========================================================================
  // The reference keeps the servo's state as the specification states it.
  // A sample's cycle and the busy cycles after it are written to a log, and
  // at the end of the busy time the sample's change is formed and the log is
  // played over it.
  typedef struct {
    bit step_or_load;
    bit missing;  // already qualified by 1PPS mode and a state that is not off
  } log_entry_t;

  kt_tod_state_e      ref_state;
  int unsigned        ref_lock;
  wide_t              ref_integ;
  wide_t              ref_adj;
  kt_tod_servo_mode_e ref_mode;
  int unsigned        ref_busy;
  bit                 ref_step_valid;
  wide_t              ref_step_offset;
  wide_t              ref_sample;
  longint unsigned    ref_steps;
  longint unsigned    ref_clamps;

  // The sample in the busy time and what it saw in its cycle
  wide_t              ctx_err;
  bit                 ctx_stepped;
  kt_tod_cfg_t        ctx_cfg;
  wide_t              ctx_limit;
  kt_tod_state_e      ctx_state;
  int unsigned        ctx_lock;
  wide_t              ctx_integ;
  wide_t              ctx_adj;
  kt_tod_servo_mode_e ctx_mode;
  log_entry_t         busy_log            [$];

  // Coverage of the reference's own cases
  int unsigned        stat_samples;
  int unsigned        stat_ignored;
  int unsigned        stat_steps;
  int unsigned        stat_clamped;
  int unsigned        stat_saturated;
  int unsigned        stat_rounded_half;
  int unsigned        stat_locks;
  int unsigned        stat_unlocks;
  int unsigned        stat_lock_max;
  int unsigned        stat_holdovers;
  int unsigned        stat_holdover_exits;
  int unsigned        stat_busy_events;
  int unsigned        stat_busy_missing;
  int unsigned        stat_busy_mode;
  int unsigned        stat_busy_limit;
  int unsigned        stat_err_clamped;
  int unsigned        stat_resets;
  int unsigned        stat_shift_min;
  int unsigned        stat_shift_max;
  int unsigned        stat_mantissa_max;
  int unsigned        stat_err_max;
  int unsigned        stat_limit_zero;

  function automatic kt_tod_servo_mode_e servo_mode(input logic [1:0] code);
    if (code == 2'd1) begin
      return KT_TOD_SERVO_PPS;
    end
    if (code == 2'd2) begin
      return KT_TOD_SERVO_SOFTWARE;
    end
    return KT_TOD_SERVO_OFF;
  endfunction

  function automatic wide_t clamp(input wide_t value, input wide_t bound);
    if (value > bound) begin
      return bound;
    end
    if (value < -bound) begin
      return -bound;
    end
    return value;
  endfunction

  // scale(K, x) as written: p = x * M, then sat64(p * 2^s) or
  // floor((p + 2^(-s-1)) / 2^(-s))
  function automatic wide_t scale(input kt_tod_gain_t gain, input wide_t x);
    wide_t p;
    wide_t v;
    int    s;
    p = x * wide_t'(gain.mantissa);
    s = int'(gain.shift);
    if (s >= 0) begin
      v = p * (wide_t'(1) <<< s);
      if (v > SAT_LIMIT) begin
        v = SAT_LIMIT;
        stat_saturated++;
      end else if (v < -SAT_LIMIT) begin
        v = -SAT_LIMIT;
        stat_saturated++;
      end
    end else begin
      if ((p & ((wide_t'(1) <<< -s) - 1)) == (wide_t'(1) <<< (-s - 1))) begin
        stat_rounded_half++;
      end
      v = (p + (wide_t'(1) <<< (-s - 1))) >>> -s;
    end
    return v;
  endfunction

  function automatic wide_t magnitude(input wide_t value);
    return (value < 0) ? -value : value;
  endfunction

  task automatic reference_reset();
    ref_state       = KT_TOD_STATE_OFF;
    ref_lock        = 0;
    ref_integ       = 0;
    ref_adj         = 0;
    ref_mode        = KT_TOD_SERVO_OFF;
    ref_busy        = 0;
    ref_step_valid  = 1'b0;
    ref_step_offset = 0;
    ref_sample      = 0;
    ref_steps       = 0;
    ref_clamps      = 0;
    busy_log.delete();
  endtask

  // Step or load event: lock count 0, locked becomes tracking
  task automatic act_event(inout kt_tod_state_e st, inout int unsigned lock);
    lock = 0;
    if (st == KT_TOD_STATE_LOCKED) begin
      st = KT_TOD_STATE_TRACKING;
    end
  endtask

  // Missing pulse: holdover, adjustment set to the integrator
  task automatic act_missing(inout kt_tod_state_e st, inout int unsigned lock, input wide_t ig,
                             inout wide_t aj);
    st   = KT_TOD_STATE_HOLDOVER;
    lock = 0;
    aj   = ig;
  endtask

  // Mode change from one mode to another, with the manual adjustment
  task automatic act_mode(input kt_tod_servo_mode_e from, input kt_tod_servo_mode_e to,
                          input wide_t manual, inout kt_tod_state_e st, inout int unsigned lock,
                          inout wide_t ig, inout wide_t aj);
    if (to == KT_TOD_SERVO_OFF) begin
      st   = KT_TOD_STATE_OFF;
      lock = 0;
      ig   = 0;
      aj   = manual;
    end else if (from == KT_TOD_SERVO_OFF) begin
      st   = KT_TOD_STATE_ACQUIRING;
      lock = 0;
      ig   = manual;
      aj   = manual;
    end else if (from != to) begin
      st   = KT_TOD_STATE_ACQUIRING;
      lock = 0;
    end
  endtask

  // The sample's own change, from the state and configuration of its cycle
  task automatic sample_change(output kt_tod_state_e st, output int unsigned lock, output wide_t ig,
                               output wide_t aj);
    wide_t       x;
    wide_t       mag;
    wide_t       integ_sum;
    wide_t       adj_sum;
    int unsigned target;
    mag = magnitude(ctx_err);
    if (ctx_stepped) begin
      st   = KT_TOD_STATE_ACQUIRING;
      lock = 0;
      ig   = ctx_integ;
      aj   = ctx_adj;
      ref_steps++;
      stat_steps++;
      return;
    end
    x         = -ctx_err;
    integ_sum = ctx_integ + scale(ctx_cfg.ki, x);
    ig        = clamp(integ_sum, ctx_limit);
    adj_sum   = ig + scale(ctx_cfg.kp, x);
    aj        = clamp(adj_sum, ctx_limit);
    if ((ig != integ_sum) || (aj != adj_sum)) begin
      ref_clamps++;
      stat_clamped++;
    end
    if (mag < wide_t'(ctx_cfg.lock_threshold)) begin
      lock = (ctx_lock < LOCK_MAX) ? ctx_lock + 1 : LOCK_MAX;
      if (ctx_lock == LOCK_MAX) begin
        stat_lock_max++;
      end
    end else begin
      lock = 0;
    end
    target = (ctx_cfg.lock_count == 0) ? 1 : int'(ctx_cfg.lock_count);
    if (ctx_state == KT_TOD_STATE_LOCKED) begin
      st = (mag > wide_t'(ctx_cfg.unlock_threshold)) ? KT_TOD_STATE_TRACKING : KT_TOD_STATE_LOCKED;
      if (st == KT_TOD_STATE_TRACKING) begin
        stat_unlocks++;
      end
    end else begin
      st = (lock >= target) ? KT_TOD_STATE_LOCKED : KT_TOD_STATE_TRACKING;
      if (st == KT_TOD_STATE_LOCKED) begin
        stat_locks++;
      end
      if (ctx_state == KT_TOD_STATE_HOLDOVER) begin
        stat_holdover_exits++;
      end
    end
  endtask

  // One cycle of the servo with the inputs of that cycle
  task automatic reference_cycle(
      input kt_tod_cfg_t c, input logic [KT_TOD_LIMIT_W-1:0] lim_bits, input kt_tod_sample_t pps,
      input logic missing, input kt_tod_sample_t sw, input kt_tod_event_t ev, input logic clr);
    kt_tod_servo_mode_e mode;
    wide_t              lim;
    wide_t              manual;
    bit                 step_or_load;
    bit                 missing_ok;
    bit                 offered;
    log_entry_t         entry;
    kt_tod_state_e      st;
    int unsigned        lock;
    wide_t              ig;
    wide_t              aj;
    bit                 step_mode_allows;

    mode = servo_mode(c.servo_mode);
    lim = wide_t'(lim_bits);
    manual = clamp(wide_t'($signed(c.freq_adj)), lim);
    step_or_load = ev.step || ev.load;
    missing_ok = missing && (mode == KT_TOD_SERVO_PPS) && (ref_state != KT_TOD_STATE_OFF);
    offered      = ((mode == KT_TOD_SERVO_PPS) && pps.valid)
                || ((mode == KT_TOD_SERVO_SOFTWARE) && sw.valid);
    entry = '{step_or_load: step_or_load, missing: missing_ok};

    ref_step_valid = 1'b0;

    if (ref_busy == 0 && offered) begin
      // A sample: everything else of this cycle waits for the end of the busy time
      ctx_err = (mode == KT_TOD_SERVO_PPS) ? wide_t'(pps.err) : wide_t'(sw.err);
      if (magnitude(ctx_err) > ERR_LIMIT) begin
        stat_err_clamped++;
      end
      ctx_err = clamp(ctx_err, ERR_LIMIT);
      if (magnitude(ctx_err) == ERR_LIMIT) begin
        stat_err_max++;
      end
      if (lim == 0) begin
        stat_limit_zero++;
      end
      if ((c.ki.shift == -6'sd32) || (c.kp.shift == -6'sd32)) begin
        stat_shift_min++;
      end
      if ((c.ki.shift == 6'sd31) || (c.kp.shift == 6'sd31)) begin
        stat_shift_max++;
      end
      if ((c.ki.mantissa == 16'hFFFF) || (c.kp.mantissa == 16'hFFFF)) begin
        stat_mantissa_max++;
      end
      ctx_cfg   = c;
      ctx_limit = lim;
      ctx_state = ref_state;
      ctx_lock  = ref_lock;
      ctx_integ = ref_integ;
      ctx_adj   = ref_adj;
      ctx_mode  = ref_mode;
      case (c.step_mode)
        KT_TOD_STEP_ALWAYS:   step_mode_allows = 1'b1;
        KT_TOD_STEP_UNLOCKED: step_mode_allows = (ref_state != KT_TOD_STATE_LOCKED);
        default:              step_mode_allows = 1'b0;
      endcase
      ctx_stepped = step_mode_allows && (magnitude(ctx_err) > wide_t'(c.step_threshold));
      busy_log.delete();
      busy_log.push_back(entry);
      ref_integ = clamp(ref_integ, lim);
      ref_adj   = clamp(ref_adj, lim);
      ref_busy  = 1;
      stat_samples++;
    end else if (ref_busy == 0) begin
      // Outside the busy time: event, missing pulse, mode change, limit clamp
      if (step_or_load) begin
        act_event(ref_state, ref_lock);
      end
      if (missing_ok) begin
        act_missing(ref_state, ref_lock, ref_integ, ref_adj);
        stat_holdovers++;
      end
      act_mode(ref_mode, mode, manual, ref_state, ref_lock, ref_integ, ref_adj);
      ref_integ = clamp(ref_integ, lim);
      ref_adj   = clamp(ref_adj, lim);
      ref_mode  = mode;
    end else begin
      // Busy: log the cycle, and at the end play the log over the sample
      if (offered) begin
        stat_ignored++;
      end
      if (step_or_load) begin
        stat_busy_events++;
      end
      if (missing_ok) begin
        stat_busy_missing++;
      end
      if (mode != ctx_mode) begin
        stat_busy_mode++;
      end
      if (lim != ctx_limit) begin
        stat_busy_limit++;
      end
      busy_log.push_back(entry);
      if (ref_busy == STEP_CYCLE - 1) begin
        ref_step_valid  = ctx_stepped;
        ref_step_offset = -ctx_err;
      end
      if (ref_busy == BUSY_CYCLES) begin
        sample_change(st, lock, ig, aj);
        foreach (busy_log[i]) begin
          if (busy_log[i].step_or_load) begin
            act_event(st, lock);
          end
          if (busy_log[i].missing) begin
            act_missing(st, lock, ig, aj);
            stat_holdovers++;
          end
        end
        act_mode(ctx_mode, mode, manual, st, lock, ig, aj);
        ref_state  = st;
        ref_lock   = lock;
        ref_integ  = clamp(ig, lim);
        ref_adj    = clamp(aj, lim);
        ref_mode   = mode;
        ref_sample = ctx_err;
        ref_busy   = 0;
      end else begin
        ref_integ = clamp(ref_integ, lim);
        ref_adj   = clamp(ref_adj, lim);
        ref_busy++;
      end
    end

    // Counters saturate, and a clear wins over a count in its cycle
    if (ref_steps > 64'hFFFF_FFFF) begin
      ref_steps = 64'hFFFF_FFFF;
    end
    if (ref_clamps > 64'hFFFF_FFFF) begin
      ref_clamps = 64'hFFFF_FFFF;
    end
    if (clr) begin
      ref_steps  = 0;
      ref_clamps = 0;
    end
  endtask

  // ==========================================================================
  // Output check
  // ==========================================================================
  function automatic void check_outputs();
    bit ok_adj;
    bit ok_integ;
    bit ok_state;
    bit ok_busy;
    bit ok_step;
    bit ok_sample;
    bit ok_counters;
    ok_adj = (wide_t'(adj) == ref_adj);
    ok_integ = (wide_t'(integ) == ref_integ);
    ok_state = (state == ref_state);
    ok_busy = (busy == (ref_busy != 0));
    ok_step = (step.valid == ref_step_valid) &&
        (!ref_step_valid || (wide_t'($signed(step.offset)) == ref_step_offset));
    ok_sample = (wide_t'(last_sample) == ref_sample);
    ok_counters = (64'(steps) == ref_steps) && (64'(clamps) == ref_clamps);
    check(ok_adj, "adjustment in use");
    check(ok_integ, "integrator");
    check(ok_state, "servo state");
    check(ok_busy, "busy time");
    check(ok_step, "step request");
    check(ok_sample, "last sample");
    check(ok_counters, "step and clamp counters");
    if (!(ok_adj && ok_integ && ok_state && ok_busy && ok_step && ok_sample && ok_counters)
        && (failed <= FAIL_LINES)) begin
      $display(
          "  seen adj %0d integ %0d state %0d busy %0b step %0b/%0d sample %0d steps %0d clamps %0d",
          adj, integ, state, busy, step.valid, step.offset, last_sample, steps, clamps);
      $display(
          "  want adj %0d integ %0d state %0d busy %0b step %0b/%0d sample %0d steps %0d clamps %0d",
          ref_adj, ref_integ, ref_state, ref_busy != 0, ref_step_valid, ref_step_offset,
          ref_sample, ref_steps, ref_clamps);
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  profile_t profile;

  // Draw of a case statement, kept outside the case expression
  int unsigned choice;

  function automatic kt_tod_gain_t random_gain();
    kt_tod_gain_t gain;
    choice = random_below(6);
    case (choice)
      0:       gain.mantissa = 16'hFFFF;
      1:       gain.mantissa = 16'd0;
      2:       gain.mantissa = 16'd1;
      default: gain.mantissa = 16'(random_bits(16));
    endcase
    choice = random_below(8);
    case (choice)
      0:       gain.shift = -6'sd32;
      1:       gain.shift = 6'sd31;
      2:       gain.shift = -6'sd1;
      3:       gain.shift = 6'sd0;
      4:       gain.shift = -6'(random_below(33));
      default: gain.shift = 6'(random_bits(6));
    endcase
    if (profile.extremes && chance_per_mille(500)) begin
      gain.mantissa = 16'hFFFF;
      gain.shift    = chance_per_mille(500) ? 6'sd31 : 6'(random_below(32));
    end
    return gain;
  endfunction

  function automatic logic [KT_TOD_LIMIT_W-1:0] random_limit();
    choice = random_below(7);
    case (choice)
      0:       return '0;
      1:       return '1;
      2:       return KT_TOD_LIMIT_W'(random_below(1000));
      3:       return KT_TOD_LIMIT_W'(random_bits(40));
      4:       return KT_TOD_LIMIT_W'(random_bits(52));
      default: return KT_TOD_LIMIT_W'(random_bits(63));
    endcase
  endfunction

  function automatic logic [KT_TOD_THRESH_W-1:0] random_threshold();
    choice = random_below(6);
    case (choice)
      0:       return '0;
      1:       return '1;
      2:       return KT_TOD_THRESH_W'(random_bits(16));
      3:       return KT_TOD_THRESH_W'(random_bits(32));
      default: return KT_TOD_THRESH_W'(random_bits(KT_TOD_THRESH_W));
    endcase
  endfunction

  function automatic logic signed [KT_TOD_ADJ_W-1:0] random_manual();
    choice = random_below(6);
    case (choice)
      0:       return {1'b1, 63'd0};
      1:       return {1'b0, {63{1'b1}}};
      2:       return '0;
      3:       return KT_TOD_ADJ_W'($signed(wide_t'(limit)));
      4:       return -KT_TOD_ADJ_W'($signed(wide_t'(limit) + 1));
      default: return KT_TOD_ADJ_W'(random_bits(64));
    endcase
  endfunction

  // Phase errors around the interesting values of the configuration
  function automatic logic signed [KT_TOD_ERR_W-1:0] random_err();
    logic signed [KT_TOD_ERR_W-1:0] err;
    logic signed [KT_TOD_ERR_W-1:0] base;
    if (profile.lock_friendly && chance_per_mille(998)) begin
      err = KT_TOD_ERR_W'($signed(random_bits(12))) - 48'sd2048;
      return err;
    end
    choice = random_below(8);
    case (choice)
      0: begin
        choice = random_below(7);
        case (choice)
          0:       err = KT_TOD_ERR_MAX;
          1:       err = -KT_TOD_ERR_MAX;
          2:       err = KT_TOD_ERR_MAX + 1;
          3:       err = -KT_TOD_ERR_MAX - 1;
          4:       err = {1'b1, 47'd0};
          5:       err = {1'b0, {47{1'b1}}};
          default: err = '0;
        endcase
      end
      1, 2: begin
        choice = random_below(3);
        case (choice)
          0:       base = KT_TOD_ERR_W'(cfg.step_threshold);
          1:       base = KT_TOD_ERR_W'(cfg.lock_threshold);
          default: base = KT_TOD_ERR_W'(cfg.unlock_threshold);
        endcase
        err = base + KT_TOD_ERR_W'(random_below(3)) - 48'sd1;
        if (chance_per_mille(500)) begin
          err = -err;
        end
      end
      3, 4:    err = KT_TOD_ERR_W'($signed(random_bits(20))) - 48'sd524288;
      5:       err = KT_TOD_ERR_W'($signed(random_bits(36))) - (48'sd1 <<< 35);
      default: err = KT_TOD_ERR_W'(random_bits(48));
    endcase
    return err;
  endfunction

  task automatic draw_config(input bit all_fields);
    if (all_fields || chance_per_mille(300)) begin
      cfg.kp = random_gain();
    end
    if (all_fields || chance_per_mille(300)) begin
      cfg.ki = random_gain();
    end
    if (all_fields || chance_per_mille(300)) begin
      cfg.step_mode = kt_tod_step_mode_e'(random_below(4));
    end
    if (all_fields || chance_per_mille(300)) begin
      choice = random_below(4);
      case (choice)
        0:       cfg.step_threshold = '0;
        1:       cfg.step_threshold = KT_TOD_STEP_TH_W'(random_bits(20));
        2:       cfg.step_threshold = KT_TOD_STEP_TH_W'(KT_TOD_ERR_MAX);
        default: cfg.step_threshold = KT_TOD_STEP_TH_W'(random_bits(47));
      endcase
    end
    if (all_fields || chance_per_mille(300)) begin
      cfg.lock_threshold   = random_threshold();
      cfg.unlock_threshold = random_threshold();
    end
    if (all_fields || chance_per_mille(300)) begin
      choice = random_below(5);
      case (choice)
        0:       cfg.lock_count = '0;
        1:       cfg.lock_count = 8'd1;
        2:       cfg.lock_count = 8'd255;
        default: cfg.lock_count = 8'(random_below(5));
      endcase
    end
    if (all_fields || chance_per_mille(300)) begin
      cfg.freq_adj = random_manual();
    end
    if (profile.lock_friendly) begin
      cfg.step_threshold   = KT_TOD_STEP_TH_W'(KT_TOD_ERR_MAX);
      cfg.lock_threshold   = KT_TOD_THRESH_W'(3000);
      cfg.unlock_threshold = KT_TOD_THRESH_W'(2000 + random_below(200));
      if (chance_per_mille(900)) begin
        cfg.lock_count = 8'd255;
      end
    end
  endtask

  // Inputs of one cycle, driven after the falling edge
  task automatic drive_cycle();
    if (chance_per_mille(profile.mode_per_mille)) begin
      cfg.servo_mode = kt_tod_servo_mode_e'(random_below(4));
    end
    if (chance_per_mille(profile.limit_per_mille)) begin
      limit = random_limit();
    end
    if (chance_per_mille(profile.config_per_mille)) begin
      draw_config(1'b0);
    end
    cfg.freq_limit   = limit;
    pps_sample.valid = chance_per_mille(profile.sample_per_mille);
    pps_sample.err   = random_err();
    sw_sample.valid  = chance_per_mille(profile.sample_per_mille);
    sw_sample.err    = random_err();
    pps_missing      = chance_per_mille(profile.missing_per_mille);
    tod_event.step   = chance_per_mille(profile.event_per_mille);
    tod_event.load   = chance_per_mille(profile.event_per_mille / 2);
    tod_event.offset = KT_TOD_ERR_W'(random_bits(48));
    clear            = chance_per_mille(profile.clear_per_mille);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  function automatic profile_t make_profile(
      input string name, input int unsigned sample, input int unsigned event_rate,
      input int unsigned missing, input int unsigned mode, input int unsigned lim,
      input int unsigned cfg_rate, input int unsigned clr, input int unsigned rst,
      input bit lock_friendly, input bit extremes);
    profile_t p;
    p.name              = name;
    p.sample_per_mille  = sample;
    p.event_per_mille   = event_rate;
    p.missing_per_mille = missing;
    p.mode_per_mille    = mode;
    p.limit_per_mille   = lim;
    p.config_per_mille  = cfg_rate;
    p.clear_per_mille   = clr;
    p.reset_per_mille   = rst;
    p.lock_friendly     = lock_friendly;
    p.extremes          = extremes;
    return p;
  endfunction

  // A phase starts from a fresh draw of every field
  task automatic setup_phase();
    draw_config(1'b1);
    limit = random_limit();
    if (profile.lock_friendly) begin
      limit          = '1;
      cfg.servo_mode = KT_TOD_SERVO_SOFTWARE;
    end else begin
      cfg.servo_mode = kt_tod_servo_mode_e'(1 + random_below(2));
    end
    if (profile.name == "holdover") begin
      cfg.servo_mode = KT_TOD_SERVO_PPS;
    end
  endtask

  task automatic run_cycles(input int unsigned cycles);
    for (int unsigned n = 0; n < cycles; n++) begin
      @(negedge clk_i);
      if (rst_ni) begin
        check_outputs();
      end
      if (chance_per_mille(profile.reset_per_mille)) begin
        rst_ni = 1'b0;
        stat_resets++;
        reference_reset();
        repeat (1 + random_below(3)) @(negedge clk_i);
        rst_ni = 1'b1;
        check_outputs();
      end
      if (n == 0) begin
        setup_phase();
      end
      drive_cycle();
      reference_cycle(cfg, limit, pps_sample, pps_missing, sw_sample, tod_event, clear);
    end
  endtask

  // One sample with a chosen gain, error and limit, then the busy time. Both
  // gains get the same term so that the integrator and the adjustment both
  // show it.
  task automatic directed_sample(input kt_tod_gain_t gain,
                                 input logic signed [KT_TOD_ERR_W-1:0] err,
                                 input logic [KT_TOD_LIMIT_W-1:0] lim, input bit may_step);
    for (int unsigned n = 0; n < BUSY_CYCLES + 4; n++) begin
      @(negedge clk_i);
      check_outputs();
      drive_cycle();
      if (n == 0) begin
        cfg.servo_mode     = KT_TOD_SERVO_SOFTWARE;
        cfg.step_mode      = KT_TOD_STEP_ALWAYS;
        cfg.step_threshold = may_step ? '0 : '1;
        cfg.ki             = gain;
        cfg.kp             = gain;
        limit              = lim;
        cfg.freq_limit     = lim;
      end
      if (n == 2) begin
        sw_sample = '{valid: 1'b1, err: err};
      end
      reference_cycle(cfg, limit, pps_sample, pps_missing, sw_sample, tod_event, clear);
    end
  endtask

  task automatic run_corners();
    localparam logic signed [KT_TOD_ERR_W-1:0] E = KT_TOD_ERR_MAX;
    localparam logic [KT_TOD_LIMIT_W-1:0] L_MAX = '1;
    kt_tod_gain_t gain;
    profile = make_profile("corners", 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);

    // p x 2^s exactly +2^63 and -2^63, then far beyond. The first fills the
    // integrator, so the second shows the one unit between -2^63 and its
    // saturated value.
    gain = '{mantissa: 16'h8000, shift: 6'sd31};
    directed_sample(gain, -48'sd131072, L_MAX, 1'b0);
    directed_sample(gain, 48'sd131072, L_MAX, 1'b0);
    directed_sample(gain, 48'sd131071, L_MAX, 1'b0);
    gain = '{mantissa: 16'hFFFF, shift: 6'sd31};
    directed_sample(gain, E, L_MAX, 1'b0);
    directed_sample(gain, -E, L_MAX, 1'b0);
    gain = '{mantissa: 16'hFFFF, shift: 6'sd0};
    directed_sample(gain, E, L_MAX, 1'b0);
    directed_sample(gain, -E, L_MAX, 1'b0);

    // Right shifts with exact halves, both signs
    gain = '{mantissa: 16'hFFFF, shift: -6'sd32};
    directed_sample(gain, E, L_MAX, 1'b0);
    directed_sample(gain, -E, L_MAX, 1'b0);
    gain = '{mantissa: 16'd1, shift: -6'sd1};
    directed_sample(gain, 48'sd1, L_MAX, 1'b0);
    directed_sample(gain, -48'sd1, L_MAX, 1'b0);
    directed_sample(gain, 48'sd3, L_MAX, 1'b0);
    directed_sample(gain, -48'sd3, L_MAX, 1'b0);
    gain = '{mantissa: 16'd1, shift: -6'sd32};
    directed_sample(gain, 48'sd2147483648, L_MAX, 1'b0);
    directed_sample(gain, -48'sd2147483648, L_MAX, 1'b0);
    directed_sample(gain, -48'sd6442450944, L_MAX, 1'b0);

    // Samples beyond E, and a zero limit
    gain = '{mantissa: 16'd1, shift: 6'sd0};
    directed_sample(gain, E + 48'sd1, L_MAX, 1'b0);
    directed_sample(gain, -E - 48'sd1, L_MAX, 1'b0);
    directed_sample(gain, {1'b1, 47'd0}, L_MAX, 1'b0);
    directed_sample(gain, {1'b0, {47{1'b1}}}, L_MAX, 1'b1);
    directed_sample(gain, -E - 48'sd1, L_MAX, 1'b1);
    directed_sample(gain, 48'sd1000, '0, 1'b0);
    directed_sample(gain, -48'sd1000, '0, 1'b0);
    gain = '{mantissa: 16'hFFFF, shift: 6'sd31};
    directed_sample(gain, -E, '0, 1'b0);
    $display("%s: phase corners done, %0d passed, %0d failed", TB_NAME, passed, failed);
  endtask

  profile_t profiles[$];

  initial begin
    rand_state = 64'h9E37_79B9_7F4A_7C15 ^ plusarg_seed();

    // verilog_format: off
    //                                 name         smp  evt  miss mode lim  cfg  clr rst lock extr
    profiles.push_back(make_profile("locking",     40,   0,   0,   0,   0,   1,   1,  0,  1,   0));
    profiles.push_back(make_profile("software",    60,   5,   0,   2,   2,  10,   2,  0,  0,   0));
    profiles.push_back(make_profile("pps",         60,   5,  10,   2,   2,  10,   2,  0,  0,   0));
    profiles.push_back(make_profile("holdover",    30,   2,  40,   1,   1,   5,   1,  0,  1,   0));
    profiles.push_back(make_profile("busy_meets", 100,  60,  60,  40,  40,  40,   5,  0,  0,   0));
    profiles.push_back(make_profile("extremes",    60,   5,   5,   3,  20,  30,   2,  0,  0,   1));
    profiles.push_back(make_profile("resets",      60,  20,  20,  20,  20,  20,  10,  2,  0,   0));
    profiles.push_back(make_profile("mixed",       80,  30,  30,  10,  10,  20,   5,  1,  1,   1));
    // verilog_format: on

    stat_samples        = 0;
    stat_ignored        = 0;
    stat_steps          = 0;
    stat_clamped        = 0;
    stat_saturated      = 0;
    stat_rounded_half   = 0;
    stat_locks          = 0;
    stat_unlocks        = 0;
    stat_lock_max       = 0;
    stat_holdovers      = 0;
    stat_holdover_exits = 0;
    stat_busy_events    = 0;
    stat_busy_missing   = 0;
    stat_busy_mode      = 0;
    stat_busy_limit     = 0;
    stat_err_clamped    = 0;
    stat_resets         = 0;
    stat_shift_min      = 0;
    stat_shift_max      = 0;
    stat_mantissa_max   = 0;
    stat_err_max        = 0;
    stat_limit_zero     = 0;

    profile             = profiles[0];
    cfg                 = KT_TOD_CFG_RESET;
    limit               = '0;
    pps_sample          = '0;
    sw_sample           = '0;
    pps_missing         = 1'b0;
    tod_event           = '0;
    clear               = 1'b0;
    reference_reset();

    // A falling reset before the first clock edge, also where the reset
    // starts low without an edge
    rst_ni = 1'b1;
    #1;
    reset_for(4);
    reference_reset();

    run_corners();
    foreach (profiles[p]) begin
      profile = profiles[p];
      run_cycles(PHASE_CYCLES);
      $display("%s: phase %s done, %0d passed, %0d failed", TB_NAME, profile.name, passed, failed);
    end

    $display("%s: samples %0d ignored %0d steps %0d clamped %0d saturated %0d half-rounded %0d",
             TB_NAME, stat_samples, stat_ignored, stat_steps, stat_clamped, stat_saturated,
             stat_rounded_half);
    $display("%s: locks %0d unlocks %0d lock count at 255 %0d holdovers %0d holdover exits %0d",
             TB_NAME, stat_locks, stat_unlocks, stat_lock_max, stat_holdovers, stat_holdover_exits);
    $display("%s: in busy time: events %0d missing %0d mode changes %0d limit changes %0d",
             TB_NAME, stat_busy_events, stat_busy_missing, stat_busy_mode, stat_busy_limit);
    $display("%s: clamped samples %0d resets %0d", TB_NAME, stat_err_clamped, stat_resets);
    $display("%s: shift -32 %0d shift 31 %0d mantissa 0xFFFF %0d |e| = E %0d L = 0 %0d", TB_NAME,
             stat_shift_min, stat_shift_max, stat_mantissa_max, stat_err_max, stat_limit_zero);

    // Every case above must have been reached
    check(stat_samples > 1000, "enough samples");
    check(stat_ignored > 0, "sample ignored while busy");
    check(stat_steps > 0, "servo steps");
    check(stat_clamped > 0, "clamped samples");
    check(stat_saturated > 0, "saturated gain terms");
    check(stat_rounded_half > 0, "half-way rounding");
    check(stat_locks > 0 && stat_unlocks > 0, "lock and unlock");
    check(stat_lock_max > 0, "lock count at 255");
    check(stat_holdovers > 0 && stat_holdover_exits > 0, "holdover entry and exit");
    check(stat_busy_events > 0 && stat_busy_missing > 0, "events in the busy time");
    check(stat_busy_mode > 0 && stat_busy_limit > 0, "mode and limit changes in the busy time");
    check(stat_err_clamped > 0, "samples clamped to E");
    check(stat_resets > 0, "resets");
    check(stat_shift_min > 0 && stat_shift_max > 0, "shifts -32 and 31");
    check(stat_mantissa_max > 0 && stat_err_max > 0 && stat_limit_zero > 0,
          "mantissa 0xFFFF, |e| = E and L = 0");
    finish_test();
  end

endmodule
