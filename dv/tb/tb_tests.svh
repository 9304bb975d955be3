// ============================================================================
// tb_tests.svh : top-level tests, included in tb_top
// ============================================================================

// ============================================================================
// Time units
// ============================================================================
localparam longint unsigned ONE_NS = 64'd65536;
localparam longint unsigned ONE_US = 64'd65536000;
localparam longint unsigned ONE_MS = 64'd65536000000;

// ============================================================================
// End of a test
// ============================================================================
task automatic report_latency();
  string ingress;
  string egress;
  ingress = "";
  egress  = "";
  foreach (u_mac_rx.latency_seen[lat]) begin
    ingress = {ingress, $sformatf(" %0d (%0d beats)", lat, u_mac_rx.latency_seen[lat])};
  end
  foreach (u_mac_tx.latency_seen[lat]) begin
    egress = {egress, $sformatf(" %0d (%0d beats)", lat, u_mac_tx.latency_seen[lat])};
  end
  $display("%s: ingress latency in cycles:%s", test_name, (ingress == "") ? " none" : ingress);
  $display("%s: egress latency in cycles:%s", test_name, (egress == "") ? " none" : egress);
endtask

task automatic finish_test();
  if (finished) return;
  finished = 1'b1;
  sb.close_capture();
  if (u_mac_tx.pending.size() != 0) begin
    tb_error($sformatf("%0d admitted frames never left on the MAC port", u_mac_tx.pending.size()));
  end
  if (u_mac_rx.expect_q.size() != 0) begin
    tb_error($sformatf("%0d beats never left toward the fabric", u_mac_rx.expect_q.size()));
  end
  report_latency();
  $display("%s: %0d egress frames checked, %0d edited, %0d stomped, %0d cut, %0d runts",
           test_name, sb.frames_checked, sb.frames_edited, sb.frames_stomped, sb.frames_cut,
           sb.frames_runt);
  $display("%s: ended in cycle %0d", test_name, tb_cycle);
  $display("%s: %0d passed, %0d failed", test_name, n_pass, n_fail);
  if (n_fail != 0) $fatal(1, "%s failed", test_name);
  $finish;
endtask

// ============================================================================
// Stimulus helpers
// ============================================================================
// Tests and their helpers are class methods, so that Verilator compiles each
// as a function of its own. Verilator inlines a module task that reads module
// variables into its caller, which put every test into one process too large
// for the C++ compiler to optimize.
class tb_stim;

  function void set_watchdog(input longint unsigned cycles);
    longint max_cycles;
    if ($value$plusargs("MAXCYC=%d", max_cycles)) watchdog_limit = 64'(max_cycles);
    else watchdog_limit = tb_cycle + cycles;
  endfunction

  task open_capture();
    void'($system($sformatf("mkdir -p %s", pcap_dir)));
    if (!sb.open_capture(pcap_dir, test_name)) begin
      tb_error($sformatf("cannot write %s/%s.pcap", pcap_dir, test_name));
    end
  endtask

  // Frames of a stimulus pcap, in file order
  task load_cases(input string name, output tb_frame frames[$]);
    string        dir;
    string        path;
    int           handle;
    int           len;
    int           status;
    byte unsigned buffer[FRAME_MAX];
    tb_frame      f;
    frames = {};
    if (!$value$plusargs("CASEDIR=%s", dir)) dir = "dv/tests/cases";
    path   = $sformatf("%s/%s", dir, name);
    handle = kt_pcap_open_read(path);
    if (handle < 0) begin
      tb_error($sformatf("cannot read %s", path));
      return;
    end
    forever begin
      status = kt_pcap_next(handle, buffer, len);
      if (status != 1) break;
      f      = new();
      for (int i = 0; i < len; i++) f.data.push_back(buffer[i]);
      frames.push_back(f);
    end
    kt_pcap_close(handle);
    if (status < 0) tb_error($sformatf("read error in %s", path));
    if (frames.size() == 0) tb_error($sformatf("no frame in %s", path));
  endtask

  // The models are looked at on the falling edge, once every process of the
  // rising edge has run, so that both simulators see the same state. The tasks
  // return on a rising edge.
  task wait_idle(input int quiet_cycles = 24);
    int quiet;
    quiet = 0;
    while (quiet < quiet_cycles) begin
      @(negedge clk);
      if (u_mac_rx.idle() && u_fabric.idle() && u_mac_tx.idle()) quiet++;
      else quiet = 0;
    end
    @(posedge clk);
  endtask

  task wait_admitted(input int unsigned count);
    @(negedge clk);
    while (u_mac_tx.frames_admitted < count) @(negedge clk);
    @(posedge clk);
  endtask

  task configure(input int mode, input logic [31:0] latency, input logic [31:0] rate_ratio);
    apb.write(REG_CTRL, 32'(mode));
    apb.write(REG_LATENCY, latency);
    apb.write(REG_RATE_RATIO, rate_ratio);
  endtask

  task set_link(input logic [39:0] link_delay, input logic [31:0] asym);
    apb.write(REG_LINK_DELAY_LO, link_delay[31:0]);
    apb.write(REG_LINK_DELAY_HI, {24'd0, link_delay[39:32]});
    apb.write(REG_ASYMMETRY, asym);
  endtask

  function longint unsigned random_corr();
    case (rng.below(6))
      0:       return 64'd0;
      1:       return 64'(rng.below(32'h7FFF_FFFF));
      2:       return -64'(rng.below(32'h7FFF_FFFF));
      3:       return {16'd0, rng.next32(), 16'(rng.next32())};
      4:       return -{16'd0, rng.next32(), 16'(rng.next32())};
      default: return rng.next64() >> 2;
    endcase
  endfunction

  function logic [31:0] random_rate_ratio();
    case (rng.below(5))
      0:       return 32'd0;
      1:       return 32'(rng.range(-1000, 1000));
      2:       return 32'(rng.range(-4_000_000, 4_000_000));
      default: return rng.next32();
    endcase
  endfunction

  function int event_msg();
    return rng.range(0, 3);
  endfunction

  function int general_msg();
    int list[6] = '{8, 9, 'hA, 'hB, 'hC, 'hD};
    return list[rng.below(6)];
  endfunction

  function int other_msg();
    int list[6] = '{4, 5, 6, 7, 'hE, 'hF};
    return list[rng.below(6)];
  endfunction

  // Mix of PTP and other frames
  function tb_frame mixed_frame();
    int pick;
    pick = rng.range(0, 99);
    if (pick < 40) return build_ptp_random(rng, event_msg(), random_corr());
    if (pick < 58) return build_ptp_random(rng, general_msg(), random_corr());
    if (pick < 64) return build_ptp_random(rng, other_msg(), random_corr());
    if (pick < 70) return build_raw(rng, rng.range(1, 24));
    return build_data(rng, rng.chance(50) ? 60 : rng.range(14, 400));
  endfunction

  // Jumbo frame, an event message with a long TLV tail or a plain frame
  function tb_frame jumbo_frame();
    ptp_spec_t s;
    if (rng.chance(50)) return build_data(rng, rng.range(1600, 9000));
    s       = ptp_default(rng.range(0, 2), rng.range(0, 2), event_msg());
    s.corr  = random_corr();
    s.extra = rng.range(1500, 8800);
    return build_ptp(rng, s);
  endfunction

  // Frame injected by the fabric with a residence of about back. Half of them
  // carry the sideband of an ingress port in peer-to-peer mode.
  function tb_frame fabric_frame(input tb_frame f, input longint unsigned back);
    f.ts_rel  = 1'b1;
    f.ts_back = back;
    if (!f.sideband_set && rng.chance(50)) begin
      f.link_delay = 40'((rng.next64() >> 24) % (100 * ONE_US));
      f.asym       = rng.next32();
    end
    return f;
  endfunction

  task check_latency();
    tb_check(u_mac_rx.latency_seen.size() == 1 && u_mac_rx.latency_seen.exists(ING_LAT),
             $sformatf("ingress latency not a single value of %0d cycles", ING_LAT));
    tb_check(u_mac_tx.latency_seen.size() == 1 && u_mac_tx.latency_seen.exists(EGR_LAT),
             $sformatf("egress latency not a single value of %0d cycles", EGR_LAT));
  endtask

endclass

// ============================================================================
// Tests
// ============================================================================
class tb_tests extends tb_stim;

  task run(input string name, output bit found);
    found = 1'b1;
    case (name)
      "e2e_smoke":         test_e2e_smoke();
      "line_rate":         test_line_rate();
      "latency_encaps":    test_latency_encaps();
      "residence_rr":      test_residence_rr();
      "p2p":               test_p2p();
      "corners":           test_corners();
      "ready_drops":       test_ready_drops();
      "apb_regs":          test_apb_regs();
      "reset_mid":         test_reset_mid();
      "random_mix":        test_random_mix();
      "pace_back_to_back": test_pace_back_to_back();
      default:             found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // e2e_smoke: MAC to fabric to MAC in end-to-end mode
  // ==========================================================================
  task test_e2e_smoke();
    tb_frame f;
    tb_frame cases[$];
    int      frames;
    set_watchdog(80000);
    open_capture();
    configure(1, rng.next32() & 32'h000F_FFFF, random_rate_ratio());
    set_link(40'(rng.next64()), rng.next32());
    u_fabric.loopback           = 1'b1;
    u_fabric.loop_idle_max      = 4;
    u_fabric.loop_stray_percent = 3;
    frames                      = 160;
    for (int i = 0; i < frames; i++) begin
      f              = mixed_frame();
      f.err          = rng.chance(4);
      f.idle_before  = rng.chance(50) ? 0 : rng.range(1, 6);
      f.stray_before = rng.chance(3) ? rng.range(1, 3) : 0;
      f.gap_percent  = rng.chance(20) ? 10 : 0;
      f.sof_at       = rng.chance(5) ? rng.range(1, 4) : -1;
      f.ts_back      = 64'(rng.below(32'h0010_0000));
      u_mac_rx.push(f);
    end
    for (int i = 0; i < 4; i++) begin
      u_mac_rx.push(jumbo_frame());
      frames++;
    end
    load_cases("cases_ptp_encaps.pcap", cases);
    foreach (cases[i]) u_mac_rx.push(cases[i]);
    frames += cases.size();
    load_cases("cases_nonptp.pcap", cases);
    foreach (cases[i]) u_mac_rx.push(cases[i]);
    frames += cases.size();
    wait_idle();
    tb_check(sb.frames_checked == frames,
             $sformatf("%0d frames sent, %0d checked on the MAC port", frames, sb.frames_checked));
    apb.check_counters();
    check_latency();
  endtask

  // ==========================================================================
  // line_rate: back-to-back minimum frames with event messages
  // ==========================================================================
  task test_line_rate();
    tb_frame   f;
    tb_frame   cases[$];
    ptp_spec_t s;
    int        frames;
    string     spacing;
    set_watchdog(60000);
    open_capture();
    configure(1, rng.next32() & 32'h0003_FFFF, random_rate_ratio());
    u_fabric.loopback      = 1'b1;
    u_fabric.loop_idle_max = 0;
    frames                 = 0;

    // Fabric queue kept full, so it offers a frame in every cycle between frames
    for (int i = 0; i < 360; i++) begin
      if (rng.chance(60)) begin
        f = build_data(rng, 60);
      end else begin
        s = ptp_default(rng.range(0, 2), rng.range(0, 2), rng.chance(70) ? 0 : 1);
        s.corr = random_corr();
        f = build_ptp(rng, s);
      end
      u_fabric.push(fabric_frame(f, 64'(rng.range(0, 10000)) * ONE_NS));
      frames++;
    end

    // Back-to-back minimum frames on the MAC receive port as well
    for (int i = 0; i < 200; i++) begin
      if (rng.chance(70)) begin
        f = build_data(rng, 60);
      end else begin
        s = ptp_default(ENC_L2, 0, rng.chance(70) ? 0 : 1);
        s.corr = random_corr();
        f = build_ptp(rng, s);
      end
      u_mac_rx.push(f);
      frames++;
    end
    load_cases("cases_mix.pcap", cases);
    foreach (cases[i]) u_mac_rx.push(cases[i]);
    frames += cases.size();
    wait_idle();

    spacing = "";
    foreach (u_mac_tx.spacing_min_frames[gap]) begin
      spacing = {spacing, $sformatf(" %0d (%0d)", gap, u_mac_tx.spacing_min_frames[gap])};
      tb_check(gap == 10 || gap == 11,
               $sformatf("a 60-byte frame was followed by an admission %0d cycles later", gap));
    end
    $display("%s: admission spacing after 60-byte frames:%s", test_name, spacing);
    tb_check(u_mac_tx.spacing_min_frames.exists(10) && u_mac_tx.spacing_min_frames.exists(11),
             "back-to-back 60-byte frames not seen at both 10 and 11 cycles");
    tb_check(u_mac_tx.bubbles_checked > 100, "fewer than 100 admissions checked against pacing");

    // No overhead: frames of 64 bytes and more follow each other without a gap
    apb.write(REG_PACE_OVERHEAD, 32'd0);

    // IPv6 UDP frames that end just before their PTP header are decided only
    // at their last beat, while the next frame is already admitted
    for (int i = 0; i < 24; i++) begin
      f = build_ptp(rng, ptp_default(ENC_IPV6, i % 3, 0));
      while (f.len() > 60 + 4 * (i % 3)) void'(f.data.pop_back());
      u_fabric.push(fabric_frame(f, 64'(rng.range(0, 10000)) * ONE_NS));
      f = build_ptp_random(rng, 0, random_corr());
      while (f.len() < 64) f.data.push_back(8'd0);
      u_fabric.push(fabric_frame(f, 64'(rng.range(0, 10000)) * ONE_NS));
      frames += 2;
    end
    for (int i = 0; i < 60; i++) begin
      f = rng.chance(50) ? build_data(rng, rng.range(64, 300)) : build_ptp_random(rng, 0, random_corr());
      while (f.len() < 64) f.data.push_back(8'd0);
      u_fabric.push(fabric_frame(f, 64'(rng.range(0, 10000)) * ONE_NS));
      frames++;
    end
    wait_idle();

    // Largest overhead, with frames of one and two beats
    apb.write(REG_PACE_OVERHEAD, 32'd255);
    for (int i = 0; i < 40; i++) begin
      u_fabric.push(fabric_frame(build_raw(rng, rng.range(1, 16)), 64'd1000));
      frames++;
    end
    wait_idle();
    apb.write(REG_PACE_OVERHEAD, 32'd24);
    tb_check(sb.frames_checked == frames,
             $sformatf("%0d frames sent, %0d checked on the MAC port", frames, sb.frames_checked));
    apb.check_counters();
    check_latency();
  endtask

  // ==========================================================================
  // latency_encaps: nine encapsulations, every message class, every mode
  // ==========================================================================
  task test_latency_encaps();
    tb_frame   f;
    tb_frame   cases[$];
    ptp_spec_t s;
    int        msgs[12] = '{0, 1, 2, 3, 8, 9, 'hA, 'hB, 'hC, 'hD, 4, 'hF};
    int        cuts[6] = '{1, 2, 9, 15, 16, 17};
    int        keep;
    int        frames;
    set_watchdog(120000);
    open_capture();
    set_link(40'(rng.next64()), rng.next32());
    u_fabric.loopback      = 1'b1;
    u_fabric.loop_idle_max = 3;
    frames                 = 0;
    for (int mode = 0; mode < 4; mode++) begin
      configure(mode, rng.next32() & 32'h0000_FFFF, random_rate_ratio());
      for (int encap = 0; encap < 3; encap++) begin
        for (int vlans = 0; vlans < 3; vlans++) begin
          foreach (msgs[m]) begin
            s           = ptp_default(encap, vlans, msgs[m]);
            s.qinq_mask = rng.range(0, 3);
            s.corr      = random_corr();
            s.extra     = rng.chance(25) ? rng.range(1, 30) : 0;
            f           = build_ptp(rng, s);
            f.idle_before = rng.range(0, 3);
            f.gap_percent = rng.chance(10) ? 15 : 0;
            u_mac_rx.push(f);
            frames++;
          end

          // cut short at and around the messageType and the correctionField
          foreach (cuts[c]) begin
            s      = ptp_default(encap, vlans, rng.range(0, 3));
            s.corr = random_corr();
            f      = build_ptp(rng, s);
            keep   = tb_parse(f.data).p + cuts[c];
            while (f.data.size() > keep) void'(f.data.pop_back());
            u_mac_rx.push(f);
            frames++;
          end
        end
      end
      for (int i = 0; i < 12; i++) begin
        f = (i < 6) ? build_raw(rng, i + 1 + rng.range(0, 10)) : build_data(rng, rng.range(14, 200));
        u_mac_rx.push(f);
        frames++;
      end
      load_cases("cases_ptp_encaps.pcap", cases);
      foreach (cases[i]) u_mac_rx.push(cases[i]);
      frames += cases.size();
      wait_idle();
    end
    report_latency();
    check_latency();
    tb_check(sb.frames_checked == frames,
             $sformatf("%0d frames sent, %0d checked on the MAC port", frames, sb.frames_checked));
    for (int encap = 0; encap < 3; encap++) begin
      for (int vlans = 0; vlans < 3; vlans++) begin
        tb_check(sb.encap_seen[encap][vlans] != 0,
                 $sformatf("no PTP frame checked with encapsulation %0d and %0d tags", encap, vlans));
      end
    end
    apb.check_counters();
  endtask

  // ==========================================================================
  // residence_rr: residences up to 1 ms, rate ratios over the whole range
  // ==========================================================================
  task test_residence_rr();
    tb_frame         f;
    logic [31:0]     rate_ratio;
    logic [31:0]     latency;
    longint unsigned back;
    int              frames;
    logic [31:0]     extremes[8] = '{32'h8000_0000, 32'h7FFF_FFFF, 32'h0000_0000, 32'h0000_0001,
                                     32'hFFFF_FFFF, 32'h4000_0000, 32'hC000_0000, 32'h8000_0001};
    set_watchdog(1500000);
    open_capture();
    configure(1, 32'd0, 32'd0);
    frames = 5000;
    for (int i = 0; i < frames; i++) begin
      rate_ratio = (i < 8) ? extremes[i] : random_rate_ratio();
      latency    = rng.chance(30) ? 32'd0 : 32'(rng.below(32'h0010_0000));
      case (rng.below(6))
        0:       back = 64'(rng.below(1000));
        1:       back = ONE_MS - 64'(rng.below(32'h0010_0000)) - 64'(latency);
        default: back = ((rng.next64() >> 20) % ONE_MS);
      endcase
      if (i == 8) begin
        back    = 0;
        latency = 0;
      end
      apb.write(REG_RATE_RATIO, rate_ratio);
      apb.write(REG_LATENCY, latency);
      f = build_ptp_random(rng, event_msg(), random_corr() >> 8);
      u_fabric.push(fabric_frame(f, back));
      wait_admitted(i + 1);
    end
    wait_idle();
    $display("%s: %0d scaled residences checked, largest error %.4f LSB", test_name,
             sb.scaled_checked, sb.max_err_lsb());
    tb_check(sb.scaled_checked == frames,
             $sformatf("%0d of %0d residences checked", sb.scaled_checked, frames));
    tb_check(sb.max_err <= 64'h200_0000_0000, "a scaled residence is more than 1 LSB from exact");
    apb.check_counters();
  endtask

  // ==========================================================================
  // p2p: link delay and asymmetry in Sync, Pdelay messages to the CPU
  // ==========================================================================
  task p2p_burst(input int count);
    tb_frame f;
    int      msgs[10] = '{0, 0, 0, 1, 2, 3, 'hA, 8, 'hB, 9};
    for (int i = 0; i < count; i++) begin
      f = build_ptp_random(rng, msgs[i % 10], random_corr() >> 4);
      f.idle_before = rng.range(0, 4);
      u_mac_rx.push(f);
    end
    u_mac_rx.push(build_data(rng, 80));
  endtask

  function void p2p_check_phase(input int first, input logic [39:0] link_delay,
                                   input logic [31:0] asym, input string phase);
    tb_parse_t ps;
    int        checked;
    checked = 0;
    for (int i = first; i < u_fabric.received.size(); i++) begin
      ps = tb_parse(u_fabric.received[i].data);
      tb_check(u_fabric.received[i].link_delay == link_delay && u_fabric.received[i].asym == asym,
               $sformatf("p2p %s: frame %0d carries link delay %h asym %h, expected %h %h", phase, i,
                         u_fabric.received[i].link_delay, u_fabric.received[i].asym, link_delay,
                         asym));
      if (ps.ptp && (ps.msg == 2 || ps.msg == 3 || ps.msg == 'hA)) begin
        tb_check(u_fabric.rx_class[i] == KT_CLASS_CPU,
                 $sformatf("p2p %s: Pdelay message %0h has class %0d", phase, ps.msg,
                           u_fabric.rx_class[i]));
        checked++;
      end
    end
    tb_check(checked != 0, $sformatf("p2p %s: no Pdelay message seen", phase));
  endfunction

  task test_p2p();
    logic [39:0] delay_a;
    logic [39:0] delay_b;
    logic [31:0] asym_pos;
    logic [31:0] asym_neg;
    logic [31:0] rdata;
    int          first;
    int          synced;
    set_watchdog(60000);
    open_capture();
    configure(2, rng.next32() & 32'h0000_FFFF, random_rate_ratio());
    u_fabric.loopback      = 1'b1;
    u_fabric.loop_idle_max = 3;
    delay_a  = 40'((rng.next64() >> 24) % (100 * ONE_US));
    delay_b  = 40'(100 * ONE_US - 64'(rng.below(1000)));
    asym_pos = 32'(rng.range(1, 32'h7FFF_FFFF));
    asym_neg = -32'(rng.range(1, 32'h7FFF_FFFF));

    // Pair written together
    set_link(delay_a, asym_pos);
    first = u_fabric.received.size();
    p2p_burst(30);
    wait_idle();
    p2p_check_phase(first, delay_a, asym_pos, "first pair");

    // Low word alone is only staged
    apb.write(REG_LINK_DELAY_LO, delay_b[31:0]);
    apb.read(REG_LINK_DELAY_LO, rdata);
    tb_check(rdata == delay_b[31:0], "LINK_DELAY_LO does not read back the staged word");
    apb.read(REG_LINK_DELAY_HI, rdata);
    tb_check(rdata == {24'd0, delay_a[39:32]}, "LINK_DELAY_HI changed by a low-word write");
    apb.write(REG_ASYMMETRY, asym_neg);
    first = u_fabric.received.size();
    p2p_burst(20);
    wait_idle();
    p2p_check_phase(first, delay_a, asym_neg, "staged low word");

    // High word completes the pair
    apb.write(REG_LINK_DELAY_HI, {24'd0, delay_b[39:32]});
    first = u_fabric.received.size();
    p2p_burst(30);
    wait_idle();
    p2p_check_phase(first, delay_b, asym_neg, "second pair");

    // Sync delta must carry the link delay and asymmetry
    synced = sb.scaled_checked;
    tb_check(synced >= 20, $sformatf("only %0d corrections checked in peer-to-peer mode", synced));
    apb.check_counters();
    check_latency();
  endtask

  // ==========================================================================
  // corners: directed cases at the edges of the specification
  // ==========================================================================

  // Frame injected alone with the block idle, so that it is admitted in the
  // first cycle it is offered and its residence is exactly back + LATENCY
  task inject_alone(input tb_frame f, input longint unsigned back);
    u_fabric.push(fabric_frame(f, back));
    wait_idle(12);
  endtask

  task corner_straddle();
    ptp_spec_t s;
    int        baseline;
    baseline = sb.encap_seen[ENC_L2][0];
    for (int msg = 0; msg < 4; msg++) begin
      s      = ptp_default(ENC_L2, 0, msg);
      s.corr = random_corr();
      inject_alone(build_ptp(rng, s), 64'(rng.range(100, 100000)) * ONE_NS);
    end
    tb_check(sb.encap_seen[ENC_L2][0] == baseline + 4, "straddling correctionField frames not all checked");
  endtask

  task corner_runt();
    ptp_spec_t s;
    tb_frame   f;
    int        lengths[$];
    int        baseline;
    int        expected;
    baseline   = sb.frames_runt;
    expected = 0;
    for (int encap = 0; encap < 3; encap++) begin
      s      = ptp_default(encap, (encap == ENC_IPV6) ? 2 : 0, 0);
      s.corr = random_corr();
      f      = build_ptp(rng, s);
      lengths.delete();
      // p + 2 up to p + 15 is a recognized frame that ends inside or before its correctionField
      for (int len = tb_parse(f.data).p + 2; len <= tb_parse(f.data).p + 15; len++) lengths.push_back(len);
      foreach (lengths[i]) begin
        f = build_ptp(rng, s);
        while (f.data.size() > lengths[i]) void'(f.data.pop_back());
        inject_alone(f, 64'(rng.range(1, 1000)) * ONE_NS);
        expected++;
      end
    end
    tb_check(sb.frames_runt == baseline + expected,
             $sformatf("%0d runts seen by the model, %0d sent", sb.frames_runt - baseline, expected));
  endtask

  task corner_values();
    ptp_spec_t s;
    int        sat_before;
    int        max_before;
    // negative incoming correction plus a positive delta
    for (int i = 0; i < 6; i++) begin
      s      = ptp_default(rng.range(0, 2), rng.range(0, 2), 0);
      s.corr = -64'(rng.range(1, 32'h7FFF_FFFF)) * 64'(rng.range(1, 1000));
      inject_alone(build_ptp(rng, s), 64'(rng.range(1, 500000)) * ONE_NS);
    end

    // positive saturation, and a sum that lands exactly on the largest value
    sat_before = sb.frames_saturated;
    s      = ptp_default(ENC_IPV4, 1, 0);
    s.corr = 64'h7FFF_FFFF_FFFF_FF00;
    inject_alone(build_ptp(rng, s), 64'd1000 * ONE_NS);
    tb_check(sb.frames_saturated == sat_before + 1, "positive saturation not reached");
    s      = ptp_default(ENC_L2, 0, 0);
    s.corr = 64'h7FFF_FFFF_FFFF_FFFF - 64'd123456;
    inject_alone(build_ptp(rng, s), 64'd123456);

    // incoming largest value is kept and not counted
    max_before = sb.frames_corr_max;
    sat_before = sb.frames_saturated;
    for (int encap = 0; encap < 3; encap++) begin
      s      = ptp_default(encap, 1, 1);
      s.corr = 64'h7FFF_FFFF_FFFF_FFFF;
      inject_alone(build_ptp(rng, s), 64'(rng.range(1, 1000)) * ONE_NS);
    end
    tb_check(sb.frames_corr_max == max_before + 3, "incoming 0x7FFF_FFFF_FFFF_FFFF frames not all edited");
    tb_check(sb.frames_saturated == sat_before, "an incoming largest value was counted as saturated");
  endtask

  // Negative incoming correction that saturates, through a negative asymmetry
  task corner_negative_saturation();
    ptp_spec_t s;
    tb_frame   f;
    int        baseline;
    baseline = sb.frames_saturated;
    configure(2, 32'd0, 32'd0);
    for (int encap = 0; encap < 3; encap++) begin
      s            = ptp_default(encap, 0, 0);
      s.corr       = 64'h8000_0000_0000_0000 + 64'(rng.range(0, 1000));
      f            = build_ptp(rng, s);
      f.link_delay   = 40'd0;
      f.asym         = 32'h8000_0000;
      f.sideband_set = 1'b1;
      inject_alone(f, 64'(rng.range(1, 100)) * ONE_NS);
    end
    tb_check(sb.frames_saturated == baseline + 3, "negative saturation not reached in every frame");
    configure(1, 32'd0, 32'd0);
  endtask

  task corner_checksums();
    ptp_spec_t       s;
    tb_frame         f;
    tb_parse_t       ps;
    longint unsigned back;
    int              bad_before;
    int              zero_before;
    int              ffff_before;

    // 58-byte Sync
    for (int i = 0; i < 4; i++) begin
      s      = ptp_default(ENC_L2, 0, 0);
      s.corr = random_corr();
      f      = build_ptp(rng, s);
      tb_check(f.len() == 58, "58-byte Sync not built");
      inject_alone(f, 64'(rng.range(1, 100000)) * ONE_NS);
    end

    // bad checksum on arrival, and the IPv4 zero checksum
    bad_before  = sb.frames_bad_csum;
    zero_before = sb.frames_zero_csum;
    for (int encap = 1; encap < 3; encap++) begin
      for (int vlans = 0; vlans < 3; vlans++) begin
        s      = ptp_default(encap, vlans, rng.range(0, 3));
        s.corr = random_corr();
        s.csum = CS_BAD;
        inject_alone(build_ptp(rng, s), 64'(rng.range(1, 100000)) * ONE_NS);
      end
    end
    for (int vlans = 0; vlans < 3; vlans++) begin
      s      = ptp_default(ENC_IPV4, vlans, rng.range(0, 3));
      s.corr = random_corr();
      s.csum = CS_ZERO;
      inject_alone(build_ptp(rng, s), 64'(rng.range(1, 100000)) * ONE_NS);
    end
    tb_check(sb.frames_bad_csum == bad_before + 6, "bad-checksum frames not all checked");
    tb_check(sb.frames_zero_csum == zero_before + 3, "zero-checksum frames not all checked");

    // new checksum of zero, sent as 0xFFFF
    ffff_before = sb.frames_csum_ffff;
    for (int encap = 1; encap < 3; encap++) begin
      for (int vlans = 0; vlans < 3; vlans++) begin
        s       = ptp_default(encap, vlans, 0);
        s.corr  = random_corr() >> 2;
        s.extra = 2;
        f       = build_ptp(rng, s);
        ps      = tb_parse(f.data);
        back    = 64'(rng.range(1000, 1000000));
        tune_zero_csum(f, ps.p + 44, s.corr + back);
        inject_alone(f, back);
      end
    end
    tb_check(sb.frames_csum_ffff == ffff_before + 6,
             $sformatf("%0d of 6 frames left with a computed checksum of zero as 0xFFFF",
                       sb.frames_csum_ffff - ffff_before));
  endtask

  task corner_wrap();
    ptp_spec_t s;
    tb_frame   f;
    int        edited_before;
    int        stomped_before;
    edited_before  = sb.frames_edited;
    stomped_before = sb.frames_stomped;
    time_load_value <= 64'd0 - 64'd60 * CYCLE_TIME;
    time_load       <= 1'b1;
    repeat (3) @(posedge clk);
    for (int encap = 0; encap < 3; encap++) begin
      s             = ptp_default(encap, encap, 0);
      s.corr        = random_corr() >> 2;
      f             = build_ptp(rng, s);
      f.ts_rel      = 1'b0;
      f.ts          = 64'd0 - 64'd65536;
      f.idle_before = (encap == 0) ? 150 : 10;
      u_fabric.push(f);
    end
    // ingress timestamps taken just before the wrap, looped back after it
    u_fabric.loopback      = 1'b1;
    u_fabric.loop_idle_max = 0;
    for (int i = 0; i < 3; i++) begin
      s      = ptp_default(rng.range(0, 2), rng.range(0, 2), 1);
      s.corr = random_corr() >> 2;
      u_mac_rx.push(build_ptp(rng, s));
    end
    wait_idle();
    u_fabric.loopback = 1'b0;
    tb_check(sb.frames_edited == edited_before + 6,
             $sformatf("%0d of 6 frames across the time wrap edited", sb.frames_edited - edited_before));
    tb_check(sb.frames_stomped == stomped_before, "a frame across the time wrap was stomped");
  endtask

  task corner_range();
    ptp_spec_t s;
    tb_frame   f;
    int        range_before;
    int        stomped_before;
    int        edited_before;
    range_before   = sb.frames_range;
    stomped_before = sb.frames_stomped;

    // residence of 2 ms: event frames stomped, others untouched
    for (int encap = 0; encap < 3; encap++) begin
      s = ptp_default(encap, rng.range(0, 2), 0);
      s.corr = random_corr();
      inject_alone(build_ptp(rng, s), 2 * ONE_MS);
    end
    inject_alone(build_data(rng, 100), 2 * ONE_MS);
    inject_alone(build_ptp_random(rng, 8, 64'd0), 2 * ONE_MS);
    tb_check(sb.frames_range == range_before + 3, "out-of-range event frames not all flagged");
    tb_check(sb.frames_stomped == stomped_before + 3, "out-of-range stomps differ from the event frames");

    // limits of the range
    edited_before = sb.frames_edited;
    inject_alone(build_ptp_random(rng, 0, 64'd5), RES_LIMIT - 1);
    tb_check(sb.frames_edited == edited_before + 1, "residence of 2^36 - 1 not edited");
    inject_alone(build_ptp_random(rng, 0, 64'd5), RES_LIMIT);
    apb.write(REG_LATENCY, 32'd300);
    inject_alone(build_ptp_random(rng, 1, 64'd5), RES_LIMIT - 64'd200);
    apb.write(REG_LATENCY, 32'd0);
    inject_alone(build_ptp_random(rng, 0, 64'd5), 64'd0 - 64'd1000 * ONE_NS);
    tb_check(sb.frames_range == range_before + 6, "residences at and beyond 2^36 not all out of range");
  endtask

  // Rate-ratio writes while frames stream, each frame keeps the value at its admission
  task corner_rate_ratio_burst();
    tb_frame f;
    int      same;
    int      earlier;
    bit      done;
    int      start;
    apb.write_cycles.delete();
    u_mac_tx.admit_cycles.delete();
    apb.record_writes          = 1'b1;
    u_mac_tx.record_admissions = 1'b1;
    start = u_mac_tx.frames_admitted;
    for (int i = 0; i < 80; i++) begin
      f = build_ptp_random(rng, event_msg(), random_corr() >> 8);
      u_fabric.push(fabric_frame(f, 64'(rng.range(1, 500000)) * ONE_NS));
    end
    done = 1'b0;
    fork
      begin
        forever begin
          apb.write(REG_RATE_RATIO, rng.next32());
          repeat (rng.range(0, 5)) @(posedge clk);
          @(negedge clk);
          if (done) break;
          @(posedge clk);
        end
      end
      begin
        wait_admitted(start + 80);
        done = 1'b1;
      end
    join
    wait_idle();
    apb.record_writes          = 1'b0;
    u_mac_tx.record_admissions = 1'b0;
    same                       = 0;
    earlier                    = 0;
    foreach (u_mac_tx.admit_cycles[i]) begin
      foreach (apb.write_cycles[j]) begin
        if (apb.write_cycles[j] == u_mac_tx.admit_cycles[i]) same++;
        if (apb.write_cycles[j] + 1 == u_mac_tx.admit_cycles[i]) earlier++;
      end
    end
    $display("%s: rate-ratio writes in the admission cycle %0d, in the cycle before %0d", test_name,
             same, earlier);
    tb_check(same != 0 && earlier != 0, "rate-ratio write never met an admission");
    apb.write(REG_RATE_RATIO, 32'd0);
  endtask

  // Fabric gaps inside frames, at the beats that matter
  task corner_gaps();
    ptp_spec_t s;
    tb_frame   f;
    tb_parse_t ps;
    int        positions[$];
    int        gap_before;
    int        sent;
    gap_before = sb.frames_cut;
    sent       = 0;
    for (int kind = 0; kind < 4; kind++) begin
      case (kind)
        0: s = ptp_default(ENC_IPV4, 1, 0);
        1: s = ptp_default(ENC_IPV6, 2, 0);
        2: s = ptp_default(ENC_L2, 0, 1);
        default: s = ptp_default(ENC_IPV6, 0, 3);
      endcase
      s.corr = random_corr();
      f      = build_ptp(rng, s);
      ps     = tb_parse(f.data);
      positions = '{1, 2, (ps.p + 15) / 8, (ps.p + 15) / 8 + 1, f.beats() - 1};
      if (ps.csum_off >= 0) begin
        positions.push_back(ps.csum_off / 8);
        positions.push_back(ps.csum_off / 8 + 1);
      end
      foreach (positions[i]) begin
        if (positions[i] < 1 || positions[i] >= f.beats()) continue;
        f         = build_ptp(rng, s);
        f.gap_at  = positions[i];
        f.gap_len = rng.range(1, 3);
        inject_alone(f, 64'(rng.range(1, 100000)) * ONE_NS);
        sent++;
      end
    end
    f         = build_data(rng, 17);
    f.gap_at  = 2;
    inject_alone(f, 64'd1000);
    sent++;
    tb_check(sb.frames_cut == gap_before + sent,
             $sformatf("%0d of %0d frames with a fabric gap cut", sb.frames_cut - gap_before, sent));
  endtask

  task corner_fabric_err();
    tb_frame f;
    int      baseline;
    baseline = sb.frames_stomped;
    for (int i = 0; i < 6; i++) begin
      f     = (i < 4) ? build_ptp_random(rng, event_msg(), random_corr()) : build_data(rng, 64);
      f.err = 1'b1;
      inject_alone(f, 64'(rng.range(1, 100000)) * ONE_NS);
    end
    tb_check(sb.frames_stomped == baseline + 6, "frames with the fabric error bit not all stomped");
  endtask

  // Stimulus file of corner frames, offered by the fabric
  task corner_cases();
    tb_frame cases[$];
    int      baseline;
    baseline = sb.frames_checked;
    load_cases("cases_corner.pcap", cases);
    foreach (cases[i]) begin
      cases[i].idle_before = rng.range(0, 2);
      u_fabric.push(fabric_frame(cases[i], 64'(rng.range(1, 100000)) * ONE_NS));
    end
    wait_idle();
    tb_check(sb.frames_checked == baseline + cases.size(), "corner stimulus frames not all checked");
  endtask

  task test_corners();
    set_watchdog(150000);
    open_capture();
    configure(1, 32'd0, 32'd0);
    corner_straddle();
    corner_runt();
    corner_values();
    corner_negative_saturation();
    corner_checksums();
    corner_wrap();
    corner_range();
    corner_rate_ratio_burst();
    corner_gaps();
    corner_fabric_err();
    corner_cases();
    wait_idle();
    apb.check_counters();
    check_latency();
  endtask

  // ==========================================================================
  // ready_drops: the MAC lowers ready at random
  // ==========================================================================
  task test_ready_drops();
    tb_frame f;
    int      frames;
    set_watchdog(120000);
    open_capture();
    configure(1, rng.next32() & 32'h000F_FFFF, random_rate_ratio());
    u_mac_tx.ready_mode         = u_mac_tx.READY_RANDOM;
    u_mac_tx.ready_drop_percent = 8;
    u_mac_tx.ready_burst_max    = 30;
    u_fabric.loopback           = 1'b1;
    u_fabric.loop_idle_max      = 2;
    frames                      = 0;
    for (int i = 0; i < 150; i++) begin
      f = mixed_frame();
      u_fabric.push(fabric_frame(f, 64'(rng.range(1, 100000)) * ONE_NS));
      frames++;
    end
    for (int i = 0; i < 200; i++) begin
      f             = mixed_frame();
      f.idle_before = rng.range(0, 2);
      u_mac_rx.push(f);
      frames++;
    end
    wait_idle();
    u_mac_tx.ready_mode = u_mac_tx.READY_HIGH;
    $display("%s: %0d frames sent with ready low in their admission cycle", test_name,
             u_mac_tx.late_ready_frames);
    tb_check(u_mac_tx.late_ready_frames != 0, "ready never fell in an admission cycle");
    tb_check(sb.frames_checked == frames,
             $sformatf("%0d frames sent, %0d checked on the MAC port", frames, sb.frames_checked));
    apb.check_counters();
    check_latency();
  endtask

  // ==========================================================================
  // apb_regs: register map, strobes, errors and counters
  // ==========================================================================
  task apb_traffic(input int count);
    tb_frame f;
    for (int i = 0; i < count; i++) begin
      f              = mixed_frame();
      f.err          = rng.chance(8);
      f.stray_before = rng.chance(8) ? rng.range(1, 3) : 0;
      f.idle_before  = rng.range(0, 3);
      u_mac_rx.push(f);
    end
    for (int i = 0; i < count / 2; i++) begin
      f              = mixed_frame();
      f.err          = rng.chance(8);
      f.stray_before = rng.chance(8) ? rng.range(1, 3) : 0;
      if (rng.chance(8) && f.beats() > 1) f.gap_at = rng.range(1, f.beats() - 1);
      u_fabric.push(fabric_frame(f, rng.chance(5) ? 2 * ONE_MS : 64'(rng.range(1, 100000)) * ONE_NS));
    end
    wait_idle();
  endtask

  task test_apb_regs();
    logic [11:0] rw_regs[7] = '{REG_CTRL, REG_LATENCY, REG_LINK_DELAY_LO, REG_LINK_DELAY_HI,
                                REG_ASYMMETRY, REG_RATE_RATIO, REG_PACE_OVERHEAD};
    logic [11:0] unmapped[8] = '{12'h024, 12'h028, 12'h030, 12'h03C, 12'h084, 12'h088, 12'h100,
                                 12'hFFC};
    logic [11:0] addr;
    logic [31:0] rdata;
    logic [3:0]  strb;
    set_watchdog(80000);
    open_capture();

    // Access whose setup phase is the first cycle after reset
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    apb.read_check(REG_ID);
    apb.write(REG_LATENCY, 32'h1234_5678);
    apb.read_check(REG_LATENCY);
    apb.write(REG_LATENCY, 32'd0);

    // Reset values
    for (int a = 0; a <= 12'h080; a += 4) begin
      if (!apb.mapped(12'(a))) continue;
      if (a >= REG_COUNTER_BASE) apb.read(12'(a), rdata);
      else apb.read_check(12'(a));
      if (a >= REG_COUNTER_BASE) tb_check(rdata == 0, $sformatf("counter at %h not zero after reset", a));
    end

    // Write and read back, byte strobes, address bits 1:0
    for (int round = 0; round < 8; round++) begin
      foreach (rw_regs[i]) begin
        apb.write(rw_regs[i], rng.next32());
        apb.read_check(rw_regs[i]);
        strb = 4'(rng.range(0, 15));
        if (rw_regs[i] == REG_LINK_DELAY_HI) strb[0] = 1'b1;
        apb.write_strb(rw_regs[i], rng.next32(), strb);
        apb.read_check(rw_regs[i] | 12'(rng.range(0, 3)));
      end
    end
    apb.write(REG_CTRL | 12'h001, 32'h0000_0003);
    apb.read_check(REG_CTRL | 12'h003);

    // Errors: unmapped addresses and read-only registers
    foreach (unmapped[i]) begin
      apb.read(unmapped[i], rdata);
      tb_check(rdata == 0, $sformatf("unmapped read %h returned %h", unmapped[i], rdata));
      apb.write(unmapped[i], rng.next32());
    end
    for (int i = 0; i < 16; i++) begin
      addr = 12'(rng.range(12'h084, 12'hFFF));
      apb.read(addr, rdata);
      tb_check(rdata == 0, $sformatf("unmapped read %h returned %h", addr, rdata));
      apb.write_strb(addr, rng.next32(), 4'(rng.range(0, 15)));
    end
    apb.write(REG_ID, rng.next32());
    apb.read_check(REG_ID);
    for (int i = 0; i < NUM_COUNTERS; i++) apb.write(REG_COUNTER_BASE + 12'(4 * i), 32'hFFFF_FFFF);
    foreach (rw_regs[i]) apb.read_check(rw_regs[i]);
    apb.write(REG_COUNTER_CTRL, 32'hFFFF_FFFE);
    apb.read_check(REG_COUNTER_CTRL);

    // Counters after traffic, then cleared, then after more traffic
    configure(1, rng.next32() & 32'h0000_FFFF, random_rate_ratio());
    apb.write(REG_PACE_OVERHEAD, 32'd24);
    u_fabric.loopback           = 1'b1;
    u_fabric.loop_idle_max      = 3;
    u_fabric.loop_stray_percent = 5;
    apb_traffic(80);
    apb.check_counters();
    apb.write_strb(REG_COUNTER_CTRL, 32'h0000_0001, 4'b1110);
    apb.check_counters();
    apb.write(REG_COUNTER_CTRL, 32'h0000_0001);
    apb.check_counters();
    apb.read_check(REG_COUNTER_CTRL);
    apb_traffic(60);
    apb.check_counters();
    apb.print_counters();
  endtask

  // ==========================================================================
  // reset_mid: reset under traffic, and first beats in the first cycle after it
  // ==========================================================================
  task test_reset_mid();
    tb_frame f;
    int      length;
    set_watchdog(80000);
    open_capture();
    configure(1, rng.next32() & 32'h0000_FFFF, random_rate_ratio());
    u_fabric.loopback      = 1'b1;
    u_fabric.loop_idle_max = 1;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 60; i++) begin
        f = mixed_frame();
        f.idle_before = rng.range(0, 1);
        u_mac_rx.push(f);
      end
      for (int i = 0; i < 30; i++) u_fabric.push(fabric_frame(mixed_frame(), 64'(rng.range(1, 10000)) * ONE_NS));
      repeat (rng.range(150, 400)) @(posedge clk);

      // Reset in mid-traffic, configuration restored from the first cycle after
      length = (round == 0) ? 1 : rng.range(2, 5);
      tb_note($sformatf("reset for %0d cycles", length));
      rst_n <= 1'b0;
      repeat (length) @(posedge clk);
      rst_n <= 1'b1;
      configure(1, rng.next32() & 32'h0000_FFFF, random_rate_ratio());
      wait_idle();
      apb.check_counters();
    end

    // First beats on both inputs in the first cycle after reset
    rst_n <= 1'b0;
    pause <= 1'b1;
    for (int i = 0; i < 10; i++) u_mac_rx.push(mixed_frame());
    for (int i = 0; i < 10; i++) u_fabric.push(fabric_frame(mixed_frame(), 64'(rng.range(1, 10000)) * ONE_NS));
    repeat (4) @(posedge clk);
    pause <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    apb.read_check(REG_ID);
    wait_idle();
    apb.check_counters();
    check_latency();
  endtask

  // ==========================================================================
  // random_mix: every kind of stimulus at once, configuration written under traffic
  // ==========================================================================
  task random_config_write();
    case (rng.below(6))
      0:       apb.write(REG_CTRL, 32'(rng.below(4)));
      1:       apb.write(REG_LATENCY, rng.next32() & 32'h000F_FFFF);
      2:       apb.write(REG_RATE_RATIO, random_rate_ratio());
      3:       apb.write(REG_LINK_DELAY_LO, rng.next32());
      4:       apb.write(REG_LINK_DELAY_HI, 32'(rng.below(256)));
      default: apb.write(REG_ASYMMETRY, rng.next32());
    endcase
  endtask

  task test_random_mix();
    tb_frame f;
    int      frames;
    bit      done;
    set_watchdog(250000);
    open_capture();
    apb.write(REG_PACE_OVERHEAD, rng.chance(50) ? 32'd24 : 32'(rng.below(256)));
    configure(rng.range(0, 3), rng.next32() & 32'h000F_FFFF, random_rate_ratio());
    set_link(40'((rng.next64() >> 24) % (100 * ONE_US)), rng.next32());
    u_fabric.loopback           = 1'b1;
    u_fabric.loop_idle_max      = rng.range(0, 3);
    u_fabric.loop_stray_percent = 4;
    u_mac_tx.ready_mode         = u_mac_tx.READY_RANDOM;
    u_mac_tx.ready_drop_percent = rng.range(0, 6);
    u_mac_tx.ready_burst_max    = rng.range(1, 40);
    frames                      = 0;
    for (int i = 0; i < 300; i++) begin
      f              = mixed_frame();
      f.err          = rng.chance(5);
      f.idle_before  = rng.chance(60) ? 0 : rng.range(1, 4);
      f.stray_before = rng.chance(4) ? rng.range(1, 3) : 0;
      f.gap_percent  = rng.chance(10) ? 10 : 0;
      f.sof_at       = rng.chance(4) ? rng.range(1, 6) : -1;
      f.ts_back      = 64'(rng.below(32'h0100_0000));
      u_mac_rx.push(f);
      frames++;
    end
    for (int i = 0; i < 150; i++) begin
      f              = rng.chance(2) ? jumbo_frame() : mixed_frame();
      f.idle_before  = rng.chance(60) ? 0 : rng.range(1, 3);
      f.stray_before = rng.chance(4) ? rng.range(1, 3) : 0;
      if (rng.chance(6) && f.beats() > 1) begin
        f.gap_at  = rng.range(1, f.beats() - 1);
        f.gap_len = rng.range(1, 4);
      end else begin
        f.err = rng.chance(5);
      end
      u_fabric.push(fabric_frame(f, rng.chance(3) ? 2 * ONE_MS : (rng.next64() >> 20) % ONE_MS));
      frames++;
    end
    done = 1'b0;
    fork
      begin
        forever begin
          random_config_write();
          repeat (rng.range(5, 150)) @(posedge clk);
          @(negedge clk);
          if (done) break;
          @(posedge clk);
        end
      end
      begin
        wait_idle(4);
        done = 1'b1;
      end
    join
    wait_idle();
    u_mac_tx.ready_mode = u_mac_tx.READY_HIGH;
    tb_check(sb.frames_checked == frames,
             $sformatf("%0d frames sent, %0d checked on the MAC port", frames, sb.frames_checked));
    apb.check_counters();
    check_latency();
  endtask

  // ==========================================================================
  // pace_back_to_back: admissions without a gap at overheads below the wire's
  // ==========================================================================
  // Minimum-size frames, short frames and event messages of every
  // encapsulation, some ending with their correctionField or inside it. A few
  // carry a stomp request or a residence out of range.
  function tb_frame back_to_back_frame();
    tb_frame   f;
    ptp_spec_t s;
    tb_parse_t ps;
    int        pick;
    pick = rng.range(0, 99);
    if (pick < 30) return build_data(rng, 60);
    if (pick < 36) return build_raw(rng, rng.range(1, 59));
    if (pick < 41) return build_data(rng, rng.range(61, 130));
    if (pick < 42) return build_data(rng, rng.range(1000, 1600));
    s           = ptp_default(rng.range(0, 2), rng.range(0, 2), (pick < 90) ? event_msg() : general_msg());
    s.qinq_mask = rng.range(0, 3);
    s.corr      = random_corr();
    s.pad_to    = rng.chance(20) ? 60 : 0;
    f           = build_ptp(rng, s);
    ps          = tb_parse(f.data);
    case (rng.below(5))
      0:       while (f.len() > ps.p + 16) void'(f.data.pop_back());
      1:       while (f.len() > ps.p + rng.range(2, 15)) void'(f.data.pop_back());
      default: ;
    endcase
    return f;
  endfunction

  task test_pace_back_to_back();
    localparam int PHASES     = 8;
    localparam int PER_PHASE  = 700;
    int            overheads[PHASES] = '{0, 0, 0, 1, 4, 7, 7, 16};
    int            ready[PHASES]     = '{0, 1, 2, 0, 1, 1, 2, 1};
    tb_frame       f;
    int            beats[$];
    int            wire_bytes[$];
    int            frames;
    int            first;
    int            in_flight;
    int            back_to_back;
    longint        span;
    real           rate;
    bit            done;
    bit            phase_done;
    int unsigned   spacing[int];
    string         line;
    string         ready_text;
    set_watchdog(400000);
    open_capture();
    set_link(40'((rng.next64() >> 24) % (100 * ONE_US)), rng.next32());
    u_mac_tx.ready_drop_percent = 4;
    u_mac_tx.ready_burst_max    = 16;
    u_mac_tx.admit_cycles.delete();
    u_mac_tx.record_admissions  = 1'b1;
    frames    = 0;
    in_flight = 0;
    done      = 1'b0;
    fork
      begin
        while (!done) begin
          @(negedge clk);
          if (u_mac_tx.pending.size() > in_flight) in_flight = u_mac_tx.pending.size();
        end
      end
      begin
        for (int phase = 0; phase < PHASES; phase++) begin
          apb.write(REG_PACE_OVERHEAD, 32'(overheads[phase]));
          configure((phase % 2 == 0) ? 1 : 2, rng.next32() & 32'h000F_FFFF, random_rate_ratio());
          u_mac_tx.ready_mode = ready[phase];
          first               = frames;

          // the wire model starts empty, read and written away from the rising edge
          @(negedge clk);
          u_mac_tx.wire_backlog     = 0;
          u_mac_tx.wire_backlog_max = 0;
          @(posedge clk);
          for (int i = 0; i < PER_PHASE; i++) begin
            f = back_to_back_frame();
            beats.push_back(f.beats());
            wire_bytes.push_back(((f.len() < 60) ? 60 : f.len()) + 24);
            f.err = rng.chance(2);
            u_fabric.push(fabric_frame(f, rng.chance(3) ? 2 * ONE_MS : 64'(rng.range(0, 10000)) * ONE_NS));
            frames++;
          end

          // rate ratio and latency rewritten under traffic
          phase_done = 1'b0;
          fork
            begin
              while (!phase_done) begin
                if (rng.chance(75)) apb.write(REG_RATE_RATIO, random_rate_ratio());
                else apb.write(REG_LATENCY, rng.next32() & 32'h000F_FFFF);
                repeat (rng.range(3, 60)) @(posedge clk);
              end
            end
            begin
              wait_idle();
              phase_done = 1'b1;
            end
          join
          u_mac_tx.ready_mode = u_mac_tx.READY_HIGH;
          apb.check_counters();

          // spacing of admissions and the rate against the wire
          tb_check(u_mac_tx.admit_cycles.size() == frames,
                   $sformatf("%0d frames admitted, %0d sent", u_mac_tx.admit_cycles.size(), frames));
          if (u_mac_tx.admit_cycles.size() != frames) break;
          spacing.delete();
          back_to_back = 0;
          rate         = 0.0;
          for (int i = first + 1; i < frames; i++) begin
            span = longint'(u_mac_tx.admit_cycles[i] - u_mac_tx.admit_cycles[i-1]);
            spacing[int'(span)]++;
            if (span == longint'(beats[i-1])) back_to_back++;
            rate += wire_bytes[i-1];
          end
          span = longint'(u_mac_tx.admit_cycles[frames-1] - u_mac_tx.admit_cycles[first]);
          rate = rate / real'(span);
          case (ready[phase])
            u_mac_tx.READY_HIGH:   ready_text = "ready high";
            u_mac_tx.READY_RANDOM: ready_text = "ready dropped at random";
            default: ready_text = $sformatf("ready from a wire model, backlog up to %0d bytes",
                                            u_mac_tx.wire_backlog_max);
          endcase
          line       = "";
          foreach (spacing[gap]) begin
            if (gap <= 12) line = {line, $sformatf(" %0d (%0d)", gap, spacing[gap])};
          end
          $display("%s: overhead %0d, %s: %0d of %0d admissions straight after the last beat, %s",
                   test_name, overheads[phase], ready_text,
                   back_to_back, PER_PHASE - 1,
                   $sformatf("%0.2f wire bytes a cycle, spacing up to 12 cycles:%s", rate, line));
          if (overheads[phase] < 8) begin
            tb_check(back_to_back != 0,
                     $sformatf("overhead %0d: no frame admitted straight after the last beat of the one ahead",
                               overheads[phase]));
          end
          if (overheads[phase] == 0 && ready[phase] == u_mac_tx.READY_HIGH) begin
            tb_check(rate > 8.0, $sformatf("overhead 0: %0.2f wire bytes a cycle, not above the wire rate of 8",
                                           rate));
          end
        end
        done = 1'b1;
      end
    join
    u_mac_tx.record_admissions = 1'b0;
    $display("%s: at most %0d frames between admission and their last beat on the MAC port", test_name,
             in_flight);
    $display("%s: %0d frames sent with ready low in their admission cycle", test_name,
             u_mac_tx.late_ready_frames);
    tb_check(u_mac_tx.late_ready_frames != 0, "ready never fell in an admission cycle");
    tb_check(sb.frames_checked == frames,
             $sformatf("%0d frames sent, %0d checked on the MAC port", frames, sb.frames_checked));
    apb.write(REG_PACE_OVERHEAD, 32'd24);
    tb_check(u_mac_tx.latency_seen.size() == 1 && u_mac_tx.latency_seen.exists(EGR_LAT),
             $sformatf("egress latency not a single value of %0d cycles", EGR_LAT));
  endtask

endclass
