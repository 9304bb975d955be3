// ============================================================================
// kt_egress_admit.sv : egress admission, pacing credit and frame context
// ============================================================================
module kt_egress_admit
  import kt_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic         [KT_TIME_W-1:0] time_i,
  input  logic                         fab_rx_tvalid_i,
  output logic                         fab_rx_tready_o,
  input  logic         [KT_DATA_W-1:0] fab_rx_tdata_i,
  input  logic         [KT_KEEP_W-1:0] fab_rx_tkeep_i,
  input  logic                         fab_rx_tlast_i,
  // The class in the fabric sideband is ignored on egress, and link delay and
  // asymmetry come from the sideband rather than the configuration.
  /* verilator lint_off UNUSEDSIGNAL */
  input  kt_fab_user_t                 fab_rx_tuser_i,
  input  logic                         mac_ready_i,
  input  kt_cfg_t                      cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output kt_beat_t                     beat_o,
  output logic                         cut_o,
  output logic                         ctx_valid_o,
  output kt_ctx_t                      ctx_o,
  output logic                         ev_frame_in_o,
  output logic                         ev_drop_beat_o,
  output logic                         ev_gap_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Widths and limits
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned BYTES_W  = $clog2(KT_KEEP_W + 1);
  localparam int unsigned LENGTH_W = $clog2(KT_MIN_FRAME + KT_KEEP_W + 1);
  localparam int unsigned CHARGE_W = KT_CREDIT_W + 1;

  localparam logic [   LENGTH_W-1:0] MIN_FRAME = LENGTH_W'(KT_MIN_FRAME);
  localparam logic [KT_CREDIT_W-1:0] DRAIN     = KT_CREDIT_W'(KT_KEEP_W);
  // verilog_format: on

  // Admission needs a credit below one beat, and the largest end charge is a
  // padded minimum frame plus the largest overhead, less the beat drained.
  localparam int unsigned CREDIT_MAX = KT_MIN_FRAME + (2 ** KT_OVH_W - 1) - 1;

  if (CREDIT_MAX >= 2 ** KT_CREDIT_W) begin : g_credit_width_check
    $error("kt_egress_admit: KT_CREDIT_W cannot hold the largest credit");
  end

  // ==========================================================================
  // Ready register and transfer decode
  // ==========================================================================
  logic                   ready_q;
  logic [KT_CREDIT_W-1:0] credit_q;
  logic                   open_q;
  logic                   discard_q;
  logic                   discard_count_q;

  logic                   between;
  logic                   transfer;
  logic                   admit;
  logic                   stray;
  logic                   forward;
  logic                   cut;

  assign between         = !open_q && !discard_q;
  assign fab_rx_tready_o = !between || (ready_q && (credit_q < DRAIN));

  assign transfer        = fab_rx_tvalid_i && fab_rx_tready_o;
  assign admit           = between && transfer && fab_rx_tuser_i.sof;
  assign stray           = between && transfer && !fab_rx_tuser_i.sof;
  assign forward         = admit || (open_q && fab_rx_tvalid_i);
  assign cut             = open_q && !fab_rx_tvalid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= mac_ready_i;
    end
  end

  // ==========================================================================
  // Frame state
  // ==========================================================================
  logic open_d;
  logic discard_d;
  logic discard_count_d;

  always_comb begin
    open_d          = open_q;
    discard_d       = discard_q;
    discard_count_d = discard_count_q;

    if (admit) begin
      open_d = !fab_rx_tlast_i;
    end else if (cut) begin
      open_d          = 1'b0;
      discard_d       = 1'b1;
      discard_count_d = 1'b0;
    end else if (open_q && fab_rx_tlast_i) begin
      open_d = 1'b0;
    end else if (discard_q && transfer && fab_rx_tlast_i) begin
      discard_d = 1'b0;
    end else if (stray) begin
      discard_d       = !fab_rx_tlast_i;
      discard_count_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= 1'b0;
      discard_q       <= 1'b0;
      discard_count_q <= 1'b0;
    end else begin
      open_q          <= open_d;
      discard_q       <= discard_d;
      discard_count_q <= discard_count_d;
    end
  end

  // ==========================================================================
  // Pacing credit
  // ==========================================================================
  logic [    BYTES_W-1:0] beat_bytes;
  logic [   LENGTH_W-1:0] length_q;
  logic [   LENGTH_W-1:0] length_d;
  logic [   LENGTH_W-1:0] frame_length;
  logic [   LENGTH_W-1:0] lacking;
  logic [   CHARGE_W-1:0] credit_end;
  logic [KT_CREDIT_W-1:0] credit_idle;
  logic [KT_CREDIT_W-1:0] credit_first;
  logic [KT_CREDIT_W-1:0] credit_cut;
  logic [KT_CREDIT_W-1:0] credit_beat;
  logic [KT_CREDIT_W-1:0] credit_tail;
  logic [KT_CREDIT_W-1:0] credit_d;

  function automatic logic [KT_CREDIT_W-1:0] drain(input logic [CHARGE_W-1:0] credit);
    return (credit > CHARGE_W'(DRAIN)) ? KT_CREDIT_W'(credit - CHARGE_W'(DRAIN)) : '0;
  endfunction

  always_comb begin
    beat_bytes = '0;
    for (int lane = 0; lane < KT_KEEP_W; lane++) begin
      beat_bytes = beat_bytes + BYTES_W'(fab_rx_tkeep_i[lane]);
    end
  end

  // Bytes sent so far, counted up to the minimum frame
  always_comb begin
    frame_length = admit ? '0 : length_q;
    if (forward) begin
      frame_length = frame_length + LENGTH_W'(beat_bytes);
    end
    length_d = (frame_length < MIN_FRAME) ? frame_length : MIN_FRAME;
  end

  // The fabric's tvalid and tkeep arrive late, and tvalid also fans out to
  // the whole input register. Every term that does not wait for them comes
  // from registers, so only an add of the byte count, one compare and the
  // final select follow them. A last beat pays for its bytes and the padding,
  // which add up to what the frame still lacks of the minimum unless the beat
  // is longer.
  always_comb begin
    lacking      = (length_q < MIN_FRAME) ? MIN_FRAME - length_q : '0;
    credit_end   = CHARGE_W'(credit_q) + CHARGE_W'(cfg_i.overhead);
    credit_idle  = drain(CHARGE_W'(credit_q));
    credit_first = drain(credit_end + CHARGE_W'(MIN_FRAME));
    credit_cut   = drain(credit_end + CHARGE_W'(lacking));
    credit_beat  = drain(CHARGE_W'(credit_q) + CHARGE_W'(beat_bytes));
    credit_tail  = drain(credit_end + CHARGE_W'(beat_bytes));

    if (forward) begin
      if (!fab_rx_tlast_i) begin
        credit_d = credit_beat;
      end else if (admit) begin
        credit_d = credit_first;
      end else if (LENGTH_W'(beat_bytes) < lacking) begin
        credit_d = credit_cut;
      end else begin
        credit_d = credit_tail;
      end
    end else if (cut) begin
      credit_d = credit_cut;
    end else begin
      credit_d = credit_idle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      length_q <= '0;
    end else begin
      credit_q <= credit_d;
      length_q <= length_d;
    end
  end

  // ==========================================================================
  // Input register
  // ==========================================================================
  logic                 beat_valid_q;
  logic                 beat_sof_q;
  logic                 beat_last_q;
  logic                 beat_err_q;
  logic [KT_DATA_W-1:0] beat_data_q;
  logic [KT_KEEP_W-1:0] beat_keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_sof_q   <= 1'b0;
      beat_last_q  <= 1'b0;
      beat_err_q   <= 1'b0;
    end else begin
      beat_valid_q <= forward;
      beat_sof_q   <= admit;
      beat_last_q  <= forward && fab_rx_tlast_i;
      beat_err_q   <= forward && fab_rx_tlast_i && fab_rx_tuser_i.err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (forward) begin
      beat_data_q <= fab_rx_tdata_i;
      beat_keep_q <= fab_rx_tkeep_i;
    end
  end

  // A gap cuts the frame at the beat already taken
  always_comb begin
    beat_o.valid = beat_valid_q;
    beat_o.sof   = beat_sof_q;
    beat_o.data  = beat_data_q;
    beat_o.keep  = beat_keep_q;
    beat_o.last  = beat_last_q || cut;
    beat_o.err   = beat_err_q || cut;
  end

  assign cut_o = cut;

  // ==========================================================================
  // Frame context
  // ==========================================================================
  kt_ctx_t ctx_q;
  logic    ctx_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q       <= '0;
      ctx_valid_q <= 1'b0;
    end else begin
      ctx_valid_q <= admit;
      if (admit) begin
        ctx_q.tag            <= ctx_q.tag + 1'b1;
        ctx_q.mode           <= cfg_i.mode;
        ctx_q.departure      <= time_i;
        ctx_q.ingress        <= fab_rx_tuser_i.ts;
        ctx_q.link_delay     <= fab_rx_tuser_i.link_delay;
        ctx_q.asym           <= fab_rx_tuser_i.asym;
        ctx_q.latency        <= cfg_i.latency;
        ctx_q.latency_res    <= cfg_i.latency_res;
        ctx_q.rate_ratio     <= cfg_i.rate_ratio;
        ctx_q.rate_ratio_res <= cfg_i.rate_ratio_res;
      end
    end
  end

  assign ctx_valid_o = ctx_valid_q;
  assign ctx_o       = ctx_q;

  // ==========================================================================
  // Events
  // ==========================================================================
  logic drop_beat_q;
  logic gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_beat_q <= 1'b0;
      gap_q       <= 1'b0;
    end else begin
      drop_beat_q <= stray || (discard_q && discard_count_q && transfer);
      gap_q       <= cut;
    end
  end

  assign ev_frame_in_o  = ctx_valid_q;
  assign ev_drop_beat_o = drop_beat_q;
  assign ev_gap_o       = gap_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `KT_ASSERT(ReadyInsideFrame, open_q |-> fab_rx_tready_o)
  `KT_ASSERT(ReadyWhileDiscarding, discard_q |-> fab_rx_tready_o)
  `KT_ASSERT(OpenOrDiscard, !(open_q && discard_q))
  `KT_ASSERT(CreditBound, credit_q <= KT_CREDIT_W'(CREDIT_MAX))
  `KT_ASSERT(AdmitOnPermit, admit |-> ready_q && (credit_q < DRAIN))
  `KT_ASSERT(ContextAfterAdmit, admit |=> ctx_valid_o)
  `KT_ASSERT(ContextOnlyAfterAdmit, ctx_valid_o |-> $past(admit))
  `KT_ASSERT(ContextWithFirstBeat, ctx_valid_o == (beat_o.valid && beat_o.sof))
  `KT_ASSERT(ContextHeld, !ctx_valid_o |-> $stable(ctx_o))
  `KT_ASSERT(CutAfterBeat, cut |-> beat_valid_q && !beat_last_q)
  `KT_ASSERT(LengthBound, length_q <= MIN_FRAME)
  `KT_ASSERT(TvalidHeld, fab_rx_tvalid_i && !fab_rx_tready_o |=> fab_rx_tvalid_i)
  `KT_ASSERT(BeatHeld, fab_rx_tvalid_i && !fab_rx_tready_o |=> $stable({fab_rx_tdata_i,
                                                                        fab_rx_tkeep_i}))
  `KT_ASSERT(SidebandHeld, fab_rx_tvalid_i && !fab_rx_tready_o |=> $stable({fab_rx_tlast_i,
                                                                            fab_rx_tuser_i}))
  `KT_ASSERT_CLK(NoReadyInReset, !rst_ni |-> !fab_rx_tready_o, clk_i, 1'b1)
  `KT_ASSERT_KNOWN(ReadyKnown, fab_rx_tready_o)
  `KT_ASSERT_KNOWN(BeatControlKnown, {beat_o.valid, beat_o.sof, beat_o.last, beat_o.err})
  `KT_ASSERT_KNOWN(EventsKnown, {ctx_valid_o, ev_frame_in_o, ev_drop_beat_o, ev_gap_o})
  `KT_ASSERT(BeatKnown, beat_o.valid |-> !$isunknown(beat_o))
  `KT_COVER(CoverCut, cut)
  `KT_COVER(CoverCutFirstBeat, cut && beat_sof_q)
  `KT_COVER(CoverStray, stray)
  `KT_COVER(CoverOneBeatFrame, admit && fab_rx_tlast_i)
  `KT_COVER(CoverCreditWait, between && ready_q && fab_rx_tvalid_i && !fab_rx_tready_o)

endmodule
