// ============================================================================
// kt_pts_stamps_props.sv : frame start to stamp proof harness
// ============================================================================

// ============================================================================
// One channel with its reference
// ============================================================================
module kt_pts_stamps_side
  import kt_pts_pkg::*;
#(
  parameter bit RECEIVE = 1'b0
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic          [KT_PTS_TIME_W-1:0] time_i,
  input  kt_pts_slot_t                      tap_i,
  input  kt_pts_cfg_t                       cfg_i,
  input  logic                              cfg_valid_i,
  input  logic                              cfg_update_i,
  output logic                              stamp_valid_o,
  output kt_pts_flags_t                     stamp_flags_o,
  output logic                              stamp_before_o,
  output logic                              due_o,
  output kt_pts_flags_t                     due_flags_o,
  output logic                              repeat_due_o,
  output logic          [              4:0] in_flight_o,
  output logic                              scrambler_paired_o,
  output logic                              pending_paired_o,
  output logic                              decoder_paired_o,
  output logic                              count_paired_o,
  output logic                              repeat_paired_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned N       = KT_PTS_LATENCY;
  localparam int unsigned LAG     = 2;                     // reference behind the tap
  localparam int unsigned COUNT_W = $bits(in_flight_o);
  // verilog_format: on

  // ==========================================================================
  // Channel
  // ==========================================================================
  logic                     stamp_valid;
  logic [KT_PTS_TIME_W-1:0] stamp;
  kt_pts_flags_t            stamp_flags;
  kt_pts_status_t           status;

  kt_pts_channel #(
    .RECEIVE(RECEIVE)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .time_i       (time_i),
    .tap_i        (tap_i),
    .cfg_i        (cfg_i),
    .cfg_valid_i  (cfg_valid_i),
    .cfg_update_i (cfg_update_i),
    .stamp_valid_o(stamp_valid),
    .stamp_o      (stamp),
    .stamp_flags_o(stamp_flags),
    .status_o     (status)
  );

  assign stamp_valid_o = stamp_valid;
  assign stamp_flags_o = stamp_flags;

  // ==========================================================================
  // Reference
  // ==========================================================================
  logic start;
  logic point;
  logic lane4;
  logic unconfigured;
  logic point_error;
  logic repeat_point;

  kt_pts_stamps_model #(
    .RECEIVE(RECEIVE)
  ) u_model (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tap_i         (tap_i),
    .cfg_i         (cfg_i),
    .cfg_valid_i   (cfg_valid_i),
    .start_o       (start),
    .point_o       (point),
    .lane4_o       (lane4),
    .unconfigured_o(unconfigured),
    .point_error_o (point_error),
    .repeat_point_o(repeat_point)
  );

  // ==========================================================================
  // Point blocks of the last N cycles
  // ==========================================================================
  // Entry k holds the slot that was at the tap k cycles back, and entry N is
  // due now. The reference fills entry LAG.
  typedef struct packed {
    logic          point;
    logic          repeat_point;
    kt_pts_flags_t flags;
  } entry_t;

  entry_t entry;
  entry_t line_q[LAG+1:N];

  always_comb begin
    entry                    = '0;
    entry.point              = point;
    entry.repeat_point       = repeat_point;
    entry.flags.lane4        = point && lane4;
    entry.flags.unconfigured = point && unconfigured;
    entry.flags.point_error  = point && point_error;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = LAG + 1; k <= N; k++) begin
        line_q[k] <= '0;
      end
    end else begin
      line_q[LAG+1] <= entry;
      for (int k = LAG + 2; k <= N; k++) begin
        line_q[k] <= line_q[k-1];
      end
    end
  end

  assign due_o        = line_q[N].point;
  assign due_flags_o  = line_q[N].flags;
  assign repeat_due_o = line_q[N].repeat_point;

  // ==========================================================================
  // Starts minus stamps
  // ==========================================================================
  // Both counts wrap, and only their difference is compared
  logic [COUNT_W-1:0] started_q;
  logic [COUNT_W-1:0] stamped_q;
  logic               stamp_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q      <= '0;
      stamped_q      <= '0;
      stamp_before_q <= 1'b0;
    end else begin
      started_q      <= started_q + COUNT_W'(start);
      stamped_q      <= stamped_q + COUNT_W'(stamp_valid);
      stamp_before_q <= stamp_valid;
    end
  end

  assign in_flight_o    = started_q - stamped_q;
  assign stamp_before_o = stamp_before_q;

  // ==========================================================================
  // Reference paired with the channel
  // ==========================================================================
  // Induction starts from any state, so it is told how the reference's own
  // registers match the channel's: descrambler history and bypass, pending
  // start with its tags, receive decoder, and the count of stamps in flight.
  logic [COUNT_W-1:0] points_in_line;

  always_comb begin
    points_in_line = COUNT_W'(u_model.pending_q);
    for (int k = LAG + 1; k <= N; k++) begin
      points_in_line = points_in_line + COUNT_W'(line_q[k].point);
    end
  end

  assign scrambler_paired_o = (u_model.bypass_before_q == u_dut.u_descrambler.bypass_q)
                           && (u_model.back39_q == u_dut.u_descrambler.history_q[26:19])
                           && (u_model.back58_q == u_dut.u_descrambler.history_q[7:0]);

  assign pending_paired_o   = (u_model.pending_q == u_dut.u_start_detect.pending_q)
                           && (!u_model.pending_q
                               || ((u_model.lane4_q == u_dut.u_start_detect.pending_start_q.lane4)
                                   && (u_model.unconfigured_q
                                       != u_dut.u_start_detect.pending_start_q.cfg_valid)));

  assign count_paired_o     = in_flight_o == points_in_line;

  if (RECEIVE) begin : g_receive
    assign decoder_paired_o =
        (u_model.g_receive.state_q == u_dut.u_start_detect.g_receive.state_q)
        && (u_model.g_receive.last_q == u_dut.u_start_detect.g_receive.held_q)
        && (!u_model.g_receive.last_q
            || (u_model.g_receive.last_block_q == u_dut.u_start_detect.g_receive.held_class_q));

    assign repeat_paired_o =
        (u_model.after_start_q
         == (u_model.g_receive.last_q && (u_model.g_receive.last_block_q == KT_PTS_BLK_S)))
        && (!u_model.repeat_pending_q || !u_model.pending_q);
  end else begin : g_transmit
    assign decoder_paired_o = 1'b1;
    assign repeat_paired_o  = 1'b1;
  end

endmodule

// ============================================================================
// Harness
// ============================================================================
module kt_pts_stamps_props
  import kt_pts_pkg::*;
(
  input logic                     clk_i,
  input logic                     tx_rst_ni,
  input logic                     rx_rst_ni,
  input logic [KT_PTS_TIME_W-1:0] tx_time_i,
  input logic [KT_PTS_TIME_W-1:0] rx_time_i,
  input kt_pts_slot_t             tx_tap_i,
  input kt_pts_slot_t             rx_tap_i,
  input kt_pts_cfg_t              tx_cfg_i,
  input kt_pts_cfg_t              rx_cfg_i,
  input logic                     tx_cfg_valid_i,
  input logic                     rx_cfg_valid_i,
  input logic                     tx_cfg_update_i,
  input logic                     rx_cfg_update_i
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  // Starts are counted LAG cycles after the tap, so at most one pending start
  // and one point block in each of the N - LAG cycles after that are in
  // flight.
  // verilog_format: off
  localparam int unsigned LAG           = 2;
  localparam logic [4:0]  IN_FLIGHT_MAX = 5'(KT_PTS_LATENCY - LAG + 1);
  // verilog_format: on

  // ==========================================================================
  // Channels
  // ==========================================================================
  logic          tx_stamp_valid;
  kt_pts_flags_t tx_stamp_flags;
  logic          tx_stamp_before;
  logic          tx_due;
  kt_pts_flags_t tx_due_flags;
  logic          tx_repeat_due;
  logic [4:0]    tx_in_flight;
  logic          tx_scrambler_paired;
  logic          tx_pending_paired;
  logic          tx_decoder_paired;
  logic          tx_count_paired;
  logic          tx_repeat_paired;

  logic          rx_stamp_valid;
  kt_pts_flags_t rx_stamp_flags;
  logic          rx_stamp_before;
  logic          rx_due;
  kt_pts_flags_t rx_due_flags;
  logic          rx_repeat_due;
  logic [4:0]    rx_in_flight;
  logic          rx_scrambler_paired;
  logic          rx_pending_paired;
  logic          rx_decoder_paired;
  logic          rx_count_paired;
  logic          rx_repeat_paired;

  kt_pts_stamps_side #(
    .RECEIVE(1'b0)
  ) u_tx (
    .clk_i         (clk_i),
    .rst_ni        (tx_rst_ni),
    .time_i        (tx_time_i),
    .tap_i         (tx_tap_i),
    .cfg_i         (tx_cfg_i),
    .cfg_valid_i   (tx_cfg_valid_i),
    .cfg_update_i  (tx_cfg_update_i),
    .stamp_valid_o (tx_stamp_valid),
    .stamp_flags_o (tx_stamp_flags),
    .stamp_before_o(tx_stamp_before),
    .due_o         (tx_due),
    .due_flags_o   (tx_due_flags),
    .repeat_due_o  (tx_repeat_due),
    .in_flight_o   (tx_in_flight),
    .scrambler_paired_o(tx_scrambler_paired),
    .pending_paired_o  (tx_pending_paired),
    .decoder_paired_o  (tx_decoder_paired),
    .count_paired_o    (tx_count_paired),
    .repeat_paired_o   (tx_repeat_paired)
  );

  kt_pts_stamps_side #(
    .RECEIVE(1'b1)
  ) u_rx (
    .clk_i         (clk_i),
    .rst_ni        (rx_rst_ni),
    .time_i        (rx_time_i),
    .tap_i         (rx_tap_i),
    .cfg_i         (rx_cfg_i),
    .cfg_valid_i   (rx_cfg_valid_i),
    .cfg_update_i  (rx_cfg_update_i),
    .stamp_valid_o (rx_stamp_valid),
    .stamp_flags_o (rx_stamp_flags),
    .stamp_before_o(rx_stamp_before),
    .due_o         (rx_due),
    .due_flags_o   (rx_due_flags),
    .repeat_due_o  (rx_repeat_due),
    .in_flight_o   (rx_in_flight),
    .scrambler_paired_o(rx_scrambler_paired),
    .pending_paired_o  (rx_pending_paired),
    .decoder_paired_o  (rx_decoder_paired),
    .count_paired_o    (rx_count_paired),
    .repeat_paired_o   (rx_repeat_paired)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Both channels start in reset and may be reset again at any time. Tap
  // traffic, time and configuration are free in every cycle, and only the
  // mirror rule that an update comes with a valid copy is kept.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // verilog_format: off
  TxResetFirst:  assume property (@(posedge clk_i) !first_q || !tx_rst_ni);
  RxResetFirst:  assume property (@(posedge clk_i) !first_q || !rx_rst_ni);
  TxUpdateValid: assume property (@(posedge clk_i) !tx_cfg_update_i || tx_cfg_valid_i);
  RxUpdateValid: assume property (@(posedge clk_i) !rx_cfg_update_i || rx_cfg_valid_i);
  // verilog_format: on

  // ==========================================================================
  // Transmit
  // ==========================================================================
  // A point block at the tap N cycles ago has its stamp now, and no other
  // stamp is sent. Tags from the start and the point block make a swap of
  // two stamps in flight visible, so this also gives their order.
  // verilog_format: off
  TxStampForStart: assert property (@(posedge clk_i) disable iff (!tx_rst_ni)
    !tx_due || tx_stamp_valid);

  TxStampOnlyForStart: assert property (@(posedge clk_i) disable iff (!tx_rst_ni)
    !tx_stamp_valid || tx_due);

  TxStampTags: assert property (@(posedge clk_i) disable iff (!tx_rst_ni)
    !tx_stamp_valid
    || ((tx_stamp_flags.lane4 == tx_due_flags.lane4)
        && (tx_stamp_flags.unconfigured == tx_due_flags.unconfigured)
        && (tx_stamp_flags.point_error == tx_due_flags.point_error)));

  TxInFlightBound: assert property (@(posedge clk_i) disable iff (!tx_rst_ni)
    tx_in_flight <= IN_FLIGHT_MAX);
  // verilog_format: on

  // ==========================================================================
  // Receive
  // ==========================================================================
  // verilog_format: off
  RxStampForStart: assert property (@(posedge clk_i) disable iff (!rx_rst_ni)
    !rx_due || rx_stamp_valid);

  RxStampOnlyForStart: assert property (@(posedge clk_i) disable iff (!rx_rst_ni)
    !rx_stamp_valid || rx_due);

  RxStampTags: assert property (@(posedge clk_i) disable iff (!rx_rst_ni)
    !rx_stamp_valid
    || ((rx_stamp_flags.lane4 == rx_due_flags.lane4)
        && (rx_stamp_flags.unconfigured == rx_due_flags.unconfigured)
        && (rx_stamp_flags.point_error == rx_due_flags.point_error)));

  RxInFlightBound: assert property (@(posedge clk_i) disable iff (!rx_rst_ni)
    rx_in_flight <= IN_FLIGHT_MAX);

  // A start block in the valid slot right after a decoded start block is
  // never stamped. This reads the tap directly and not the reference decoder.
  RxRepeatNotStamped: assert property (@(posedge clk_i) disable iff (!rx_rst_ni)
    !rx_repeat_due || !rx_stamp_valid);
  // verilog_format: on

  // ==========================================================================
  // Harness lemmas
  // ==========================================================================
  // verilog_format: off
  TxScramblerPaired: assert property (@(posedge clk_i) disable iff (!tx_rst_ni)
    tx_scrambler_paired);

  TxPendingPaired: assert property (@(posedge clk_i) disable iff (!tx_rst_ni)
    tx_pending_paired);

  TxInFlightCount: assert property (@(posedge clk_i) disable iff (!tx_rst_ni)
    tx_count_paired);

  RxScramblerPaired: assert property (@(posedge clk_i) disable iff (!rx_rst_ni)
    rx_scrambler_paired);

  RxPendingPaired: assert property (@(posedge clk_i) disable iff (!rx_rst_ni)
    rx_pending_paired);

  RxInFlightCount: assert property (@(posedge clk_i) disable iff (!rx_rst_ni)
    rx_count_paired);

  RxDecoderPaired: assert property (@(posedge clk_i) disable iff (!rx_rst_ni)
    rx_decoder_paired);

  RxRepeatPaired: assert property (@(posedge clk_i) disable iff (!rx_rst_ni)
    rx_repeat_paired);
  // verilog_format: on

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // verilog_format: off
  TxCoverBackToBack: cover property (@(posedge clk_i) disable iff (!tx_rst_ni)
    tx_stamp_valid && tx_stamp_before && tx_stamp_flags.lane4);

  TxCoverFull: cover property (@(posedge clk_i) disable iff (!tx_rst_ni)
    tx_in_flight == IN_FLIGHT_MAX);

  RxCoverStamp: cover property (@(posedge clk_i) disable iff (!rx_rst_ni)
    rx_stamp_valid && rx_stamp_flags.lane4 && !rx_stamp_flags.point_error);

  RxCoverPairOneStamp: cover property (@(posedge clk_i) disable iff (!rx_rst_ni)
    rx_repeat_due && rx_stamp_before);

  RxCoverBackToBack: cover property (@(posedge clk_i) disable iff (!rx_rst_ni)
    rx_stamp_valid && rx_stamp_before);
  // verilog_format: on

endmodule
