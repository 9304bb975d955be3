// ============================================================================
// kt_pts_stamp_calc.sv : stamp arithmetic from a point record
// ============================================================================
module kt_pts_stamp_calc
  import kt_pts_pkg::*;
#(
  parameter bit RECEIVE = 1'b0
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              point_valid_i,
  input  kt_pts_point_t                     point_i,
  input  logic                              ctrl_i,
  output logic                              stamp_valid_o,
  output logic          [KT_PTS_TIME_W-1:0] stamp_o,
  output kt_pts_flags_t                     stamp_flags_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned STAGES    = 7;                   // point_valid_i to stamp_valid_o
  localparam int unsigned HISTORY   = KT_PTS_GROUP;        // control bits kept behind the point
  localparam int unsigned GROUP_W   = KT_PTS_SLOT_W - 2;
  localparam int unsigned HALF_W    = KT_PTS_TIME_W / 2;
  localparam int unsigned TERM_W    = KT_PTS_TERM_W;
  localparam int unsigned OFFSET_W  = KT_PTS_OFFSET_W;
  localparam int unsigned UI_TERM_W = KT_PTS_PROD_W - KT_PTS_FRAC_W;

  localparam int unsigned NEIGHBOURS    = 5;                 // high half -2 to +2
  localparam int          NEIGHBOUR_LOW = 2;

  localparam logic signed [KT_PTS_UI_W:0] UI = $signed({1'b0, KT_PTS_UI});
  // verilog_format: on

  // ==========================================================================
  // Control history
  // ==========================================================================
  // Bit k holds ctrl_i of k + 1 cycles ago. In the cycle of point_valid_i,
  // bit 0 is the point block and bits 1 to 3 are the three blocks before it.
  logic [HISTORY-1:0] ctrl_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_history_q <= '0;
    end else begin
      ctrl_history_q <= {ctrl_history_q[HISTORY-2:0], ctrl_i};
    end
  end

  // ==========================================================================
  // Stage 4: delta without x, group state so far
  // ==========================================================================
  logic        [       GROUP_W-1:0] point_group;
  logic        [               1:0] point_block;
  logic                             control_before;
  logic                             next_in_group;

  logic signed [KT_PTS_COUNT_W-1:0] delta_fec;
  logic signed [KT_PTS_COUNT_W-1:0] delta_plain;
  logic signed [KT_PTS_COUNT_W-1:0] lane_offset;

  assign point_group = point_i.slot[KT_PTS_SLOT_W-1:2];
  assign point_block = point_i.slot[1:0];

  always_comb begin
    control_before = 1'b0;
    for (int k = 1; k < HISTORY; k++) begin
      if (k <= int'(point_block)) begin
        control_before = control_before || ctrl_history_q[k];
      end
    end
  end

  // The block right after the point is in the group unless the point is block 3
  assign next_in_group = (point_block != 2'd3);

  assign lane_offset = point_i.flags.lane4 ? KT_PTS_COUNT_W'(4 * KT_PTS_LANE_W) : '0;
  assign delta_plain = KT_PTS_COUNT_W'(2) + lane_offset;
  assign delta_fec   = KT_PTS_COUNT_W'(1) + lane_offset
                     - KT_PTS_COUNT_W'(7 * point_group) - KT_PTS_COUNT_W'({point_block, 1'b0});

  logic                               s4_valid_q;
  logic signed   [KT_PTS_COUNT_W-1:0] s4_delta_q;
  logic          [KT_PTS_PHASE_W-1:0] s4_phase_q;
  logic                               s4_fec_q;
  logic          [               1:0] s4_block_q;
  logic                               s4_blocked_q;
  logic                               s4_after_q;
  logic          [ KT_PTS_TIME_W-1:0] s4_time_q;
  logic signed   [        TERM_W-1:0] s4_term_q;
  kt_pts_flags_t                      s4_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= point_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_delta_q   <= point_i.fec ? delta_fec : delta_plain;
    s4_phase_q   <= point_i.phase;
    s4_fec_q     <= point_i.fec;
    s4_block_q   <= point_block;
    s4_blocked_q <= control_before || ctrl_history_q[0];
    s4_after_q   <= next_in_group && ctrl_i;
    s4_time_q    <= point_i.time_value;
    s4_term_q    <= point_i.delay_term;
    s4_flags_q   <= point_i.flags;
  end

  // ==========================================================================
  // Stage 5: phase applied
  // ==========================================================================
  logic signed [KT_PTS_COUNT_W-1:0] phase_signed;
  logic signed [KT_PTS_COUNT_W-1:0] base_count;

  assign phase_signed = $signed({{(KT_PTS_COUNT_W - KT_PTS_PHASE_W) {1'b0}}, s4_phase_q});
  assign base_count   = RECEIVE ? (s4_delta_q - phase_signed) : (s4_delta_q + phase_signed);

  logic                               s5_valid_q;
  logic signed   [KT_PTS_COUNT_W-1:0] s5_base_q;
  logic                               s5_fec_q;
  logic                               s5_third_in_group_q;
  logic                               s5_blocked_q;
  logic                               s5_after_q;
  logic          [ KT_PTS_TIME_W-1:0] s5_time_q;
  logic signed   [        TERM_W-1:0] s5_term_q;
  kt_pts_flags_t                      s5_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_base_q           <= base_count;
    s5_fec_q            <= s4_fec_q;
    s5_third_in_group_q <= (s4_block_q == 2'd0);
    s5_blocked_q        <= s4_blocked_q;
    s5_after_q          <= s4_after_q || ((s4_block_q <= 2'd1) && ctrl_i);
    s5_time_q           <= s4_time_q;
    s5_term_q           <= s4_term_q;
    s5_flags_q          <= s4_flags_q;
  end

  // ==========================================================================
  // Stage 6: x resolved, UI count
  // ==========================================================================
  // ctrl_i now carries the third block after the point, the last one that
  // can share its group.
  logic                             group_x;
  logic signed [KT_PTS_COUNT_W-1:0] ui_count;

  assign group_x  = s5_fec_q && !s5_blocked_q && (s5_after_q || (s5_third_in_group_q && ctrl_i));
  assign ui_count = s5_base_q + (group_x ? KT_PTS_COUNT_W'(4) : '0);

  logic                               s6_valid_q;
  logic signed   [KT_PTS_COUNT_W-1:0] s6_count_q;
  logic          [ KT_PTS_TIME_W-1:0] s6_time_q;
  logic signed   [        TERM_W-1:0] s6_term_q;
  kt_pts_flags_t                      s6_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s6_count_q <= ui_count;
    s6_time_q  <= s5_time_q;
    s6_term_q  <= s5_term_q;
    s6_flags_q <= s5_flags_q;
  end

  // ==========================================================================
  // Stage 7: count times UI
  // ==========================================================================
  // The product of the widest count takes 37 bits, so 38 signed bits are exact
  logic signed [KT_PTS_PROD_W-1:0] product;

  assign product = s6_count_q * UI;

  logic                              s7_valid_q;
  logic signed   [KT_PTS_PROD_W-1:0] s7_product_q;
  logic          [KT_PTS_TIME_W-1:0] s7_time_q;
  logic signed   [       TERM_W-1:0] s7_term_q;
  kt_pts_flags_t                     s7_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s7_product_q <= product;
    s7_time_q    <= s6_time_q;
    s7_term_q    <= s6_term_q;
    s7_flags_q   <= s6_flags_q;
  end

  // ==========================================================================
  // Stage 8: rounded UI term plus delay term
  // ==========================================================================
  // Adding 2^15 before the floor only carries into bit 16 when bit 15 is set,
  // so the rounding bit goes in as the carry of the one add.
  logic signed [UI_TERM_W-1:0] ui_term;
  logic signed [ OFFSET_W-1:0] offset;

  assign ui_term = s7_product_q[KT_PTS_PROD_W-1:KT_PTS_FRAC_W];
  assign offset  = OFFSET_W'(ui_term) + OFFSET_W'(s7_term_q)
                 + OFFSET_W'(s7_product_q[KT_PTS_FRAC_W-1]);

  // The high half of the time only ever moves by -2 to +2, so its neighbours
  // are formed here, off the offset's path, and the later stages only select.
  logic [HALF_W-1:0] time_high;

  assign time_high = s7_time_q[KT_PTS_TIME_W-1:HALF_W];

  logic                              s8_valid_q;
  logic signed   [     OFFSET_W-1:0] s8_offset_q;
  logic          [       HALF_W-1:0] s8_time_low_q;
  logic          [       HALF_W-1:0] s8_high_q      [NEIGHBOURS];
  kt_pts_flags_t                     s8_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid_q <= 1'b0;
    end else begin
      s8_valid_q <= s7_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s8_offset_q   <= offset;
    s8_time_low_q <= s7_time_q[HALF_W-1:0];
    s8_flags_q    <= s7_flags_q;
    for (int k = 0; k < NEIGHBOURS; k++) begin
      s8_high_q[k] <= time_high + HALF_W'(k - NEIGHBOUR_LOW);
    end
  end

  // ==========================================================================
  // Stage 9: low half of the time add, high half for both carries
  // ==========================================================================
  // The offset above the low half is -2 to +1, so the high half is selected
  // from the precomputed neighbours for a carry of 0 and of 1, and the last
  // stage only picks one. A ripple chain through the offset's sign missed the
  // clock in the router's timing.
  logic [         HALF_W:0] low_sum;
  logic [OFFSET_W-HALF_W-1:0] offset_top;
  logic [       HALF_W-1:0] high_sum_0;
  logic [       HALF_W-1:0] high_sum_1;

  assign low_sum    = {1'b0, s8_time_low_q} + {1'b0, s8_offset_q[HALF_W-1:0]};
  assign offset_top = s8_offset_q[OFFSET_W-1:HALF_W];

  always_comb begin
    high_sum_0 = s8_high_q[NEIGHBOUR_LOW];
    high_sum_1 = s8_high_q[NEIGHBOUR_LOW+1];
    unique case (offset_top)
      2'b10: begin
        high_sum_0 = s8_high_q[NEIGHBOUR_LOW-2];
        high_sum_1 = s8_high_q[NEIGHBOUR_LOW-1];
      end
      2'b11: begin
        high_sum_0 = s8_high_q[NEIGHBOUR_LOW-1];
        high_sum_1 = s8_high_q[NEIGHBOUR_LOW];
      end
      2'b00: begin
        high_sum_0 = s8_high_q[NEIGHBOUR_LOW];
        high_sum_1 = s8_high_q[NEIGHBOUR_LOW+1];
      end
      default: begin
        high_sum_0 = s8_high_q[NEIGHBOUR_LOW+1];
        high_sum_1 = s8_high_q[NEIGHBOUR_LOW+2];
      end
    endcase
  end

  logic                       s9_valid_q;
  logic          [HALF_W-1:0] s9_low_q;
  logic                       s9_carry_q;
  logic          [HALF_W-1:0] s9_high_0_q;
  logic          [HALF_W-1:0] s9_high_1_q;
  kt_pts_flags_t              s9_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s9_valid_q <= 1'b0;
    end else begin
      s9_valid_q <= s8_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s9_low_q    <= low_sum[HALF_W-1:0];
    s9_carry_q  <= low_sum[HALF_W];
    s9_high_0_q <= high_sum_0;
    s9_high_1_q <= high_sum_1;
    s9_flags_q  <= s8_flags_q;
  end

  // ==========================================================================
  // Stage 10: carry select, stamp register
  // ==========================================================================
  logic [HALF_W-1:0] high_sum;

  assign high_sum = s9_carry_q ? s9_high_1_q : s9_high_0_q;

  logic                              stamp_valid_q;
  logic          [KT_PTS_TIME_W-1:0] stamp_q;
  kt_pts_flags_t                     stamp_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_valid_q <= 1'b0;
    end else begin
      stamp_valid_q <= s9_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stamp_q       <= {high_sum, s9_low_q};
    stamp_flags_q <= s9_flags_q;
  end

  assign stamp_valid_o = stamp_valid_q;
  assign stamp_o       = stamp_q;
  assign stamp_flags_o = stamp_flags_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off
  `KT_ASSERT(StampAfterPoint, point_valid_i |-> ##STAGES stamp_valid_o)
  `KT_ASSERT(NoStampWithoutPoint, stamp_valid_o |-> $past(point_valid_i, STAGES))
  `KT_ASSERT(FlagsPassed, point_valid_i |-> ##STAGES (stamp_flags_o == $past(point_i.flags, STAGES)))
  `KT_ASSERT(SlotInCodeword, (point_valid_i && point_i.fec) |-> (point_i.slot < KT_PTS_SLOT_W'(KT_PTS_SLOTS)))
  `KT_ASSERT(CountInRange, s6_valid_q |-> ((s6_count_q >= -KT_PTS_COUNT_W'(265)) && (s6_count_q <= KT_PTS_COUNT_W'(164))))
  `KT_ASSERT(NoXWithoutFec, (s5_valid_q && !s5_fec_q) |-> !group_x)
  `KT_ASSERT_KNOWN(ValidKnown, {point_valid_i, stamp_valid_o, ctrl_history_q})
  `KT_ASSERT(PointKnown, point_valid_i |-> !$isunknown(point_i))
  `KT_ASSERT(StampKnown, stamp_valid_o |-> !$isunknown({stamp_o, stamp_flags_o}))
  // verilog_format: on

  // Without a point in the last STAGES cycles since reset, the pipeline is empty
`ifndef KT_NO_ASSERT
  logic [STAGES-1:0] up_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_history_q <= '0;
    end else begin
      up_history_q <= {up_history_q[STAGES-2:0], 1'b1};
    end
  end

  `KT_ASSERT(NoStampSoonAfterReset, stamp_valid_o |-> &up_history_q)
`endif

  `KT_COVER(BackToBack, stamp_valid_o && $past(stamp_valid_o))
  `KT_COVER(GroupXSet, s5_valid_q && group_x)

endmodule
