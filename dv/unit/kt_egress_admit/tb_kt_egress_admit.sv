// ============================================================================
// tb_kt_egress_admit.sv : admission pacing, context and event unit test
// ============================================================================
module tb_kt_egress_admit;
  import kt_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned PHASES          = 5;
  localparam int unsigned PHASE_FRAMES    = 600;
  localparam int unsigned MAX_BEATS       = 12;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam string       TB_NAME         = "tb_kt_egress_admit";
  // verilog_format: on

  // Stimulus profile of one phase
  typedef struct {
    logic [KT_OVH_W-1:0] overhead;
    logic                overhead_random;
    int unsigned         ready_drop_percent;
    int unsigned         gap_per_mille;
    int unsigned         stray_percent;
    int unsigned         short_percent;
  } profile_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                         clk_i;
  logic                         rst_ni;
  logic         [KT_TIME_W-1:0] time_i;
  logic                         fab_rx_tvalid_i;
  logic                         fab_rx_tready_o;
  logic         [KT_DATA_W-1:0] fab_rx_tdata_i;
  logic         [KT_KEEP_W-1:0] fab_rx_tkeep_i;
  logic                         fab_rx_tlast_i;
  kt_fab_user_t                 fab_rx_tuser_i;
  logic                         mac_ready_i;
  kt_cfg_t                      cfg_i;
  kt_beat_t                     beat_o;
  logic                         cut_o;
  logic                         ctx_valid_o;
  kt_ctx_t                      ctx_o;
  logic                         ev_frame_in_o;
  logic                         ev_drop_beat_o;
  logic                         ev_gap_o;
  int unsigned                  sva_failures;

  kt_egress_admit u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .time_i         (time_i),
    .fab_rx_tvalid_i(fab_rx_tvalid_i),
    .fab_rx_tready_o(fab_rx_tready_o),
    .fab_rx_tdata_i (fab_rx_tdata_i),
    .fab_rx_tkeep_i (fab_rx_tkeep_i),
    .fab_rx_tlast_i (fab_rx_tlast_i),
    .fab_rx_tuser_i (fab_rx_tuser_i),
    .mac_ready_i    (mac_ready_i),
    .cfg_i          (cfg_i),
    .beat_o         (beat_o),
    .cut_o          (cut_o),
    .ctx_valid_o    (ctx_valid_o),
    .ctx_o          (ctx_o),
    .ev_frame_in_o  (ev_frame_in_o),
    .ev_drop_beat_o (ev_drop_beat_o),
    .ev_gap_o       (ev_gap_o)
  );

  kt_egress_admit_sva u_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fab_rx_tvalid_i(fab_rx_tvalid_i),
    .fab_rx_tready_i(fab_rx_tready_o),
    .fab_rx_tlast_i (fab_rx_tlast_i),
    .fab_rx_sof_i   (fab_rx_tuser_i.sof),
    .credit_i       (u_dut.credit_q),
    .failures_o     (sva_failures)
  );

  `include "tb_unit.svh"

  always @(posedge clk_i) begin
    time_i <= time_i + 64'd163840;
  end

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  logic [63:0] rng_state;

  function automatic logic [63:0] draw64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned draw_below(input int unsigned limit);
    return int'(draw64() % 64'(limit));
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // The credit and the ready rule rebuilt from the port, as the
  // specification states them. Between frames tready must equal the rule,
  // inside a frame or while dropping it must be high.
  int unsigned model_credit;
  logic        model_ready_q;
  logic        model_admitted;
  logic        model_dropping;
  int unsigned model_length;
  int unsigned max_credit;
  int unsigned admitted_frames;
  int unsigned cut_frames;
  int unsigned dropped_frames;
  int unsigned credit_waits;

  // Events are registered, so each is expected in the cycle after its cause.
  // Beats taken after a cut are dropped without being counted.
  logic        model_counting;
  logic        expect_frame_in_q;
  logic        expect_drop_q;
  logic        expect_gap_q;
  kt_ctx_t     expect_ctx_q;
  kt_ctx_t     context_last;
  logic        context_seen;
  int unsigned drop_beats;
  int unsigned stray_tail_beats;
  int unsigned cut_tail_beats;

  function automatic void check_event(input string name, input logic seen, input logic expected);
    check(seen == expected, $sformatf("%s %0b, expected %0b", name, seen, expected));
  endfunction

  function automatic int unsigned byte_count(input logic [KT_KEEP_W-1:0] keep);
    return $countones(keep);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_credit      = 0;
      model_ready_q     = 1'b0;
      model_admitted    = 1'b0;
      model_dropping    = 1'b0;
      model_length      = 0;
      model_counting    = 1'b0;
      expect_frame_in_q = 1'b0;
      expect_drop_q     = 1'b0;
      expect_gap_q      = 1'b0;
      context_seen      = 1'b0;
    end else begin
      int unsigned charge;
      logic        transfer;
      logic        rule;
      logic        frame_in;
      logic        drop;
      logic        gap;

      transfer = fab_rx_tvalid_i && fab_rx_tready_o;
      rule     = model_ready_q && (model_credit < KT_KEEP_W);
      charge   = 0;
      frame_in = 1'b0;
      drop     = 1'b0;
      gap      = 1'b0;

      // Events of the previous cycle
      check_event("ev_frame_in_o", ev_frame_in_o, expect_frame_in_q);
      check_event("ctx_valid_o", ctx_valid_o, expect_frame_in_q);
      check_event("ev_drop_beat_o", ev_drop_beat_o, expect_drop_q);
      check_event("ev_gap_o", ev_gap_o, expect_gap_q);

      // Context, one tag step per admission and held in between
      if (ctx_valid_o) begin
        check(ctx_o.tag == expect_ctx_q.tag, $sformatf(
              "tag %0d, expected %0d", ctx_o.tag, expect_ctx_q.tag));
        check(ctx_o.mode == expect_ctx_q.mode, "context mode");
        check(ctx_o.departure == expect_ctx_q.departure, $sformatf(
              "departure %0h, expected %0h", ctx_o.departure, expect_ctx_q.departure));
        check(ctx_o.ingress == expect_ctx_q.ingress, "context ingress time");
        check(ctx_o.link_delay == expect_ctx_q.link_delay, "context link delay");
        check(ctx_o.asym == expect_ctx_q.asym, "context asymmetry");
        check(ctx_o.latency == expect_ctx_q.latency, "context latency");
        check(ctx_o.latency_res == expect_ctx_q.latency_res, "context latency residue");
        check(ctx_o.rate_ratio == expect_ctx_q.rate_ratio, "context rate ratio");
        check(ctx_o.rate_ratio_res == expect_ctx_q.rate_ratio_res, "context rate ratio residue");
      end else if (context_seen) begin
        check(ctx_o == context_last, "context changed without an admission");
      end
      context_last = ctx_o;
      context_seen = 1'b1;

      if (model_admitted || model_dropping) begin
        check(fab_rx_tready_o, "tready low inside a frame");
      end else begin
        check(fab_rx_tready_o == rule, $sformatf(
              "tready %0b, rule %0b, credit %0d", fab_rx_tready_o, rule, model_credit));
        if (fab_rx_tvalid_i && !rule) begin
          credit_waits++;
        end
      end

      check(u_dut.credit_q == KT_CREDIT_W'(model_credit), $sformatf(
            "credit %0d, model %0d", u_dut.credit_q, model_credit));

      if (model_admitted && !fab_rx_tvalid_i) begin
        // Cut: the beat already taken ends the frame
        charge += ((model_length < KT_MIN_FRAME) ? KT_MIN_FRAME - model_length : 0)
                  + int'(cfg_i.overhead);
        model_admitted = 1'b0;
        model_dropping = 1'b1;
        model_counting = 1'b0;
        gap            = 1'b1;
        cut_frames++;
      end else if (model_admitted && transfer) begin
        model_length += byte_count(fab_rx_tkeep_i);
        charge += byte_count(fab_rx_tkeep_i);
        if (fab_rx_tlast_i) begin
          charge += ((model_length < KT_MIN_FRAME) ? KT_MIN_FRAME - model_length : 0)
                    + int'(cfg_i.overhead);
          model_admitted = 1'b0;
        end
      end else if (model_dropping && transfer) begin
        model_dropping = !fab_rx_tlast_i;
        drop           = model_counting;
        if (model_counting) begin
          stray_tail_beats++;
        end else begin
          cut_tail_beats++;
        end
      end else if (transfer && fab_rx_tuser_i.sof) begin
        admitted_frames++;
        frame_in                    = 1'b1;
        expect_ctx_q.tag            = KT_TAG_W'(ctx_o.tag + 1);
        expect_ctx_q.mode           = cfg_i.mode;
        expect_ctx_q.departure      = time_i;
        expect_ctx_q.ingress        = fab_rx_tuser_i.ts;
        expect_ctx_q.link_delay     = fab_rx_tuser_i.link_delay;
        expect_ctx_q.asym           = fab_rx_tuser_i.asym;
        expect_ctx_q.latency        = cfg_i.latency;
        expect_ctx_q.latency_res    = cfg_i.latency_res;
        expect_ctx_q.rate_ratio     = cfg_i.rate_ratio;
        expect_ctx_q.rate_ratio_res = cfg_i.rate_ratio_res;
        model_length                = byte_count(fab_rx_tkeep_i);
        charge += model_length;
        if (fab_rx_tlast_i) begin
          charge += ((model_length < KT_MIN_FRAME) ? KT_MIN_FRAME - model_length : 0)
                    + int'(cfg_i.overhead);
        end else begin
          model_admitted = 1'b1;
        end
      end else if (transfer) begin
        dropped_frames++;
        model_dropping = !fab_rx_tlast_i;
        model_counting = 1'b1;
        drop           = 1'b1;
      end

      expect_frame_in_q = frame_in;
      expect_drop_q     = drop;
      expect_gap_q      = gap;
      if (drop) begin
        drop_beats++;
      end

      model_credit  = (model_credit + charge > KT_KEEP_W) ? model_credit + charge - KT_KEEP_W : 0;
      model_ready_q = mac_ready_i;
      if (model_credit > max_credit) begin
        max_credit = model_credit;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  profile_t profile;

  // MAC ready and a live configuration, independent of the frames
  always @(posedge clk_i) begin
    logic [KT_LAT_W-1:0] latency;
    logic [ KT_RR_W-1:0] rate_ratio;

    if (draw_below(100) < profile.ready_drop_percent) begin
      mac_ready_i <= !mac_ready_i;
    end else begin
      mac_ready_i <= 1'b1;
    end
    if (profile.overhead_random && (draw_below(50) == 0)) begin
      cfg_i.overhead <= 8'(draw64());
    end
    if (draw_below(40) == 0) begin
      latency    = KT_LAT_W'(draw64());
      rate_ratio = KT_RR_W'(draw64());
      cfg_i.mode           <= kt_mode_e'(draw_below(4));
      cfg_i.latency        <= latency;
      cfg_i.latency_res    <= kt_res_u(KT_RESV_W'(latency));
      cfg_i.rate_ratio     <= rate_ratio;
      cfg_i.rate_ratio_res <= kt_res_s(KT_RESV_W'(rate_ratio), KT_RR_W);
    end
  end

  // The driver works on falling edges, so inputs never change at a rising
  // edge and tready has settled when it is read.
  task automatic idle(input int unsigned cycles);
    if (cycles != 0) begin
      @(negedge clk_i);
      fab_rx_tvalid_i = 1'b0;
      repeat (cycles) @(posedge clk_i);
    end
  endtask

  // One beat, held until it is taken (AXI4-Stream)
  task automatic send_beat(input logic sof, input logic last, input logic [KT_KEEP_W-1:0] keep);
    logic taken;
    @(negedge clk_i);
    fab_rx_tvalid_i           = 1'b1;
    fab_rx_tdata_i            = draw64();
    fab_rx_tkeep_i            = keep;
    fab_rx_tlast_i            = last;
    fab_rx_tuser_i            = '0;
    fab_rx_tuser_i.sof        = sof;
    fab_rx_tuser_i.ts         = draw64();
    fab_rx_tuser_i.link_delay = KT_LINK_W'(draw64());
    fab_rx_tuser_i.asym       = KT_ASYM_W'(draw64());
    fab_rx_tuser_i.err        = (draw_below(20) == 0);
    forever begin
      taken = fab_rx_tready_o;
      @(posedge clk_i);
      if (taken) begin
        break;
      end
      @(negedge clk_i);
    end
  endtask

  task automatic send_frame();
    int unsigned beats;
    logic        sof;
    if (draw_below(100) < profile.short_percent) begin
      beats = 1 + draw_below(2);
    end else begin
      beats = 1 + draw_below(MAX_BEATS);
    end
    sof = draw_below(100) >= profile.stray_percent;
    for (int unsigned index = 0; index < beats; index++) begin
      logic last;
      last = (index == beats - 1);
      send_beat(sof && (index == 0), last, last ? 8'hFF >> draw_below(KT_KEEP_W) : 8'hFF);
      if (!last && (draw_below(1000) < profile.gap_per_mille)) begin
        idle(1 + draw_below(2));
      end
    end
    idle(draw_below(4));
  endtask

  task automatic apply_reset();
    @(negedge clk_i);
    rst_ni          = 1'b0;
    fab_rx_tvalid_i = 1'b0;
    repeat (2) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  profile_t profiles[PHASES];

  initial begin
    longint unsigned seed;
    seed            = plusarg_seed();
    rng_state       = 64'hD1B5_4A32_D192_ED03 ^ 64'(seed);
    max_credit      = 0;
    admitted_frames = 0;
    cut_frames      = 0;
    dropped_frames  = 0;
    credit_waits    = 0;
    drop_beats       = 0;
    stray_tail_beats = 0;
    cut_tail_beats   = 0;
    time_i          = '0;
    rst_ni          = 1'b0;
    mac_ready_i     = 1'b1;
    fab_rx_tvalid_i = 1'b0;
    fab_rx_tdata_i  = '0;
    fab_rx_tkeep_i  = '0;
    fab_rx_tlast_i  = 1'b0;
    fab_rx_tuser_i  = '0;
    cfg_i           = '0;
    cfg_i.mode      = KT_MODE_E2E;
    cfg_i.overhead  = KT_OVH_RESET;

    // Wire rate, largest overhead with short frames, MAC pauses, gaps and
    // strays, everything at once
    // verilog_format: off
    profiles[0] = '{overhead: KT_OVH_RESET, overhead_random: 1'b0, ready_drop_percent:  0,
                    gap_per_mille:  0, stray_percent:  0, short_percent: 20};
    profiles[1] = '{overhead: 8'hFF,        overhead_random: 1'b0, ready_drop_percent:  0,
                    gap_per_mille:  0, stray_percent:  0, short_percent: 80};
    profiles[2] = '{overhead: KT_OVH_RESET, overhead_random: 1'b0, ready_drop_percent: 20,
                    gap_per_mille:  0, stray_percent:  0, short_percent: 30};
    profiles[3] = '{overhead: 8'd0,         overhead_random: 1'b0, ready_drop_percent:  5,
                    gap_per_mille: 40, stray_percent: 15, short_percent: 30};
    profiles[4] = '{overhead: 8'hFF,        overhead_random: 1'b1, ready_drop_percent: 15,
                    gap_per_mille: 30, stray_percent: 10, short_percent: 50};
    // verilog_format: on

    profile = profiles[0];
    apply_reset();
    foreach (profiles[index]) begin
      profile        = profiles[index];
      cfg_i.overhead = profile.overhead;
      repeat (PHASE_FRAMES) send_frame();
      apply_reset();
    end

    // The stimulus must have reached the cases the properties are about
    check(admitted_frames > 0, "no frame was admitted");
    check(cut_frames > 0, "no frame was cut");
    check(dropped_frames > 0, "no stray frame was dropped");
    check(credit_waits > 0, "the credit never held a frame back");
    check(stray_tail_beats > 0, "no stray frame was longer than one beat");
    check(cut_tail_beats > 0, "no beat was taken after a cut");
    check(sva_failures == 0, $sformatf("%0d property failures", sva_failures));
    $display("tb_kt_egress_admit: %0d frames admitted, %0d cut, %0d dropped, largest credit %0d",
             admitted_frames, cut_frames, dropped_frames, max_credit);
    $display("tb_kt_egress_admit: %0d drop beats, %0d taken after a cut", drop_beats,
             cut_tail_beats);
    finish_test();
  end

endmodule
