// ============================================================================
// kt_pts_stamps_sva.sv : frame start and stamp properties for simulation
// ============================================================================

// ============================================================================
// Reference of frame starts and point blocks
// ============================================================================
// Also read by the proof harness. The reference takes the tap inputs into
// two registers of its own and decides in the cycle in which the channel's
// start detector sees the same slot, so a solver can pair the two states.
// Every output therefore describes the slot that was at the tap two cycles
// before.
module kt_pts_stamps_model
  import kt_pts_pkg::*;
#(
  parameter bit RECEIVE = 1'b0
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  kt_pts_slot_t tap_i,
  input  kt_pts_cfg_t  cfg_i,
  input  logic         cfg_valid_i,
  output logic         start_o,
  output logic         point_o,
  output logic         lane4_o,
  output logic         unconfigured_o,
  output logic         point_error_o,
  output logic         repeat_point_o
);

  function automatic kt_pts_block_e classify(input logic [KT_PTS_HEADER_W-1:0] header,
                                             input logic [7:0] block_type);
    if (header == 2'b01) begin
      return KT_PTS_BLK_D;
    end
    if (header != 2'b10) begin
      return KT_PTS_BLK_E;
    end
    case (block_type)
      8'h1E, 8'h2D, 8'h4B, 8'h55: return KT_PTS_BLK_C;
      8'h33, 8'h66, 8'h78: return KT_PTS_BLK_S;
      8'h87, 8'h99, 8'hAA, 8'hB4, 8'hCC, 8'hD2, 8'hE1, 8'hFF: return KT_PTS_BLK_T;
      default: return KT_PTS_BLK_E;
    endcase
  endfunction

  // ==========================================================================
  // First register: slot and bypass in use
  // ==========================================================================
  logic                       valid1_q;
  logic [KT_PTS_HEADER_W-1:0] header1_q;
  logic                       align1_q;
  logic                       bypass1_q;
  logic                       cfg_valid1_q;
  logic [               32:0] payload1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q     <= 1'b0;
      header1_q    <= '0;
      align1_q     <= 1'b0;
      bypass1_q    <= 1'b0;
      cfg_valid1_q <= 1'b0;
    end else begin
      valid1_q     <= tap_i.valid;
      header1_q    <= tap_i.header;
      align1_q     <= tap_i.align;
      bypass1_q    <= cfg_valid_i && cfg_i.bypass;
      cfg_valid1_q <= cfg_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    payload1_q <= tap_i.payload[32:0];
  end

  // ==========================================================================
  // Block type
  // ==========================================================================
  // Bit i of the clear type is s(i) ^ s(i-39) ^ s(i-58), and for the first
  // byte of a slot both older bits lie in the previous valid slot (its bits
  // 25 to 32 and 6 to 13).
  logic       bypass_before_q;
  logic       restart;
  logic [7:0] back39_q;
  logic [7:0] back58_q;
  logic [7:0] type1;

  assign restart = !align1_q || (bypass1_q != bypass_before_q);
  assign type1   = bypass1_q ? payload1_q[7:0] : (payload1_q[7:0] ^ back39_q ^ back58_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_before_q <= 1'b0;
      back39_q        <= '0;
      back58_q        <= '0;
    end else begin
      bypass_before_q <= bypass1_q;
      if (restart) begin
        back39_q <= '0;
        back58_q <= '0;
      end else if (valid1_q) begin
        back39_q <= payload1_q[32:25];
        back58_q <= payload1_q[13:6];
      end
    end
  end

  // ==========================================================================
  // Second register: clear slot
  // ==========================================================================
  logic                       valid2_q;
  logic [KT_PTS_HEADER_W-1:0] header2_q;
  logic                       align2_q;
  logic                       cfg_valid2_q;
  logic [                7:0] type2_q;
  kt_pts_block_e              block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q     <= 1'b0;
      header2_q    <= '0;
      align2_q     <= 1'b0;
      cfg_valid2_q <= 1'b0;
    end else begin
      valid2_q     <= valid1_q;
      header2_q    <= header1_q;
      align2_q     <= align1_q;
      cfg_valid2_q <= cfg_valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    type2_q <= type1;
  end

  assign block = classify(header2_q, type2_q);

  // ==========================================================================
  // Frame starts
  // ==========================================================================
  logic decode;

  assign decode = valid2_q && align2_q;

  if (RECEIVE) begin : g_receive
    // The last decoded block is kept with the state before it, because the
    // next state after a terminate needs the class of the block after it.
    kt_pts_rx_state_e state_q;
    logic             last_q;
    kt_pts_block_e    last_block_q;
    kt_pts_rx_state_e state_now;

    function automatic kt_pts_rx_state_e after(input kt_pts_rx_state_e state,
                                               input kt_pts_block_e done,
                                               input kt_pts_block_e next);
      logic settled;
      settled = (next == KT_PTS_BLK_C) || (next == KT_PTS_BLK_S);
      if ((state == KT_PTS_RX_INIT) || (state == KT_PTS_RX_C) || (state == KT_PTS_RX_T)) begin
        case (done)
          KT_PTS_BLK_C: return KT_PTS_RX_C;
          KT_PTS_BLK_S: return KT_PTS_RX_D;
          default:      return KT_PTS_RX_E;
        endcase
      end
      if (state == KT_PTS_RX_D) begin
        case (done)
          KT_PTS_BLK_D: return KT_PTS_RX_D;
          KT_PTS_BLK_T: return settled ? KT_PTS_RX_T : KT_PTS_RX_E;
          default:      return KT_PTS_RX_E;
        endcase
      end
      case (done)
        KT_PTS_BLK_C: return KT_PTS_RX_C;
        KT_PTS_BLK_D: return KT_PTS_RX_D;
        KT_PTS_BLK_T: return settled ? KT_PTS_RX_T : KT_PTS_RX_E;
        default:      return KT_PTS_RX_E;
      endcase
    endfunction

    assign state_now = last_q ? after(state_q, last_block_q, block) : state_q;
    assign start_o   = decode && (block == KT_PTS_BLK_S)
                    && ((state_now == KT_PTS_RX_INIT) || (state_now == KT_PTS_RX_C)
                        || (state_now == KT_PTS_RX_T));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q      <= KT_PTS_RX_INIT;
        last_q       <= 1'b0;
        last_block_q <= KT_PTS_BLK_C;
      end else if (!align2_q) begin
        state_q <= KT_PTS_RX_INIT;
        last_q  <= 1'b0;
      end else if (valid2_q) begin
        state_q      <= state_now;
        last_q       <= 1'b1;
        last_block_q <= block;
      end
    end
  end else begin : g_transmit
    assign start_o = valid2_q && (block == KT_PTS_BLK_S);
  end

  // ==========================================================================
  // Point blocks
  // ==========================================================================
  // The point block is the next valid slot after the start, aligned or not
  logic pending_q;
  logic lane4_q;
  logic unconfigured_q;

  assign point_o        = valid2_q && pending_q;
  assign lane4_o        = lane4_q;
  assign unconfigured_o = unconfigured_q;
  assign point_error_o  = header2_q != 2'b01;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (start_o) begin
      pending_q <= 1'b1;
    end else if (valid2_q) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_o) begin
      lane4_q        <= type2_q != 8'h78;
      unconfigured_q <= !cfg_valid2_q;
    end
  end

  // ==========================================================================
  // Start right after a start
  // ==========================================================================
  // A decoded start block whose previous valid slot was a decoded start block
  // is flagged at its point block, whatever the decoder state.
  logic after_start_q;
  logic repeat_pending_q;
  logic repeat_start;

  assign repeat_start   = decode && (block == KT_PTS_BLK_S) && after_start_q;
  assign repeat_point_o = valid2_q && repeat_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_start_q    <= 1'b0;
      repeat_pending_q <= 1'b0;
    end else begin
      if (!align2_q) begin
        after_start_q <= 1'b0;
      end else if (valid2_q) begin
        after_start_q <= block == KT_PTS_BLK_S;
      end

      if (repeat_start) begin
        repeat_pending_q <= 1'b1;
      end else if (valid2_q) begin
        repeat_pending_q <= 1'b0;
      end
    end
  end

endmodule

// ============================================================================
// Properties
// ============================================================================
module kt_pts_stamps_sva
  import kt_pts_pkg::*;
#(
  parameter bit RECEIVE = 1'b0
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  kt_pts_slot_t                 tap_i,
  input  kt_pts_cfg_t                  cfg_i,
  input  logic                         cfg_valid_i,
  input  logic                         stamp_valid_i,
  input  kt_pts_flags_t                stamp_flags_i,
  output int unsigned                  failures_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned N       = KT_PTS_LATENCY;
  localparam int unsigned LAG     = 2;                     // reference behind the tap
  localparam int unsigned WAIT    = N - LAG;
  localparam int unsigned COUNT_W = $clog2(N + 2) + 2;

  localparam logic [COUNT_W-1:0] IN_FLIGHT_MAX = COUNT_W'(WAIT + 1);
  // verilog_format: on

  // ==========================================================================
  // Failure count
  // ==========================================================================
  int unsigned failures;

  initial begin
    failures = 0;
  end

  assign failures_o = failures;

  function automatic void fail(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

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
  // Starts minus stamps
  // ==========================================================================
  logic [COUNT_W-1:0] started_q;
  logic [COUNT_W-1:0] stamped_q;
  logic [COUNT_W-1:0] in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
      stamped_q <= '0;
    end else begin
      started_q <= started_q + COUNT_W'(start);
      stamped_q <= stamped_q + COUNT_W'(stamp_valid_i);
    end
  end

  assign in_flight = started_q - stamped_q;

  // ==========================================================================
  // Stamps
  // ==========================================================================
  // A point block seen LAG cycles after the tap is due WAIT cycles later.
  // The tags make a swap of two stamps in flight visible, so exact latency
  // with matching tags gives the order of the starts.
  // verilog_format: off
  StampForStart: assert property (@(posedge clk_i) disable iff (!rst_ni || !$sampled(rst_ni))
    point |-> ##WAIT stamp_valid_i)
  else fail("StampForStart");

  StampOnlyForStart: assert property (@(posedge clk_i) disable iff (!rst_ni || !$sampled(rst_ni))
    stamp_valid_i |-> $past(point, WAIT))
  else fail("StampOnlyForStart");

  StampTags: assert property (@(posedge clk_i) disable iff (!rst_ni || !$sampled(rst_ni))
    point |-> ##WAIT (stamp_flags_i.lane4        == $past(lane4, WAIT))
               && (stamp_flags_i.unconfigured == $past(unconfigured, WAIT))
               && (stamp_flags_i.point_error  == $past(point_error, WAIT)))
  else fail("StampTags");

  InFlightBound: assert property (@(posedge clk_i) disable iff (!rst_ni || !$sampled(rst_ni))
    in_flight <= IN_FLIGHT_MAX)
  else fail("InFlightBound");

  if (RECEIVE) begin : g_receive
    RepeatNotStamped: assert property (@(posedge clk_i) disable iff (!rst_ni || !$sampled(rst_ni))
      repeat_point |-> ##WAIT !stamp_valid_i)
    else fail("RepeatNotStamped");
  end
  // verilog_format: on

endmodule
