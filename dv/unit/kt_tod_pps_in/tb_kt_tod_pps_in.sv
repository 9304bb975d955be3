// ============================================================================
// tb_kt_tod_pps_in.sv : 1PPS input unit test against a cycle reference
// ============================================================================
module tb_kt_tod_pps_in;
  import kt_tod_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam string       TB_NAME         = "tb_kt_tod_pps_in";
  localparam int unsigned PHASE_CYCLES    = 60_000;
  localparam int unsigned HISTORY         = 16;
  localparam int          DECIDE_DELAY    = 7;
  localparam int          LAST_STEP       = 5;    // events of c .. c + 5 count
  localparam int          MIN_GAP         = 32;
  // verilog_format: on

  typedef logic signed [127:0] wide_t;

  // A time of day as one number: seconds x 10^9 x 2^16 + nanoseconds and fraction
  localparam wide_t SECOND = wide_t'(KT_TOD_NS_PER_SEC) <<< KT_TOD_OFRAC_W;
  localparam wide_t EPOCH = SECOND <<< KT_TOD_SEC_W;
  localparam wide_t TIME_MOD = wide_t'(1) <<< KT_TOD_TIME_W;
  localparam wide_t ERR_LIMIT = wide_t'(KT_TOD_ERR_MAX);

  typedef struct {
    string       name;
    int unsigned pulse_kind;        // 0 seconds, 1 bursts two cycles apart, 2 mixed
    int unsigned event_per_mille;   // steps and loads
    int unsigned config_per_mille;  // configuration changes
    int unsigned state_per_mille;   // servo state changes
    int unsigned clear_per_mille;   // counter clears
    int unsigned reset_per_mille;   // time-domain resets
    bit          near_epoch;        // seconds close to their wrap
    bit          scatter;           // a new time of day in every cycle, often near a second
    int unsigned exact_per_mille;   // of those, exactly on the window or half a second
  } profile_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                               clk_i;
  logic                               rst_ni;
  logic                               pps;
  kt_tod_cfg_t                        cfg;
  kt_tod_state_e                      servo_state;
  kt_tod_time_t                       tod_early;
  logic           [KT_TOD_TIME_W-1:0] time_early;
  kt_tod_event_t                      tod_event;
  logic                               clear;
  kt_tod_sample_t                     sample;
  logic                               missing;
  kt_tod_time_t                       capture;
  logic           [ KT_TOD_CNT_W-1:0] accepted;
  logic           [ KT_TOD_CNT_W-1:0] rejected;
  logic           [ KT_TOD_CNT_W-1:0] glitched;
  logic           [ KT_TOD_CNT_W-1:0] missed;

  kt_tod_pps_in u_pps_in (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pps_i        (pps),
    .cfg_i        (cfg),
    .servo_state_i(servo_state),
    .tod_i        (tod_early),
    .time_i       (time_early),
    .event_i      (tod_event),
    .clear_i      (clear),
    .sample_o     (sample),
    .missing_o    (missing),
    .capture_o    (capture),
    .accepted_o   (accepted),
    .rejected_o   (rejected),
    .glitched_o   (glitched),
    .missed_o     (missed)
  );

  `include "tb_unit.svh"
  `include "tb_random.svh"

  // ==========================================================================
  // Reference of section 28
  // ==========================================================================
  // Each cycle's inputs go into a short history. An edge is found from the
  // synchronized level, and in its decision cycle its capture, compensation,
  // steps and checks are all taken from that history with plain modular
  // arithmetic on whole times.
  typedef struct {
    bit                              pps;
    wide_t                           tod_early;   // whole time
    wide_t                           time_early;
    bit                              step;
    wide_t                           offset;
    bit                              load;
    logic signed [KT_TOD_COMP_W-1:0] comp;
    logic [KT_TOD_GAP_W-1:0]         holdoff;
    logic [KT_TOD_WINDOW_W-1:0]      window;
  } cycle_t;

  cycle_t hist[HISTORY];
  int ref_cycle;  // cycle number, -1 for the half cycle at reset release
  bit ref_level_prev;
  int unsigned ref_run;
  bit ref_armed;
  int pending[$];  // capture cycles of undecided edges
  bit ref_last_valid;
  int ref_last_c;
  wide_t ref_last_time;
  wide_t ref_miss_ref;
  wide_t ref_capture;
  longint unsigned ref_accepted;
  longint unsigned ref_rejected;
  longint unsigned ref_glitched;
  longint unsigned ref_missed;

  // Outputs of the cycle, formed before the state moves on
  bit out_sample_valid;
  wide_t out_sample_err;
  bit out_missing;

  // Coverage of the reference's own cases
  int unsigned stat_edges;
  int unsigned stat_accepted;
  int unsigned stat_glitches;
  int unsigned stat_missing;
  int unsigned stat_in_flight;
  int unsigned stat_hold_cycles;
  int unsigned stat_hold_ns;
  int unsigned stat_window;
  int unsigned stat_window_unlocked;
  int unsigned stat_loads;
  int unsigned stat_steps;
  int unsigned stat_borrow;
  int unsigned stat_carry;
  int unsigned stat_epoch_wrap;
  int unsigned stat_missing_at_decision;
  int unsigned stat_high_at_reset;
  int unsigned stat_resets;
  int unsigned stat_half;

  function automatic int slot(input int n);
    return (n + HISTORY) % HISTORY;
  endfunction

  function automatic wide_t modulo(input wide_t value, input wide_t modulus);
    wide_t r;
    r = value % modulus;
    return (r < 0) ? r + modulus : r;
  endfunction

  function automatic wide_t whole_time(input kt_tod_time_t t);
    return wide_t'(t.sec) * SECOND + (wide_t'(t.ns) <<< KT_TOD_OFRAC_W) + wide_t'(t.frac);
  endfunction

  function automatic kt_tod_time_t port_time(input wide_t whole);
    kt_tod_time_t t;
    wide_t        x;
    x      = modulo(whole, SECOND);
    t.sec  = KT_TOD_SEC_W'((whole - x) / SECOND);
    t.ns   = KT_TOD_NS_W'(x >>> KT_TOD_OFRAC_W);
    t.frac = KT_TOD_OFRAC_W'(x);
    return t;
  endfunction

  task automatic reference_reset();
    ref_cycle      = -1;
    ref_level_prev = 1'b1;
    ref_run        = 0;
    ref_armed      = 1'b0;
    pending.delete();
    ref_last_valid = 1'b0;
    ref_last_c     = 0;
    ref_last_time  = 0;
    ref_miss_ref   = 0;
    ref_capture    = 0;
    ref_accepted   = 0;
    ref_rejected   = 0;
    ref_glitched   = 0;
    ref_missed     = 0;
    foreach (hist[i]) begin
      hist[i] = '{default: 0};
    end
  endtask

  // The synchronized level of cycle n: pps_i as driven two cycles before,
  // and high while the synchronizer still holds its reset value
  function automatic bit level_of(input int n);
    if (n < 1) begin
      return 1'b1;
    end
    return hist[slot(n-2)].pps;
  endfunction

  function automatic wide_t time_o_of(input int n);
    return (n < 0) ? 0 : hist[slot(n-1)].time_early;
  endfunction

  // Record the inputs of the current cycle and form its outputs
  task automatic reference_outputs(input cycle_t now, input kt_tod_state_e state,
                                   input logic [KT_TOD_GAP_W-1:0] timeout, input bit clr);
    int    n;
    int    c;
    wide_t value;
    wide_t x;
    wide_t err;
    bit    load;
    bit    hold;
    bit    window;
    bit    level;
    bit    edge_now;
    int unsigned filter;
    wide_t time_now;

    n = ref_cycle;
    hist[slot(n)] = now;
    out_sample_valid = 1'b0;
    out_sample_err = 0;

    // Missing pulse, from time_o of this cycle
    time_now = time_o_of(n);
    out_missing = (n >= 0) &&
        (modulo(time_now - ref_miss_ref, TIME_MOD) > (wide_t'(timeout) <<< KT_TOD_OFRAC_W));

    // Decision of the edge captured seven cycles ago
    if ((pending.size() != 0) && (pending[0] + DECIDE_DELAY == n)) begin
      c = pending.pop_front();
      value = hist[slot(c-1)].tod_early - wide_t'(hist[slot(c)].comp);
      if (value < (hist[slot(c-1)].tod_early / SECOND) * SECOND) begin
        stat_borrow++;
      end
      if (value >= (hist[slot(c-1)].tod_early / SECOND + 1) * SECOND) begin
        stat_carry++;
      end
      load = 1'b0;
      for (int j = c; j <= c + LAST_STEP; j++) begin
        if (hist[slot(j)].step) begin
          value = value + hist[slot(j)].offset;
          stat_steps++;
        end
        load = load || hist[slot(j)].load;
      end
      if ((value < 0) || (value >= EPOCH)) begin
        stat_epoch_wrap++;
      end
      value = modulo(value, EPOCH);
      x = modulo(value, SECOND);
      err = (x < SECOND / 2) ? x : x - SECOND;
      hold = ref_last_valid &&
          (((c - ref_last_c) < MIN_GAP) || (modulo(time_o_of(c) - ref_last_time, TIME_MOD) <
                                            (wide_t'(hist[slot(c)].holdoff) <<< KT_TOD_OFRAC_W)));
      window = (state == KT_TOD_STATE_LOCKED) &&
          (((err < 0) ? -err : err) > (wide_t'(hist[slot(c)].window) <<< KT_TOD_OFRAC_W));
      if (ref_last_valid && ((c - ref_last_c) < MIN_GAP)) begin
        stat_hold_cycles++;
      end else if (hold) begin
        stat_hold_ns++;
      end
      if (load) begin
        stat_loads++;
      end
      if (window) begin
        stat_window++;
      end
      if ((state != KT_TOD_STATE_LOCKED) && ((((err < 0) ? -err : err) > (wide_t'(hist[slot(
              c
          )].window) <<< KT_TOD_OFRAC_W)))) begin
        stat_window_unlocked++;
      end
      if (!load && !hold && !window) begin
        out_sample_valid = 1'b1;
        out_sample_err   = err;
        if (err == -SECOND / 2) begin
          stat_half++;
        end
        ref_capture    = value;
        ref_last_valid = 1'b1;
        ref_last_c     = c;
        ref_last_time  = time_o_of(c);
        ref_accepted++;
        stat_accepted++;
        if (out_missing) begin
          stat_missing_at_decision++;
        end
      end else begin
        ref_rejected++;
      end
    end

    // References: a decision in the cycle of a missing pulse sets it last
    if (out_missing) begin
      ref_missed++;
      stat_missing++;
      ref_miss_ref = time_now;
    end
    if (out_sample_valid) begin
      ref_miss_ref = ref_last_time;
    end

    // Filter and arming on the synchronized level
    level    = level_of(n);
    filter   = (cfg.pps_filter == 0) ? 1 : int'(cfg.pps_filter);
    ref_run  = level ? ((ref_run < 255) ? ref_run + 1 : 255) : 0;
    edge_now = ref_armed && level && (ref_run >= filter);
    if (ref_armed && !level && ref_level_prev) begin
      ref_glitched++;
      stat_glitches++;
    end
    if (!level) begin
      ref_armed = 1'b1;
    end else if (edge_now) begin
      ref_armed = 1'b0;
    end
    ref_level_prev = level;
    if (edge_now) begin
      if (pending.size() != 0) begin
        stat_in_flight++;
      end
      pending.push_back(n + 2);
      stat_edges++;
    end

    // Counters saturate, and a clear wins over a count in its cycle
    if (ref_accepted > 64'hFFFF_FFFF) ref_accepted = 64'hFFFF_FFFF;
    if (ref_rejected > 64'hFFFF_FFFF) ref_rejected = 64'hFFFF_FFFF;
    if (ref_glitched > 64'hFFFF_FFFF) ref_glitched = 64'hFFFF_FFFF;
    if (ref_missed > 64'hFFFF_FFFF) ref_missed = 64'hFFFF_FFFF;
  endtask

  task automatic reference_clear(input bit clr);
    if (clr) begin
      ref_accepted = 0;
      ref_rejected = 0;
      ref_glitched = 0;
      ref_missed   = 0;
    end
    ref_cycle++;
  endtask

  // ==========================================================================
  // Output check
  // ==========================================================================
  // Registered outputs of the cycle are compared before the reference moves
  // on, and the two combinational ones after the inputs of the cycle are in.
  longint unsigned seen_accepted;
  longint unsigned seen_rejected;
  longint unsigned seen_glitched;
  longint unsigned seen_missed;
  wide_t           seen_capture;

  task automatic check_registered();
    bit ok_capture;
    bit ok_counters;
    ok_capture = (whole_time(capture) == ref_capture);
    ok_counters = (64'(accepted) == ref_accepted) && (64'(rejected) == ref_rejected)
               && (64'(glitched) == ref_glitched) && (64'(missed) == ref_missed);
    check(ok_capture, "last capture");
    check(ok_counters, "counters");
    if (!(ok_capture && ok_counters) && (failed <= FAIL_LINES)) begin
      $display("  cycle %0d seen capture %0d counters %0d %0d %0d %0d", ref_cycle, whole_time(
               capture), accepted, rejected, glitched, missed);
      $display("  cycle %0d want capture %0d counters %0d %0d %0d %0d", ref_cycle, ref_capture,
               ref_accepted, ref_rejected, ref_glitched, ref_missed);
    end
  endtask

  task automatic check_combinational();
    bit ok_sample;
    bit ok_missing;
    ok_sample = (sample.valid == out_sample_valid) &&
        (!out_sample_valid || (wide_t'($signed(sample.err)) == out_sample_err));
    ok_missing = (missing == out_missing);
    check(ok_sample, "sample");
    check(ok_missing, "missing pulse");
    if (!(ok_sample && ok_missing) && (failed <= FAIL_LINES)) begin
      $display("  cycle %0d seen sample %0b/%0d missing %0b, want %0b/%0d %0b", ref_cycle,
               sample.valid, sample.err, missing, out_sample_valid, out_sample_err, out_missing);
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  profile_t    profile;
  wide_t       tod_now;  // whole time of day shown by tod_early
  wide_t       tod_period;  // its advance per cycle
  wide_t       time_now;
  wide_t       time_period;
  int unsigned level_left;  // cycles left at the current pps level

  // Draw of a case statement, kept outside the case expression
  int unsigned choice;

  // Period of a cycle in 2^-16 ns: 2.56 ns up to about 1 ms, so a second is
  // between a thousand and some hundred million cycles
  function automatic wide_t random_period();
    choice = random_below(3);
    case (choice)
      0:       return wide_t'(1_000_000) <<< KT_TOD_OFRAC_W;
      1:       return (wide_t'(500_000) + wide_t'(random_below(1_000_000))) <<< KT_TOD_OFRAC_W;
      default: return wide_t'(random_bits(36)) + 1;
    endcase
  endfunction

  task automatic draw_config(input bit all_fields);
    int unsigned period_ns;
    period_ns = int'(tod_period >>> KT_TOD_OFRAC_W);
    if (all_fields || chance_per_mille(300)) begin
      choice = random_below(6);
      case (choice)
        0:       cfg.pps_filter = 8'd0;
        1:       cfg.pps_filter = 8'd1;
        2:       cfg.pps_filter = 8'd255;
        default: cfg.pps_filter = 8'(random_below(8));
      endcase
    end
    if (all_fields || chance_per_mille(300)) begin
      choice = random_below(5);
      case (choice)
        0:       cfg.pps_comp = {1'b0, {(KT_TOD_COMP_W - 1) {1'b1}}};
        1:       cfg.pps_comp = {1'b1, {(KT_TOD_COMP_W - 1) {1'b0}}};
        2:       cfg.pps_comp = '0;
        3:       cfg.pps_comp = KT_TOD_COMP_W'($signed(32'(random_bits(32))));
        default: cfg.pps_comp = KT_TOD_COMP_W'(random_bits(KT_TOD_COMP_W));
      endcase
    end
    if (all_fields || chance_per_mille(300)) begin
      choice = random_below(5);
      case (choice)
        0:       cfg.pps_window = '0;
        1:       cfg.pps_window = 30'd500_000_000;
        2:       cfg.pps_window = '1;
        default: cfg.pps_window = 30'(random_below(1_000_000) * random_below(600));
      endcase
    end
    if (all_fields || chance_per_mille(300)) begin
      choice = random_below(5);
      case (choice)
        0:       cfg.pps_holdoff = '0;
        1:       cfg.pps_holdoff = KT_TOD_HOLDOFF_RESET;
        2:       cfg.pps_holdoff = 32'(random_below(40) * period_ns);
        default: cfg.pps_holdoff = 32'(random_bits(32));
      endcase
    end
    if (all_fields || chance_per_mille(300)) begin
      choice = random_below(5);
      case (choice)
        0:       cfg.pps_timeout = '0;
        1:       cfg.pps_timeout = KT_TOD_TIMEOUT_RESET;
        2:       cfg.pps_timeout = 32'(random_below(3000) * period_ns);
        default: cfg.pps_timeout = 32'(random_bits(32));
      endcase
    end
  endtask

  // Next level of pps_i
  function automatic bit next_pps(input bit current);
    int unsigned filter;
    if (level_left != 0) begin
      level_left--;
      return current;
    end
    filter = (cfg.pps_filter == 0) ? 1 : int'(cfg.pps_filter);
    if (!current) begin
      // a pulse, a glitch or a long high level
      choice = random_below(10);
      case (choice)
        0:       level_left = random_below(filter);
        1:       level_left = filter + 200 + random_below(2000);
        default: level_left = filter - 1 + random_below(4);
      endcase
      return 1'b1;
    end
    case (profile.pulse_kind)
      0:       level_left = 200 + random_below(1500);
      1:       level_left = random_below(3);
      default: level_left = chance_per_mille(500) ? random_below(3) : random_below(1500);
    endcase
    return 1'b0;
  endfunction

  // Inputs of one cycle: the early times with their steps and loads
  task automatic drive_cycle();
    wide_t offset;
    pps       = next_pps(pps);
    tod_event = '0;
    if (chance_per_mille(profile.event_per_mille)) begin
      if (chance_per_mille(200)) begin
        tod_event.load = 1'b1;
        tod_now = modulo(wide_t'(random_bits(48)) * SECOND + wide_t'(random_bits(45)), EPOCH);
      end else begin
        choice = random_below(4);
        case (choice)
          0:       offset = chance_per_mille(500) ? ERR_LIMIT : -ERR_LIMIT;
          1:       offset = wide_t'(random_bits(32)) - (wide_t'(1) <<< 31);
          default: offset = modulo(wide_t'(random_bits(47)), 2 * ERR_LIMIT + 1) - ERR_LIMIT;
        endcase
        tod_event.step   = 1'b1;
        tod_event.offset = KT_TOD_ERR_W'(offset);
        tod_now          = modulo(tod_now + offset, EPOCH);
      end
    end
    tod_now = modulo(tod_now + tod_period, EPOCH);
    if (profile.scatter) begin
      tod_now = (tod_now / SECOND) * SECOND + wide_t'(random_bits(22));
      if (profile.near_epoch) begin
        tod_now = (chance_per_mille(500) ? 0 : EPOCH - SECOND) + wide_t'(random_bits(22));
      end
      // Now and then exactly on the window or on half a second, with the
      // compensation undone
      if (chance_per_mille(profile.exact_per_mille)) begin
        offset = wide_t'(cfg.pps_window) <<< KT_TOD_OFRAC_W;
        choice = random_below(3);
        case (choice)
          0:       offset = SECOND - offset;
          1:       offset = SECOND / 2;
          default: ;
        endcase
        tod_now = modulo((tod_now / SECOND) * SECOND + offset + wide_t'(cfg.pps_comp), EPOCH);
      end
      if (chance_per_mille(500)) begin
        tod_now = tod_now + SECOND - wide_t'(random_bits(23)) - 1;
      end
    end
    time_now   = modulo(time_now + time_period, TIME_MOD);
    tod_early  = port_time(tod_now);
    time_early = KT_TOD_TIME_W'(time_now);
    if (chance_per_mille(profile.config_per_mille)) begin
      draw_config(1'b0);
    end
    if (chance_per_mille(profile.state_per_mille)) begin
      servo_state = chance_per_mille(500) ? KT_TOD_STATE_LOCKED : kt_tod_state_e'(random_below(5));
    end
    clear = chance_per_mille(profile.clear_per_mille);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  function automatic cycle_t inputs_now();
    cycle_t now;
    now.pps        = pps;
    now.tod_early  = whole_time(tod_early);
    now.time_early = wide_t'(time_early);
    now.step       = tod_event.step;
    now.offset     = wide_t'($signed(tod_event.offset));
    now.load       = tod_event.load;
    now.comp       = cfg.pps_comp;
    now.holdoff    = cfg.pps_holdoff;
    now.window     = cfg.pps_window;
    return now;
  endfunction

  // The reset ends at a falling edge, which is the second half of the last
  // reset cycle. The early times of that half cycle are still 0.
  task automatic apply_reset(input int unsigned cycles);
    rst_ni     = 1'b0;
    tod_early  = '0;
    time_early = '0;
    tod_event  = '0;
    clear      = 1'b0;
    if (chance_per_mille(300)) begin
      pps        = 1'b1;
      level_left = random_below(50);
      stat_high_at_reset++;
    end
    reference_reset();
    repeat (cycles) @(negedge clk_i);
    rst_ni   = 1'b1;
    time_now = 0;
    tod_now  = 0;
    check_registered();
    reference_outputs(inputs_now(), servo_state, cfg.pps_timeout, clear);
    check_combinational();
    reference_clear(clear);
    stat_resets++;
  endtask

  task automatic run_cycles(input int unsigned cycles);
    for (int unsigned n = 0; n < cycles; n++) begin
      @(negedge clk_i);
      check_registered();
      if (chance_per_mille(profile.reset_per_mille)) begin
        apply_reset(1 + random_below(3));
        @(negedge clk_i);
        check_registered();
      end
      if (n == 0) begin
        setup_phase();
      end
      drive_cycle();
      #1;
      reference_outputs(inputs_now(), servo_state, cfg.pps_timeout, clear);
      check_combinational();
      reference_clear(clear);
    end
  endtask

  function automatic profile_t make_profile(
      input string name, input int unsigned pulse_kind, input int unsigned event_rate,
      input int unsigned cfg_rate, input int unsigned state_rate, input int unsigned clr,
      input int unsigned rst, input bit near_epoch, input bit scatter, input int unsigned exact);
    profile_t p;
    p.name             = name;
    p.pulse_kind       = pulse_kind;
    p.event_per_mille  = event_rate;
    p.config_per_mille = cfg_rate;
    p.state_per_mille  = state_rate;
    p.clear_per_mille  = clr;
    p.reset_per_mille  = rst;
    p.near_epoch       = near_epoch;
    p.scatter          = scatter;
    p.exact_per_mille  = exact;
    return p;
  endfunction

  task automatic setup_phase();
    tod_period  = random_period();
    time_period = random_period();
    draw_config(1'b1);
    servo_state = chance_per_mille(500) ? KT_TOD_STATE_LOCKED : kt_tod_state_e'(random_below(5));
    if (profile.exact_per_mille > 200) begin
      servo_state     = KT_TOD_STATE_TRACKING;
      cfg.pps_holdoff = '0;
    end
    if (profile.near_epoch) begin
      tod_now = EPOCH - SECOND * (wide_t'(1) + wide_t'(random_below(3))) + wide_t'(random_bits(40));
    end
  endtask

  profile_t profiles[$];

  initial begin
    rand_state = 64'hD1B5_4A32_D192_ED03 ^ plusarg_seed();

    // verilog_format: off
    //                                name        pulse evt  cfg  state clr rst epoch scatter exact
    profiles.push_back(make_profile("seconds",     0,    0,   0,    2,   0,  0,  0,    0,       0));
    profiles.push_back(make_profile("steps",       0,   40,   2,    5,   1,  0,  0,    0,       0));
    profiles.push_back(make_profile("bursts",      1,   30,   5,   20,   1,  0,  0,    0,       0));
    profiles.push_back(make_profile("boundary",    2,   20,  10,   20,   1,  0,  0,    1,     100));
    profiles.push_back(make_profile("exact",       2,    0,   0,    0,   0,  0,  0,    1,     500));
    profiles.push_back(make_profile("mixed",       2,   30,  10,   20,   2,  0,  1,    0,       0));
    profiles.push_back(make_profile("resets",      2,   20,  10,   20,   2,  2,  0,    1,     100));
    profiles.push_back(make_profile("epoch",       2,   60,  10,   20,   2,  1,  1,    1,     100));
    // verilog_format: on

    stat_edges               = 0;
    stat_accepted            = 0;
    stat_glitches            = 0;
    stat_missing             = 0;
    stat_in_flight           = 0;
    stat_hold_cycles         = 0;
    stat_hold_ns             = 0;
    stat_window              = 0;
    stat_window_unlocked     = 0;
    stat_loads               = 0;
    stat_steps               = 0;
    stat_borrow              = 0;
    stat_carry               = 0;
    stat_epoch_wrap          = 0;
    stat_missing_at_decision = 0;
    stat_high_at_reset       = 0;
    stat_resets              = 0;
    stat_half                = 0;

    profile                  = profiles[0];
    cfg                      = KT_TOD_CFG_RESET;
    servo_state              = KT_TOD_STATE_OFF;
    pps                      = 1'b0;
    level_left               = 0;
    tod_period               = wide_t'(1_000_000) <<< KT_TOD_OFRAC_W;
    time_period              = tod_period;

    // A falling reset before the first clock edge
    rst_ni                   = 1'b1;
    #1;
    apply_reset(4);

    foreach (profiles[p]) begin
      profile = profiles[p];
      run_cycles(PHASE_CYCLES);
      $display("%s: phase %s done, %0d passed, %0d failed", TB_NAME, profile.name, passed, failed);
    end

    $display("%s: edges %0d accepted %0d glitches %0d missing %0d in flight %0d", TB_NAME,
             stat_edges, stat_accepted, stat_glitches, stat_missing, stat_in_flight);
    $display("%s: held off by cycles %0d by time %0d window %0d (unlocked beyond %0d) loads %0d",
             TB_NAME, stat_hold_cycles, stat_hold_ns, stat_window, stat_window_unlocked,
             stat_loads);
    $display("%s: steps %0d borrows %0d carries %0d epoch wraps %0d missing at decision %0d",
             TB_NAME, stat_steps, stat_borrow, stat_carry, stat_epoch_wrap,
             stat_missing_at_decision);
    $display("%s: high at reset %0d resets %0d samples of half a second %0d", TB_NAME,
             stat_high_at_reset, stat_resets, stat_half);

    // Every case above must have been reached
    check(stat_accepted > 100, "accepted edges");
    check(stat_glitches > 0, "glitches");
    check(stat_missing > 0, "missing pulses");
    check(stat_in_flight > 0, "edges in flight together");
    check(stat_hold_cycles > 0 && stat_hold_ns > 0, "both holdoffs");
    check(stat_window > 0 && stat_window_unlocked > 0, "window only when locked");
    check(stat_loads > 0 && stat_steps > 0, "loads and steps over a capture");
    check(stat_borrow > 0 && stat_carry > 0, "compensation borrow and carry");
    check(stat_epoch_wrap > 0, "seconds wrap");
    check(stat_half > 0, "sample of exactly half a second");
    check(stat_missing_at_decision > 0, "missing pulse in a decision cycle");
    check(stat_high_at_reset > 0 && stat_resets > 1, "resets with pps_i high");
    finish_test();
  end

endmodule
