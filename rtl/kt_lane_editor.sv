// ============================================================================
// kt_lane_editor.sv : egress edit plans, byte-lane editor and stomp
// ============================================================================
module kt_lane_editor
  import kt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Admission context, one cycle after admission
  input logic                    ctx_valid_i,
  input logic     [KT_TAG_W-1:0] ctx_tag_i,
  input kt_mode_e                ctx_mode_i,

  // Stage 0, the admission input register
  input logic                 intake_valid_i,
  input logic                 intake_sof_i,
  input logic                 intake_last_i,
  input logic [KT_KEEP_W-1:0] intake_keep_i,
  input logic                 intake_cut_i,

  // Egress parser
  input logic                         verdict_valid_i,
  input kt_parse_t                    verdict_i,
  input logic      [KT_BEATIDX_W-1:0] verdict_beat_i,

  // Delta holding register
  input logic                    hold_valid_i,
  input logic     [KT_TAG_W-1:0] hold_tag_i,
  input kt_mode_e                hold_mode_i,
  input logic                    hold_in_range_i,
  input logic                    hold_check_err_i,
  input logic                    hold_mismatch_i,
  output logic                   hold_release_o,
  output logic    [KT_TAG_W-1:0] hold_release_tag_o,

  // Correction adder
  output logic                 capture_o,
  output logic [          2:0] corr_lane_o,
  output logic                 sync_o,
  output logic                 start_o,
  output logic                 check_o,
  input  logic                 sum_ready_i,
  input  logic [KT_CORR_W-1:0] new_corr_i,
  input  logic                 overflow_i,
  input  logic                 corr_mismatch_i,

  // Checksum repair
  output logic                 csum_capture_o,
  output logic [          1:0] csum_word_o,
  output logic                 csum_start_o,
  output logic                 ipv4_o,
  input  logic [KT_CSUM_W-1:0] csum_i,
  input  logic                 csum_valid_i,

  // Last delay stage
  input kt_beat_t beat_i,

  // MAC transmit
  output logic                 mac_tx_tvalid_o,
  output logic [KT_DATA_W-1:0] mac_tx_tdata_o,
  output logic [KT_KEEP_W-1:0] mac_tx_tkeep_o,
  output logic                 mac_tx_tlast_o,
  output logic                 mac_tx_stomp_o,

  // Events
  output logic ev_frame_out_o,
  output logic ev_corrected_o,
  output logic ev_saturated_o,
  output logic ev_corr_err_o,
  output logic ev_range_err_o,
  output logic ev_runt_o,
  output logic ev_fab_err_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Schedule
  // ==========================================================================
  // Ages count cycles from admission. Beat k sits in stage 0 at age k + 1
  // and at the editor at age k + 9.
  // verilog_format: off
  localparam int unsigned PLANS  = 2;
  localparam int unsigned PTR_W  = $clog2(PLANS);
  localparam int unsigned WINDOW = 2 * KT_KEEP_W;

  localparam logic [KT_AGE_W-1:0] AGE_CREATED = KT_AGE_W'(2);
  localparam logic [KT_AGE_W-1:0] AGE_HOLD    = KT_AGE_W'(KT_DELTA_CYCLE);
  localparam logic [KT_AGE_W-1:0] AGE_EDITOR  = KT_AGE_W'(KT_DELAY_STAGES + 1);
  localparam logic [KT_AGE_W-1:0] AGE_MAX     = '1;

  localparam logic [KT_OFFSET_W-1:0] CORR_L2   = KT_OFFSET_W'(22);
  localparam logic [KT_OFFSET_W-1:0] CORR_IPV4 = KT_OFFSET_W'(50);
  localparam logic [KT_OFFSET_W-1:0] CORR_IPV6 = KT_OFFSET_W'(70);
  localparam logic [KT_OFFSET_W-1:0] CSUM_GAP  = KT_OFFSET_W'(10);
  // verilog_format: on

  // Input register, delay stages and output register make up the latency
  if (KT_DELAY_STAGES + 2 != KT_EGR_LATENCY) begin : g_latency_check
    $error(
        "kt_lane_editor: %0d delay stages do not give a latency of %0d",
        KT_DELAY_STAGES,
        KT_EGR_LATENCY
    );
  end

  function automatic logic is_udp(input kt_encap_e encap);
    return (encap == KT_ENCAP_IPV4) || (encap == KT_ENCAP_IPV6);
  endfunction

  function automatic logic corrects(input kt_mode_e mode, input logic ptp, input kt_msg_e msg);
    logic event_msg;
    event_msg = (msg == KT_MSG_SYNC) || (msg == KT_MSG_DELAY_REQ) || (msg == KT_MSG_PDELAY_REQ)
             || (msg == KT_MSG_PDELAY_RESP);
    unique case (mode)
      KT_MODE_E2E: return ptp && event_msg;
      KT_MODE_P2P: return ptp && (msg == KT_MSG_SYNC);
      default:     return 1'b0;
    endcase
  endfunction

  // ==========================================================================
  // Plan slots
  // ==========================================================================
  kt_plan_t                plan_q     [PLANS];
  kt_plan_t                plan_d     [PLANS];
  logic     [   PTR_W-1:0] write_q;
  logic     [   PTR_W-1:0] write_d;
  logic     [   PTR_W-1:0] read_q;
  logic     [   PTR_W-1:0] read_d;
  logic     [   PTR_W-1:0] newest;
  kt_plan_t                front;
  logic                    pop;

  logic     [KT_AGE_W-1:0] capture_age[PLANS];
  logic     [KT_AGE_W-1:0] add_age    [PLANS];
  logic     [KT_AGE_W-1:0] fill_age   [PLANS];
  logic     [   PLANS-1:0] udp;
  logic     [   PLANS-1:0] capture;
  logic     [   PLANS-1:0] start;
  logic     [   PLANS-1:0] sum_first;
  logic     [   PLANS-1:0] check;
  logic     [   PLANS-1:0] csum_start;

  assign newest = write_q - 1'b1;
  assign front  = plan_q[read_q];
  assign pop    = beat_i.valid && beat_i.last;

  // Fields that only the intake side reads
  logic unused_front;
  assign unused_front = ^{front.mode, front.open, front.encap};

  // Schedule of each slot. Beat c is in stage 0 at the capture, the adder
  // starts once the old value is registered and the delta is held, and beat
  // c-2 reaches the editor at the fill age.
  always_comb begin
    for (int i = 0; i < PLANS; i++) begin
      capture_age[i] = KT_AGE_W'(plan_q[i].corr_beat) + KT_AGE_W'(1);
      add_age[i] = capture_age[i] + KT_AGE_W'(1);
      if (add_age[i] < AGE_HOLD) begin
        add_age[i] = AGE_HOLD;
      end
      fill_age[i] = KT_AGE_W'(plan_q[i].corr_beat) + KT_AGE_W'(KT_DELAY_STAGES - 1);
      udp[i] = is_udp(plan_q[i].encap);

      capture[i] = plan_q[i].valid && plan_q[i].corrected && plan_q[i].open
          && (plan_q[i].age == capture_age[i])
          && (!intake_last_i || intake_keep_i[plan_q[i].corr_lane-1'b1]);
      start[i] = plan_q[i].valid && plan_q[i].complete && hold_in_range_i
          && (plan_q[i].age == add_age[i]);
      sum_first[i] = plan_q[i].edit && (plan_q[i].age == add_age[i] + KT_AGE_W'(2));
      check[i] = plan_q[i].edit && (plan_q[i].age >= add_age[i] + KT_AGE_W'(2))
          && (plan_q[i].age <= fill_age[i] + KT_AGE_W'(2));
      csum_start[i] = sum_first[i] && udp[i];
    end
  end

  // Slot updates
  always_comb begin
    for (int i = 0; i < PLANS; i++) begin
      plan_d[i] = plan_q[i];

      if (plan_q[i].valid && (plan_q[i].age != AGE_MAX)) begin
        plan_d[i].age = plan_q[i].age + 1'b1;
      end

      // Frame end at stage 0
      if (plan_q[i].open && intake_last_i) begin
        plan_d[i].open = 1'b0;
        plan_d[i].cut  = intake_cut_i;
      end

      // Verdict for the newest frame
      if (verdict_valid_i && (PTR_W'(i) == newest)) begin
        plan_d[i].decided   = 1'b1;
        plan_d[i].corrected = corrects(plan_q[i].mode, verdict_i.ptp, verdict_i.msg_type);
        plan_d[i].encap     = verdict_i.encap;
        plan_d[i].corr_beat = KT_BEATIDX_W'((verdict_i.corr_offset + KT_OFFSET_W'(7)) >> 3);
        plan_d[i].corr_lane = verdict_i.corr_offset[2:0];
        plan_d[i].csum_word = verdict_i.csum_offset[2:1];
      end

      if (plan_q[i].valid && (plan_q[i].age == AGE_HOLD)) begin
        plan_d[i].in_range = hold_in_range_i;
      end

      if (capture[i]) begin
        plan_d[i].complete = 1'b1;
      end

      // Residue failures of an edited frame
      if (start[i]) begin
        plan_d[i].edit = 1'b1;
        plan_d[i].fail = hold_check_err_i || hold_mismatch_i;
      end
      if (plan_q[i].edit && hold_valid_i && hold_mismatch_i && (hold_tag_i == plan_q[i].tag)) begin
        plan_d[i].fail = 1'b1;
      end
      if (check[i] && corr_mismatch_i) begin
        plan_d[i].fail     = 1'b1;
        plan_d[i].corr_err = 1'b1;
      end
      if (sum_first[i]) begin
        plan_d[i].saturated = overflow_i;
      end

      // Retire at the last beat, then open the next frame
      if (pop && (PTR_W'(i) == read_q)) begin
        plan_d[i] = '0;
      end
      if (ctx_valid_i && (PTR_W'(i) == write_q)) begin
        plan_d[i]       = '0;
        plan_d[i].valid = 1'b1;
        plan_d[i].age   = AGE_CREATED;
        plan_d[i].tag   = ctx_tag_i;
        plan_d[i].mode  = ctx_mode_i;
        plan_d[i].open  = !intake_last_i;
        plan_d[i].cut   = intake_last_i && intake_cut_i;
      end
    end

    write_d = write_q + PTR_W'(ctx_valid_i);
    read_d  = read_q + PTR_W'(pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < PLANS; i++) begin
        plan_q[i] <= '0;
      end
      write_q <= '0;
      read_q  <= '0;
    end else begin
      plan_q  <= plan_d;
      write_q <= write_d;
      read_q  <= read_d;
    end
  end

  // ==========================================================================
  // Adder and checksum control
  // ==========================================================================
  always_comb begin
    ipv4_o         = 1'b0;
    csum_capture_o = 1'b0;
    for (int i = 0; i < PLANS; i++) begin
      ipv4_o |= csum_start[i] && (plan_q[i].encap == KT_ENCAP_IPV4);
      csum_capture_o |= capture[i] && udp[i];
    end
  end

  assign capture_o    = |capture;
  assign start_o      = |start;
  assign check_o      = |check;
  assign csum_start_o = |csum_start;
  assign sync_o       = plan_q[newest].mode == KT_MODE_P2P;

  // The capture follows the verdict by one cycle, so the field positions are
  // registered from the verdict itself. A flop then drives the wide lane
  // shifters of the extraction instead of the slot select.
  logic [2:0] capture_lane_q;
  logic [1:0] capture_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_lane_q <= '0;
      capture_word_q <= '0;
    end else if (verdict_valid_i) begin
      capture_lane_q <= verdict_i.corr_offset[2:0];
      capture_word_q <= verdict_i.csum_offset[2:1];
    end
  end

  assign corr_lane_o = capture_lane_q;
  assign csum_word_o = capture_word_q;

  // ==========================================================================
  // Byte-lane editor on the last delay stage
  // ==========================================================================
  logic                   csum_fill;
  logic                   head_fill;
  logic                   tail_fill;
  logic [  KT_CORR_W-1:0] new_lanes;
  logic [2*KT_DATA_W-1:0] corr_patch;
  logic [     WINDOW-1:0] corr_lanes;
  logic [  KT_KEEP_W-1:0] csum_lanes;
  logic [  KT_DATA_W-1:0] csum_patch;
  logic [  KT_DATA_W-1:0] data_out;

  assign csum_fill = front.edit && udp[read_q] && (front.age == fill_age[read_q]);
  assign head_fill = front.edit && (front.age == fill_age[read_q] + KT_AGE_W'(1));
  assign tail_fill = front.edit && (front.age == fill_age[read_q] + KT_AGE_W'(2));

  // New value in lane order, placed at the field's first lane of beat c-1
  always_comb begin
    for (int i = 0; i < KT_CORR_W / 8; i++) begin
      new_lanes[8*i+:8] = new_corr_i[KT_CORR_W-8-8*i+:8];
    end
  end

  assign corr_patch = (2 * KT_DATA_W)'(new_lanes) << {front.corr_lane, 3'b000};
  assign corr_lanes = WINDOW'(8'hFF) << front.corr_lane;
  assign csum_lanes = KT_KEEP_W'(2'b11) << {front.csum_word, 1'b0};
  assign csum_patch = {(KT_DATA_W / KT_CSUM_W) {csum_i[7:0], csum_i[15:8]}};

  always_comb begin
    data_out = beat_i.data;
    for (int lane = 0; lane < KT_KEEP_W; lane++) begin
      if (head_fill && corr_lanes[lane]) begin
        data_out[8*lane+:8] = corr_patch[8*lane+:8];
      end
      if (tail_fill && corr_lanes[KT_KEEP_W+lane]) begin
        data_out[8*lane+:8] = corr_patch[KT_DATA_W+8*lane+:8];
      end
      if (csum_fill && csum_lanes[lane]) begin
        data_out[8*lane+:8] = csum_patch[8*lane+:8];
      end
    end
  end

  // ==========================================================================
  // Stomp and events at the last beat
  // ==========================================================================
  logic last;
  logic corr_fail_now;
  logic hold_fail_now;
  logic range_err;
  logic stomp;

  assign last          = beat_i.valid && beat_i.last;
  assign corr_fail_now = check[read_q] && corr_mismatch_i;
  assign hold_fail_now = hold_valid_i && hold_mismatch_i && (hold_tag_i == front.tag);
  assign range_err     = front.corrected && !front.in_range;
  assign stomp         = beat_i.err || range_err
                      || (front.edit && (front.fail || corr_fail_now || hold_fail_now));

  // The hold stays checked for this frame up to its last beat
  assign hold_release_o     = last;
  assign hold_release_tag_o = front.tag;

  // ==========================================================================
  // Output register
  // ==========================================================================
  logic                 tvalid_q;
  logic [KT_DATA_W-1:0] tdata_q;
  logic [KT_KEEP_W-1:0] tkeep_q;
  logic                 tlast_q;
  logic                 stomp_q;
  logic                 ev_frame_out_q;
  logic                 ev_corrected_q;
  logic                 ev_saturated_q;
  logic                 ev_corr_err_q;
  logic                 ev_range_err_q;
  logic                 ev_runt_q;
  logic                 ev_fab_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q       <= 1'b0;
      tdata_q        <= '0;
      tkeep_q        <= '0;
      tlast_q        <= 1'b0;
      stomp_q        <= 1'b0;
      ev_frame_out_q <= 1'b0;
      ev_corrected_q <= 1'b0;
      ev_saturated_q <= 1'b0;
      ev_corr_err_q  <= 1'b0;
      ev_range_err_q <= 1'b0;
      ev_runt_q      <= 1'b0;
      ev_fab_err_q   <= 1'b0;
    end else begin
      tvalid_q       <= beat_i.valid;
      tdata_q        <= data_out;
      tkeep_q        <= beat_i.keep;
      tlast_q        <= last;
      stomp_q        <= last && stomp;
      ev_frame_out_q <= last;
      ev_corrected_q <= last && front.edit;
      ev_saturated_q <= last && front.edit && front.saturated;
      ev_corr_err_q  <= last && front.edit && (front.corr_err || corr_fail_now);
      ev_range_err_q <= last && range_err;
      ev_runt_q      <= last && front.corrected && !front.complete && !front.cut;
      ev_fab_err_q   <= last && beat_i.err && !front.cut;
    end
  end

  assign mac_tx_tvalid_o = tvalid_q;
  assign mac_tx_tdata_o  = tdata_q;
  assign mac_tx_tkeep_o  = tkeep_q;
  assign mac_tx_tlast_o  = tlast_q;
  assign mac_tx_stomp_o  = stomp_q;
  assign ev_frame_out_o  = ev_frame_out_q;
  assign ev_corrected_o  = ev_corrected_q;
  assign ev_saturated_o  = ev_saturated_q;
  assign ev_corr_err_o   = ev_corr_err_q;
  assign ev_range_err_o  = ev_range_err_q;
  assign ev_runt_o       = ev_runt_q;
  assign ev_fab_err_o    = ev_fab_err_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef KT_NO_ASSERT
  // Frame bytes that an edit may change, from the byte offsets of the fields
  int unsigned                   corr_first;
  int unsigned                   csum_first;
  int unsigned                   beat_first;
  logic        [  KT_DATA_W-1:0] editable;
  logic        [KT_OFFSET_W-1:0] expected_corr;
  logic                          layout_ok;
  logic                          verdict_on_time;
  logic                          same_shape;
  logic                          kept_bytes;

  always_comb begin
    corr_first = 8 * (int'(front.corr_beat) - 1) + int'(front.corr_lane);
    csum_first = 8 * (int'(front.corr_beat) - 2) + 2 * int'(front.csum_word);
    beat_first = 8 * (int'(front.age) - int'(AGE_EDITOR));
    editable   = '0;
    for (int lane = 0; lane < KT_KEEP_W; lane++) begin
      if (front.edit && (front.age >= AGE_EDITOR)) begin
        if (beat_first + lane - corr_first < 8) begin
          editable[8*lane+:8] = '1;
        end
        if (udp[read_q] && (beat_first + lane - csum_first < 2)) begin
          editable[8*lane+:8] = '1;
        end
      end
    end
  end

  // The field straddles two beats and the checksum sits two beats before
  // the last correction beat
  always_comb begin
    unique case (verdict_i.encap)
      KT_ENCAP_IPV4: expected_corr = CORR_IPV4 + KT_OFFSET_W'({verdict_i.vlans, 2'b00});
      KT_ENCAP_IPV6: expected_corr = CORR_IPV6 + KT_OFFSET_W'({verdict_i.vlans, 2'b00});
      default:       expected_corr = CORR_L2 + KT_OFFSET_W'({verdict_i.vlans, 2'b00});
    endcase
    layout_ok = (verdict_i.corr_offset == expected_corr) && (verdict_i.corr_offset[2:0] != '0)
             && ((verdict_i.encap == KT_ENCAP_L2)
                 || (verdict_i.csum_offset == verdict_i.corr_offset - CSUM_GAP));
    verdict_on_time = (verdict_beat_i == '1)
                   || (plan_q[newest].age == KT_AGE_W'(verdict_beat_i) + KT_AGE_W'(2));
  end

  // Stage 8 and its editable bytes one cycle later, beside the output
  logic [KT_DATA_W-1:0] sent_data_q;
  logic [KT_KEEP_W-1:0] sent_keep_q;
  logic                 sent_last_q;
  logic [KT_DATA_W-1:0] sent_editable_q;

  always_ff @(posedge clk_i) begin
    sent_data_q     <= beat_i.data;
    sent_keep_q     <= beat_i.keep;
    sent_last_q     <= beat_i.last;
    sent_editable_q <= editable;
  end

  assign same_shape = (mac_tx_tkeep_o == sent_keep_q) && (mac_tx_tlast_o == sent_last_q);
  assign kept_bytes = ((mac_tx_tdata_o ^ sent_data_q) & ~sent_editable_q) == '0;

  // Plans and the frames they follow
  `KT_ASSERT(AtMostTwoPlans, ctx_valid_i |-> !plan_q[write_q].valid || (pop && (read_q == write_q)))
  `KT_ASSERT(ContextWithFirstBeat, ctx_valid_i == (intake_valid_i && intake_sof_i))
  `KT_ASSERT(IntakeOwned,
             intake_valid_i && !ctx_valid_i |-> plan_q[newest].valid && plan_q[newest].open)
  `KT_ASSERT(IntakeWithoutGaps, plan_q[newest].open |-> intake_valid_i && !ctx_valid_i)
  `KT_ASSERT(EditorOwned, beat_i.valid |-> front.valid)
  `KT_ASSERT(EditorAge, beat_i.valid && beat_i.sof |-> front.age == AGE_EDITOR)
  `KT_ASSERT(DecidedBeforeExit, pop |-> front.decided)

  // Verdict timing and layout
  `KT_ASSERT(VerdictOwned, verdict_valid_i |-> plan_q[newest].valid && !plan_q[newest].decided)
  `KT_ASSERT(VerdictAge, verdict_valid_i |-> verdict_on_time)
  `KT_ASSERT(VerdictLayout, verdict_valid_i && verdict_i.ptp |-> layout_ok)

  // Schedule of each plan
  for (genvar i = 0; i < PLANS; i++) begin : g_plan_checks
    logic hold_mine;
    logic at_fill;
    logic in_fill;
    logic captured_q;
    logic hold_mine_q;

    assign hold_mine = hold_valid_i && (hold_tag_i == plan_q[i].tag);
    assign at_fill = plan_q[i].edit && (plan_q[i].age == fill_age[i]);
    assign in_fill = plan_q[i].edit && (plan_q[i].age >= fill_age[i])
        && (plan_q[i].age <= fill_age[i] + KT_AGE_W'(2));

    // The previous cycle is kept in flops because Verilator 5.052 sampled
    // $past and $rose wrongly in this loop.
    always_ff @(posedge clk_i) begin
      captured_q  <= capture[i];
      hold_mine_q <= hold_mine;
    end

    `KT_ASSERT(HoldArrivesAtEight, plan_q[i].valid && (plan_q[i].age == AGE_HOLD) |-> hold_mine)
    `KT_ASSERT(HoldNotEarly, plan_q[i].valid && (plan_q[i].age == AGE_HOLD - 1'b1) |-> !hold_mine)
    `KT_ASSERT(StartTagMatches, start[i] |-> hold_mine && (hold_mode_i == plan_q[i].mode))
    `KT_ASSERT(StartAtEarliest, start[i] |-> captured_q || (hold_mine && !hold_mine_q))
    `KT_ASSERT(CaptureOnNewest, capture[i] |-> PTR_W'(i) == newest)
    `KT_ASSERT(
        CaptureLane,
        capture[i] |-> (corr_lane_o == plan_q[i].corr_lane) && (csum_word_o == plan_q[i].csum_word))
    `KT_ASSERT(ChecksumReady, at_fill && udp[i] |-> csum_valid_i)
    `KT_ASSERT(SumReady, at_fill |=> sum_ready_i)
    `KT_ASSERT(EditAtEditor, in_fill |-> (PTR_W'(i) == read_q) && beat_i.valid)
  end

  // Output stream
  `KT_ASSERT(NoGapInFrame, mac_tx_tvalid_o && !mac_tx_tlast_o |=> mac_tx_tvalid_o)
  `KT_ASSERT(StompOnLastOnly, mac_tx_stomp_o |-> mac_tx_tvalid_o && mac_tx_tlast_o)
  `KT_ASSERT(SameValid, mac_tx_tvalid_o == $past(beat_i.valid))
  `KT_ASSERT(SameLength, mac_tx_tvalid_o |-> same_shape)
  `KT_ASSERT(OnlyFieldsChange, mac_tx_tvalid_o |-> kept_bytes)
  `KT_ASSERT_KNOWN(OutputControlKnown, {mac_tx_tvalid_o, mac_tx_tlast_o, mac_tx_stomp_o})
  `KT_ASSERT(OutputDataKnown, mac_tx_tvalid_o |-> !$isunknown({mac_tx_tdata_o, mac_tx_tkeep_o}))
  `KT_ASSERT_KNOWN(EventsKnown, {ev_frame_out_o, ev_corrected_o, ev_saturated_o, ev_corr_err_o,
                                 ev_range_err_o, ev_runt_o, ev_fab_err_o})

  `KT_COVER(CoverTwoPlans, plan_q[0].valid && plan_q[1].valid)
  `KT_COVER(CoverVerdictWithContext, verdict_valid_i && ctx_valid_i)
  `KT_COVER(CoverRetireWithContext, pop && ctx_valid_i)
  `KT_COVER(CoverEditUdp, csum_fill)
  `KT_COVER(CoverEditL2, tail_fill && !udp[read_q])
  `KT_COVER(CoverRunt, last && front.corrected && !front.complete && !front.cut)
  `KT_COVER(CoverRangeStomp, last && range_err)
  `KT_COVER(CoverCorrectionStomp, last && front.edit && stomp)
  `KT_COVER(CoverLastIsCorrectionBeat, last && tail_fill)
`endif

endmodule
