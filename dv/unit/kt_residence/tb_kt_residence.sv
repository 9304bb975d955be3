// ============================================================================
// tb_kt_residence.sv : admission, pacing and residence unit test
// ============================================================================
module tb_kt_residence;
  import kt_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam string       TB_NAME         = "tb_kt_residence";
  localparam int unsigned RANDOM_FRAMES   = 1500;
  localparam int unsigned PACED_FRAMES    = 24;
  localparam int unsigned HOLD_DELAY      = KT_DELTA_CYCLE - 1;   // ctx_valid to hold
  localparam int unsigned WIDE_W          = 128;
  localparam int unsigned BEAT_BYTES      = KT_KEEP_W;
  localparam int unsigned RESIDENCE_LIMIT = 36;

  // Time bus step per cycle, 2.56 ns in 2^-16 ns
  localparam logic [KT_TIME_W-1:0] TIME_STEP = 64'd167772;
  // verilog_format: on

  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef enum int {
    INJECT_NONE,
    INJECT_LATENCY_RES,
    INJECT_RATE_RATIO_RES,
    INJECT_RESIDENCE,
    INJECT_RANGE,
    INJECT_OP_RES,
    INJECT_OP_RR,
    INJECT_PRODUCT,
    INJECT_SCALED,
    INJECT_HOLD
  } inject_e;

  // One cycle of the fabric stream, a beat or an idle cycle
  typedef struct {
    logic                 valid;
    logic [KT_DATA_W-1:0] data;
    logic [KT_KEEP_W-1:0] keep;
    logic                 last;
    kt_fab_user_t         user;
    logic                 set_time;
    logic [KT_TIME_W-1:0] time_value;
  } item_t;

  // Residence expected for an admitted frame
  typedef struct {
    int unsigned          countdown;
    logic [KT_TAG_W-1:0]  tag;
    kt_mode_e             mode;
    logic                 in_range;
    logic [KT_CORR_W-1:0] delta_e2e;
    logic [KT_CORR_W-1:0] delta_sync;
    inject_e              injection;
  } hold_expect_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                          clk_i;
  logic                          rst_ni;
  logic         [ KT_TIME_W-1:0] time_i;
  logic                          fab_rx_tvalid_i;
  logic                          fab_rx_tready_o;
  logic         [ KT_DATA_W-1:0] fab_rx_tdata_i;
  logic         [ KT_KEEP_W-1:0] fab_rx_tkeep_i;
  logic                          fab_rx_tlast_i;
  kt_fab_user_t                  fab_rx_tuser_i;
  logic                          mac_ready_i;
  kt_cfg_t                       cfg;
  kt_beat_t                      beat;
  logic                          cut;
  logic                          ctx_valid;
  kt_ctx_t                       ctx;
  logic                          ev_frame_in;
  logic                          ev_drop_beat;
  logic                          ev_gap;
  kt_hold_t                      hold;
  logic                          hold_mismatch;
  logic         [KT_CHK_DELTA:0] residue_err;

  kt_egress_admit u_admit (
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
    .cfg_i          (cfg),
    .beat_o         (beat),
    .cut_o          (cut),
    .ctx_valid_o    (ctx_valid),
    .ctx_o          (ctx),
    .ev_frame_in_o  (ev_frame_in),
    .ev_drop_beat_o (ev_drop_beat),
    .ev_gap_o       (ev_gap)
  );

  kt_residence u_residence (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctx_valid_i     (ctx_valid),
    .ctx_i           (ctx),
    .release_i       (1'b0),
    .release_tag_i   ('0),
    .hold_o          (hold),
    .hold_mismatch_o (hold_mismatch),
    .ev_residue_err_o(residue_err)
  );

  `include "tb_unit.svh"

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  longint unsigned cycle;
  bit              done;

  // Private xorshift generators give the same stimulus in every simulator.
  // Idle cycles of the fabric are filled from a generator of their own.
  logic [63:0] stim_state;
  logic [63:0] fill_state;

  `include "tb_xorshift.svh"

  function automatic logic [63:0] next_random();
    return xorshift(stim_state);
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return int'(next_random() % 64'(limit));
  endfunction

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================
  function automatic logic [KT_TIME_W-1:0] model_residence(input logic [KT_TIME_W-1:0] departure,
                                                           input logic [KT_TIME_W-1:0] ingress,
                                                           input logic [KT_LAT_W-1:0] latency);
    return departure - ingress + KT_TIME_W'(latency);
  endfunction

  // res + floor((res * rr + 2^40) / 2^41), exact in 128 bits
  function automatic logic [KT_CORR_W-1:0] model_scaled(input logic [KT_TIME_W-1:0] res,
                                                        input logic [KT_RR_W-1:0] rr);
    wide_t product;
    wide_t rounded;
    product = wide_t'({64'd0, res}) * wide_t'({{(WIDE_W - KT_RR_W) {rr[KT_RR_W-1]}}, rr});
    rounded = (product + (wide_t'(1) <<< (KT_RR_FRAC - 1))) >>> KT_RR_FRAC;
    return res + KT_CORR_W'(rounded);
  endfunction

  function automatic kt_res_t wrong_residue(input kt_res_t value);
    kt_res_t result;
    result     = value;
    result.r31 = (value.r31 == 5'd30) ? 5'd0 : value.r31 + 5'd1;
    return result;
  endfunction

  // ==========================================================================
  // Fabric driver
  // ==========================================================================
  item_t fabric_queue[$];
  item_t current;
  bit    holding;
  bit    accepted;

  function automatic item_t idle_item();
    item_t item;
    item.valid      = 1'b0;
    item.data       = xorshift(fill_state);
    item.keep       = KT_KEEP_W'(xorshift(fill_state));
    item.last       = 1'(xorshift(fill_state));
    item.user       = kt_fab_user_t'(xorshift(fill_state));
    item.user.ts    = xorshift(fill_state);
    item.set_time   = 1'b0;
    item.time_value = '0;
    return item;
  endfunction

  always @(negedge clk_i) begin
    if (!holding || accepted) begin
      current = (fabric_queue.size() > 0) ? fabric_queue.pop_front() : idle_item();
      holding = current.valid;
    end
    fab_rx_tvalid_i = current.valid;
    fab_rx_tdata_i  = current.data;
    fab_rx_tkeep_i  = current.keep;
    fab_rx_tlast_i  = current.last;
    fab_rx_tuser_i  = current.user;
    if (current.valid && current.set_time) begin
      time_i = current.time_value;
    end else begin
      time_i = time_i + TIME_STEP;
    end
  end

  // A frame of length bytes. A clear sof makes it a stray frame, and gap_after
  // inserts one idle cycle after that beat.
  task automatic queue_frame(
      input int unsigned length, input bit sof, input logic [KT_TIME_W-1:0] ingress,
      input logic [KT_LINK_W-1:0] link_delay, input logic [KT_ASYM_W-1:0] asym, input bit err,
      input int gap_after, input bit set_time, input logic [KT_TIME_W-1:0] departure);
    int unsigned beats;
    beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int unsigned index = 0; index < beats; index++) begin
      item_t       item;
      int unsigned bytes;
      bytes                = (index == beats - 1) ? length - index * BEAT_BYTES : BEAT_BYTES;
      item                 = idle_item();
      item.valid           = 1'b1;
      item.data            = next_random();
      item.keep            = KT_KEEP_W'((1 << bytes) - 1);
      item.last            = (index == beats - 1);
      item.user            = '0;
      item.user.sof        = sof && (index == 0);
      item.user.ts         = (index == 0) ? ingress : KT_TIME_W'(next_random());
      item.user.link_delay = (index == 0) ? link_delay : KT_LINK_W'(next_random());
      item.user.asym       = (index == 0) ? asym : KT_ASYM_W'(next_random());
      item.user.cls        = kt_class_e'(2'(next_random()));
      item.user.err        = item.last ? err : 1'(next_random());
      item.set_time        = set_time && (index == 0);
      item.time_value      = departure;
      fabric_queue.push_back(item);
      if (int'(index) == gap_after) begin
        fabric_queue.push_back(idle_item());
      end
    end
  endtask

  task automatic queue_idle(input int unsigned cycles);
    repeat (cycles) fabric_queue.push_back(idle_item());
  endtask

  task automatic wait_quiet(input int unsigned extra);
    while (fabric_queue.size() > 0 || holding) @(negedge clk_i);
    repeat (extra) @(negedge clk_i);
  endtask

  // ==========================================================================
  // Admission model
  // ==========================================================================
  bit                             model_ready;
  int unsigned                    model_credit;
  bit                             model_open;
  bit                             model_discard;
  bit                             model_count;
  int unsigned                    model_length;
  logic            [KT_TAG_W-1:0] model_tag;
  kt_beat_t                       expect_beat;
  bit                             expect_ctx_valid;
  bit                             expect_drop;
  bit                             expect_gap;
  kt_ctx_t                        expect_ctx;
  longint unsigned                admissions       [$];
  int unsigned                    drop_events;
  int unsigned                    gap_events;
  int unsigned                    deltas_checked;

  task automatic model_reset();
    model_ready      = 1'b0;
    model_credit     = 0;
    model_open       = 1'b0;
    model_discard    = 1'b0;
    model_count      = 1'b0;
    model_length     = 0;
    model_tag        = '0;
    expect_beat      = '0;
    expect_ctx_valid = 1'b0;
    expect_drop      = 1'b0;
    expect_gap       = 1'b0;
  endtask

  // ==========================================================================
  // Residence model and injections
  // ==========================================================================
  hold_expect_t    hold_pending       [             $];
  hold_expect_t    hold_current;
  bit              hold_current_valid;
  inject_e         next_injection;
  inject_e         frame_injection;
  int unsigned     injection_bit;
  longint unsigned injection_cycle;
  bit              injection_armed;
  bit              hold_injected;
  int unsigned     residue_events     [KT_CHK_DELTA+1];
  int              expect_events_min  [KT_CHK_DELTA+1];
  int              expect_events_max  [KT_CHK_DELTA+1];
  int              expect_check_err;
  bit              admitted_flag;

  task automatic expect_events(input int residence_min, input int residence_max,
                               input int product_min, input int product_max, input int delta_min,
                               input int delta_max);
    expect_events_min[KT_CHK_RESIDENCE] += residence_min;
    expect_events_max[KT_CHK_RESIDENCE] += residence_max;
    expect_events_min[KT_CHK_PRODUCT] += product_min;
    expect_events_max[KT_CHK_PRODUCT] += product_max;
    expect_events_min[KT_CHK_DELTA] += delta_min;
    expect_events_max[KT_CHK_DELTA] += delta_max;
  endtask

  task automatic check_events(input string phase);
    string names[KT_CHK_DELTA+1] = '{"residence", "product", "delta"};
    for (int index = 0; index <= KT_CHK_DELTA; index++) begin
      check(
          int'(residue_events[index]) >= expect_events_min[index]
            && int'(residue_events[index]) <= expect_events_max[index],
          $sformatf(
          "%s: %0d %s events, expected %0d to %0d",
          phase,
          residue_events[index],
          names[index],
          expect_events_min[index],
          expect_events_max[index]
          ));
    end
  endtask

  // ==========================================================================
  // Monitor: every cycle against the models
  // ==========================================================================
  always @(posedge clk_i) begin
    cycle = cycle + 1;
    if (!rst_ni) begin
      check(!fab_rx_tready_o, "fabric ready during reset");
      model_reset();
      hold_pending.delete();
      hold_current_valid = 1'b0;
      injection_armed    = 1'b0;
      accepted           = 1'b0;
    end else if (!done) begin
      bit          tready;
      bit          between;
      bit          transfer;
      bit          admit;
      bit          stray;
      bit          forward;
      bit          frame_cut;
      int unsigned bytes;
      int unsigned length;
      int unsigned charge;

      // Admission outputs against last cycle's expectations
      tready    = model_open || model_discard || (model_ready && model_credit < BEAT_BYTES);
      between   = !model_open && !model_discard;
      transfer  = fab_rx_tvalid_i && tready;
      admit     = between && transfer && fab_rx_tuser_i.sof;
      stray     = between && transfer && !fab_rx_tuser_i.sof;
      forward   = admit || (model_open && fab_rx_tvalid_i);
      frame_cut = model_open && !fab_rx_tvalid_i;

      check(fab_rx_tready_o == tready, $sformatf(
            "tready %b, model %b (credit %0d)", fab_rx_tready_o, tready, model_credit));
      check(cut == frame_cut, $sformatf("cut %b, model %b", cut, frame_cut));
      check(beat.valid == expect_beat.valid, $sformatf(
            "beat valid %b, model %b", beat.valid, expect_beat.valid));
      if (expect_beat.valid) begin
        check(
            beat.sof == expect_beat.sof && beat.data == expect_beat.data
              && beat.keep == expect_beat.keep
              && beat.last == (expect_beat.last || frame_cut)
              && beat.err == (expect_beat.err || frame_cut),
            $sformatf("beat %p, model %p cut %b", beat, expect_beat, frame_cut));
      end
      check(ctx_valid == expect_ctx_valid && ev_frame_in == expect_ctx_valid, $sformatf(
            "ctx_valid %b frame_in %b, model %b", ctx_valid, ev_frame_in, expect_ctx_valid));
      if (expect_ctx_valid) begin
        check(ctx == expect_ctx, $sformatf("context %p, model %p", ctx, expect_ctx));
      end
      check(ev_drop_beat == expect_drop, $sformatf(
            "drop event %b, model %b", ev_drop_beat, expect_drop));
      check(ev_gap == expect_gap, $sformatf("gap event %b, model %b", ev_gap, expect_gap));
      drop_events += ev_drop_beat;
      gap_events += ev_gap;
      accepted = fab_rx_tvalid_i && fab_rx_tready_o;

      // Pacing credit
      bytes    = forward ? $countones(fab_rx_tkeep_i) : 0;
      length   = (admit ? 0 : model_length) + bytes;
      charge   = bytes;
      if ((forward && fab_rx_tlast_i) || frame_cut) begin
        charge += ((length < KT_MIN_FRAME) ? KT_MIN_FRAME - length : 0) + 32'(cfg.overhead);
      end
      model_credit = (model_credit + charge > BEAT_BYTES) ? model_credit + charge - BEAT_BYTES : 0;
      model_length = length;

      // Next expectations
      expect_beat = '0;
      expect_beat.valid = forward;
      if (forward) begin
        expect_beat.sof  = admit;
        expect_beat.data = fab_rx_tdata_i;
        expect_beat.keep = fab_rx_tkeep_i;
        expect_beat.last = fab_rx_tlast_i;
        expect_beat.err  = fab_rx_tlast_i && fab_rx_tuser_i.err;
      end
      expect_drop      = stray || (model_discard && model_count && transfer);
      expect_gap       = frame_cut;
      expect_ctx_valid = admit;
      if (admit) begin
        model_tag                 = model_tag + 1'b1;
        expect_ctx.tag            = model_tag;
        expect_ctx.mode           = cfg.mode;
        expect_ctx.departure      = time_i;
        expect_ctx.ingress        = fab_rx_tuser_i.ts;
        expect_ctx.link_delay     = fab_rx_tuser_i.link_delay;
        expect_ctx.asym           = fab_rx_tuser_i.asym;
        expect_ctx.latency        = cfg.latency;
        expect_ctx.latency_res    = cfg.latency_res;
        expect_ctx.rate_ratio     = cfg.rate_ratio;
        expect_ctx.rate_ratio_res = cfg.rate_ratio_res;
        admissions.push_back(cycle);
        admitted_flag   = 1'b1;
        frame_injection = next_injection;
        next_injection  = INJECT_NONE;
      end

      // Frame state
      if (admit) begin
        model_open = !fab_rx_tlast_i;
      end else if (frame_cut) begin
        model_open    = 1'b0;
        model_discard = 1'b1;
        model_count   = 1'b0;
      end else if (model_open && fab_rx_tlast_i) begin
        model_open = 1'b0;
      end else if (model_discard && transfer && fab_rx_tlast_i) begin
        model_discard = 1'b0;
      end else if (stray) begin
        model_discard = !fab_rx_tlast_i;
        model_count   = 1'b1;
      end
      model_ready = mac_ready_i;

      // Residence: the context seen now was in cycle a+1
      if (ctx_valid) begin
        hold_expect_t                 expected;
        logic         [KT_TIME_W-1:0] res;
        logic         [KT_TIME_W-1:0] decided;
        res = model_residence(ctx.departure, ctx.ingress, ctx.latency);
        // An upset of residence_q in a+2 moves the range decision with it
        decided = res;
        if (frame_injection == INJECT_RANGE) begin
          decided = res ^ (KT_TIME_W'(1) << injection_bit);
        end
        expected.countdown = HOLD_DELAY + 1;
        expected.tag = ctx.tag;
        expected.mode = ctx.mode;
        expected.in_range = (decided >> RESIDENCE_LIMIT) == 0;
        expected.delta_e2e = model_scaled(res, ctx.rate_ratio);
        expected.delta_sync = expected.delta_e2e + KT_CORR_W'(ctx.link_delay) +
            KT_CORR_W'($signed(ctx.asym));
        expected.injection = frame_injection;
        hold_pending.push_back(expected);
        if (frame_injection != INJECT_NONE && frame_injection != INJECT_LATENCY_RES
            && frame_injection != INJECT_RATE_RATIO_RES) begin
          injection_armed = 1'b1;
          injection_cycle = cycle - 1;
        end
      end

      // Holding register at a+8 and while held
      foreach (hold_pending[index]) begin
        hold_pending[index].countdown--;
      end
      if (hold_pending.size() > 0 && hold_pending[0].countdown == 0) begin
        hold_current       = hold_pending.pop_front();
        hold_current_valid = 1'b1;
        hold_injected      = 1'b0;
        check(
            hold.valid && hold.tag == hold_current.tag && hold.mode == hold_current.mode
              && hold.in_range == hold_current.in_range,
            $sformatf(
            "hold %p, expected tag %0d mode %0d in range %b",
            hold,
            hold_current.tag,
            hold_current.mode,
            hold_current.in_range
            ));
        if (expect_check_err >= 0) begin
          check(hold.check_err == 1'(expect_check_err), $sformatf(
                "hold check_err %b, expected %0d", hold.check_err, expect_check_err));
        end
        expect_check_err = 0;
        if (hold_current.in_range && hold_current.injection inside {INJECT_NONE, INJECT_HOLD}) begin
          deltas_checked++;
          check(
              hold.delta_e2e == hold_current.delta_e2e
                && hold.delta_sync == hold_current.delta_sync,
              $sformatf(
              "delta e2e %h sync %h, expected %h %h",
              hold.delta_e2e,
              hold.delta_sync,
              hold_current.delta_e2e,
              hold_current.delta_sync
              ));
        end
      end else if (hold_current_valid && !hold_injected && hold_current.in_range
                   && hold_current.injection inside {INJECT_NONE, INJECT_HOLD}) begin
        check(
            hold.delta_e2e == hold_current.delta_e2e && hold.delta_sync == hold_current.delta_sync,
            "held delta changed");
      end
      if (!hold_current_valid) begin
        check(!hold.valid, "hold valid before the first frame");
      end

      // Residue events and the hold check
      for (int index = 0; index <= KT_CHK_DELTA; index++) begin
        residue_events[index] += residue_err[index];
      end
      if (!(hold_current_valid && hold_current.injection != INJECT_NONE)) begin
        check(!hold_mismatch, "hold mismatch without an upset");
      end
    end
  end

  // ==========================================================================
  // Upset injection, one bit for one cycle
  // ==========================================================================
  logic     [KT_RESLOW_W-1:0] upset_residence;
  logic     [KT_RESMUL_W-1:0] upset_op_res;
  logic     [    KT_RR_W-1:0] upset_op_rr;
  logic     [  KT_PROD_W-1:0] upset_product;
  logic     [           27:0] upset_scaled;
  kt_hold_t                   upset_hold;

  always @(negedge clk_i) begin
    if (injection_armed) begin
      case (frame_injection)
        INJECT_RESIDENCE:
        if (cycle == injection_cycle + 3) begin
          upset_residence = u_residence.residence_q ^ (KT_RESLOW_W'(1) << injection_bit);
          force u_residence.residence_q = upset_residence;
          #1 release u_residence.residence_q;
          injection_armed = 1'b0;
        end
        INJECT_RANGE:
        if (cycle == injection_cycle + 1) begin
          upset_residence = u_residence.residence_q ^ (KT_RESLOW_W'(1) << injection_bit);
          force u_residence.residence_q = upset_residence;
          #1 release u_residence.residence_q;
          injection_armed = 1'b0;
        end
        INJECT_OP_RES:
        if (cycle == injection_cycle + 2) begin
          upset_op_res = u_residence.u_mul.op_res_q ^ (KT_RESMUL_W'(1) << injection_bit);
          force u_residence.u_mul.op_res_q = upset_op_res;
          #1 release u_residence.u_mul.op_res_q;
          injection_armed = 1'b0;
        end
        INJECT_OP_RR:
        if (cycle == injection_cycle + 2) begin
          upset_op_rr = u_residence.u_mul.op_rr_q ^ (KT_RR_W'(1) << injection_bit);
          force u_residence.u_mul.op_rr_q = upset_op_rr;
          #1 release u_residence.u_mul.op_rr_q;
          injection_armed = 1'b0;
        end
        INJECT_PRODUCT:
        if (cycle == injection_cycle + 5) begin
          upset_product = u_residence.u_mul.product_q ^ (KT_PROD_W'(1) << injection_bit);
          force u_residence.u_mul.product_q = upset_product;
          #1 release u_residence.u_mul.product_q;
          injection_armed = 1'b0;
        end
        INJECT_SCALED:
        if (cycle == injection_cycle + 6) begin
          upset_scaled = u_residence.scaled_q ^ (28'(1) << injection_bit);
          force u_residence.scaled_q = upset_scaled;
          #1 release u_residence.scaled_q;
          injection_armed = 1'b0;
        end
        INJECT_HOLD:
        if (cycle == injection_cycle + 9 || cycle == injection_cycle + 11) begin
          upset_hold = u_residence.hold_q;
          if (cycle == injection_cycle + 9) begin
            upset_hold.delta_e2e[injection_bit] = !upset_hold.delta_e2e[injection_bit];
          end else begin
            upset_hold.delta_sync[63-injection_bit] = !upset_hold.delta_sync[63-injection_bit];
            injection_armed                         = 1'b0;
          end
          hold_injected = 1'b1;
          force u_residence.hold_q = upset_hold;
          #1 release u_residence.hold_q;
        end
        default: injection_armed = 1'b0;
      endcase
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic set_config(input kt_mode_e mode, input logic [KT_LAT_W-1:0] latency,
                            input logic [KT_RR_W-1:0] rate_ratio,
                            input logic [KT_OVH_W-1:0] overhead);
    cfg.mode           = mode;
    cfg.latency        = latency;
    cfg.latency_res    = kt_res_u(KT_RESV_W'(latency));
    cfg.rate_ratio     = rate_ratio;
    cfg.rate_ratio_res = kt_res_s(KT_RESV_W'(rate_ratio), KT_RR_W);
    cfg.overhead       = overhead;
    cfg.link_delay     = KT_LINK_W'(next_random());
    cfg.asym           = KT_ASYM_W'(next_random());
  endtask

  // One frame with a chosen residence, admitted on its own
  task automatic residence_frame(
      input logic [KT_TIME_W-1:0] departure, input logic [KT_TIME_W-1:0] ingress,
      input logic [KT_LAT_W-1:0] latency, input logic [KT_RR_W-1:0] rate_ratio,
      input inject_e injection, input int check_err);
    int unsigned                 length;
    logic        [KT_LINK_W-1:0] link_delay;
    logic        [KT_ASYM_W-1:0] asym;
    set_config(KT_MODE_E2E, latency, rate_ratio, KT_OVH_RESET);
    if (injection == INJECT_LATENCY_RES) begin
      cfg.latency_res = wrong_residue(cfg.latency_res);
    end
    if (injection == INJECT_RATE_RATIO_RES) begin
      cfg.rate_ratio_res = wrong_residue(cfg.rate_ratio_res);
    end
    next_injection   = injection;
    expect_check_err = check_err;
    admitted_flag    = 1'b0;
    length           = 64 + random_below(64);
    link_delay       = KT_LINK_W'(next_random());
    asym             = KT_ASYM_W'(next_random());
    queue_frame(length, 1'b1, ingress, link_delay, asym, 1'b0, -1, 1'b1, departure);
    while (!admitted_flag) @(negedge clk_i);
    set_config(KT_MODE_E2E, latency, rate_ratio, KT_OVH_RESET);
    wait_quiet(HOLD_DELAY + 16);
  endtask

  function automatic logic [KT_TIME_W-1:0] random_time();
    return next_random();
  endfunction

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    longint unsigned                 seed;
    logic            [KT_TIME_W-1:0] departure;
    seed               = plusarg_seed();
    stim_state         = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    fill_state         = 64'hD1B5_4A32_D192_ED03 ^ 64'(seed);
    cycle              = 0;
    done               = 1'b0;
    holding            = 1'b0;
    accepted           = 1'b0;
    current            = idle_item();
    time_i             = '0;
    mac_ready_i        = 1'b0;
    next_injection     = INJECT_NONE;
    frame_injection    = INJECT_NONE;
    injection_bit      = 0;
    injection_armed    = 1'b0;
    hold_injected      = 1'b0;
    hold_current_valid = 1'b0;
    expect_check_err   = 0;
    admitted_flag      = 1'b0;
    drop_events        = 0;
    gap_events         = 0;
    deltas_checked     = 0;
    foreach (residue_events[index]) begin
      residue_events[index]    = 0;
      expect_events_min[index] = 0;
      expect_events_max[index] = 0;
    end
    cfg = '0;
    set_config(KT_MODE_E2E, '0, '0, KT_OVH_RESET);
    model_reset();

    // A falling edge on the reset applies it whatever the start state
    rst_ni = 1'b1;
    #1 reset_for(4);
    mac_ready_i = 1'b1;
    repeat (4) @(negedge clk_i);

    // Residence across the wrap of the time bus: 1000 ns
    residence_frame(64'd999 << 16, 64'hFFFF_FFFF_FFFF_0000, '0, 32'sd123456, INJECT_NONE, 0);
    check(hold.delta_e2e == model_scaled(64'd1000 << 16, 32'sd123456), $sformatf(
          "wrap residence delta %h", hold.delta_e2e));
    residence_frame(64'd999 << 16, 64'hFFFF_FFFF_FFFF_0000, '0, '0, INJECT_NONE, 0);
    check(hold.delta_e2e == 64'd1000 << 16, $sformatf(
          "wrap residence %h, expected %h", hold.delta_e2e, 64'd1000 << 16));
    // Sum above 2^64 before the modulo
    residence_frame('1, '0, 32'd10, 32'sd77, INJECT_NONE, 0);
    check(hold.in_range && hold.delta_e2e == 64'd9, "residence of 9 after a carry out");

    // Range limit and negative residence
    departure = random_time();
    residence_frame(departure, departure - (64'd1 << RESIDENCE_LIMIT) + 1, '0, 32'sd5000,
                    INJECT_NONE, 0);
    check(hold.in_range, "residence 2^36 - 1 out of range");
    residence_frame(departure, departure - (64'd1 << RESIDENCE_LIMIT) + 6, 32'd6, 32'sd5000,
                    INJECT_NONE, 0);
    check(!hold.in_range, "residence 2^36 in range");
    residence_frame(departure, departure + 64'd5, '0, 32'sd5000, INJECT_NONE, 0);
    check(!hold.in_range, "negative residence in range");
    residence_frame(departure, departure - 64'd1, 32'hFFFF_FFFF, -32'sd1, INJECT_NONE, 0);
    check(hold.in_range, "largest latency out of range");
    for (int bit_index = RESIDENCE_LIMIT; bit_index < KT_TIME_W; bit_index++) begin
      residence_frame(departure, departure - (64'd1 << bit_index) - 64'd3, '0, 32'sd5000,
                      INJECT_NONE, 0);
      check(!hold.in_range, $sformatf("residence 2^%0d + 3 in range", bit_index));
    end

    // Rounding of the scaled term, ties toward plus infinity
    departure = random_time();
    residence_frame(departure, departure - 64'd1024, '0, 32'sh4000_0000, INJECT_NONE, 0);
    check(hold.delta_e2e == 64'd1025, $sformatf("tie +0.5: %0d", hold.delta_e2e));
    residence_frame(departure, departure - 64'd1024, '0, -32'sh4000_0000, INJECT_NONE, 0);
    check(hold.delta_e2e == 64'd1024, $sformatf("tie -0.5: %0d", hold.delta_e2e));
    residence_frame(departure, departure - 64'd3072, '0, 32'sh4000_0000, INJECT_NONE, 0);
    check(hold.delta_e2e == 64'd3074, $sformatf("tie +1.5: %0d", hold.delta_e2e));
    residence_frame(departure, departure - 64'd3072, '0, -32'sh4000_0000, INJECT_NONE, 0);
    check(hold.delta_e2e == 64'd3071, $sformatf("tie -1.5: %0d", hold.delta_e2e));
    residence_frame(departure, departure - 64'd1024, '0, 32'sh3FFF_FFFF, INJECT_NONE, 0);
    check(hold.delta_e2e == 64'd1024, $sformatf("just below +0.5: %0d", hold.delta_e2e));
    residence_frame(departure, departure - 64'd1024, '0, -32'sh4000_0001, INJECT_NONE, 0);
    check(hold.delta_e2e == 64'd1023, $sformatf("just below -0.5: %0d", hold.delta_e2e));
    residence_frame(departure, departure - ((64'd1 << RESIDENCE_LIMIT) - 1), '0, 32'sh8000_0000,
                    INJECT_NONE, 0);
    residence_frame(departure, departure - ((64'd1 << RESIDENCE_LIMIT) - 1), '0, 32'sh7FFF_FFFF,
                    INJECT_NONE, 0);

    // Extremes of the residence before the modulo, none of them a mismatch
    residence_frame('0, '1, '0, 32'sd5000, INJECT_NONE, 0);
    check(hold.in_range && hold.delta_e2e == 64'd1, "residence of 1 from the lowest sum");
    residence_frame('1, '0, '1, 32'sd5000, INJECT_NONE, 0);
    check(hold.in_range && hold.delta_e2e == model_scaled(64'hFFFF_FFFE, 32'sd5000),
          "residence 2^32 - 2 from the highest sum");
    residence_frame(64'hFFFF_FFFF_FFFF_FF00, 64'h100, 32'd7, 32'sd5000, INJECT_NONE, 0);
    check(!hold.in_range, "negative residence across the wrap in range");
    residence_frame('0, 64'h8000_0000_0000_0000, '0, 32'sd5000, INJECT_NONE, 0);
    check(!hold.in_range, "residence of 2^63 in range");
    residence_frame((64'd1 << RESIDENCE_LIMIT) + 64'd5, -64'd10, '0, 32'sd5000, INJECT_NONE, 0);
    check(!hold.in_range, "residence 2^36 + 15 across the wrap in range");
    residence_frame(64'd5, -((64'd1 << RESIDENCE_LIMIT) - 64'd6), '0, 32'sd5000, INJECT_NONE, 0);
    check(hold.in_range, "residence 2^36 - 1 across the wrap out of range");
    for (int bit_index = RESIDENCE_LIMIT; bit_index < KT_RESLOW_W; bit_index++) begin
      departure = random_time();
      residence_frame(departure, departure - (64'd1 << bit_index) - 64'd81234567, 32'd1000,
                      32'sd1001, INJECT_NONE, 0);
      check(!hold.in_range, $sformatf("residence 2^%0d + 81235567 in range", bit_index));
    end
    check_events("directed residences");

    // Peer-to-peer variant with the largest link delay and negative asymmetry
    set_config(KT_MODE_P2P, 32'd4000, 32'sd99, KT_OVH_RESET);
    admitted_flag = 1'b0;
    queue_frame(90, 1'b1, departure - 64'd300000, '1, 32'sh8000_0000, 1'b0, -1, 1'b1, departure);
    wait_quiet(HOLD_DELAY + 16);
    check(hold.mode == KT_MODE_P2P, "peer-to-peer mode not held");

    // Pacing: back-to-back 60-byte frames, overhead 24
    admissions.delete();
    set_config(KT_MODE_E2E, 32'd2000, 32'sd10, KT_OVH_RESET);
    for (int index = 0; index < PACED_FRAMES; index++) begin
      departure = random_time();
      queue_frame(KT_MIN_FRAME, 1'b1, departure - 64'(random_below(1 << 30)), '0, '0, 1'b0, -1,
                  1'b0, '0);
    end
    wait_quiet(HOLD_DELAY + 16);
    check(admissions.size() == PACED_FRAMES, $sformatf(
          "%0d paced frames admitted", admissions.size()));
    for (int index = 1; index < admissions.size(); index++) begin
      longint unsigned spacing;
      spacing = admissions[index] - admissions[index-1];
      check(spacing == ((index % 2 == 1) ? 10 : 11), $sformatf(
            "paced admission %0d is %0d cycles after the previous", index, spacing));
    end

    // Stray beats, one-beat frames and gaps
    queue_frame(30, 1'b0, '0, '0, '0, 1'b0, -1, 1'b0, '0);
    queue_frame(1, 1'b1, random_time(), '0, '0, 1'b1, -1, 1'b0, '0);
    queue_frame(8, 1'b0, '0, '0, '0, 1'b0, -1, 1'b0, '0);
    queue_frame(100, 1'b1, random_time(), '0, '0, 1'b0, 0, 1'b0, '0);
    queue_frame(100, 1'b1, random_time(), '0, '0, 1'b0, 5, 1'b0, '0);
    queue_frame(64, 1'b1, random_time(), '0, '0, 1'b1, -1, 1'b0, '0);
    wait_quiet(HOLD_DELAY + 40);
    check(drop_events == 5, $sformatf("%0d drop events, expected 5", drop_events));
    check(gap_events == 2, $sformatf("%0d gap events, expected 2", gap_events));

    // Residue checks catch upsets and wrong carried residues
    departure = random_time();
    residence_frame(departure, departure - 64'd81234567, 32'd1000, 32'sd1001, INJECT_LATENCY_RES,
                    1);
    expect_events(1, 1, 0, 1, 0, 1);
    residence_frame(departure, departure - 64'd81234567, 32'd1000, 32'sd1001, INJECT_RATE_RATIO_RES,
                    1);
    expect_events(0, 0, 1, 1, 0, 1);
    injection_bit = 20;
    residence_frame(departure, departure - 64'd81234567, 32'd1000, 32'sd1001, INJECT_RESIDENCE, 0);
    expect_events(0, 0, 0, 0, 1, 1);
    residence_frame(departure, departure - 64'd81234567, 32'd1000, '0, INJECT_RESIDENCE, 0);
    expect_events(0, 0, 0, 0, 1, 1);
    injection_bit = 7;
    residence_frame(departure, departure - 64'd81234567, 32'd1000, 32'sd1001, INJECT_OP_RES, 1);
    expect_events(0, 0, 1, 1, 0, 1);
    injection_bit = 13;
    residence_frame(departure, departure - 64'd81234568, 32'd1000, 32'sd1001, INJECT_OP_RR, 1);
    expect_events(0, 0, 1, 1, 0, 1);
    for (int bit_index = 0; bit_index < KT_PROD_W; bit_index += 11) begin
      injection_bit = bit_index;
      residence_frame(departure, departure - 64'd81234567, 32'd1000, -32'sd70001, INJECT_PRODUCT,
                      1);
      expect_events(0, 0, 1, 1, 0, 1);
    end
    for (int bit_index = 0; bit_index < 28; bit_index += 9) begin
      injection_bit = bit_index;
      residence_frame(departure, departure - 64'd81234567, 32'd1000, 32'sd1001, INJECT_SCALED, 0);
      expect_events(0, 0, 0, 0, 1, 1);
    end
    for (int bit_index = 0; bit_index < KT_CORR_W; bit_index += 21) begin
      injection_bit = bit_index;
      residence_frame(departure, departure - 64'd81234567, 32'd1000, 32'sd1001, INJECT_HOLD, 0);
      expect_events(0, 0, 0, 0, 1, 1);
    end

    // Range bits upset in the cycle of the range decision, in either direction
    for (int bit_index = RESIDENCE_LIMIT; bit_index < KT_RESLOW_W; bit_index++) begin
      injection_bit = bit_index;
      residence_frame(departure, departure - 64'd81234567, 32'd1000, 32'sd1001, INJECT_RANGE, 1);
      check(!hold.in_range, $sformatf("bit %0d upset left the residence in range", bit_index));
      expect_events(1, 1, 0, 0, 0, 0);
      residence_frame(departure, departure - (64'd1 << bit_index) - 64'd81234567, 32'd1000,
                      32'sd1001, INJECT_RANGE, 1);
      check(hold.in_range, $sformatf("bit %0d upset left the residence out of range", bit_index));
      expect_events(1, 1, 0, 1, 0, 1);
    end

    // Out of range: the residence check still runs, the later checks do not
    residence_frame(departure, departure + 64'd100000, 32'd1000, 32'sd1001, INJECT_LATENCY_RES, 1);
    expect_events(1, 1, 0, 0, 0, 0);
    injection_bit = 30;
    residence_frame(departure, departure + 64'd100000, 32'd1000, 32'sd1001, INJECT_PRODUCT, 0);
    residence_frame(departure, departure - (64'd1 << 40), 32'd1000, 32'sd1001, INJECT_HOLD, 0);
    check_events("upsets");
    check(!hold_mismatch, "hold mismatch after an out-of-range frame");

    // Random traffic with ready drops, config changes, strays and gaps
    for (int frame = 0; frame < RANDOM_FRAMES; frame++) begin
      int unsigned                 length;
      int                          gap_after;
      bit                          relative;
      bit                          sof;
      bit                          err;
      kt_mode_e                    mode;
      logic        [ KT_LAT_W-1:0] latency;
      logic        [  KT_RR_W-1:0] rate_ratio;
      logic        [ KT_OVH_W-1:0] overhead;
      logic        [KT_TIME_W-1:0] ingress;
      logic        [KT_LINK_W-1:0] link_delay;
      logic        [KT_ASYM_W-1:0] asym;
      length    = (random_below(4) == 0) ? 1 + random_below(70) : 60 + random_below(140);
      gap_after = (random_below(30) == 0) ? int'(random_below((length + 7) / 8)) : -1;
      if (random_below(10) == 0) begin
        mode       = kt_mode_e'(random_below(4));
        latency    = KT_LAT_W'(next_random());
        rate_ratio = KT_RR_W'(next_random());
        overhead   = (random_below(4) == 0) ? KT_OVH_W'(next_random()) : KT_OVH_RESET;
        set_config(mode, latency, rate_ratio, overhead);
      end
      departure  = random_time();
      relative   = random_below(8) != 0;
      ingress    = relative ? departure - (next_random() >> 29) : random_time();
      link_delay = KT_LINK_W'(next_random());
      asym       = KT_ASYM_W'(next_random());
      sof        = random_below(25) != 0;
      err        = random_below(20) == 0;
      queue_frame(length, sof, ingress, link_delay, asym, err, gap_after, relative, departure);
      if (random_below(3) == 0) begin
        queue_idle(random_below(12));
      end
      if (random_below(40) == 0) begin
        @(negedge clk_i);
        mac_ready_i = 1'b0;
        repeat (random_below(30)) @(negedge clk_i);
        mac_ready_i = 1'b1;
      end
      if (fabric_queue.size() > 64) begin
        wait_quiet(0);
      end

      // Reset in the middle of traffic, the fabric carries on where it was
      if (frame == RANDOM_FRAMES / 2) begin
        repeat (random_below(20)) @(negedge clk_i);
        reset_for(2);
      end
    end
    wait_quiet(HOLD_DELAY + 40);
    check_events("random traffic");
    check(admissions.size() > RANDOM_FRAMES / 2, $sformatf("only %0d admissions", admissions.size()
          ));
    check(deltas_checked > RANDOM_FRAMES / 2, $sformatf("only %0d deltas checked", deltas_checked));
    check(drop_events > RANDOM_FRAMES / 50 && gap_events > RANDOM_FRAMES / 50, $sformatf(
          "only %0d drop and %0d gap events", drop_events, gap_events));

    done = 1'b1;
    finish_test();
  end

endmodule
