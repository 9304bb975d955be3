// ============================================================================
// tb_tod_tests_servo.svh : 1PPS input, servo and holdover tests
// ============================================================================
class tb_tod_tests_servo extends tb_tod_tests_time;
  // 1PPS input settings of the test
  bit [67:0]   pps_period;
  int          filter;
  longint      comp;

  // Results
  int unsigned edges_checked;
  longint      worst_capture;      // 2^-16 ns, against the true edge
  int unsigned accuracy_skipped;   // a step showed between the edge and its capture
  int unsigned samples_checked;
  bit [4:0]    states_seen;
  int          steps_in_mode[4];

  function new(input virtual tb_tod_clk_if tc, input virtual tb_tod_clk_if pc,
               input virtual tb_tod_time_if t, input virtual tb_tod_apb_if bus,
               input int unsigned s);
    super.new(tc, pc, t, bus, s);
  endfunction

  // ==========================================================================
  // Set-up
  // ==========================================================================
  task pps_setup(input bit [67:0] p, input int f, input longint c, input int servo_mode,
                 input int step_mode);
    pps_period = p;
    filter     = f;
    comp       = c;
    if (p < current_period()) begin
      set_manual_adj(0, 0);
      do_cancel();
    end
    apb.set_apply(1'b0);
    apb.set_period(p);
    apb.write(KT_TOD_REG_PPS_FILTER, f);
    apb.set_comp(c);
    apb.set_ctrl(1'b1, servo_mode, step_mode, 1'b0);
    wait_landing();
    pps.anchor(t_ck.edge_fs, 0.0, ns_of_period(p));
  endtask

  // Simulation time at which tod_o reaches ns_target within its second,
  // from the ports of the last cycle and the period
  function longint unsigned tod_time(input longint unsigned ns_target, input int min_cycles);
    tb_port_t        last;
    longint unsigned ns_now;
    longint unsigned ahead;
    real             p_ns;
    longint unsigned n;
    last   = td.ports[$];
    ns_now = 64'(last.tod.ns);
    p_ns   = ns_of_period(pps_period);
    ahead  = (ns_target + NS_PER_SEC - ns_now) % NS_PER_SEC;
    n      = longint'(real'(ahead) / p_ns);
    while (n < 64'(min_cycles)) n += longint'(1.0e9 / p_ns);
    return last.edge_fs + n * t_ck.period_fs + t_ck.period_fs / 3;
  endfunction

  // ==========================================================================
  // One edge: the capture rule, its accuracy and the CAPTURE register
  // ==========================================================================
  // Call after the decision of the edge that rose at rise_fs
  // expect_accept 2 leaves the decision to the model alone
  task check_edge(input longint unsigned rise_fs, input int expect_accept);
    longint unsigned raw_sec;
    longint unsigned comp_sec;
    int              raw_ns;
    int              raw_frac;
    int              comp_ns;
    int              comp_frac;
    longint          e;
    bit              accepted;
    tb_tod_t         raw;
    tb_tod_t         compensated;
    tb_tod_t         got;
    longint unsigned k;
    bit              found;
    bit              rule_ok;
    bit [127:0]      at_rise;

    // the CAPTURE register settles which configuration copies landed
    ktm_last_edge(td.cands[0].h, raw_sec, raw_ns, raw_frac, comp_sec, comp_ns, comp_frac, e,
                  accepted);
    if (accepted) check_capture(got);
    ktm_last_edge(td.cands[0].h, raw_sec, raw_ns, raw_frac, comp_sec, comp_ns, comp_frac, e,
                  accepted);
    raw         = '{sec: raw_sec[47:0], ns: raw_ns[29:0], frac: raw_frac[15:0]};
    compensated = '{sec: comp_sec[47:0], ns: comp_ns[29:0], frac: comp_frac[15:0]};
    if (expect_accept != 2)
      tb_check(accepted == expect_accept[0],
               $sformatf("1PPS edge at %0d fs: %s, expected %s", rise_fs,
                         accepted ? "accepted" : "rejected", expect_accept[0] ? "accepted" : "rejected"));

    // capture cycle c = k + F + 2, where k is the first edge after the rise
    // because the driver keeps the rise off every clock edge
    found = 1'b0;
    foreach (td.ports[i]) begin
      if (!found && td.ports[i].edge_fs > rise_fs) begin
        k     = td.ports[i].cycle;
        found = 1'b1;
      end
    end
    rule_ok = 1'b0;
    if (found) begin
      foreach (td.ports[i])
        if (td.ports[i].cycle == k + 64'(filter + 2) && td.ports[i].tod == raw) rule_ok = 1'b1;
    end
    tb_check(found && rule_ok,
             $sformatf("1PPS edge at %0d fs: raw capture %s is not tod_o of cycle k + F + 2 (k %0d, F %0d)",
                       rise_fs, tod_str(raw), k, filter));

    // within one period of the true edge plus the compensation, taken on the
    // raw capture so that an overtaking step is left out
    // a step that shows between the edge and the capture moves the raw
    // capture itself, and software keeps steps away from pulses
    if (found && td.cands[0].step_cycle + 5 >= longint'(k) - 1 &&
        td.cands[0].step_cycle + 5 <= longint'(k) + longint'(filter) + 2) begin
      accuracy_skipped++;
    end else if (pps.tod_at(rise_fs, at_rise)) begin
      longint err;
      longint p_units;
      p_units = longint'(pps_period >> 32);
      err = longint'(tod_units(raw) - at_rise) - (64'(filter) + 2) * p_units;
      if ((err < 0 ? -err : err) > (worst_capture < 0 ? -worst_capture : worst_capture))
        worst_capture = err;
      tb_check(err >= -p_units && err <= p_units,
               $sformatf("1PPS edge at %0d fs: capture %s is %0d/65536 ns from the true edge plus the compensation",
                         rise_fs, tod_str(compensated), err));
    end else begin
      tb_error($sformatf("1PPS edge at %0d fs: its cycle is no longer in the history", rise_fs));
    end
    edges_checked++;
    if (accepted)
      tb_check(got == compensated, $sformatf("CAPTURE %s, expected %s", tod_str(got),
                                             tod_str(compensated)));
  endtask

  // A reference second and its checks; a second already past moves on to
  // the next one to come
  task second_pulse(input longint n, input int expect_accept);
    longint unsigned rise;
    longint          first;
    first = pps.next_second(pps.true_of(t_ck.now_fs()) + 20.0 * ns_of_period(pps_period));
    if (n < first) n = first;
    rise = pps.fs_of(pps.second_true(n));
    pps.second(n);
    while (t_ck.now_fs() < rise) @(posedge t_ck.clk);
    wait_cycles(filter + 14);
    check_edge(rise, expect_accept);
  endtask

  // A pulse at a given nanosecond of the local time of day
  task tod_pulse(input longint unsigned ns_target, input int width, input int expect_accept);
    longint unsigned rise;
    rise = tod_time(ns_target, 40);
    pps.pulse_cycles(rise, width);
    while (t_ck.now_fs() < rise) @(posedge t_ck.clk);
    wait_cycles(filter + 14);
    check_edge(rise, expect_accept);
  endtask

  function int counter(input int index);
    return ktm_counter(td.cands[0].h, index);
  endfunction

  // ==========================================================================
  // pps_in
  // ==========================================================================
  task pps_in();
    longint n;
    int     glitches;
    random_clocks();
    start();
    filter = urange(4, 9);
    pps_setup(68'd1_000_000 << 48 | 68'(urand64() & 64'hFFFF_FFFF_FFFF), filter,
              (64'(filter) + 2) * 64'sd65_536_000_000 + longint'(urange(-3_000_000, 3_000_000)), 0, 0);
    pps.phase_ns = real'(urange(0, 999_999_999));

    // pulses on the reference seconds, which raise the PPS_ACCEPTED event
    apb.write(KT_TOD_REG_INT_STATUS, 32'h0000_03FF);
    n = pps.next_second(pps.true_of(t_ck.now_fs()) + 5.0e7);
    for (int i = 0; i < 5; i++) second_pulse(n + longint'(i), 1);
    n += 5;
    begin
      bit [31:0] v;
      wait_landing();
      apb.read(KT_TOD_REG_INT_STATUS, v);
      tb_check(v[0] && !v[2], $sformatf("INT_STATUS %h after accepted edges, expected the PPS_ACCEPTED event alone of the 1PPS counters", v));
      apb.write(KT_TOD_REG_INT_STATUS, 32'h0000_0001);
      apb.read(KT_TOD_REG_INT_STATUS, v);
      tb_check(!v[0], "the PPS_ACCEPTED event stayed set after a write of 1");
    end

    // glitches shorter than the filter, with a margin of two cycles
    glitches = 0;
    for (int i = 0; i < 4; i++) begin
      pps.pulse_cycles(t_ck.edge_fs + 64'(40 + 60 * i) * t_ck.period_fs + t_ck.period_fs / 2,
                       urange(1, filter - 2));
      glitches++;
    end
    wait_cycles(400);
    wait_landing();
    tb_check(counter(2) == glitches, $sformatf("%0d glitches counted of %0d", counter(2), glitches));
    check_status(KT_TOD_REG_PPS_GLITCHED, "PPS_GLITCHED");

    // pulses inside the holdoff of half a second
    second_pulse(n + 1, 1);
    tod_pulse((64'(td.ports[$].tod.ns) + 64'd200_000_000) % NS_PER_SEC, 20, 0);
    n += 2;

    // missing pulses: three seconds without any
    wait_cycles(3200);
    n = pps.next_second(pps.true_of(t_ck.now_fs()) + 5.0e7);
    second_pulse(n, 1);
    wait_landing();
    tb_check(counter(3) >= 1 && counter(1) >= 1,
             $sformatf("%0d missing and %0d rejected pulses before the reset", counter(3), counter(1)));
    check_counters();

    // pps_i high when the time-domain reset ends gives no edge and no glitch
    pps.add(t_ck.now_fs() + t_ck.period_fs * 10, 1'b1);
    wait_cycles(20);
    t_ck.reset_assert();
    wait_cycles(urange(2, 10));
    t_ck.reset_release();
    wait_cycles(urange(5, 60));
    pps.add(t_ck.now_fs() + t_ck.period_fs / 2, 1'b0);
    wait_landing();
    tb_check(counter(0) == 0 && counter(2) == 0,
             "an edge or a glitch after a reset that ended with pps_i high");
    pps_setup(pps_period, filter, comp, 0, 0);

    // window while locked: software samples lock the servo
    apb.set_apply(1'b0);
    apb.write(KT_TOD_REG_LOCK_COUNT, 1);
    apb.set_lock_thresholds(64'h7FFF_FFFF_FFFF, 64'h7FFF_FFFF_FFFF);
    apb.set_step_threshold(64'h7FFF_FFFF_FFFF);
    apb.write(KT_TOD_REG_PPS_WINDOW, 400_000_000);
    apb.set_ctrl(1'b1, 2, 0, 1'b0);
    wait_landing();
    begin
      bit ok;
      apb.wait_idle();
      apb.sample(0, ok);
      wait_landing();
    end
    tod_pulse(64'd100_000_000, 30, 1);
    tod_pulse(64'd450_000_000, 30, 0);
    tod_pulse(64'd700_000_000, 30, 1);

    // a step that overtakes a capture
    apb.set_ctrl(1'b1, 0, 0, 1'b0);
    wait_landing();
    for (int t = 0; t < 30 && td.cands[0].overtaken == 0; t++) begin
      longint unsigned rise;
      int              shift;
      apb.wait_idle();
      apb.set_args($urandom, {16'd0, 16'(urange(1, 3000))}, 0, 0);
      shift = (t / 5) % 4;
      rise  = tod_time((64'(td.ports[$].tod.ns) + 64'd600_000_000) % NS_PER_SEC, 60 + 2 * latency) +
              64'(shift) * t_ck.period_fs;
      pps.pulse_cycles(rise, 20);
      // captured in cycle c = k + F + 2, overtaken by a step executed in
      // cycles c - 4 to c + 1
      aimed_command(KT_TOD_CMD_STEP, rise + 64'(filter) * t_ck.period_fs, (t % 5) - 2);
      while (t_ck.now_fs() < rise) @(posedge t_ck.clk);
      wait_cycles(filter + 14);
      check_edge(rise, 1);
      if (verbose)
        tb_note($sformatf("overtaking try %0d: capture in cycle %0d, step command in cycle %0d",
                          t, td.cands[0].capture_cycle, td.cands[0].cmd_step_cycle));
      wait_cycles(600);
    end

    wait_landing();
    $display("%s: %0d edges checked (%0d with a step before the capture), worst capture %0d/65536 ns from the true edge, period %0d/65536 ns",
             test_name, edges_checked, accuracy_skipped, worst_capture, pps_period >> 32);
    $display("%s: accepted %0d, rejected %0d, glitched %0d, missing %0d, overtaken captures %0d",
             test_name, counter(0), counter(1), counter(2), counter(3), td.cands[0].overtaken);
    tb_check(edges_checked >= 10, "too few 1PPS edges checked");
    tb_check(counter(0) >= 3 && counter(1) >= 1, "too few accepted or rejected edges after the reset");
    tb_check(td.cands[0].overtaken >= 1, "no step overtook a capture");
    finish();
  endtask

  // ==========================================================================
  // Servo registers after a sample
  // ==========================================================================
  task check_sample();
    int     st;
    int     lc;
    longint integ;
    longint adj;
    longint smp;
    bit     busy;
    wait_cycles(KT_TOD_SERVO_BUSY + 4);
    check_servo_regs();
    ktm_servo(td.cands[0].h, st, lc, integ, adj, smp, busy);
    if (st < 5) states_seen[st] = 1'b1;
    samples_checked++;
  endtask

  function int random_shift();
    case (urange(0, 3))
      0:       return urange(-32, -20);
      1:       return urange(-20, 0);
      2:       return urange(0, 31);
      default: return (urange(0, 1) != 0) ? -32 : 31;
    endcase
  endfunction

  function longint random_sample();
    case (urange(0, 5))
      0:       return longint'(urange(-1000, 1000));
      1:       return longint'(urange(-2_000_000, 2_000_000)) * 64'sd65536;
      2:       return (urange(0, 1) != 0) ? ERR_MAX + longint'(urange(0, 100)) : -ERR_MAX - longint'(urange(0, 100));
      3:       return longint'(signed'(48'(urand64())));
      default: return longint'(urange(-100_000, 100_000)) * 64'sd65536;
    endcase
  endfunction

  // ==========================================================================
  // servo_arith
  // ==========================================================================
  task servo_arith();
    bit ok;
    int clamps;
    random_clocks();
    start();

    // software mode at the real period, every step mode twice
    for (int b = 0; b < 8; b++) begin
      longint unsigned limit;
      int              steps_before;
      steps_before = counter(4);
      limit = (b % 3 == 0) ? 64'(urange(1, 1 << 20)) : (urand64() >> urange(1, 40));
      apb.set_apply(1'b0);
      apb.set_gain(1'b0, urange(0, 65535), random_shift());
      apb.set_gain(1'b1, urange(0, 65535), random_shift());
      apb.set_freq_limit(limit);
      apb.set_step_threshold((b < 2 || urange(0, 2) == 0) ? 64'(urange(0, 1000)) : urand64() >> urange(17, 30));
      apb.set_lock_thresholds(urand64() >> urange(17, 40), urand64() >> urange(17, 30));
      apb.write(KT_TOD_REG_LOCK_COUNT, urange(0, 3));
      apb.set_freq_adj(longint'(urand64()) >>> urange(1, 50));
      apb.set_ctrl(1'b1, 2, b % 4, 1'b0);
      wait_landing();
      for (int i = 0; i < 8; i++) begin
        apb.wait_idle();
        apb.sample(random_sample(), ok);
        check_sample();
        resolve(40);
        if (urange(0, 5) == 0) do_step(longint'(urange(-1000, 1000)) * 64'sd65536);
      end
      steps_in_mode[b % 4] += counter(4) - steps_before;

      // to off and back, and a cut of the limit
      if (b % 2 == 0) begin
        apb.set_ctrl(1'b1, 0, b % 4, 1'b0);
        wait_landing();
        check_sample();
        apb.set_ctrl(1'b1, 2, b % 4, 1'b0);
        wait_landing();
        check_sample();
      end else begin
        apply_write(KT_TOD_REG_FREQ_LIMIT_HI, 0);
        check_sample();
      end
    end
    clamps = counter(5);

    // 1PPS mode at a period of about a millisecond
    pps_setup(68'd1_000_000 << 48 | 68'(urand64() & 64'hFFFF_FFFF), 2, 4 * 64'sd65_536_000_000, 1, 1);
    apb.set_apply(1'b0);
    apb.set_gain(1'b0, 46_000, 6);
    apb.set_gain(1'b1, 13_800, 6);
    apb.set_freq_limit(64'd1000 << 48);
    apb.set_step_threshold(64'd50_000_000 << 16);
    apb.set_lock_thresholds(64'h7FFF_FFFF_FFFF, 64'h7FFF_FFFF_FFFF);
    apb.write(KT_TOD_REG_LOCK_COUNT, 2);
    apb.write(KT_TOD_REG_PPS_WINDOW, 2_000_000);
    apb.write(KT_TOD_REG_PPS_HOLDOFF, 500_000_000);
    apb.write(KT_TOD_REG_PPS_TIMEOUT, 1_500_000_000);
    apb.set_ctrl(1'b1, 1, 1, 1'b0);
    wait_landing();
    pps.anchor(t_ck.edge_fs, 0.0, ns_of_period(pps_period) * (1.0 + real'(urange(-100, 100)) * 1.0e-6));
    pps.phase_ns = real'(urange(0, 999_999_999));
    begin
      longint n;
      n = pps.next_second(pps.true_of(t_ck.now_fs()) + 5.0e7);
      for (int i = 0; i < 12; i++) begin
        second_pulse(n + longint'(i), 2);
        check_sample();
      end
      // holdover entry: no pulse for more than the timeout
      wait_cycles(3500);
      check_sample();
      // holdover exit, then holdover with the reference moved beyond the window
      n = pps.next_second(pps.true_of(t_ck.now_fs()) + 5.0e7);
      second_pulse(n, 1);
      check_sample();
      second_pulse(n + 1, 2);
      check_sample();
      wait_cycles(3500);
      pps.phase_ns += 3.0e8;
      n = pps.next_second(pps.true_of(t_ck.now_fs()) + 5.0e7);
      second_pulse(n, 1);
      check_sample();
    end

    $display("%s: %0d samples checked, states seen %b, %0d clamps in software mode, %0d servo steps, %0d clamps",
             test_name, samples_checked, states_seen, clamps, counter(4), counter(5));
    tb_check(samples_checked >= 60, "too few samples checked");
    tb_check(states_seen[1] && states_seen[2] && states_seen[3] && states_seen[4],
             $sformatf("servo states seen %b, expected acquiring, tracking, locked and holdover", states_seen));
    tb_check(clamps >= 1, "no frequency or integrator clamp");
    $display("%s: servo steps in step modes 0 to 3: %0d %0d %0d %0d", test_name, steps_in_mode[0],
             steps_in_mode[1], steps_in_mode[2], steps_in_mode[3]);
    tb_check(steps_in_mode[0] >= 1 && steps_in_mode[1] >= 1, "no servo step in step mode 0 or 1");
    tb_check(steps_in_mode[2] == 0 && steps_in_mode[3] == 0, "a servo step in step mode 2 or 3");
    tb_check(counter(4) >= 1, "no servo step");
    finish();
  endtask

  // ==========================================================================
  // servo_meet
  // ==========================================================================
  task set_mode(input int mode);
    apb.set_ctrl(1'b1, mode, 2, 1'b0);
    wait_landing();
  endtask

  // Model cycle whose clk_i edge follows the time fs
  function longint unsigned cycle_at(input longint unsigned fs);
    return ktm_cycles(td.cands[0].h) + (fs - t_ck.edge_fs) / t_ck.period_fs;
  endfunction

  task wait_model_cycle(input longint unsigned m);
    while (ktm_cycles(td.cands[0].h) < m) @(posedge t_ck.clk);
  endtask

  task burst(input int edges);
    longint unsigned base;
    int              accepted;
    int              rejected;
    accepted = counter(0);
    rejected = counter(1);
    base     = t_ck.edge_fs + 64'd20 * t_ck.period_fs + t_ck.period_fs / 2;
    for (int i = 0; i < edges; i++) begin
      pps.add(base + 64'(2 * i) * t_ck.period_fs, 1'b1);
      pps.add(base + 64'(2 * i + 1) * t_ck.period_fs, 1'b0);
    end
    wait_cycles(2 * edges + 60);
    tb_check(counter(0) == accepted + 1 && counter(1) == rejected + edges - 1,
             $sformatf("burst of %0d one-cycle pulses at filter %0d: %0d accepted and %0d rejected, expected 1 and %0d",
                       edges, filter, counter(0) - accepted, counter(1) - rejected, edges - 1));
    wait_cycles(100);
  endtask

  int mode_latency[2] = '{10, 10};
  int sample_lag;

  // With to_off the changes in the busy time go to off, otherwise between
  // 1PPS and software mode
  task servo_meet(input bit to_off);
    int          held_before;
    int          taken_before;
    int unsigned tries;
    int          flight[2];
    real         p_ns;
    int          latency_sum[2];
    int          latency_count[2];
    longint unsigned c;

    // a fast pclk_i keeps the landing latency within a few cycles of clk_i
    c = 64'(urange(2_000_000, 8_000_000));
    set_clocks(c, c / 64'(urange(1, 3)) + 64'(urange(0, 999)) * 2);
    start();

    // 1PPS mode, no steps, a small limit
    pps_setup(current_period(), 1, 0, 1, 2);
    apb.set_apply(1'b0);
    apb.set_gain(1'b0, urange(1, 65535), urange(-32, -8));
    apb.set_gain(1'b1, urange(1, 65535), urange(-32, -8));
    apb.set_freq_limit(64'(urange(1, 1 << 20)) << 16);
    apb.set_step_threshold(64'h7FFF_FFFF_FFFF);
    apb.set_lock_thresholds(urand64() >> 20, urand64() >> 18);
    apb.write(KT_TOD_REG_LOCK_COUNT, urange(0, 2));
    apb.write(KT_TOD_REG_PPS_WINDOW, 32'hFFFF_FFFF);
    apb.write(KT_TOD_REG_PPS_HOLDOFF, 0);
    apb.write(KT_TOD_REG_PPS_TIMEOUT, 32'hFFFF_FFFF);
    set_mode(1);

    // mode changes and sample commands in the busy time, aimed from the
    // sample delay and landing latencies measured on earlier landings
    sample_lag = 11;
    begin
      longint unsigned rise;
      longint unsigned rise_cycle;
      rise       = t_ck.edge_fs + 64'd20 * t_ck.period_fs + t_ck.period_fs / 3;
      rise_cycle = cycle_at(rise);
      pps.pulse_cycles(rise, 6);
      wait_cycles(60);
      if (td.cands[0].sample_cycle > longint'(rise_cycle))
        sample_lag = int'(td.cands[0].sample_cycle - longint'(rise_cycle));
    end
    held_before  = td.cands[0].n_events[11];
    taken_before = td.cands[0].held_taken;
    tries        = 0;
    for (int t = 0; t < 60; t++) begin
      longint unsigned rise;
      longint unsigned rise_cycle;
      longint unsigned write_cycle;
      int              variant;
      bit              ok;
      if (t >= 6 && td.cands[0].held_taken > taken_before && td.cands[0].mode_in_busy[2] != 0 &&
          td.cands[0].mode_in_busy[to_off ? 0 : 1] != 0)
        break;
      tries++;
      variant = (t % 4 < 2) ? 0 : t % 4 - 1;
      set_mode((variant == 2) ? 2 : 1);
      apb.wait_idle();
      apb.set_args($urandom, {16'($urandom), 16'($urandom)}, $urandom, $urandom);
      if (variant == 2) begin
        // a software sample, then a change right behind it
        apb.command(KT_TOD_CMD_SAMPLE, ok, 0);
        wait_pclk((t / 3) % 3);
        apb.set_ctrl(1'b1, to_off ? 3 * (t / 4 % 2) : 1, 2, 1'b0);
        wait_landing();
      end else begin
        // a 1PPS sample, then a change to software with a sample command
        // behind it, aimed from s + 2 to s + 9 because the command may land
        // a round trip after the change, or a change alone, aimed from s + 1
        // to s + 14. The landing latency varies by several cycles with the
        // phase of the mirror.
        rise       = t_ck.edge_fs + 64'(20 + mode_latency[variant == 0]) * t_ck.period_fs +
                     t_ck.period_fs / 3;
        rise_cycle = cycle_at(rise);
        pps.pulse_cycles(rise, 6);
        wait_model_cycle(rise_cycle + 64'(sample_lag) - 64'(mode_latency[variant == 0]) +
                         64'((variant == 0) ? urange(2, 9) : urange(1, 14)));
        write_cycle = ktm_cycles(td.cands[0].h);
        apb.set_ctrl(1'b1, (variant == 0 || !to_off) ? 2 : 3 * (t / 4 % 2), 2, 1'b0);
        if (variant == 0) apb.command(KT_TOD_CMD_SAMPLE, ok, 0);
        wait_cycles(60);
        wait_landing();
        if (td.cands[0].mode_cycle > longint'(write_cycle)) begin
          latency_sum[variant == 0] += int'(td.cands[0].mode_cycle - longint'(write_cycle));
          latency_count[variant == 0]++;
          mode_latency[variant == 0] = latency_sum[variant == 0] / latency_count[variant == 0];
        end
        if (verbose)
          tb_note($sformatf("busy try %0d: rise in cycle %0d, written in cycle %0d, %0d accepted, %0d waits",
                            t, rise_cycle, write_cycle, counter(0), td.cands[0].n_events[11]));
      end
      check_servo_regs();
      if (verbose)
        tb_note($sformatf("busy try %0d: sample in cycle %0d, mode change in cycle %0d, latency %0d %0d, sample delay %0d",
                          t, td.cands[0].sample_cycle, td.cands[0].mode_cycle, mode_latency[0],
                          mode_latency[1], sample_lag));
    end
    $display("%s: %0d tries, %0d sample commands held, %0d taken in s + 17, mode changes in the busy time to off %0d, 1PPS %0d, software %0d",
             test_name, tries, td.cands[0].n_events[11] - held_before, td.cands[0].held_taken - taken_before,
             td.cands[0].mode_in_busy[0], td.cands[0].mode_in_busy[1], td.cands[0].mode_in_busy[2]);
    tb_check(td.cands[0].n_events[11] > held_before, "no sample command waited for the busy time");
    tb_check(td.cands[0].held_taken > taken_before, "no held sample command was taken in s + 17");
    tb_check(td.cands[0].mode_in_busy[2] != 0, "no change to software mode in the busy time");
    if (to_off) tb_check(td.cands[0].mode_in_busy[0] != 0, "no change to off in the busy time");
    else tb_check(td.cands[0].mode_in_busy[1] != 0, "no change to 1PPS mode in the busy time");

    // missing pulses in the decision cycle and in the busy time, with a
    // timeout from 6.6 to 15.6 periods. The timer stops before each landing
    // check, so hypotheses that differ in the missing count alone can be told
    // apart by the counter.
    set_mode(1);
    p_ns = ns_of_period(current_period());
    for (int j = 0; j < 10; j++) begin
      apply_write(KT_TOD_REG_PPS_TIMEOUT, 32'(longint'(p_ns * (6.6 + real'(j)))));
      wait_cycles(bound_clk + 8 + int'(64'(bound_pclk + 4) * p_ck.period_fs / t_ck.period_fs));
      for (int i = 0; i < 3; i++) begin
        pps.pulse_cycles(t_ck.edge_fs + 64'(20 + i) * t_ck.period_fs + t_ck.period_fs / 3, 4);
        wait_cycles(80);
      end
      // the timer reference of a missing pulse depends on the landing, and
      // the next accepted edge sets it alike in every hypothesis
      apply_write(KT_TOD_REG_PPS_TIMEOUT, 32'hFFFF_FFFF);
      wait_cycles(bound_clk + 8 + int'(64'(bound_pclk + 4) * p_ck.period_fs / t_ck.period_fs));
      pps.pulse_cycles(t_ck.edge_fs + 64'd20 * t_ck.period_fs + t_ck.period_fs / 3, 4);
      wait_cycles(80);
      wait_landing();
      check_servo_regs();
      check_counters();
    end
    $display("%s: missing pulses in the decision cycle %0d, in the busy time %0d",
             test_name, td.cands[0].missing_at_decision, td.cands[0].missing_in_busy);
    tb_check(td.cands[0].missing_at_decision != 0, "no missing pulse in a decision cycle");
    tb_check(td.cands[0].missing_in_busy != 0, "no missing pulse in the busy time");

    // one-cycle runs at filter widths 0 and 1
    for (int f = 0; f < 2; f++) begin
      filter = f;
      apply_write(KT_TOD_REG_PPS_FILTER, f);
      wait_landing();
      td.cands[0].max_in_flight = 0;
      for (int i = 0; i < 3; i++) burst(urange(6, 14));
      wait_landing();
      flight[f] = td.cands[0].max_in_flight;
      check_counters();
      check_servo_regs();
    end
    $display("%s: 1PPS edges in flight at filter 0 %0d, at filter 1 %0d", test_name, flight[0], flight[1]);
    tb_check(flight[0] >= 3 && flight[1] >= 3,
             $sformatf("at most %0d and %0d 1PPS edges in flight at filter 0 and 1, expected 3 or more",
                       flight[0], flight[1]));
    finish();
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  virtual task run(input string name);
    case (name)
      "pps_in": begin
        watchdog(50000.0);
        pps_in();
      end
      "servo_arith": begin
        watchdog(50000.0);
        servo_arith();
      end
      "servo_meet": begin
        watchdog(50000.0);
        servo_meet(1'b0);
      end
      "servo_meet_off": begin
        watchdog(50000.0);
        servo_meet(1'b1);
      end
      default: super.run(name);
    endcase
  endtask
endclass
