// ============================================================================
// kt_hdr_parser.sv : streaming PTP header parser
// ============================================================================
module kt_hdr_parser
  import kt_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  kt_beat_t                     beat_i,
  output logic                         verdict_valid_o,
  output kt_parse_t                    verdict_o,
  output logic      [KT_BEATIDX_W-1:0] verdict_beat_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Header walk state
  // ==========================================================================
  // Every field the parser reads lies in one 32-bit half of a beat, at the
  // same place within the half, because each VLAN tag moves the rest of the
  // header by exactly one half. The walk therefore steps over halves, two
  // per beat, and each step waits for one half position.
  localparam int unsigned HALF_W = KT_BEATIDX_W + 1;
  localparam int unsigned STEPS  = 8;
  localparam int unsigned TAGS   = 4;

  typedef enum logic [2:0] {
    STEP_ETYPE,
    STEP_IP4_FRAG,
    STEP_IP4_PORT,
    STEP_IP4_PTP,
    STEP_IP6_NEXT,
    STEP_IP6_PORT,
    STEP_IP6_PTP,
    STEP_DONE
  } step_e;

  typedef struct packed {
    step_e      step;
    logic [1:0] vlans;
    logic       ptp;
    kt_encap_e  encap;
    logic [3:0] msg;
  } walk_t;

  // What one half holds, for every field that can sit in it
  typedef struct packed {
    logic       tag;
    logic       ptp_type;
    logic       ipv4;
    logic       ipv6;
    logic       frag_ok;
    logic       next_ok;
    logic       port_ok;
    logic       version_ok;
    logic [3:0] msg;
  } half_t;

  // Half positions in an untagged frame
  localparam logic [HALF_W-1:0] HALF_ETYPE    = HALF_W'(3);
  localparam logic [HALF_W-1:0] HALF_IP4_FRAG = HALF_W'(5);
  localparam logic [HALF_W-1:0] HALF_IP4_PORT = HALF_W'(9);
  localparam logic [HALF_W-1:0] HALF_IP4_PTP  = HALF_W'(10);
  localparam logic [HALF_W-1:0] HALF_IP6_NEXT = HALF_W'(5);
  localparam logic [HALF_W-1:0] HALF_IP6_PORT = HALF_W'(14);
  localparam logic [HALF_W-1:0] HALF_IP6_PTP  = HALF_W'(15);

  // Header field values
  localparam logic [ 7:0] IP4_VER_IHL   = 8'h45;
  localparam logic [15:0] IP4_FRAG_MASK = 16'h3FFF;
  localparam logic [ 3:0] IP6_VERSION   = 4'h6;
  localparam logic [ 1:0] MAX_VLANS     = 2'd2;

  // Untagged offsets of correctionField and UDP checksum, 4 more per tag
  localparam logic [KT_OFFSET_W-1:0] CORR_L2  = KT_OFFSET_W'(22);
  localparam logic [KT_OFFSET_W-1:0] CORR_IP4 = KT_OFFSET_W'(50);
  localparam logic [KT_OFFSET_W-1:0] CORR_IP6 = KT_OFFSET_W'(70);
  localparam logic [KT_OFFSET_W-1:0] CSUM_IP4 = KT_OFFSET_W'(40);
  localparam logic [KT_OFFSET_W-1:0] CSUM_IP6 = KT_OFFSET_W'(60);

  localparam kt_parse_t VERDICT_NONE = '{
      ptp: 1'b0,
      msg_type: KT_MSG_SYNC,
      encap: KT_ENCAP_NONE,
      vlans: '0,
      corr_offset: '0,
      csum_offset: '0
  };

  localparam walk_t WALK_START = '{
      step: STEP_ETYPE,
      vlans: '0,
      ptp: 1'b0,
      encap: KT_ENCAP_NONE,
      msg: '0
  };

  function automatic logic [HALF_W-1:0] step_half(input step_e step);
    unique case (step)
      STEP_ETYPE:    return HALF_ETYPE;
      STEP_IP4_FRAG: return HALF_IP4_FRAG;
      STEP_IP4_PORT: return HALF_IP4_PORT;
      STEP_IP4_PTP:  return HALF_IP4_PTP;
      STEP_IP6_NEXT: return HALF_IP6_NEXT;
      STEP_IP6_PORT: return HALF_IP6_PORT;
      STEP_IP6_PTP:  return HALF_IP6_PTP;
      default:       return '0;
    endcase
  endfunction

  // ==========================================================================
  // Field checks
  // ==========================================================================
  // Bytes of the half are word[7:0] first. A last beat may end inside the
  // half, and versionPTP is then missing, so the frame is not PTP. Earlier
  // fields need no such test because keep runs contiguously from lane 0.
  function automatic half_t check_half(input logic [31:0] word, input logic version_present);
    half_t        half;
    logic  [15:0] field;
    field           = {word[7:0], word[15:8]};
    half.tag        = (field == KT_ETH_VLAN) || (field == KT_ETH_QINQ);
    half.ptp_type   = (field == KT_ETH_PTP);
    half.ipv4       = (field == KT_ETH_IPV4) && (word[23:16] == IP4_VER_IHL);
    half.ipv6       = (field == KT_ETH_IPV6) && (word[23:20] == IP6_VERSION);
    half.frag_ok    = ((field & IP4_FRAG_MASK) == '0) && (word[31:24] == KT_IP_UDP);
    half.next_ok    = (word[7:0] == KT_IP_UDP);
    half.port_ok    = (field == KT_UDP_EVENT) || (field == KT_UDP_GENERAL);
    half.version_ok = version_present && (word[27:24] == KT_PTP_VERSION);
    half.msg        = word[19:16];
    return half;
  endfunction

  // ==========================================================================
  // One half step
  // ==========================================================================
  // reached[step][vlans] tells whether this half is the one that step waits
  // for. Both it and the field checks come from registers and data alone, so
  // a step only selects among them.
  function automatic walk_t walk_half(input walk_t state, input logic [STEPS-1:0][TAGS-1:0] reached,
                                      input half_t half);
    walk_t next;
    next = state;
    if (reached[state.step][state.vlans]) begin
      next.step = STEP_DONE;
      unique case (state.step)
        STEP_ETYPE: begin
          if (half.tag) begin
            if (state.vlans != MAX_VLANS) begin
              next.step  = STEP_ETYPE;
              next.vlans = state.vlans + 2'd1;
            end
          end else if (half.ptp_type) begin
            next.ptp   = half.version_ok;
            next.encap = KT_ENCAP_L2;
            next.msg   = half.msg;
          end else if (half.ipv4) begin
            next.step = STEP_IP4_FRAG;
          end else if (half.ipv6) begin
            next.step = STEP_IP6_NEXT;
          end
        end

        STEP_IP4_FRAG: begin
          if (half.frag_ok) begin
            next.step = STEP_IP4_PORT;
          end
        end

        STEP_IP6_NEXT: begin
          if (half.next_ok) begin
            next.step = STEP_IP6_PORT;
          end
        end

        STEP_IP4_PORT: begin
          if (half.port_ok) begin
            next.step = STEP_IP4_PTP;
          end
        end

        STEP_IP6_PORT: begin
          if (half.port_ok) begin
            next.step = STEP_IP6_PTP;
          end
        end

        STEP_IP4_PTP, STEP_IP6_PTP: begin
          next.ptp   = half.version_ok;
          next.encap = (state.step == STEP_IP4_PTP) ? KT_ENCAP_IPV4 : KT_ENCAP_IPV6;
          next.msg   = half.msg;
        end

        default: ;
      endcase
    end
    return next;
  endfunction

  // ==========================================================================
  // Beat walk
  // ==========================================================================
  // A first beat holds bytes 0 to 7, before any field the walk reads, so
  // sof only selects the next state and never enters the walk itself.
  step_e                              step_q;
  step_e                              step_d;
  logic  [             1:0]           vlans_q;
  logic  [             1:0]           vlans_d;
  logic  [KT_BEATIDX_W-1:0]           index_q;
  logic  [KT_BEATIDX_W-1:0]           index_d;

  logic  [KT_BEATIDX_W-1:0]           index;
  logic  [       STEPS-1:0][TAGS-1:0] reached_low;
  logic  [       STEPS-1:0][TAGS-1:0] reached_high;
  half_t                              half_low;
  half_t                              half_high;
  walk_t                              entry;
  walk_t                              middle;
  walk_t                              leaving;
  walk_t                              result;
  logic                               decide;

  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      for (int vlans = 0; vlans < TAGS; vlans++) begin
        reached_low[step][vlans] =
            (step != int'(STEP_DONE)) && (vlans <= int'(MAX_VLANS)) &&
            ({index_q, 1'b0} == step_half(step_e'(step)) + HALF_W'(vlans));
        reached_high[step][vlans] =
            (step != int'(STEP_DONE)) && (vlans <= int'(MAX_VLANS)) &&
            ({index_q, 1'b1} == step_half(step_e'(step)) + HALF_W'(vlans));
      end
    end
  end

  always_comb begin
    half_low    = check_half(beat_i.data[31:0], beat_i.keep[3]);
    half_high   = check_half(beat_i.data[63:32], beat_i.keep[7]);

    entry       = WALK_START;
    entry.step  = step_q;
    entry.vlans = vlans_q;
    middle      = walk_half(entry, reached_low, half_low);
    leaving     = walk_half(middle, reached_high, half_high);

    if (beat_i.sof) begin
      index  = '0;
      result = WALK_START;
      decide = beat_i.valid && beat_i.last;
    end else begin
      index = index_q;
      result = leaving;
      decide = beat_i.valid && (step_q != STEP_DONE) &&
               ((leaving.step == STEP_DONE) || beat_i.last);
    end

    step_d  = step_q;
    vlans_d = vlans_q;
    index_d = index_q;
    if (beat_i.valid) begin
      step_d  = beat_i.last ? STEP_DONE : result.step;
      vlans_d = result.vlans;
      index_d = (index == '1) ? index : index + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q  <= STEP_DONE;
      vlans_q <= '0;
      index_q <= '0;
    end else begin
      step_q  <= step_d;
      vlans_q <= vlans_d;
      index_q <= index_d;
    end
  end

  // ==========================================================================
  // Verdict register
  // ==========================================================================
  logic                         verdict_valid_q;
  logic                         verdict_valid_d;
  kt_parse_t                    verdict_q;
  kt_parse_t                    verdict_d;
  logic      [KT_BEATIDX_W-1:0] verdict_beat_q;
  logic      [KT_BEATIDX_W-1:0] verdict_beat_d;

  logic      [ KT_OFFSET_W-1:0] tag_shift;

  always_comb begin
    tag_shift       = KT_OFFSET_W'({result.vlans, 2'b00});

    verdict_valid_d = decide;
    verdict_beat_d  = decide ? index : verdict_beat_q;
    verdict_d       = verdict_q;

    if (decide) begin
      verdict_d = VERDICT_NONE;
      if (result.ptp) begin
        verdict_d.ptp      = 1'b1;
        verdict_d.msg_type = kt_msg_e'(result.msg);
        verdict_d.encap    = result.encap;
        verdict_d.vlans    = result.vlans;
        unique case (result.encap)
          KT_ENCAP_IPV4: begin
            verdict_d.corr_offset = CORR_IP4 + tag_shift;
            verdict_d.csum_offset = CSUM_IP4 + tag_shift;
          end
          KT_ENCAP_IPV6: begin
            verdict_d.corr_offset = CORR_IP6 + tag_shift;
            verdict_d.csum_offset = CSUM_IP6 + tag_shift;
          end
          default: begin
            verdict_d.corr_offset = CORR_L2 + tag_shift;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_q <= 1'b0;
      verdict_q       <= VERDICT_NONE;
      verdict_beat_q  <= '0;
    end else begin
      verdict_valid_q <= verdict_valid_d;
      verdict_q       <= verdict_d;
      verdict_beat_q  <= verdict_beat_d;
    end
  end

  assign verdict_valid_o = verdict_valid_q;
  assign verdict_o       = verdict_q;
  assign verdict_beat_o  = verdict_beat_q;

  // The walk reads keep only where versionPTP can sit
  logic unused_beat;
  assign unused_beat = ^{beat_i.err, beat_i.keep[6:4], beat_i.keep[2:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef KT_NO_ASSERT
  // Frame tracking one cycle behind beat_i, beside the verdict it caused
  logic                    open_q;
  logic                    seen_valid_q;
  logic                    seen_sof_q;
  logic                    seen_last_q;
  logic [KT_BEATIDX_W-1:0] seen_count_q;
  logic [KT_BEATIDX_W-1:0] seen_index_q;
  logic                    told_q;
  logic [KT_BEATIDX_W-1:0] seen_index;
  logic                    told_before;
  logic                    keep_contiguous;
  logic [KT_BEATIDX_W-1:0] corr_beat;
  logic [KT_BEATIDX_W-1:0] csum_beat;
  logic                    other_clear;
  logic                    udp_verdict;

  assign seen_index      = beat_i.sof ? '0 : seen_count_q;
  assign told_before     = !seen_sof_q && told_q;
  assign keep_contiguous = beat_i.keep[0] && ((beat_i.keep & (beat_i.keep + 1'b1)) == '0);
  assign corr_beat       = verdict_o.corr_offset[KT_OFFSET_W-1:3];
  assign csum_beat       = verdict_o.csum_offset[KT_OFFSET_W-1:3];
  assign udp_verdict     = verdict_valid_o && verdict_o.ptp && (verdict_o.encap != KT_ENCAP_L2);

  assign other_clear = (verdict_o.encap == KT_ENCAP_NONE) && (verdict_o.vlans == '0) &&
                           (verdict_o.corr_offset == '0) && (verdict_o.csum_offset == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      seen_valid_q <= 1'b0;
      seen_sof_q   <= 1'b0;
      seen_last_q  <= 1'b0;
      seen_count_q <= '0;
      seen_index_q <= '0;
      told_q       <= 1'b0;
    end else begin
      seen_valid_q <= beat_i.valid;
      seen_sof_q   <= beat_i.valid && beat_i.sof;
      seen_last_q  <= beat_i.valid && beat_i.last;
      if (beat_i.valid) begin
        open_q       <= !beat_i.last;
        seen_index_q <= seen_index;
        seen_count_q <= (seen_index == '1) ? seen_index : seen_index + 1'b1;
      end
      if (seen_valid_q) begin
        told_q <= told_before || verdict_valid_o;
      end
    end
  end

  // Input frames are clean
  `KT_ASSERT(a_sof_between_frames, beat_i.valid |-> (beat_i.sof == !open_q))
  `KT_ASSERT(a_full_keep_inside, beat_i.valid && !beat_i.last |-> (&beat_i.keep))
  `KT_ASSERT(a_last_keep_contiguous, beat_i.valid && beat_i.last |-> keep_contiguous)
  `KT_ASSERT_KNOWN(a_valid_known, beat_i.valid)

  // Walk state
  `KT_ASSERT(a_vlans_range, vlans_q <= MAX_VLANS)

  // One verdict per frame, one cycle after its deciding beat
  `KT_ASSERT(a_verdict_after_beat, verdict_valid_o |-> seen_valid_q)
  `KT_ASSERT(a_single_verdict, verdict_valid_o |-> !told_before)
  `KT_ASSERT(a_verdict_by_last, seen_last_q |-> (told_before || verdict_valid_o))
  `KT_ASSERT(a_verdict_beat_index, verdict_valid_o |-> (verdict_beat_o == seen_index_q))
  `KT_ASSERT_KNOWN(a_verdict_valid_known, verdict_valid_o)
  `KT_ASSERT_KNOWN(a_verdict_known, verdict_valid_o ? verdict_o : '0)

  // The messageType beat is the one before the correctionField and, for UDP,
  // the one that carries the checksum
  `KT_ASSERT(a_ptp_beat_before_corr,
             verdict_valid_o && verdict_o.ptp |-> verdict_beat_o + 1'b1 == corr_beat)
  `KT_ASSERT(a_ptp_beat_is_csum, udp_verdict |-> verdict_beat_o == csum_beat)
  `KT_ASSERT(a_ptp_encap_known,
             verdict_valid_o && verdict_o.ptp |-> verdict_o.encap != KT_ENCAP_NONE)
  `KT_ASSERT(a_other_fields_clear, verdict_valid_o && !verdict_o.ptp |-> other_clear)

  `KT_COVER(c_ptp_l2, verdict_valid_o && verdict_o.ptp && (verdict_o.encap == KT_ENCAP_L2))
  `KT_COVER(c_ptp_ipv4, verdict_valid_o && verdict_o.ptp && (verdict_o.encap == KT_ENCAP_IPV4))
  `KT_COVER(c_ptp_ipv6, verdict_valid_o && verdict_o.ptp && (verdict_o.encap == KT_ENCAP_IPV6))
  `KT_COVER(c_two_tags, verdict_valid_o && verdict_o.ptp && (verdict_o.vlans == 2'd2))
  `KT_COVER(c_decided_at_last, verdict_valid_o && seen_last_q && !verdict_o.ptp)
  `KT_COVER(c_one_beat_frame, verdict_valid_o && seen_sof_q && seen_last_q)
  `KT_COVER(c_back_to_back, beat_i.valid && beat_i.sof && seen_last_q)
`endif

endmodule
