// ============================================================================
// kt_pts_channel.sv : one direction of the PCS timestamp unit
// ============================================================================
module kt_pts_channel
  import kt_pts_pkg::*;
#(
  parameter bit RECEIVE = 1'b0
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic           [KT_PTS_TIME_W-1:0] time_i,
  input  kt_pts_slot_t                       tap_i,
  input  kt_pts_cfg_t                        cfg_i,
  input  logic                               cfg_valid_i,
  input  logic                               cfg_update_i,
  output logic                               stamp_valid_o,
  output logic           [KT_PTS_TIME_W-1:0] stamp_o,
  output kt_pts_flags_t                      stamp_flags_o,
  output kt_pts_status_t                     status_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned NUM_COUNTERS = KT_PTS_NUM_COUNTERS;

  localparam int unsigned CNT_STARTS       = 0;
  localparam int unsigned CNT_UNLOCKED     = 1;
  localparam int unsigned CNT_POINT_ERRORS = 2;
  localparam int unsigned CNT_MISPLACED    = 3;
  localparam int unsigned CNT_MISSING      = 4;
  localparam int unsigned CNT_BAD_HEADERS  = 5;

  localparam logic [KT_PTS_CNT_W-1:0] COUNT_MAX = '1;
  // verilog_format: on

  // ==========================================================================
  // S1: tap, time and configuration in use
  // ==========================================================================
  logic                                tap_valid_q;
  logic         [ KT_PTS_HEADER_W-1:0] tap_header_q;
  logic                                tap_mark_q;
  logic                                tap_align_q;
  logic         [KT_PTS_PAYLOAD_W-1:0] tap_payload_q;
  logic         [  KT_PTS_PHASE_W-1:0] tap_phase_q;
  kt_pts_slot_t                        tap_q;
  logic         [   KT_PTS_TIME_W-1:0] time_s1_q;
  kt_pts_cfg_t                         cfg_d;
  kt_pts_cfg_t                         cfg_q;
  logic                                cfg_valid_q;

  assign cfg_d = cfg_valid_i ? cfg_i : KT_PTS_CFG_RESET;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_q  <= 1'b0;
      tap_header_q <= '0;
      tap_mark_q   <= 1'b0;
      tap_align_q  <= 1'b0;
      cfg_q        <= KT_PTS_CFG_RESET;
      cfg_valid_q  <= 1'b0;
    end else begin
      tap_valid_q  <= tap_i.valid;
      tap_header_q <= tap_i.header;
      tap_mark_q   <= tap_i.mark;
      tap_align_q  <= tap_i.align;
      cfg_q        <= cfg_d;
      cfg_valid_q  <= cfg_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    tap_payload_q <= tap_i.payload;
    tap_phase_q   <= tap_i.phase;
    time_s1_q     <= time_i;
  end

  assign tap_q = '{
      valid: tap_valid_q,
      header: tap_header_q,
      payload: tap_payload_q,
      mark: tap_mark_q,
      align: tap_align_q,
      phase: tap_phase_q
    };

  // ==========================================================================
  // S2: configuration and time beside the descrambled slot
  // ==========================================================================
  // A stamp takes the configuration that was in use when its start block was
  // at the tap, so the start detector gets it delayed to S2 with the slot.
  logic signed [KT_PTS_TERM_W-1:0] delay_term_d;
  logic signed [KT_PTS_TERM_W-1:0] delay_term_s2_q;
  logic                            fec_s2_q;
  logic                            cfg_valid_s2_q;
  logic        [KT_PTS_TIME_W-1:0] time_s2_q;

  assign delay_term_d = RECEIVE ? -KT_PTS_TERM_W'(cfg_q.delay) : KT_PTS_TERM_W'(cfg_q.delay);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_term_s2_q <= '0;
      fec_s2_q        <= 1'b0;
      cfg_valid_s2_q  <= 1'b0;
    end else begin
      delay_term_s2_q <= delay_term_d;
      fec_s2_q        <= cfg_q.fec;
      cfg_valid_s2_q  <= cfg_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    time_s2_q <= time_s1_q;
  end

  // ==========================================================================
  // Descrambler and slot tracker
  // ==========================================================================
  kt_pts_slot_t                     slot_s2;
  logic                             fresh_s2;
  logic         [KT_PTS_SLOT_W-1:0] count_s2;
  logic                             lock_s2;
  logic                             misplaced_s2;
  logic                             missing_s2;

  kt_pts_descrambler u_descrambler (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .bypass_i(cfg_q.bypass),
    .slot_i  (tap_q),
    .slot_o  (slot_s2),
    .fresh_o (fresh_s2)
  );

  kt_pts_slot_tracker u_slot_tracker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .fec_i      (cfg_q.fec),
    .slot_i     (tap_q),
    .count_o    (count_s2),
    .lock_o     (lock_s2),
    .misplaced_o(misplaced_s2),
    .missing_o  (missing_s2)
  );

  // ==========================================================================
  // Start detector
  // ==========================================================================
  logic          point_valid;
  kt_pts_point_t point;
  logic          bad_header;

  kt_pts_start_detect #(
    .RECEIVE(RECEIVE)
  ) u_start_detect (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .slot_i          (slot_s2),
    .fresh_i         (fresh_s2),
    .count_i         (count_s2),
    .lock_i          (lock_s2),
    .time_i          (time_s2_q),
    .cfg_fec_i       (fec_s2_q),
    .cfg_delay_term_i(delay_term_s2_q),
    .cfg_valid_i     (cfg_valid_s2_q),
    .point_valid_o   (point_valid),
    .point_o         (point),
    .bad_header_o    (bad_header)
  );

  // ==========================================================================
  // Stamp arithmetic
  // ==========================================================================
  logic ctrl_s2;

  assign ctrl_s2 = slot_s2.valid && (slot_s2.header != KT_PTS_HDR_DATA);

  kt_pts_stamp_calc #(
    .RECEIVE(RECEIVE)
  ) u_stamp_calc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .point_valid_i(point_valid),
    .point_i      (point),
    .ctrl_i       (ctrl_s2),
    .stamp_valid_o(stamp_valid_o),
    .stamp_o      (stamp_o),
    .stamp_flags_o(stamp_flags_o)
  );

  // ==========================================================================
  // Counter clear
  // ==========================================================================
  // The counters restart at the first copy after either reset, and at every
  // copy that brings a new clear number. The clear count tells the register
  // file which changes of a counter are clears.
  logic [KT_PTS_SEQ_W-1:0] seq_q;
  logic [KT_PTS_SEQ_W-1:0] clear_count_q;
  logic                    counter_clear;

  assign counter_clear = cfg_update_i && (!cfg_valid_q || (cfg_i.clear_seq != seq_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q         <= '0;
      clear_count_q <= '0;
    end else begin
      if (cfg_update_i) begin
        seq_q <= cfg_i.clear_seq;
      end
      if (counter_clear) begin
        clear_count_q <= clear_count_q + KT_PTS_SEQ_W'(1);
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic [NUM_COUNTERS-1:0]                   events;
  logic [NUM_COUNTERS-1:0][KT_PTS_CNT_W-1:0] counter_q;

  assign events[CNT_STARTS]       = stamp_valid_o;
  assign events[CNT_UNLOCKED]     = stamp_valid_o && stamp_flags_o.unlocked;
  assign events[CNT_POINT_ERRORS] = stamp_valid_o && stamp_flags_o.point_error;
  assign events[CNT_MISPLACED]    = misplaced_s2;
  assign events[CNT_MISSING]      = missing_s2;
  assign events[CNT_BAD_HEADERS]  = bad_header;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counter_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (counter_clear) begin
          counter_q[i] <= '0;
        end else if (events[i] && (counter_q[i] != COUNT_MAX)) begin
          counter_q[i] <= counter_q[i] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Last stamp
  // ==========================================================================
  logic          [KT_PTS_TIME_W-1:0] last_stamp_q;
  kt_pts_flags_t                     last_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_stamp_q <= '0;
      last_flags_q <= '0;
    end else if (stamp_valid_o) begin
      last_stamp_q <= stamp_o;
      last_flags_q <= stamp_flags_o;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  always_comb begin
    status_o.counters.starts       = counter_q[CNT_STARTS];
    status_o.counters.unlocked     = counter_q[CNT_UNLOCKED];
    status_o.counters.point_errors = counter_q[CNT_POINT_ERRORS];
    status_o.counters.misplaced    = counter_q[CNT_MISPLACED];
    status_o.counters.missing      = counter_q[CNT_MISSING];
    status_o.counters.bad_headers  = counter_q[CNT_BAD_HEADERS];
    status_o.last_stamp            = last_stamp_q;
    status_o.last_flags            = last_flags_q;
    status_o.lock                  = lock_s2;
    status_o.align                 = tap_q.align;
    status_o.configured            = cfg_valid_i;
    status_o.clear_count           = clear_count_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (NUM_COUNTERS != $bits(kt_pts_counters_t) / KT_PTS_CNT_W) begin : g_counter_check
    $error(
      "kt_pts_channel: %0d counters for a status of %0d",
      NUM_COUNTERS,
      $bits(
        kt_pts_counters_t
      ) / KT_PTS_CNT_W
    );
  end

  // verilog_format: off
  `KT_ASSERT(ConfigResetWhileInvalid, !cfg_valid_q |-> (cfg_q == KT_PTS_CFG_RESET))
  `KT_ASSERT(DelayTermFollowsConfig, delay_term_s2_q == (RECEIVE ? -$past(KT_PTS_TERM_W'(cfg_q.delay)) : $past(KT_PTS_TERM_W'(cfg_q.delay))))
  `KT_ASSERT(UpdateOnlyWithCopy, cfg_update_i |-> cfg_valid_i)
  `KT_ASSERT(ClearOnlyOnCopy, counter_clear |-> cfg_update_i)
  `KT_ASSERT(FirstCopyClears, (cfg_update_i && !cfg_valid_q) |-> counter_clear)
  `KT_ASSERT(ClearCounted, counter_clear |=> (clear_count_q == $past(clear_count_q) + KT_PTS_SEQ_W'(1)))
  `KT_ASSERT(NumberTakenOnCopy, cfg_update_i |=> (seq_q == $past(cfg_i.clear_seq)))
  `KT_ASSERT(NumberHeldOtherwise, !cfg_update_i |=> $stable(seq_q))
  `KT_ASSERT(StampAfterTapSlot, stamp_valid_o |-> $past(tap_i.valid, KT_PTS_LATENCY))
  `KT_ASSERT(LastStampTaken, stamp_valid_o |=> ((last_stamp_q == $past(stamp_o)) && (last_flags_q == $past(stamp_flags_o))))
  `KT_ASSERT(LastStampHeld, !stamp_valid_o |=> ($stable(last_stamp_q) && $stable(last_flags_q)))
  `KT_ASSERT_KNOWN(StatusKnown, status_o)
  `KT_ASSERT_KNOWN(ControlKnown, {cfg_valid_i, cfg_update_i, counter_clear, events})
  // verilog_format: on

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter_assert
    `KT_ASSERT(ClearedToZero, $past(counter_clear) |-> (counter_q[i] == '0))
    `KT_ASSERT(NeverDecreases, !$past(counter_clear) |-> (counter_q[i] >= $past(counter_q[i])))
    `KT_ASSERT(StepOfOne,
               !$past(counter_clear) |-> ((counter_q[i] - $past(counter_q[i])) <= KT_PTS_CNT_W'(1)))
    `KT_ASSERT(CountsOnlyEvents,
               (!$past(counter_clear) && !$past(events[i])) |-> $stable(counter_q[i]))
    `KT_ASSERT(
      Saturates,
      ($past(counter_q[i]) == COUNT_MAX && !$past(counter_clear)) |-> (counter_q[i] == COUNT_MAX))
  end

  // A stamp needs its point block at the tap after the reset was released
`ifndef KT_NO_ASSERT
  logic [KT_PTS_LATENCY-1:0] up_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_history_q <= '0;
    end else begin
      up_history_q <= {up_history_q[KT_PTS_LATENCY-2:0], 1'b1};
    end
  end

  `KT_ASSERT(NoStampSoonAfterReset, stamp_valid_o |-> &up_history_q)
`endif

  `KT_ASSERT_ALWAYS(QuietInReset, !rst_ni |-> !stamp_valid_o)

  `KT_COVER(ClearMeetsEvent, counter_clear && (|events))
  `KT_COVER(ClearOnNumber, counter_clear && cfg_valid_q)
  `KT_COVER(BackToBackStamps, stamp_valid_o && $past(stamp_valid_o))

endmodule
