// ============================================================================
// kt_pts_start_detect.sv : frame starts, point blocks and receive decoder
// ============================================================================
module kt_pts_start_detect
  import kt_pts_pkg::*;
#(
  parameter bit RECEIVE = 1'b0
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  kt_pts_slot_t                      slot_i,
  input  logic                              fresh_i,
  input  logic          [KT_PTS_SLOT_W-1:0] count_i,
  input  logic                              lock_i,
  input  logic          [KT_PTS_TIME_W-1:0] time_i,
  input  logic                              cfg_fec_i,
  input  logic signed   [KT_PTS_TERM_W-1:0] cfg_delay_term_i,
  input  logic                              cfg_valid_i,
  output logic                              point_valid_o,
  output kt_pts_point_t                     point_o,
  output logic                              bad_header_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Types and functions
  // ==========================================================================
  // Start taken, waiting for its point block
  typedef struct packed {
    logic                            lane4;
    logic                            fresh;
    logic                            align;
    logic                            cfg_valid;
    logic                            fec;
    logic signed [KT_PTS_TERM_W-1:0] delay_term;
  } start_t;

  function automatic kt_pts_block_e block_class(input logic [KT_PTS_HEADER_W-1:0] header,
                                                input logic [7:0] block_type);
    kt_pts_block_e block;
    if (header == KT_PTS_HDR_DATA) begin
      block = KT_PTS_BLK_D;
    end else if (header != KT_PTS_HDR_CTRL) begin
      block = KT_PTS_BLK_E;
    end else begin
      case (block_type)
        KT_PTS_BT_IDLE, KT_PTS_BT_OS_CTRL, KT_PTS_BT_OS_CTRL4, KT_PTS_BT_OS_OS: begin
          block = KT_PTS_BLK_C;
        end
        KT_PTS_BT_START4, KT_PTS_BT_OS_START4, KT_PTS_BT_START0: begin
          block = KT_PTS_BLK_S;
        end
        KT_PTS_BT_TERM0, KT_PTS_BT_TERM1, KT_PTS_BT_TERM2, KT_PTS_BT_TERM3,
        KT_PTS_BT_TERM4, KT_PTS_BT_TERM5, KT_PTS_BT_TERM6, KT_PTS_BT_TERM7: begin
          block = KT_PTS_BLK_T;
        end
        default: block = KT_PTS_BLK_E;
      endcase
    end
    return block;
  endfunction

  // Receive state after a block, where a terminate needs the class of the
  // block after it
  function automatic kt_pts_rx_state_e rx_next(
    input kt_pts_rx_state_e state, input kt_pts_block_e block, input kt_pts_block_e next_block);
    kt_pts_rx_state_e next_state;
    logic             next_is_start;
    next_is_start = (next_block == KT_PTS_BLK_C) || (next_block == KT_PTS_BLK_S);
    next_state    = KT_PTS_RX_E;
    case (state)
      KT_PTS_RX_INIT, KT_PTS_RX_C, KT_PTS_RX_T: begin
        if (block == KT_PTS_BLK_C) begin
          next_state = KT_PTS_RX_C;
        end else if (block == KT_PTS_BLK_S) begin
          next_state = KT_PTS_RX_D;
        end
      end
      KT_PTS_RX_D: begin
        if (block == KT_PTS_BLK_D) begin
          next_state = KT_PTS_RX_D;
        end else if (block == KT_PTS_BLK_T && next_is_start) begin
          next_state = KT_PTS_RX_T;
        end
      end
      default: begin
        if (block == KT_PTS_BLK_C) begin
          next_state = KT_PTS_RX_C;
        end else if (block == KT_PTS_BLK_D) begin
          next_state = KT_PTS_RX_D;
        end else if (block == KT_PTS_BLK_T && next_is_start) begin
          next_state = KT_PTS_RX_T;
        end
      end
    endcase
    return next_state;
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================
  kt_pts_block_e block;
  logic          is_start;
  logic          start_pass;
  logic          point_take;
  logic          point_unlocked;
  start_t        start;

  logic          pending_d;
  logic          pending_q;
  start_t        pending_start_q;

  kt_pts_point_t point_d;
  kt_pts_point_t point_q;
  logic          point_valid_q;
  logic          bad_header_d;
  logic          bad_header_q;

  logic          unused_slot;

  assign unused_slot = ^{slot_i.payload[KT_PTS_PAYLOAD_W-1:8], slot_i.mark};

  // ==========================================================================
  // Block class
  // ==========================================================================
  assign block       = block_class(slot_i.header, slot_i.payload[7:0]);
  assign is_start    = slot_i.valid && (block == KT_PTS_BLK_S);

  // ==========================================================================
  // Frame start decision
  // ==========================================================================
  if (RECEIVE) begin : g_receive
    kt_pts_rx_state_e state_d;
    kt_pts_rx_state_e state_q;
    kt_pts_rx_state_e state_before;
    logic             held_d;
    logic             held_q;
    kt_pts_block_e    held_class_d;
    kt_pts_block_e    held_class_q;
    logic             decode;
    logic             state_open;

    // The last decoded block is held until the next one gives its successor
    // class, and state_q is the decoder state before that held block.
    assign decode       = slot_i.valid && slot_i.align;
    assign state_before = held_q ? rx_next(state_q, held_class_q, block) : state_q;
    assign state_open   = state_before inside {KT_PTS_RX_INIT, KT_PTS_RX_C, KT_PTS_RX_T};
    assign start_pass   = decode && (block == KT_PTS_BLK_S) && state_open;

    always_comb begin
      state_d      = state_q;
      held_d       = held_q;
      held_class_d = held_class_q;

      if (!slot_i.align) begin
        state_d = KT_PTS_RX_INIT;
        held_d  = 1'b0;
      end else if (slot_i.valid) begin
        state_d      = state_before;
        held_d       = 1'b1;
        held_class_d = block;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q      <= KT_PTS_RX_INIT;
        held_q       <= 1'b0;
        held_class_q <= KT_PTS_BLK_C;
      end else begin
        state_q      <= state_d;
        held_q       <= held_d;
        held_class_q <= held_class_d;
      end
    end

    // verilog_format: off
    `KT_ASSERT(RxStateLegal,
               state_q inside {KT_PTS_RX_INIT, KT_PTS_RX_C, KT_PTS_RX_D, KT_PTS_RX_T, KT_PTS_RX_E})
    `KT_ASSERT(RxHeldClassLegal,
               held_class_q inside {KT_PTS_BLK_C, KT_PTS_BLK_S, KT_PTS_BLK_T, KT_PTS_BLK_D,
                                    KT_PTS_BLK_E})
    `KT_ASSERT(RxNoStartWithoutAlign, !slot_i.align |-> !start_pass)
    `KT_ASSERT(RxStartAfterStartDropped,
               (decode && held_q && held_class_q == KT_PTS_BLK_S) |-> !start_pass)
    `KT_ASSERT(RxAlignLowResets, !slot_i.align |=> (state_q == KT_PTS_RX_INIT && !held_q))
    `KT_COVER(RxStartAfterTerminate,
              start_pass && held_q && held_class_q == KT_PTS_BLK_T && state_q != KT_PTS_RX_INIT)
    `KT_COVER(RxStartDropped, decode && block == KT_PTS_BLK_S && !start_pass)
    // verilog_format: on
  end else begin : g_transmit
    assign start_pass = is_start;
  end

  // ==========================================================================
  // Pending start
  // ==========================================================================
  assign start.lane4      = (slot_i.payload[7:0] != KT_PTS_BT_START0);
  assign start.fresh      = fresh_i;
  assign start.align      = slot_i.align;
  assign start.cfg_valid  = cfg_valid_i;
  assign start.fec        = cfg_fec_i;
  assign start.delay_term = cfg_delay_term_i;

  assign point_take       = slot_i.valid && pending_q;

  always_comb begin
    pending_d = pending_q;
    if (start_pass) begin
      pending_d = 1'b1;
    end else if (slot_i.valid) begin
      pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= pending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_pass) begin
      pending_start_q <= start;
    end
  end

  // ==========================================================================
  // Point record
  // ==========================================================================
  assign point_unlocked = (pending_start_q.fec && !lock_i) || !pending_start_q.align ||
                          !slot_i.align || pending_start_q.fresh;

  always_comb begin
    point_d.time_value         = time_i;
    point_d.delay_term         = pending_start_q.delay_term;
    point_d.fec                = pending_start_q.fec;
    point_d.slot               = count_i;
    point_d.phase              = slot_i.phase;
    point_d.flags.point_error  = (slot_i.header != KT_PTS_HDR_DATA);
    point_d.flags.unconfigured = !pending_start_q.cfg_valid;
    point_d.flags.unlocked     = point_unlocked;
    point_d.flags.lane4        = pending_start_q.lane4;
  end

  assign bad_header_d = slot_i.valid && slot_i.align &&
                        (slot_i.header != KT_PTS_HDR_DATA) && (slot_i.header != KT_PTS_HDR_CTRL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_valid_q <= 1'b0;
      bad_header_q  <= 1'b0;
    end else begin
      point_valid_q <= point_take;
      bad_header_q  <= bad_header_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (point_take) begin
      point_q <= point_d;
    end
  end

  assign point_valid_o = point_valid_q;
  assign point_o       = point_q;
  assign bad_header_o  = bad_header_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off
  `KT_ASSERT(StartNeedsSlot, start_pass |-> is_start)
  `KT_ASSERT(PointOnNextSlot, (pending_q && slot_i.valid) |=> point_valid_o)
  `KT_ASSERT(PointNeedsStart, !(pending_q && slot_i.valid) |=> !point_valid_o)
  `KT_ASSERT(PendingHeldOverGaps, (pending_q && !slot_i.valid) |=> pending_q)
  `KT_ASSERT(PointHeader,
             point_valid_o |-> (point_o.flags.point_error ==
                                ($past(slot_i.header) != KT_PTS_HDR_DATA)))
  `KT_ASSERT(PointTime, point_valid_o |-> (point_o.time_value == $past(time_i)))
  `KT_ASSERT(BadHeaderCause, bad_header_o |-> $past(slot_i.valid && slot_i.align))
  `KT_ASSERT_KNOWN(ControlKnown, {point_valid_o, bad_header_o, pending_q})
  `KT_ASSERT(PointKnown, point_valid_o |-> !$isunknown(point_o))

  `KT_COVER(StartIsPoint, point_take && start_pass)
  `KT_COVER(PointAfterGap, $past(pending_q && !slot_i.valid) && point_take)
  `KT_COVER(PointError, point_valid_o && point_o.flags.point_error)

  // verilog_format: on

endmodule
