// ============================================================================
// kt_tod_pps_in.sv : 1PPS input capture, phase error and checks
// ============================================================================
module kt_tod_pps_in
  import kt_tod_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               pps_i,
  input  kt_tod_cfg_t                        cfg_i,
  input  kt_tod_state_e                      servo_state_i,
  input  kt_tod_time_t                       tod_i,
  input  logic           [KT_TOD_TIME_W-1:0] time_i,
  input  kt_tod_event_t                      event_i,
  input  logic                               clear_i,
  output kt_tod_sample_t                     sample_o,
  output logic                               missing_o,
  output kt_tod_time_t                       capture_o,
  output logic           [ KT_TOD_CNT_W-1:0] accepted_o,
  output logic           [ KT_TOD_CNT_W-1:0] rejected_o,
  output logic           [ KT_TOD_CNT_W-1:0] glitched_o,
  output logic           [ KT_TOD_CNT_W-1:0] missed_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  // Inside the unit a time is its seconds and one number x of nanoseconds
  // and fraction in 2^-16 ns, which is the bit concatenation of the two.
  // verilog_format: off
  localparam int unsigned X_W        = KT_TOD_NS_W + KT_TOD_OFRAC_W;   // 46
  localparam int unsigned XS_W       = X_W + 2;                        // signed sums
  localparam int unsigned RUN_W      = KT_TOD_FILTER_W;

  localparam logic signed [XS_W-1:0] SECOND = XS_W'(KT_TOD_NS_PER_SEC) <<< KT_TOD_OFRAC_W;
  localparam logic signed [XS_W-1:0] HALF   = SECOND >>> 1;

  // Edge pipeline: capture in cycle c, slot written at the end of c + 1 and
  // read in c + 5, final value formed in c + 6, decision in d = c + 7
  localparam int unsigned DECIDE_DELAY = KT_TOD_PPS_DECIDE_DELAY;
  localparam int unsigned TAG_DEPTH    = 5;
  localparam int unsigned NUM_SLOTS    = 3;
  localparam int unsigned SLOT_W       = $clog2(NUM_SLOTS);

  // A load seen this many cycles back or fewer at c + 6 lies in c .. c + 5
  localparam int unsigned LOAD_W       = 3;
  localparam logic [LOAD_W-1:0] LOAD_WINDOW = LOAD_W'(TAG_DEPTH + 1);
  localparam logic [LOAD_W-1:0] LOAD_FAR    = '1;

  // Cycles from the last accepted capture, counted up to the first that
  // passes the 32-cycle holdoff at a decision
  localparam int unsigned SINCE_W      = 6;
  localparam logic [SINCE_W-1:0] SINCE_FAR = SINCE_W'(KT_TOD_PPS_MIN_GAP + DECIDE_DELAY);

  localparam logic [KT_TOD_CNT_W-1:0] COUNT_MAX = '1;
  // verilog_format: on

  if (TAG_DEPTH > 2 * NUM_SLOTS - 1) begin : g_slot_check
    $error("kt_tod_pps_in: too few slots for edges two cycles apart");
  end

  typedef struct packed {
    logic [KT_TOD_SEC_W-1:0] sec;
    logic [X_W-1:0]          x;
  } point_t;

  typedef struct packed {
    point_t                     point;     // capture less the step sum before it
    logic [KT_TOD_TIME_W-1:0]   time_bus;
    logic                       hold_ns;
    logic [KT_TOD_WINDOW_W-1:0] window;
  } slot_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
  } tag_t;

  // ==========================================================================
  // Second arithmetic
  // ==========================================================================
  // Each sum borrows or carries at most one second, and the seconds wrap at
  // 2^48, so these are exact additions of whole times.
  function automatic point_t add_offset(input point_t value, input logic signed [XS_W-1:0] delta);
    logic signed [XS_W-1:0] sum;
    logic        [ X_W-1:0] sum_low;
    logic signed [XS_W-1:0] sum_high;
    point_t                 result;
    sum      = XS_W'(value.x) + delta;
    sum_low  = X_W'(XS_W'(value.x) + delta + SECOND);
    sum_high = XS_W'(value.x) + delta - SECOND;
    if (sum[XS_W-1]) begin
      result.x   = sum_low;
      result.sec = value.sec - KT_TOD_SEC_W'(1);
    end else if (!sum_high[XS_W-1]) begin
      result.x   = sum_high[X_W-1:0];
      result.sec = value.sec + KT_TOD_SEC_W'(1);
    end else begin
      result.x   = sum[X_W-1:0];
      result.sec = value.sec;
    end
    return result;
  endfunction

  // The seconds of both outcomes are formed beside the fraction sums, so the
  // borrow or carry only selects.
  function automatic point_t sub_points(input point_t minuend, input point_t subtrahend);
    logic signed [        XS_W-1:0] diff;
    logic        [         X_W-1:0] diff_low;
    logic        [KT_TOD_SEC_W-1:0] sec;
    logic        [KT_TOD_SEC_W-1:0] sec_low;
    point_t                         result;
    diff     = XS_W'(minuend.x) - XS_W'(subtrahend.x);
    diff_low = X_W'(XS_W'(minuend.x) - XS_W'(subtrahend.x) + SECOND);
    sec      = minuend.sec - subtrahend.sec;
    sec_low  = minuend.sec + ~subtrahend.sec;
    if (diff[XS_W-1]) begin
      result.x   = diff_low;
      result.sec = sec_low;
    end else begin
      result.x   = diff[X_W-1:0];
      result.sec = sec;
    end
    return result;
  endfunction

  function automatic point_t add_points(input point_t augend, input point_t addend);
    logic        [         X_W-1:0] sum;
    logic signed [        XS_W-1:0] sum_high;
    logic        [KT_TOD_SEC_W-1:0] sec;
    logic        [KT_TOD_SEC_W-1:0] sec_high;
    point_t                         result;
    sum      = augend.x + addend.x;
    sum_high = XS_W'(augend.x) + XS_W'(addend.x) - SECOND;
    sec      = augend.sec + addend.sec;
    sec_high = augend.sec + addend.sec + KT_TOD_SEC_W'(1);
    if (!sum_high[XS_W-1]) begin
      result.x   = sum_high[X_W-1:0];
      result.sec = sec_high;
    end else begin
      result.x   = sum;
      result.sec = sec;
    end
    return result;
  endfunction

  // ==========================================================================
  // Synchronizer, filter and arming
  // ==========================================================================
  // The synchronizer starts high, so a level already high at the end of a
  // reset neither arms the detector nor ends as a glitch.
  logic             level;
  logic             level_q;
  logic [RUN_W-1:0] run_q;
  logic [RUN_W-1:0] run;
  logic [RUN_W-1:0] filter_width;
  logic             armed_q;
  logic             edge_taken;
  logic             glitch;
  logic             edge_q;

  kt_cdc_sync #(
    .WIDTH      (1),
    .RESET_VALUE(1'b1)
  ) u_pps_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (pps_i),
    .q_o   (level)
  );

  assign filter_width = (cfg_i.pps_filter == '0) ? RUN_W'(1) : cfg_i.pps_filter;
  assign run          = !level ? '0 : (run_q == '1) ? run_q : run_q + RUN_W'(1);
  assign edge_taken   = armed_q && level && (run >= filter_width);
  assign glitch       = armed_q && !level && level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= 1'b1;
      run_q   <= '0;
      armed_q <= 1'b0;
      edge_q  <= 1'b0;
    end else begin
      level_q <= level;
      run_q   <= run;
      edge_q  <= edge_taken;
      if (!level) begin
        armed_q <= 1'b1;
      end else if (edge_taken) begin
        armed_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Raw capture
  // ==========================================================================
  // tod_i and time_i are the early times, so what is taken here in cycle
  // c - 1 is tod_o and time_o of the capture cycle c.
  logic                       raw_valid_q;
  point_t                     raw_q;
  logic   [KT_TOD_TIME_W-1:0] raw_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_valid_q <= 1'b0;
    end else begin
      raw_valid_q <= edge_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (edge_q) begin
      raw_q      <= '{sec: tod_i.sec, x: {tod_i.ns, tod_i.frac}};
      raw_time_q <= time_i;
    end
  end

  // ==========================================================================
  // Step sum
  // ==========================================================================
  // Every step is added to a running sum of whole times. An edge keeps its
  // compensated capture less the sum before cycle c, and adds the sum after
  // cycle c + 5, which adds exactly the steps of c .. c + 5.
  point_t              step_sum_q;
  logic   [LOAD_W-1:0] since_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_sum_q   <= '0;
      since_load_q <= LOAD_FAR;
    end else begin
      if (event_i.step) begin
        step_sum_q <= add_offset(step_sum_q, XS_W'(event_i.offset));
      end
      if (event_i.load) begin
        since_load_q <= LOAD_W'(1);
      end else if (since_load_q != LOAD_FAR) begin
        since_load_q <= since_load_q + LOAD_W'(1);
      end
    end
  end

  // ==========================================================================
  // Compensation and holdoff difference
  // ==========================================================================
  logic                         comp_valid_q;
  point_t                       comp_q;
  point_t                       comp_sum_q;
  logic   [  KT_TOD_TIME_W-1:0] comp_time_q;
  logic   [  KT_TOD_TIME_W-1:0] hold_diff_q;
  logic                         hold_check_q;
  logic   [   KT_TOD_GAP_W-1:0] holdoff_q;
  logic   [KT_TOD_WINDOW_W-1:0] window_q;
  logic   [  KT_TOD_TIME_W-1:0] hold_ref_q;
  logic                         last_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_valid_q <= 1'b0;
    end else begin
      comp_valid_q <= raw_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (raw_valid_q) begin
      comp_q       <= add_offset(raw_q, -XS_W'($signed(cfg_i.pps_comp)));
      comp_sum_q   <= step_sum_q;
      comp_time_q  <= raw_time_q;
      hold_diff_q  <= raw_time_q - hold_ref_q;
      hold_check_q <= last_valid_q;
      holdoff_q    <= cfg_i.pps_holdoff;
      window_q     <= cfg_i.pps_window;
    end
  end

  // ==========================================================================
  // Edge slots
  // ==========================================================================
  // Edges come at least two cycles apart, so three slots hold every edge
  // between its slot write and its final sum.
  slot_t              slot_q      [NUM_SLOTS];
  logic  [SLOT_W-1:0] slot_next_q;
  tag_t               tag_q       [TAG_DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_next_q <= '0;
      for (int i = 0; i < TAG_DEPTH; i++) begin
        tag_q[i] <= '0;
      end
    end else begin
      tag_q[0] <= '{valid: comp_valid_q, slot: slot_next_q};
      for (int i = 1; i < TAG_DEPTH; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
      if (comp_valid_q) begin
        slot_next_q <= (slot_next_q == SLOT_W'(NUM_SLOTS - 1)) ? '0 : slot_next_q + SLOT_W'(1);
      end
    end
  end

  logic held_by_time;

  assign held_by_time = hold_check_q
                     && (hold_diff_q < KT_TOD_TIME_W'({holdoff_q, {KT_TOD_OFRAC_W{1'b0}}}));

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (comp_valid_q && (slot_next_q == SLOT_W'(i))) begin
        slot_q[i] <= '{
            point: sub_points(comp_q, comp_sum_q),
            time_bus: comp_time_q,
            hold_ns: held_by_time,
            window: window_q
        };
      end
    end
  end

  // ==========================================================================
  // Final capture
  // ==========================================================================
  // The slot is read a cycle ahead of the final sum, so the sum starts from
  // a flop.
  slot_t                           slot_out;
  slot_t                           slot_read_q;
  logic                            final_valid_q;
  point_t                          final_q;
  logic        [KT_TOD_TIME_W-1:0] final_time_q;
  logic                            final_hold_q;
  logic                            final_load_q;
  logic signed [         XS_W-1:0] window_low_q;
  logic signed [         XS_W-1:0] window_high_q;

  always_comb begin
    slot_out = slot_q[0];
    for (int i = 1; i < NUM_SLOTS; i++) begin
      if (tag_q[TAG_DEPTH-2].slot == SLOT_W'(i)) begin
        slot_out = slot_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_q[TAG_DEPTH-2].valid) begin
      slot_read_q <= slot_out;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_valid_q <= 1'b0;
    end else begin
      final_valid_q <= tag_q[TAG_DEPTH-1].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_q[TAG_DEPTH-1].valid) begin
      final_q       <= add_points(slot_read_q.point, step_sum_q);
      final_time_q  <= slot_read_q.time_bus;
      final_hold_q  <= slot_read_q.hold_ns;
      final_load_q  <= (since_load_q <= LOAD_WINDOW);
      window_low_q  <= XS_W'(slot_read_q.window) <<< KT_TOD_OFRAC_W;
      window_high_q <= SECOND - (XS_W'(slot_read_q.window) <<< KT_TOD_OFRAC_W);
    end
  end

  // ==========================================================================
  // Decision
  // ==========================================================================
  // With x the final nanoseconds and fraction, |e| > window means x above
  // the window below half a second, and x short of a second by more than the
  // window above it.
  logic                      upper;
  logic signed [   XS_W-1:0] final_x;
  logic signed [   XS_W-1:0] err;
  logic                      outside;
  logic                      hold_reject;
  logic                      window_reject;
  logic                      accept;
  logic                      reject;
  logic        [SINCE_W-1:0] since_accept_q;

  assign final_x       = XS_W'(final_q.x);
  assign upper         = (final_x >= HALF);
  assign err           = upper ? final_x - SECOND : final_x;
  assign outside       = upper ? (final_x < window_high_q) : (final_x > window_low_q);
  assign hold_reject   = final_hold_q || (last_valid_q && (since_accept_q < SINCE_FAR));
  assign window_reject = (servo_state_i == KT_TOD_STATE_LOCKED) && outside;
  assign accept        = final_valid_q && !final_load_q && !hold_reject && !window_reject;
  assign reject        = final_valid_q && !accept;

  assign sample_o      = '{valid: accept, err: KT_TOD_ERR_W'(err)};

  // ==========================================================================
  // Missing pulses
  // ==========================================================================
  // The difference from the reference is compared as one three-term sum. Its
  // sign is exact while the difference stays below 2^63, and the difference
  // never gets near that because the timer fires as it passes the timeout.
  logic [KT_TOD_TIME_W-1:0] time_q;
  logic [KT_TOD_TIME_W-1:0] miss_ref_q;
  logic [KT_TOD_TIME_W-1:0] timeout;
  logic [KT_TOD_TIME_W-1:0] miss_margin;

  assign timeout     = KT_TOD_TIME_W'({cfg_i.pps_timeout, {KT_TOD_OFRAC_W{1'b0}}});
  assign miss_margin = time_q - miss_ref_q - timeout - KT_TOD_TIME_W'(1);
  assign missing_o   = !miss_margin[KT_TOD_TIME_W-1];

  // ==========================================================================
  // References and last capture
  // ==========================================================================
  // A decision in the cycle of a missing pulse sets the reference last.
  point_t capture_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q         <= '0;
      miss_ref_q     <= '0;
      hold_ref_q     <= '0;
      last_valid_q   <= 1'b0;
      since_accept_q <= SINCE_FAR;
      capture_q      <= '0;
    end else begin
      time_q <= time_i;
      if (accept) begin
        miss_ref_q <= final_time_q;
      end else if (missing_o) begin
        miss_ref_q <= time_q;
      end
      if (accept) begin
        hold_ref_q     <= final_time_q;
        last_valid_q   <= 1'b1;
        since_accept_q <= SINCE_W'(DECIDE_DELAY + 1);
        capture_q      <= final_q;
      end else if (since_accept_q != SINCE_FAR) begin
        since_accept_q <= since_accept_q + SINCE_W'(1);
      end
    end
  end

  assign capture_o = '{
          sec: capture_q.sec,
          ns: capture_q.x[X_W-1:KT_TOD_OFRAC_W],
          frac: capture_q.x[KT_TOD_OFRAC_W-1:0]
      };

  // ==========================================================================
  // Counters
  // ==========================================================================
  localparam int unsigned CNT_ACCEPTED = 0;
  localparam int unsigned CNT_REJECTED = 1;
  localparam int unsigned CNT_GLITCHED = 2;
  localparam int unsigned CNT_MISSING = 3;
  localparam int unsigned NUM_COUNTERS = 4;

  logic [NUM_COUNTERS-1:0]                   events;
  logic [NUM_COUNTERS-1:0][KT_TOD_CNT_W-1:0] counter_q;

  assign events[CNT_ACCEPTED] = accept;
  assign events[CNT_REJECTED] = reject;
  assign events[CNT_GLITCHED] = glitch;
  assign events[CNT_MISSING]  = missing_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counter_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (clear_i) begin
          counter_q[i] <= '0;
        end else if (events[i] && (counter_q[i] != COUNT_MAX)) begin
          counter_q[i] <= counter_q[i] + KT_TOD_CNT_W'(1);
        end
      end
    end
  end

  assign accepted_o = counter_q[CNT_ACCEPTED];
  assign rejected_o = counter_q[CNT_REJECTED];
  assign glitched_o = counter_q[CNT_GLITCHED];
  assign missed_o   = counter_q[CNT_MISSING];

  // Only the 1PPS input fields of the configuration are read
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.period, cfg_i.servo_mode, cfg_i.step_mode, cfg_i.pps_out_enable,
                           cfg_i.freq_adj, cfg_i.freq_limit, cfg_i.kp, cfg_i.ki,
                           cfg_i.step_threshold, cfg_i.lock_threshold, cfg_i.unlock_threshold,
                           cfg_i.lock_count, cfg_i.pps_out_lead, cfg_i.pps_out_width};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off
  `KT_ASSERT(EdgesTwoApart, edge_taken |=> !edge_taken)
  `KT_ASSERT(EdgeNeedsHigh, edge_taken |-> level)
  `KT_ASSERT(GlitchNotEdge, !(glitch && edge_taken))
  `KT_ASSERT(CaptureNsInRange, raw_valid_q |-> (raw_q.x < X_W'(SECOND)))
  `KT_ASSERT(CompensatedInRange, comp_valid_q |-> (comp_q.x < X_W'(SECOND)))
  `KT_ASSERT(FinalInRange, final_valid_q |-> (final_q.x < X_W'(SECOND)))
  `KT_ASSERT(StepSumInRange, step_sum_q.x < X_W'(SECOND))
  `KT_ASSERT(StepBelowSecond, event_i.step |-> ((event_i.offset < KT_TOD_ERR_W'(SECOND)) && (event_i.offset > -KT_TOD_ERR_W'(SECOND))))
  `KT_ASSERT(DecisionAfterCapture, final_valid_q |-> $past(raw_valid_q, DECIDE_DELAY))
  `KT_ASSERT(SampleInHalfSecond, accept |-> ((err >= -HALF) && (err < HALF)))
  `KT_ASSERT(CaptureTaken, accept |=> (capture_q == $past(final_q)))
  `KT_ASSERT(CaptureHeld, !accept |=> $stable(capture_q))
  `KT_ASSERT_KNOWN(SampleKnown, sample_o.valid)
  `KT_ASSERT_KNOWN(MissingKnown, missing_o)
  `KT_ASSERT_KNOWN(OutputsKnown, {capture_o, accepted_o, rejected_o, glitched_o, missed_o})
  `KT_ASSERT_ALWAYS(QuietInReset, !rst_ni |-> (!sample_o.valid && (capture_o == '0)))

  `KT_COVER(EdgeEveryOtherCycle, edge_taken && $past(edge_taken, 2))
  `KT_COVER(StepOverCapture, tag_q[0].valid && event_i.step)
  `KT_COVER(LoadDiscards, final_valid_q && final_load_q)
  `KT_COVER(WindowRejects, final_valid_q && window_reject)
  `KT_COVER(MissingAtDecision, accept && missing_o)
  // verilog_format: on

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter_assert
    `KT_ASSERT(ClearedToZero, $past(clear_i) |-> (counter_q[i] == '0))
    `KT_ASSERT(StepOfOne,
               !$past(clear_i) |-> ((counter_q[i] - $past(counter_q[i])) <= KT_TOD_CNT_W'(1)))
  end

endmodule
