// ============================================================================
// tb_kt_ingress_tagger.sv : ingress tagger unit testbench
// ============================================================================
module tb_kt_ingress_tagger;

  import kt_pkg::*;
  import tb_frame_pkg::*;

  localparam string TB_NAME = "tb_kt_ingress_tagger";
  localparam int LATENCY = 3;  // MAC port to fabric port
  localparam int EVENT_IN_DELAY = 2;  // frame_in and drop_beat after the beat
  localparam int CFG_DELAY = 0;  // cfg_i is taken in the cycle of the first beat
  localparam int RANDOM_FRAMES   = 1500;
  localparam int WATCHDOG_CYCLES = 200000;

  // One cycle on the MAC port
  typedef struct {
    bit          rst;
    bit          valid;
    bit [63:0]   data;
    bit [7:0]    keep;
    bit          last;
    kt_rx_user_t user;
    kt_cfg_t     cfg;
  } cycle_t;

  // One expected beat on the fabric port
  typedef struct {
    bit [63:0]    data;
    bit [7:0]     keep;
    bit           last;
    kt_fab_user_t user;
  } out_t;

  // Events: frame_in, frame_out, fcs_err, drop_beat
  localparam int EV_IN   = 0;
  localparam int EV_OUT  = 1;
  localparam int EV_FCS  = 2;
  localparam int EV_DROP = 3;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                         clk_i;
  logic                         rst_ni;
  logic                         rx_valid;
  logic         [KT_DATA_W-1:0] rx_data;
  logic         [KT_KEEP_W-1:0] rx_keep;
  logic                         rx_last;
  kt_rx_user_t                  rx_user;
  kt_cfg_t                      cfg;
  logic                         tx_valid;
  logic         [KT_DATA_W-1:0] tx_data;
  logic         [KT_KEEP_W-1:0] tx_keep;
  logic                         tx_last;
  kt_fab_user_t                 tx_user;
  logic                         ev_frame_in;
  logic                         ev_frame_out;
  logic                         ev_fcs_err;
  logic                         ev_drop_beat;

  `include "tb_unit.svh"

  kt_ingress_tagger u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mac_rx_tvalid_i(rx_valid),
      .mac_rx_tdata_i (rx_data),
      .mac_rx_tkeep_i (rx_keep),
      .mac_rx_tlast_i (rx_last),
      .mac_rx_tuser_i (rx_user),
      .cfg_i          (cfg),
      .fab_tx_tvalid_o(tx_valid),
      .fab_tx_tdata_o (tx_data),
      .fab_tx_tkeep_o (tx_keep),
      .fab_tx_tlast_o (tx_last),
      .fab_tx_tuser_o (tx_user),
      .ev_frame_in_o  (ev_frame_in),
      .ev_frame_out_o (ev_frame_out),
      .ev_fcs_err_o   (ev_fcs_err),
      .ev_drop_beat_o (ev_drop_beat)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  cycle_t      stimulus  [$];
  bytes_t      no_ghost;
  kt_cfg_t     cfg_now;
  bit          cfg_churn;

  function automatic kt_cfg_t random_cfg(input kt_mode_e mode);
    kt_cfg_t value;
    value =
        $bits(kt_cfg_t)'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    value.mode = mode;
    return value;
  endfunction

  function automatic cycle_t idle_cycle();
    cycle_t   idle;
    kt_beat_t junk;
    junk       = idle_beat();
    idle.rst   = 1'b0;
    idle.valid = 1'b0;
    idle.data  = junk.data;
    idle.keep  = junk.keep;
    idle.last  = junk.last;
    idle.user  = {junk.sof, $urandom(), $urandom(), junk.err};
    idle.cfg   = cfg_churn ? random_cfg(kt_mode_e'($urandom())) : cfg_now;
    return idle;
  endfunction

  function automatic void gap(input int cycles);
    repeat (cycles) stimulus.push_back(idle_cycle());
  endfunction

  function automatic void reset_cycles(input int cycles);
    cycle_t held;
    repeat (cycles) begin
      held       = idle_cycle();
      held.rst   = 1'b1;
      held.valid = 1'($urandom());
      stimulus.push_back(held);
    end
  endfunction

  // Frame options
  typedef struct {
    int idle_pct;  // chance of an idle cycle before each beat after the first
    bit sof;       // sof on the first beat
    int sof_at;    // another beat with sof set, or -1
    bit fcs_err;   // FCS error on the last beat
    int err_at;    // another beat with fcs_err set, or -1
  } shape_t;

  localparam shape_t PLAIN = '{idle_pct: 0, sof: 1'b1, sof_at: -1, fcs_err: 1'b0, err_at: -1};

  function automatic void send(input bytes_t frame, input shape_t shape);
    kt_beat_t beat;
    cycle_t   entry;
    int       beats;
    beats = beat_count(frame);
    for (int index = 0; index < beats; index++) begin
      if (index > 0) begin
        while ($urandom_range(99) < shape.idle_pct) stimulus.push_back(idle_cycle());
      end
      beat               = frame_beat(frame, index, no_ghost);
      entry              = idle_cycle();
      entry.valid        = 1'b1;
      entry.data         = beat.data;
      entry.keep         = beat.keep;
      entry.last         = beat.last;
      entry.user.sof     = (index == 0) ? shape.sof : (index == shape.sof_at);
      entry.user.fcs_err = beat.last ? shape.fcs_err : (index == shape.err_at);
      stimulus.push_back(entry);
    end
  endfunction

  function automatic void send_spec(input spec_t spec, input shape_t shape);
    send(write_frame(spec), shape);
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  out_t       out_due        [int];
  bit   [3:0] event_due      [int];
  int         seen_class     [4];
  int         seen_drop;
  int         seen_fcs;
  int         seen_reset_cut;

  function automatic kt_class_e expected_class(input verdict_t verdict, input bit p2p);
    if (!verdict.ptp) return KT_CLASS_DATA;
    if (p2p && (verdict.msg_type inside {4'h2, 4'h3, 4'hA})) return KT_CLASS_CPU;
    if (verdict.msg_type <= 4'h3) return KT_CLASS_EVENT;
    if (verdict.msg_type inside {[4'h8 : 4'hD]}) return KT_CLASS_GENERAL;
    return KT_CLASS_DATA;
  endfunction

  function automatic void add_event(input int cycle, input int which);
    bit [3:0] events;
    events           = event_due.exists(cycle) ? event_due[cycle] : 4'b0;
    events[which]    = 1'b1;
    event_due[cycle] = events;
  endfunction

  function automatic void run_model();
    typedef enum {
      BETWEEN,
      OPEN,
      DROPPING
    } filter_e;
    filter_e      filter;
    bytes_t       frame;
    kt_fab_user_t first_user;
    bit           p2p;
    out_t         beat;
    kt_cfg_t      taken;
    bit           first;
    bit           cut;

    filter = BETWEEN;
    p2p    = 1'b0;
    first  = 1'b0;
    foreach (stimulus[cycle]) begin
      // A reset clears the filter and everything still in flight
      if (stimulus[cycle].rst) begin
        cut = (filter == OPEN);
        foreach (out_due[key]) begin
          if ((key > cycle) && out_due[key].last) cut = 1'b1;
        end
        if (cut) seen_reset_cut++;
        foreach (out_due[key]) if (key > cycle) out_due.delete(key);
        foreach (event_due[key]) if (key > cycle) event_due.delete(key);
        filter = BETWEEN;
        continue;
      end
      if (!stimulus[cycle].valid) continue;

      // Frame filter
      if (filter == BETWEEN) begin
        if (stimulus[cycle].user.sof) begin
          add_event(cycle + EVENT_IN_DELAY, EV_IN);
          frame.delete();
          taken = (cycle + CFG_DELAY < stimulus.size()) ? stimulus[cycle+CFG_DELAY].cfg : cfg_now;
          p2p = (taken.mode == KT_MODE_P2P);
          first_user = '0;
          first_user.sof = 1'b1;
          first_user.ts = stimulus[cycle].user.ts;
          first_user.link_delay = p2p ? taken.link_delay : '0;
          first_user.asym = p2p ? taken.asym : '0;
          first = 1'b1;
          filter = OPEN;
        end else begin
          filter = DROPPING;
        end
      end

      if (filter == DROPPING) begin
        add_event(cycle + EVENT_IN_DELAY, EV_DROP);
        seen_drop++;
        if (stimulus[cycle].last) filter = BETWEEN;
        continue;
      end

      // Forwarded beat
      beat.data = stimulus[cycle].data;
      beat.keep = stimulus[cycle].keep;
      beat.last = stimulus[cycle].last;
      beat.user = first ? first_user : '0;
      first     = 1'b0;
      for (int lane = 0; lane < KT_KEEP_W; lane++) begin
        if (beat.keep[lane]) frame.push_back(beat.data[8*lane+:8]);
      end
      if (beat.last) begin
        beat.user.cls = expected_class(model_verdict(frame), p2p);
        beat.user.err = stimulus[cycle].user.fcs_err;
        add_event(cycle + LATENCY, EV_OUT);
        if (beat.user.err) add_event(cycle + LATENCY, EV_FCS);
        filter = BETWEEN;
      end
      out_due[cycle+LATENCY] = beat;
    end
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  function automatic void monitor(input int cycle);
    out_t       want;
    bit   [3:0] events;
    bit   [3:0] wanted;
    bit         ok;

    events = {ev_drop_beat, ev_fcs_err, ev_frame_out, ev_frame_in};
    wanted = event_due.exists(cycle) ? event_due[cycle] : 4'b0;
    check(events === wanted, $sformatf(
          "cycle %0d: events %b, expected %b (drop fcs out in)", cycle, events, wanted));

    if (!out_due.exists(cycle)) begin
      check(tx_valid === 1'b0, $sformatf("cycle %0d: unexpected beat on the fabric port", cycle));
      return;
    end
    want = out_due[cycle];
    ok = (tx_valid === 1'b1) && (tx_data === want.data) && (tx_keep === want.keep) &&
         (tx_last === want.last) && (tx_user === want.user);
    check(ok, $sformatf(
          {
            "cycle %0d: got valid %b data %h keep %h last %b user %p,",
            " expected data %h keep %h last %b user %p"
          },
          cycle,
          tx_valid,
          tx_data,
          tx_keep,
          tx_last,
          tx_user,
          want.data,
          want.keep,
          want.last,
          want.user
          ));
    if (ok && want.last) seen_class[int'(want.user.cls)]++;
    if (ok && want.last && want.user.err) seen_fcs++;
  endfunction

  // ==========================================================================
  // Directed sections
  // ==========================================================================
  localparam kt_encap_e ENCAPS[3] = '{KT_ENCAP_L2, KT_ENCAP_IPV4, KT_ENCAP_IPV6};
  localparam kt_mode_e MODES[4] = '{KT_MODE_BYPASS, KT_MODE_E2E, KT_MODE_P2P, KT_MODE_RSVD};

  // Every message type in every mode, runts and other frames among them
  function automatic void classes();
    spec_t spec;
    foreach (MODES[m]) begin
      for (int msg = 0; msg < 16; msg++) begin
        cfg_now = random_cfg(MODES[m]);
        spec    = ptp_spec(ENCAPS[msg%3], (msg / 3) % 3, 4'(msg));
        send_spec(spec, PLAIN);
        if (msg % 4 == 0) gap(msg % 3);
      end
      spec           = ptp_spec(KT_ENCAP_IPV4, 1, 4'h0);
      spec.ethertype = 16'h0806;
      send_spec(spec, PLAIN);
      spec        = ptp_spec(KT_ENCAP_IPV6, 0, 4'h0);
      spec.length = 60;
      send_spec(spec, PLAIN);
      spec            = ptp_spec(KT_ENCAP_L2, 2, 4'h2);
      spec.ptp_second = 8'h01;
      send_spec(spec, PLAIN);
    end
  endfunction

  // Beats outside a frame, and sof inside one
  function automatic void drops();
    spec_t  spec;
    shape_t shape;
    cfg_now     = random_cfg(KT_MODE_P2P);
    spec        = ptp_spec(KT_ENCAP_L2, 0, 4'h0);
    spec.length = 8;
    shape       = PLAIN;
    shape.sof   = 1'b0;
    send_spec(spec, shape);
    send_spec(ptp_spec(KT_ENCAP_L2, 0, 4'h0), PLAIN);

    spec        = ptp_spec(KT_ENCAP_IPV4, 0, 4'h1);
    spec.length = 24;
    send_spec(spec, shape);
    gap(2);

    shape.sof_at = 1;
    send_spec(ptp_spec(KT_ENCAP_IPV6, 1, 4'h0), shape);
    send_spec(ptp_spec(KT_ENCAP_IPV6, 1, 4'h0), PLAIN);

    shape        = PLAIN;
    shape.sof_at = 2;
    send_spec(ptp_spec(KT_ENCAP_IPV4, 2, 4'h3), shape);
    shape.sof_at   = 1;
    shape.idle_pct = 30;
    send_spec(ptp_spec(KT_ENCAP_L2, 1, 4'h2), shape);
  endfunction

  // FCS error on the last beat only
  function automatic void fcs_errors();
    spec_t  spec;
    shape_t shape;
    cfg_now       = random_cfg(KT_MODE_E2E);
    shape         = PLAIN;
    shape.fcs_err = 1'b1;
    send_spec(ptp_spec(KT_ENCAP_IPV4, 0, 4'h0), shape);
    spec        = ptp_spec(KT_ENCAP_L2, 0, 4'h0);
    spec.length = 5;
    send_spec(spec, shape);
    shape        = PLAIN;
    shape.err_at = 0;
    send_spec(ptp_spec(KT_ENCAP_IPV6, 2, 4'h1), shape);
    shape.err_at = 4;
    send_spec(ptp_spec(KT_ENCAP_L2, 1, 4'h9), shape);
  endfunction

  // Gaps inside frames, one-beat frames back to back
  function automatic void gaps();
    spec_t  spec;
    shape_t shape;
    shape          = PLAIN;
    shape.idle_pct = 50;
    for (int i = 0; i < 12; i++) begin
      cfg_now = random_cfg(MODES[i%4]);
      send_spec(ptp_spec(ENCAPS[i%3], i % 3, 4'(i)), shape);
    end
    for (int i = 0; i < 10; i++) begin
      spec          = ptp_spec(KT_ENCAP_L2, 0, 4'h0);
      spec.length   = $urandom_range(1, 8);
      shape         = PLAIN;
      shape.fcs_err = 1'($urandom());
      send_spec(spec, shape);
    end
  endfunction

  // cfg_i changing every cycle pins down the sampling cycle, and a sof
  // inside the frame must not take it again
  function automatic void churn();
    localparam bit [3:0] MODE_SENSITIVE[4] = '{4'h0, 4'h2, 4'h3, 4'hA};
    shape_t shape;
    cfg_churn = 1'b1;
    shape     = PLAIN;
    for (int i = 0; i < 120; i++) begin
      shape.idle_pct = (i % 2 == 0) ? 0 : 20;
      shape.sof_at   = (i % 3 == 0) ? 1 + (i % 2) : -1;
      send_spec(ptp_spec(ENCAPS[i%3], $urandom_range(2), MODE_SENSITIVE[$urandom_range(3)]), shape);
    end
    cfg_churn = 1'b0;
  endfunction

  // Resets inside frames, with a first beat in the first cycle after each
  function automatic void resets();
    bytes_t frame;
    bytes_t first;
    bytes_t rest;
    int     cut;
    for (int i = 0; i < 8; i++) begin
      cfg_now = random_cfg(MODES[i%4]);
      frame   = write_frame(ptp_spec(ENCAPS[i%3], i % 3, 4'(i % 4)));
      cut     = 8 * $urandom_range(1, beat_count(frame) - 2);
      first   = frame[0:cut-1];
      rest    = frame[cut:$];
      send(first, PLAIN);
      if (i % 2 == 0) send_spec(ptp_spec(KT_ENCAP_L2, 0, 4'h0), PLAIN);
      reset_cycles($urandom_range(1, 3));
      if (i % 2 == 0) begin
        send_spec(ptp_spec(ENCAPS[(i+1)%3], 0, 4'h1), PLAIN);
      end else begin
        for (int index = 0; index < beat_count(rest); index++) begin
          stimulus.push_back(idle_cycle());
          stimulus[$].valid    = 1'b1;
          stimulus[$].data     = frame_beat(rest, index, no_ghost).data;
          stimulus[$].keep     = frame_beat(rest, index, no_ghost).keep;
          stimulus[$].last     = (index == beat_count(rest) - 1);
          stimulus[$].user.sof = 1'b0;
        end
        send_spec(ptp_spec(ENCAPS[(i+2)%3], 1, 4'h0), PLAIN);
      end
    end
  endfunction

  // Random frames with random shapes
  function automatic void random_traffic(input int count);
    spec_t  spec;
    shape_t shape;
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(15) == 0) cfg_now = random_cfg(kt_mode_e'($urandom()));
      spec = ptp_spec(ENCAPS[$urandom_range(2)], $urandom_range(2), 4'($urandom()));
      if ($urandom_range(9) == 0) spec.ptp_second = 8'($urandom());
      if ($urandom_range(9) == 0) spec.udp_dst = 16'($urandom_range(318, 321));
      if ($urandom_range(4) == 0) spec.length = $urandom_range(1, 90);
      shape          = PLAIN;
      shape.idle_pct = ($urandom_range(2) == 0) ? 0 : $urandom_range(30);
      shape.sof      = ($urandom_range(24) != 0);
      shape.sof_at   = ($urandom_range(9) == 0) ? $urandom_range(1, 4) : -1;
      shape.fcs_err  = ($urandom_range(7) == 0);
      shape.err_at   = ($urandom_range(9) == 0) ? $urandom_range(0, 4) : -1;
      send_spec(spec, shape);
      if ($urandom_range(3) == 0) gap($urandom_range(1, 4));
      if ($urandom_range(199) == 0) reset_cycles($urandom_range(1, 2));
    end
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned seed;
    int          cycle;

    seed = 32'(plusarg_seed());
    process::self().srandom(seed);
    seen_drop      = 0;
    seen_fcs       = 0;
    seen_reset_cut = 0;
    foreach (seen_class[c]) seen_class[c] = 0;
    cfg_churn = 1'b0;
    cfg_now   = random_cfg(KT_MODE_E2E);

    rst_ni    = 1'b0;
    rx_valid  = 1'b0;
    rx_data   = '0;
    rx_keep   = '0;
    rx_last   = 1'b0;
    rx_user   = '0;
    cfg       = cfg_now;

    // The first beat arrives in the first cycle after reset
    reset_cycles(3);
    send_spec(ptp_spec(KT_ENCAP_IPV4, 0, 4'h0), PLAIN);
    classes();
    drops();
    fcs_errors();
    gaps();
    churn();
    resets();
    random_traffic(RANDOM_FRAMES);
    gap(LATENCY + 2);
    run_model();
    $display("tb_kt_ingress_tagger: seed %0d, %0d cycles", seed, stimulus.size());
    foreach (out_due[key]) begin
      if (key >= stimulus.size()) $fatal(1, "a beat is due after the last cycle");
    end
    if (stimulus.size() > WATCHDOG_CYCLES) $fatal(1, "stimulus exceeds the cycle watchdog");

    for (cycle = 0; cycle < stimulus.size(); cycle++) begin
      @(negedge clk_i);
      if (cycle > 0) monitor(cycle);
      rst_ni    = !stimulus[cycle].rst;
      rx_valid = stimulus[cycle].valid;
      rx_data  = stimulus[cycle].data;
      rx_keep  = stimulus[cycle].keep;
      rx_last  = stimulus[cycle].last;
      rx_user  = stimulus[cycle].user;
      cfg      = stimulus[cycle].cfg;
    end

    // Every kind of outcome must have been checked at least once
    foreach (seen_class[c]) check(seen_class[c] > 0, $sformatf("class %0d never checked", c));
    check(seen_drop > 0, "no beat was dropped");
    check(seen_fcs > 0, "no FCS error was forwarded");
    check(seen_reset_cut > 0, "no reset cut a frame");
    finish_test();
  end

endmodule
