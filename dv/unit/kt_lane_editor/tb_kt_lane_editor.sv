// ============================================================================
// tb_kt_lane_editor.sv : lane editor unit testbench
// ============================================================================
module tb_kt_lane_editor;
  import kt_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned FRAMES          = 3000;
  localparam int unsigned MIN_BEATS       = 8;
  localparam int unsigned MAX_BEATS       = 20;
  localparam int unsigned MAX_GAP         = 3;
  localparam int unsigned FIRST_ADMIT     = 2;
  localparam int unsigned HOLD_AGE        = KT_DELTA_CYCLE;
  localparam int unsigned EDITOR_AGE      = KT_DELAY_STAGES + 1;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam string       TB_NAME         = "tb_kt_lane_editor";
  // verilog_format: on

  // Residue failure planted in one frame
  typedef enum int unsigned {
    FAULT_NONE,
    FAULT_HOLD,       // delta hold mismatch from one cycle until the hold moves on
    FAULT_CHECK_ERR,  // residence or product mismatch carried by the hold
    FAULT_CORRECTION  // correction check mismatch in one cycle of the check window
  } fault_e;

  typedef struct {
    int unsigned          admit;  // cycle of the first transfer, age 0
    int unsigned          beats;
    logic [KT_TAG_W-1:0]  tag;
    kt_mode_e             mode;
    logic                 ptp;
    kt_msg_e              msg;
    kt_encap_e            encap;
    logic [1:0]           vlans;
    logic                 in_range;
    logic                 saturated;
    logic                 fab_err;
    logic [KT_KEEP_W-1:0] last_keep;
    fault_e               fault;
    int unsigned          fault_cycle;
    int unsigned          hold_end;
    logic [KT_CORR_W-1:0] new_corr;
    logic [KT_CSUM_W-1:0] csum;
    int unsigned          corr_offset;
    int unsigned          csum_offset;
    int unsigned          corr_beat;
    int unsigned          add_age;
    int unsigned          fill_age;
    logic                 corrected;
    logic                 edit;
    logic                 udp;
  } frame_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                         clk_i;
  logic                         rst_ni;
  logic                         ctx_valid_i;
  logic      [    KT_TAG_W-1:0] ctx_tag_i;
  kt_mode_e                     ctx_mode_i;
  logic                         intake_valid_i;
  logic                         intake_sof_i;
  logic                         intake_last_i;
  logic      [   KT_KEEP_W-1:0] intake_keep_i;
  logic                         intake_cut_i;
  logic                         verdict_valid_i;
  kt_parse_t                    verdict_i;
  logic      [KT_BEATIDX_W-1:0] verdict_beat_i;
  logic                         hold_valid_i;
  logic      [    KT_TAG_W-1:0] hold_tag_i;
  kt_mode_e                     hold_mode_i;
  logic                         hold_in_range_i;
  logic                         hold_check_err_i;
  logic                         hold_mismatch_i;
  logic                         hold_release_o;
  logic      [    KT_TAG_W-1:0] hold_release_tag_o;
  logic                         capture_o;
  logic      [             2:0] corr_lane_o;
  logic                         sync_o;
  logic                         start_o;
  logic                         check_o;
  logic                         sum_ready_i;
  logic      [   KT_CORR_W-1:0] new_corr_i;
  logic                         overflow_i;
  logic                         corr_mismatch_i;
  logic                         csum_capture_o;
  logic      [             1:0] csum_word_o;
  logic                         csum_start_o;
  logic                         ipv4_o;
  logic      [   KT_CSUM_W-1:0] csum_i;
  logic                         csum_valid_i;
  kt_beat_t                     beat_i;
  logic                         mac_tx_tvalid_o;
  logic      [   KT_DATA_W-1:0] mac_tx_tdata_o;
  logic      [   KT_KEEP_W-1:0] mac_tx_tkeep_o;
  logic                         mac_tx_tlast_o;
  logic                         mac_tx_stomp_o;
  logic                         ev_frame_out_o;
  logic                         ev_corrected_o;
  logic                         ev_saturated_o;
  logic                         ev_corr_err_o;
  logic                         ev_range_err_o;
  logic                         ev_runt_o;
  logic                         ev_fab_err_o;

  kt_lane_editor u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ctx_valid_i       (ctx_valid_i),
    .ctx_tag_i         (ctx_tag_i),
    .ctx_mode_i        (ctx_mode_i),
    .intake_valid_i    (intake_valid_i),
    .intake_sof_i      (intake_sof_i),
    .intake_last_i     (intake_last_i),
    .intake_keep_i     (intake_keep_i),
    .intake_cut_i      (intake_cut_i),
    .verdict_valid_i   (verdict_valid_i),
    .verdict_i         (verdict_i),
    .verdict_beat_i    (verdict_beat_i),
    .hold_valid_i      (hold_valid_i),
    .hold_tag_i        (hold_tag_i),
    .hold_mode_i       (hold_mode_i),
    .hold_in_range_i   (hold_in_range_i),
    .hold_check_err_i  (hold_check_err_i),
    .hold_mismatch_i   (hold_mismatch_i),
    .hold_release_o    (hold_release_o),
    .hold_release_tag_o(hold_release_tag_o),
    .capture_o         (capture_o),
    .corr_lane_o       (corr_lane_o),
    .sync_o            (sync_o),
    .start_o           (start_o),
    .check_o           (check_o),
    .sum_ready_i       (sum_ready_i),
    .new_corr_i        (new_corr_i),
    .overflow_i        (overflow_i),
    .corr_mismatch_i   (corr_mismatch_i),
    .csum_capture_o    (csum_capture_o),
    .csum_word_o       (csum_word_o),
    .csum_start_o      (csum_start_o),
    .ipv4_o            (ipv4_o),
    .csum_i            (csum_i),
    .csum_valid_i      (csum_valid_i),
    .beat_i            (beat_i),
    .mac_tx_tvalid_o   (mac_tx_tvalid_o),
    .mac_tx_tdata_o    (mac_tx_tdata_o),
    .mac_tx_tkeep_o    (mac_tx_tkeep_o),
    .mac_tx_tlast_o    (mac_tx_tlast_o),
    .mac_tx_stomp_o    (mac_tx_stomp_o),
    .ev_frame_out_o    (ev_frame_out_o),
    .ev_corrected_o    (ev_corrected_o),
    .ev_saturated_o    (ev_saturated_o),
    .ev_corr_err_o     (ev_corr_err_o),
    .ev_range_err_o    (ev_range_err_o),
    .ev_runt_o         (ev_runt_o),
    .ev_fab_err_o      (ev_fab_err_o)
  );

  `include "tb_unit.svh"

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  `include "tb_random.svh"

  // ==========================================================================
  // Frames
  // ==========================================================================
  frame_t frames[FRAMES];
  logic [7:0] frame_bytes[FRAMES][MAX_BEATS*KT_KEEP_W];

  function automatic logic corrects(input kt_mode_e mode, input logic ptp, input kt_msg_e msg);
    logic event_msg;
    event_msg = (msg == KT_MSG_SYNC) || (msg == KT_MSG_DELAY_REQ) || (msg == KT_MSG_PDELAY_REQ)
             || (msg == KT_MSG_PDELAY_RESP);
    case (mode)
      KT_MODE_E2E: return ptp && event_msg;
      KT_MODE_P2P: return ptp && (msg == KT_MSG_SYNC);
      default:     return 1'b0;
    endcase
  endfunction

  function automatic kt_msg_e random_msg();
    case (random_below(6))
      0, 1:    return KT_MSG_SYNC;
      2:       return KT_MSG_DELAY_REQ;
      3:       return KT_MSG_PDELAY_RESP;
      4:       return KT_MSG_FOLLOW_UP;
      default: return KT_MSG_ANNOUNCE;
    endcase
  endfunction

  // Field positions follow from the encapsulation and the VLAN tags
  function automatic void place_fields(inout frame_t frame);
    case (frame.encap)
      KT_ENCAP_IPV4: frame.corr_offset = 50;
      KT_ENCAP_IPV6: frame.corr_offset = 70;
      default:       frame.corr_offset = 22;
    endcase
    frame.corr_offset += 4 * int'(frame.vlans);
    frame.csum_offset = frame.corr_offset - 10;
    frame.corr_beat   = (frame.corr_offset + 7) / 8;
    frame.add_age     = (frame.corr_beat + 2 > HOLD_AGE) ? frame.corr_beat + 2 : HOLD_AGE;
    frame.fill_age    = frame.corr_beat + KT_DELAY_STAGES - 1;
    frame.udp         = frame.encap != KT_ENCAP_L2;
    frame.corrected   = corrects(frame.mode, frame.ptp, frame.msg);
    frame.edit        = frame.corrected && frame.in_range;
  endfunction

  function automatic void make_frames();
    int unsigned admit;
    admit = FIRST_ADMIT;
    foreach (frames[index]) begin
      frame_t frame;
      int unsigned min_beats;
      frame.admit = admit;
      frame.tag   = KT_TAG_W'(index);
      case (random_below(5))
        0:       frame.mode = KT_MODE_P2P;
        1:       frame.mode = KT_MODE_BYPASS;
        default: frame.mode = KT_MODE_E2E;
      endcase
      frame.ptp = random_below(10) != 0;
      frame.msg = random_msg();
      case (random_below(3))
        0:       frame.encap = KT_ENCAP_L2;
        1:       frame.encap = KT_ENCAP_IPV4;
        default: frame.encap = KT_ENCAP_IPV6;
      endcase
      frame.vlans     = 2'(random_below(3));
      frame.in_range  = random_below(10) != 0;
      frame.saturated = random_below(8) == 0;
      frame.fab_err   = random_below(20) == 0;
      frame.new_corr  = next_random();
      frame.csum      = 16'(next_random());
      place_fields(frame);

      // Frames of at least 64 bytes that reach past the correctionField
      min_beats       = (frame.corr_beat + 2 > MIN_BEATS) ? frame.corr_beat + 2 : MIN_BEATS;
      frame.beats     = min_beats + random_below(MAX_BEATS - min_beats + 1);
      frame.last_keep = KT_KEEP_W'(8'hFF >> random_below(KT_KEEP_W));
      for (int unsigned byte_index = 0; byte_index < MAX_BEATS * KT_KEEP_W; byte_index++) begin
        frame_bytes[index][byte_index] = 8'(next_random());
      end

      // Back to back in about a third of the cases. The next frame's hold then
      // arrives one cycle before this frame's last beat reaches the editor.
      admit += frame.beats;
      if (random_below(3) != 0) begin
        admit += 1 + random_below(MAX_GAP);
      end
      frames[index] = frame;
    end

    // The hold shows a frame from age 8 until the next frame's hold arrives
    // or its own last beat has left the editor
    foreach (frames[index]) begin
      int unsigned own_end;
      own_end = frames[index].admit + frames[index].beats + EDITOR_AGE - 1;
      frames[index].hold_end = own_end;
      if ((index + 1 < FRAMES) && (frames[index+1].admit + HOLD_AGE - 1 < own_end)) begin
        frames[index].hold_end = frames[index+1].admit + HOLD_AGE - 1;
      end

      frames[index].fault = FAULT_NONE;
      case (random_below(8))
        0, 1: begin
          if (frames[index].in_range) begin
            frames[index].fault = FAULT_HOLD;
            frames[index].fault_cycle = frames[index].admit + HOLD_AGE
                + random_below(int'(frames[index].hold_end - frames[index].admit) - HOLD_AGE + 1);
          end
        end
        2: frames[index].fault = FAULT_CHECK_ERR;
        3: begin
          if (frames[index].edit) begin
            frames[index].fault = FAULT_CORRECTION;
            frames[index].fault_cycle = frames[index].admit + frames[index].add_age + 2
                + random_below(frames[index].fill_age - frames[index].add_age + 1);
          end
        end
        default: ;
      endcase
    end
  endfunction

  function automatic logic [KT_DATA_W-1:0] sent_data(input int unsigned index,
                                                     input int unsigned beat);
    logic [KT_DATA_W-1:0] data;
    for (int unsigned lane = 0; lane < KT_KEEP_W; lane++) begin
      data[8*lane+:8] = frame_bytes[index][KT_KEEP_W*beat+lane];
    end
    return data;
  endfunction

  // The new correctionField in network order and, for UDP, the new checksum
  function automatic logic [KT_DATA_W-1:0] edited_data(input int unsigned index,
                                                       input int unsigned beat);
    logic [KT_DATA_W-1:0] data;
    frame_t               frame;
    int unsigned          position;
    frame = frames[index];
    data  = sent_data(index, beat);
    if (frame.edit) begin
      for (int unsigned lane = 0; lane < KT_KEEP_W; lane++) begin
        position = KT_KEEP_W * beat + lane;
        if ((position >= frame.corr_offset) && (position < frame.corr_offset + 8)) begin
          data[8*lane+:8] = frame.new_corr[KT_CORR_W-8-8*(position-frame.corr_offset)+:8];
        end
        if (frame.udp && (position == frame.csum_offset)) begin
          data[8*lane+:8] = frame.csum[15:8];
        end
        if (frame.udp && (position == frame.csum_offset + 1)) begin
          data[8*lane+:8] = frame.csum[7:0];
        end
      end
    end
    return data;
  endfunction

  function automatic logic expected_stomp(input frame_t frame);
    return frame.fab_err || (frame.corrected && !frame.in_range)
        || (frame.edit && (frame.fault != FAULT_NONE));
  endfunction

  // Frames before the oldest one have left the MAC port
  int unsigned oldest;

  function automatic void retire(input int unsigned cycle);
    while ((oldest + 1 < FRAMES)
           && (frames[oldest].admit + frames[oldest].beats + KT_EGR_LATENCY < cycle)) begin
      oldest++;
    end
  endfunction

  // ==========================================================================
  // Inputs of one cycle
  // ==========================================================================
  kt_beat_t stage[KT_DELAY_STAGES];

  task automatic drive(input int unsigned cycle);
    kt_beat_t intake;
    intake           = '0;
    ctx_valid_i      = 1'b0;
    ctx_tag_i        = KT_TAG_W'(next_random());
    ctx_mode_i       = kt_mode_e'(2'(next_random()));
    verdict_valid_i  = 1'b0;
    verdict_i        = kt_parse_t'($bits(kt_parse_t)'(next_random()));
    verdict_beat_i   = KT_BEATIDX_W'(next_random());
    hold_valid_i     = 1'b0;
    hold_tag_i       = '0;
    hold_mode_i      = KT_MODE_BYPASS;
    hold_in_range_i  = 1'b0;
    hold_check_err_i = 1'b0;
    hold_mismatch_i  = 1'b0;
    sum_ready_i      = 1'b1;
    csum_valid_i     = 1'b1;
    new_corr_i       = next_random();
    overflow_i       = 1'(next_random());
    csum_i           = KT_CSUM_W'(next_random());
    corr_mismatch_i  = 1'b0;

    retire(cycle);
    for (int unsigned index = oldest; index < FRAMES; index++) begin
      frame_t frame;
      frame = frames[index];
      if (cycle < frame.admit) begin
        break;
      end

      // Stage 0 and the context
      if ((cycle > frame.admit) && (cycle <= frame.admit + frame.beats)) begin
        int unsigned beat;
        beat         = int'(cycle - frame.admit) - 1;
        intake.valid = 1'b1;
        intake.sof   = beat == 0;
        intake.last  = beat == frame.beats - 1;
        intake.keep  = intake.last ? frame.last_keep : '1;
        intake.data  = sent_data(index, beat);
        intake.err   = intake.last && frame.fab_err;
        if (beat == 0) begin
          ctx_valid_i = 1'b1;
          ctx_tag_i   = frame.tag;
          ctx_mode_i  = frame.mode;
        end
      end

      // Verdict one cycle before the capture
      if (cycle == frame.admit + frame.corr_beat) begin
        verdict_valid_i       = 1'b1;
        verdict_i             = '0;
        verdict_i.ptp         = frame.ptp;
        verdict_i.msg_type    = frame.msg;
        verdict_i.encap       = frame.encap;
        verdict_i.vlans       = frame.vlans;
        verdict_i.corr_offset = KT_OFFSET_W'(frame.corr_offset);
        verdict_i.csum_offset = KT_OFFSET_W'(frame.csum_offset);
        verdict_beat_i        = KT_BEATIDX_W'(frame.corr_beat - 2);
      end

      // Delta holding register
      if (cycle >= frame.admit + HOLD_AGE) begin
        hold_valid_i     = 1'b1;
        hold_tag_i       = frame.tag;
        hold_mode_i      = frame.mode;
        hold_in_range_i  = frame.in_range;
        hold_check_err_i = frame.fault == FAULT_CHECK_ERR;
        hold_mismatch_i  = (frame.fault == FAULT_HOLD) && (cycle >= frame.fault_cycle)
            && (cycle <= frame.hold_end);
      end

      // Adder and checksum results at the cycles the editor takes them
      if (frame.edit) begin
        if (cycle == frame.admit + frame.add_age + 2) begin
          overflow_i = frame.saturated;
        end
        if ((cycle == frame.admit + frame.fill_age + 1)
            || (cycle == frame.admit + frame.fill_age + 2)) begin
          new_corr_i = frame.new_corr;
        end
        if (frame.udp && (cycle == frame.admit + frame.fill_age)) begin
          csum_i = frame.csum;
        end
        if ((frame.fault == FAULT_CORRECTION) && (cycle == frame.fault_cycle)) begin
          corr_mismatch_i = 1'b1;
        end
      end
    end

    intake_valid_i = intake.valid;
    intake_sof_i   = intake.sof;
    intake_last_i  = intake.last;
    intake_keep_i  = intake.keep;
    intake_cut_i   = 1'b0;
    beat_i         = stage[KT_DELAY_STAGES-1];
    for (int unsigned index = KT_DELAY_STAGES - 1; index > 0; index--) begin
      stage[index] = stage[index-1];
    end
    stage[0] = intake;
  endtask

  // ==========================================================================
  // Checks of one cycle
  // ==========================================================================
  int unsigned edits;
  int unsigned stomps;
  int unsigned hold_stomps_moved;
  int unsigned udp_edits;

  // Control outputs, after the inputs of the cycle have settled
  function automatic void check_control(input int unsigned cycle);
    logic capture;
    logic start;
    logic check_window;
    logic csum_start;
    logic ipv4;
    logic release_hold;
    logic csum_capture;
    capture      = 1'b0;
    start        = 1'b0;
    check_window = 1'b0;
    csum_start   = 1'b0;
    ipv4         = 1'b0;
    release_hold = 1'b0;
    csum_capture = 1'b0;

    for (int unsigned index = oldest; index < FRAMES; index++) begin
      frame_t frame;
      frame = frames[index];
      if (cycle < frame.admit) begin
        break;
      end
      if (frame.corrected && (cycle == frame.admit + frame.corr_beat + 1)) begin
        capture = 1'b1;
        csum_capture = frame.udp;
        check(corr_lane_o == 3'(frame.corr_offset), $sformatf(
              "frame %0d: lane %0d at the capture", index, corr_lane_o));
        check(csum_word_o == 2'(frame.csum_offset / 2), $sformatf(
              "frame %0d: checksum word %0d at the capture", index, csum_word_o));
        check(sync_o == (frame.mode == KT_MODE_P2P), $sformatf(
              "frame %0d: sync %0b at the capture", index, sync_o));
      end
      if (frame.edit) begin
        start |= cycle == frame.admit + frame.add_age;
        check_window |= (cycle >= frame.admit + frame.add_age + 2)
            && (cycle <= frame.admit + frame.fill_age + 2);
        csum_start |= frame.udp && (cycle == frame.admit + frame.add_age + 2);
        ipv4 |= (frame.encap == KT_ENCAP_IPV4) && (cycle == frame.admit + frame.add_age + 2);
      end
      if (cycle == frame.admit + frame.beats + EDITOR_AGE - 1) begin
        release_hold = 1'b1;
        check(hold_release_tag_o == frame.tag, $sformatf(
              "frame %0d: release tag %0d", index, hold_release_tag_o));
      end
    end

    check(capture_o == capture, $sformatf("capture %0b, expected %0b", capture_o, capture));
    check(start_o == start, $sformatf("start %0b, expected %0b", start_o, start));
    check(check_o == check_window, $sformatf("check %0b, expected %0b", check_o, check_window));
    check(csum_start_o == csum_start, $sformatf(
          "checksum start %0b, expected %0b", csum_start_o, csum_start));
    check(csum_capture_o == csum_capture, $sformatf(
          "checksum capture %0b, expected %0b", csum_capture_o, csum_capture));
    check(ipv4_o == ipv4, $sformatf("ipv4 %0b, expected %0b", ipv4_o, ipv4));
    check(hold_release_o == release_hold, $sformatf(
          "release %0b, expected %0b", hold_release_o, release_hold));
  endfunction

  // MAC port and events, registered at the edge that started the cycle
  function automatic void check_output(input int unsigned cycle);
    logic         valid;
    logic         last;
    logic         stomp;
    int unsigned  owner;
    int unsigned  beat;
    valid = 1'b0;
    last  = 1'b0;
    stomp = 1'b0;
    owner = 0;
    beat  = 0;

    for (int unsigned index = oldest; index < FRAMES; index++) begin
      if (cycle < frames[index].admit) begin
        break;
      end
      if ((cycle >= frames[index].admit + KT_EGR_LATENCY)
          && (cycle < frames[index].admit + KT_EGR_LATENCY + frames[index].beats)) begin
        valid = 1'b1;
        owner = index;
        beat  = int'(cycle - frames[index].admit) - KT_EGR_LATENCY;
        last  = beat == frames[index].beats - 1;
        stomp = last && expected_stomp(frames[index]);
      end
    end

    check(mac_tx_tvalid_o == valid, $sformatf("tvalid %0b, expected %0b", mac_tx_tvalid_o, valid));
    check(mac_tx_tlast_o == last, $sformatf("tlast %0b, expected %0b", mac_tx_tlast_o, last));
    check(mac_tx_stomp_o == stomp, $sformatf(
          "frame %0d: stomp %0b, expected %0b", owner, mac_tx_stomp_o, stomp));
    if (valid) begin
      frame_t frame;
      frame = frames[owner];
      check(mac_tx_tdata_o == edited_data(owner, beat), $sformatf(
            "frame %0d beat %0d: data %h, expected %h", owner, beat, mac_tx_tdata_o,
            edited_data(owner, beat)));
      check(mac_tx_tkeep_o == (last ? frame.last_keep : 8'hFF), $sformatf(
            "frame %0d beat %0d: keep %h", owner, beat, mac_tx_tkeep_o));
    end

    // Events of the last beat
    begin
      frame_t frame;
      frame = frames[owner];
      check(ev_frame_out_o == last, "frame out event");
      check(ev_corrected_o == (last && frame.edit), $sformatf(
            "frame %0d: corrected event %0b", owner, ev_corrected_o));
      check(ev_saturated_o == (last && frame.edit && frame.saturated), $sformatf(
            "frame %0d: saturated event %0b", owner, ev_saturated_o));
      check(ev_corr_err_o == (last && frame.edit && (frame.fault == FAULT_CORRECTION)), $sformatf(
            "frame %0d: correction error event %0b", owner, ev_corr_err_o));
      check(ev_range_err_o == (last && frame.corrected && !frame.in_range), $sformatf(
            "frame %0d: range error event %0b", owner, ev_range_err_o));
      check(!ev_runt_o, $sformatf("frame %0d: runt event", owner));
      check(ev_fab_err_o == (last && frame.fab_err), $sformatf(
            "frame %0d: fabric error event %0b", owner, ev_fab_err_o));
      if (last) begin
        edits += frame.edit;
        stomps += stomp;
        udp_edits += frame.edit && frame.udp;
        hold_stomps_moved += frame.edit && (frame.fault == FAULT_HOLD)
            && (frame.hold_end < frame.admit + frame.beats + EDITOR_AGE - 1);
      end
    end
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    longint unsigned seed;
    int unsigned last_cycle;
    seed = plusarg_seed();
    $display("%s: seed %0d", TB_NAME, seed);
    rand_state        = 64'hC2B2_AE3D_27D4_EB4F ^ 64'(seed);
    edits             = 0;
    stomps            = 0;
    hold_stomps_moved = 0;
    udp_edits         = 0;
    oldest            = 0;
    foreach (stage[index]) begin
      stage[index] = '0;
    end
    make_frames();
    last_cycle = frames[FRAMES-1].admit + frames[FRAMES-1].beats + KT_EGR_LATENCY + 2;

    // The inputs of cycle 0 are held through the reset
    drive(0);
    reset_for(3);
    #1;
    check_output(0);
    check_control(0);
    for (int unsigned cycle = 1; cycle <= last_cycle; cycle++) begin
      @(negedge clk_i);
      check_output(cycle);
      drive(cycle);
      #1;
      check_control(cycle);
    end

    $display("%s: %0d frames, %0d edited, %0d through UDP, %0d stomped", TB_NAME, FRAMES, edits,
             udp_edits, stomps);
    $display("%s: %0d stomped by a hold mismatch gone before the last beat", TB_NAME,
             hold_stomps_moved);
    check(edits > FRAMES / 4, $sformatf("only %0d frames edited", edits));
    check(udp_edits > FRAMES / 8, $sformatf("only %0d UDP frames edited", udp_edits));
    check(hold_stomps_moved > 10, $sformatf(
          "only %0d frames stomped by a hold mismatch that was gone at their last beat",
          hold_stomps_moved));
    finish_test();
  end

endmodule
