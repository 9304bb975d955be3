// ============================================================================
// kt_pkg.sv : shared widths, types and residue functions
// ============================================================================
package kt_pkg;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned KT_DATA_W     = 64;
  localparam int unsigned KT_KEEP_W     = KT_DATA_W / 8;
  localparam int unsigned KT_TIME_W     = 64;   // ns x 2^16
  localparam int unsigned KT_LINK_W     = 40;   // link delay, 2^-16 ns
  localparam int unsigned KT_ASYM_W     = 32;   // signed, 2^-16 ns
  localparam int unsigned KT_LAT_W      = 32;   // egress latency, 2^-16 ns
  localparam int unsigned KT_RR_W       = 32;   // signed rate-ratio offset, 2^-41
  localparam int unsigned KT_RR_FRAC    = 41;
  localparam int unsigned KT_RESLOW_W   = 40;   // residence formed in the first stage
  localparam int unsigned KT_RESMUL_W   = 36;   // residence into the multiplier
  localparam int unsigned KT_PROD_W     = KT_RESMUL_W + KT_RR_W;  // 68, signed
  localparam int unsigned KT_CORR_W     = 64;   // correctionField and delta
  localparam int unsigned KT_SUM_W      = KT_CORR_W + 1;          // sign-extended sum
  localparam int unsigned KT_CSUM_W     = 16;
  localparam int unsigned KT_OVH_W      = 8;    // pacing overhead, bytes
  localparam int unsigned KT_CREDIT_W   = 10;   // pacing credit, bytes
  localparam int unsigned KT_OFFSET_W   = 7;    // frame byte offset of parsed fields
  localparam int unsigned KT_BEATIDX_W  = 4;    // saturating beat index
  localparam int unsigned KT_TAG_W      = 2;    // egress frame tag
  localparam int unsigned KT_CNT_W      = 32;
  localparam int unsigned KT_APB_AW     = 12;
  localparam int unsigned KT_APB_DW     = 32;

  // ==========================================================================
  // Latencies and schedule
  // ==========================================================================
  localparam int unsigned KT_ING_LATENCY  = 3;
  localparam int unsigned KT_EGR_LATENCY  = 10;
  localparam int unsigned KT_DELAY_STAGES = 8;   // between input and output register
  localparam int unsigned KT_DELTA_CYCLE  = 8;   // delta held from admission + 8

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam logic [KT_CORR_W-1:0] KT_CORR_MAX   = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam logic [15:0]          KT_ETH_VLAN   = 16'h8100;
  localparam logic [15:0]          KT_ETH_QINQ   = 16'h88A8;
  localparam logic [15:0]          KT_ETH_PTP    = 16'h88F7;
  localparam logic [15:0]          KT_ETH_IPV4   = 16'h0800;
  localparam logic [15:0]          KT_ETH_IPV6   = 16'h86DD;
  localparam logic [7:0]           KT_IP_UDP     = 8'd17;
  localparam logic [15:0]          KT_UDP_EVENT  = 16'd319;
  localparam logic [15:0]          KT_UDP_GENERAL = 16'd320;
  localparam logic [3:0]           KT_PTP_VERSION = 4'd2;
  localparam int unsigned          KT_MIN_FRAME   = 60;
  localparam logic [KT_OVH_W-1:0]  KT_OVH_RESET   = 8'd24;
  localparam logic [15:0]          KT_ID_BLOCK    = 16'h4B54;
  localparam logic [7:0]           KT_ID_MAJOR    = 8'd1;
  localparam logic [7:0]           KT_ID_MINOR    = 8'd0;
  localparam logic [31:0]          KT_ID_VALUE    = {KT_ID_BLOCK, KT_ID_MAJOR, KT_ID_MINOR};

  // ==========================================================================
  // Enumerations
  // ==========================================================================
  typedef enum logic [1:0] {
    KT_MODE_BYPASS = 2'd0,
    KT_MODE_E2E    = 2'd1,
    KT_MODE_P2P    = 2'd2,
    KT_MODE_RSVD   = 2'd3
  } kt_mode_e;

  typedef enum logic [1:0] {
    KT_CLASS_DATA    = 2'd0,
    KT_CLASS_EVENT   = 2'd1,
    KT_CLASS_GENERAL = 2'd2,
    KT_CLASS_CPU     = 2'd3
  } kt_class_e;

  typedef enum logic [1:0] {
    KT_ENCAP_L2   = 2'd0,
    KT_ENCAP_IPV4 = 2'd1,
    KT_ENCAP_IPV6 = 2'd2,
    KT_ENCAP_NONE = 2'd3
  } kt_encap_e;

  typedef enum logic [3:0] {
    KT_MSG_SYNC          = 4'h0,
    KT_MSG_DELAY_REQ     = 4'h1,
    KT_MSG_PDELAY_REQ    = 4'h2,
    KT_MSG_PDELAY_RESP   = 4'h3,
    KT_MSG_FOLLOW_UP     = 4'h8,
    KT_MSG_DELAY_RESP    = 4'h9,
    KT_MSG_PDELAY_FUP    = 4'hA,
    KT_MSG_ANNOUNCE      = 4'hB,
    KT_MSG_SIGNALING     = 4'hC,
    KT_MSG_MANAGEMENT    = 4'hD
  } kt_msg_e;

  // Residue check points
  typedef enum logic [1:0] {
    KT_CHK_RESIDENCE  = 2'd0,
    KT_CHK_PRODUCT    = 2'd1,
    KT_CHK_DELTA      = 2'd2,
    KT_CHK_CORRECTION = 2'd3
  } kt_check_e;

  localparam int unsigned KT_NUM_CHECKS = 4;

  // ==========================================================================
  // Stream beats and sideband
  // ==========================================================================

  // One beat inside the block
  typedef struct packed {
    logic                 valid;
    logic                 sof;
    logic [KT_DATA_W-1:0] data;
    logic [KT_KEEP_W-1:0] keep;
    logic                 last;
    logic                 err;     // FCS error or fabric error, last beat only
  } kt_beat_t;

  // MAC receive tuser
  typedef struct packed {
    logic                 sof;
    logic [KT_TIME_W-1:0] ts;
    logic                 fcs_err;
  } kt_rx_user_t;

  // Fabric tuser, both directions
  typedef struct packed {
    logic                 sof;
    logic [KT_TIME_W-1:0] ts;
    logic [KT_LINK_W-1:0] link_delay;
    logic [KT_ASYM_W-1:0] asym;
    kt_class_e            cls;
    logic                 err;
  } kt_fab_user_t;

  // ==========================================================================
  // Residues modulo 3, 7 and 31, always normalized to 0 .. m-1
  // ==========================================================================
  typedef struct packed {
    logic [4:0] r31;
    logic [2:0] r7;
    logic [1:0] r3;
  } kt_res_t;

  localparam int unsigned KT_RESV_W = 68;   // widest value that gets a residue

  function automatic logic [1:0] kt_mod3(input logic [KT_RESV_W-1:0] value);
    logic [7:0] sum;
    sum = '0;
    for (int i = 0; i < KT_RESV_W / 2; i++) begin
      sum = sum + 8'(value[2*i+:2]);
    end
    for (int i = 0; i < 4; i++) begin
      sum = 8'(sum[1:0]) + 8'(sum[7:2]);
    end
    return (sum[1:0] == 2'd3) ? 2'd0 : sum[1:0];
  endfunction

  function automatic logic [2:0] kt_mod7(input logic [KT_RESV_W-1:0] value);
    logic [8:0] sum;
    logic [71:0] padded;
    padded = {4'b0, value};
    sum = '0;
    for (int i = 0; i < 24; i++) begin
      sum = sum + 9'(padded[3*i+:3]);
    end
    for (int i = 0; i < 4; i++) begin
      sum = 9'(sum[2:0]) + 9'(sum[8:3]);
    end
    return (sum[2:0] == 3'd7) ? 3'd0 : sum[2:0];
  endfunction

  function automatic logic [4:0] kt_mod31(input logic [KT_RESV_W-1:0] value);
    logic [9:0] sum;
    logic [69:0] padded;
    padded = {2'b0, value};
    sum = '0;
    for (int i = 0; i < 14; i++) begin
      sum = sum + 10'(padded[5*i+:5]);
    end
    for (int i = 0; i < 4; i++) begin
      sum = 10'(sum[4:0]) + 10'(sum[9:5]);
    end
    return (sum[4:0] == 5'd31) ? 5'd0 : sum[4:0];
  endfunction

  // Residue of 2^k
  function automatic kt_res_t kt_res_pow2(input int unsigned k);
    kt_res_t res;
    res.r3  = 2'(1 << (k % 2));
    res.r7  = 3'(1 << (k % 3));
    res.r31 = 5'(1 << (k % 5));
    return res;
  endfunction

  // Unsigned value, zero-extended to 68 bits by the caller
  function automatic kt_res_t kt_res_u(input logic [KT_RESV_W-1:0] value);
    kt_res_t res;
    res.r3  = kt_mod3(value);
    res.r7  = kt_mod7(value);
    res.r31 = kt_mod31(value);
    return res;
  endfunction

  function automatic kt_res_t kt_res_add(input kt_res_t a, input kt_res_t b);
    kt_res_t    res;
    logic [2:0] s3;
    logic [3:0] s7;
    logic [5:0] s31;
    s3  = 3'(a.r3) + 3'(b.r3);
    s7  = 4'(a.r7) + 4'(b.r7);
    s31 = 6'(a.r31) + 6'(b.r31);
    res.r3  = (s3 >= 3'd3)   ? 2'(s3 - 3'd3)   : 2'(s3);
    res.r7  = (s7 >= 4'd7)   ? 3'(s7 - 4'd7)   : 3'(s7);
    res.r31 = (s31 >= 6'd31) ? 5'(s31 - 6'd31) : 5'(s31);
    return res;
  endfunction

  function automatic kt_res_t kt_res_neg(input kt_res_t a);
    kt_res_t res;
    res.r3  = (a.r3 == 2'd0)  ? 2'd0 : 2'(3'd3 - 3'(a.r3));
    res.r7  = (a.r7 == 3'd0)  ? 3'd0 : 3'(4'd7 - 4'(a.r7));
    res.r31 = (a.r31 == 5'd0) ? 5'd0 : 5'(6'd31 - 6'(a.r31));
    return res;
  endfunction

  function automatic kt_res_t kt_res_sub(input kt_res_t a, input kt_res_t b);
    return kt_res_add(a, kt_res_neg(b));
  endfunction

  function automatic kt_res_t kt_res_mul(input kt_res_t a, input kt_res_t b);
    kt_res_t res;
    res.r3  = kt_mod3(KT_RESV_W'(a.r3 * b.r3));
    res.r7  = kt_mod7(KT_RESV_W'(a.r7 * b.r7));
    res.r31 = kt_mod31(KT_RESV_W'(a.r31 * b.r31));
    return res;
  endfunction

  // Two's-complement value of WIDTH bits: the sign bit weighs -2^(WIDTH-1)
  function automatic kt_res_t kt_res_s(input logic [KT_RESV_W-1:0] value,
                                       input int unsigned           width);
    logic [KT_RESV_W-1:0] magnitude;
    logic                 sign;
    magnitude = value & ((KT_RESV_W'(1) << (width - 1)) - KT_RESV_W'(1));
    sign      = value[width-1];
    return sign ? kt_res_sub(kt_res_u(magnitude), kt_res_pow2(width - 1))
                : kt_res_u(magnitude);
  endfunction

  // ==========================================================================
  // Configuration seen by the paths
  // ==========================================================================
  typedef struct packed {
    kt_mode_e             mode;
    logic [KT_LAT_W-1:0]  latency;
    kt_res_t              latency_res;
    logic [KT_LINK_W-1:0] link_delay;
    logic [KT_ASYM_W-1:0] asym;
    logic [KT_RR_W-1:0]   rate_ratio;
    kt_res_t              rate_ratio_res;
    logic [KT_OVH_W-1:0]  overhead;
  } kt_cfg_t;

  // ==========================================================================
  // Parser verdict, one per frame
  // ==========================================================================
  typedef struct packed {
    logic                   ptp;          // PTP version 2 recognized
    kt_msg_e                msg_type;
    kt_encap_e              encap;
    logic [1:0]             vlans;
    logic [KT_OFFSET_W-1:0] corr_offset;  // first byte of correctionField
    logic [KT_OFFSET_W-1:0] csum_offset;  // first byte of UDP checksum
  } kt_parse_t;

  // ==========================================================================
  // Egress frame context, created at admission
  // ==========================================================================
  typedef struct packed {
    logic [KT_TAG_W-1:0]  tag;
    kt_mode_e             mode;
    logic [KT_TIME_W-1:0] departure;
    logic [KT_TIME_W-1:0] ingress;
    logic [KT_LINK_W-1:0] link_delay;
    logic [KT_ASYM_W-1:0] asym;
    logic [KT_LAT_W-1:0]  latency;
    kt_res_t              latency_res;
    logic [KT_RR_W-1:0]   rate_ratio;
    kt_res_t              rate_ratio_res;
  } kt_ctx_t;

  // Delta holding register, written at admission + 7, read from + 8
  typedef struct packed {
    logic                 valid;
    logic [KT_TAG_W-1:0]  tag;
    kt_mode_e             mode;
    logic                 in_range;
    logic                 check_err;    // residence or product mismatch of this frame
    logic [KT_CORR_W-1:0] delta_e2e;    // scaled residence
    kt_res_t              delta_e2e_res;
    logic [KT_CORR_W-1:0] delta_sync;   // scaled residence + link delay + asymmetry
    kt_res_t              delta_sync_res;
  } kt_hold_t;

  // ==========================================================================
  // Egress edit plan, one per frame from admission to the MAC port
  // ==========================================================================
  localparam int unsigned KT_AGE_W = 5;   // cycles since admission, saturating

  typedef struct packed {
    logic                    valid;
    logic [KT_AGE_W-1:0]     age;
    logic [KT_TAG_W-1:0]     tag;
    kt_mode_e                mode;
    logic                    open;       // beats still entering the delay line
    logic                    cut;
    logic                    decided;    // parser verdict received
    logic                    corrected;
    kt_encap_e               encap;
    logic [KT_BEATIDX_W-1:0] corr_beat;  // beat holding the last correction byte
    logic [2:0]              corr_lane;  // lane of the first correction byte
    logic [1:0]              csum_word;  // 16-bit word of the UDP checksum
    logic                    complete;   // whole correctionField arrived
    logic                    in_range;
    logic                    edit;
    logic                    fail;       // residue failure of an edited frame
    logic                    corr_err;   // correction check failure
    logic                    saturated;
  } kt_plan_t;

  // ==========================================================================
  // Counter events, one-cycle pulses
  // ==========================================================================
  typedef struct packed {
    logic                     ing_frame_in;
    logic                     ing_frame_out;
    logic                     ing_fcs_err;
    logic                     ing_drop_beat;
    logic                     egr_frame_in;
    logic                     egr_frame_out;
    logic                     egr_drop_beat;
    logic                     corrected;
    logic                     saturated;
    logic [KT_NUM_CHECKS-1:0] residue_err;   // indexed by kt_check_e
    logic                     range_err;
    logic                     runt;
    logic                     fab_gap;
    logic                     fab_err;
  } kt_events_t;

endpackage
