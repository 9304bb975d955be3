// ============================================================================
// tb_tod_tests_system.svh : loop, command, clock and reset tests
// ============================================================================
class tb_tod_tests_system extends tb_tod_tests_servo;
  bit hold_traffic;
  bit traffic_on;

  function new(input virtual tb_tod_clk_if tc, input virtual tb_tod_clk_if pc,
               input virtual tb_tod_time_if t, input virtual tb_tod_apb_if bus,
               input int unsigned s);
    super.new(tc, pc, t, bus, s);
  endfunction

  // ==========================================================================
  // Loop set-up and true phase error
  // ==========================================================================
  // Gains and thresholds of the loop at a period of about 1 ms, one sample
  // per thousand cycles, as the reference model's loop program chose them
  task loop_setup(input real ppm);
    load_resolves = 1'b0;
    pps_setup(68'd1_000_000 << 48 | 68'(urand64() & 64'hFFFF_FFFF), 1, 64'sd196_608_000_000, 0, 1);
    apb.set_apply(1'b0);
    apb.set_gain(1'b0, 46_976, 6);
    apb.set_gain(1'b1, 53_687, 4);
    apb.set_freq_limit(64'd140_737_488_355_328_000);
    apb.set_step_threshold(64'd655_360_000_000);
    apb.set_lock_thresholds(64'd131_072_000_000, 64'd262_144_000_000);
    apb.write(KT_TOD_REG_LOCK_COUNT, 8);
    apb.write(KT_TOD_REG_PPS_WINDOW, 20_000_000);
    apb.write(KT_TOD_REG_PPS_HOLDOFF, 500_000_000);
    apb.write(KT_TOD_REG_PPS_TIMEOUT, 1_100_000_000);
    apb.set_ctrl(1'b1, 1, 1, 1'b0);
    wait_landing();
    pps.anchor(t_ck.edge_fs, 0.0, ns_of_period(pps_period) * (1.0 + ppm * 1.0e-6));
    pps.phase_ns = real'(urange(0, 999_999_999));
  endtask

  // Phase of the local time of day against the reference at simulation time
  // fs, in 2^-16 ns within half a second either way. Any part of the (F + 2)
  // periods that PPS_COMP does not take out is left out too, because the
  // loop settles with that offset.
  function bit phase_error_at(input longint unsigned fs, output longint err);
    bit [127:0]      units;
    real             ref_ns;
    longint          ref_units;
    longint          local_units;
    if (!pps.tod_at(fs, units)) return 1'b0;
    ref_ns      = pps.true_of(fs) - pps.phase_ns;
    ref_ns      = ref_ns - 1.0e9 * $floor(ref_ns / 1.0e9);
    ref_units   = longint'(ref_ns * 65536.0);
    local_units = longint'(units % 128'(SEC_UNITS));
    err = local_units - ref_units + (64'(filter) + 2) * longint'(pps_period >> 32) - longint'(comp);
    while (err >= longint'(SEC_UNITS / 2)) err -= longint'(SEC_UNITS);
    while (err < -longint'(SEC_UNITS / 2)) err += longint'(SEC_UNITS);
    return 1'b1;
  endfunction

  function int servo_state();
    int     st;
    int     lc;
    longint integ;
    longint adj;
    longint smp;
    bit     busy;
    ktm_servo(td.cands[0].h, st, lc, integ, adj, smp, busy);
    return st;
  endfunction

  // Runs the reference for a number of seconds; returns the sample that
  // first locked (0 when none) and the worst true phase error after it
  task run_loop(input int seconds, output int lock_sample, output longint worst);
    longint n;
    longint err;
    lock_sample = 0;
    worst       = 0;
    n = pps.next_second(pps.true_of(t_ck.now_fs()) + 5.0e7);
    for (int i = 1; i <= seconds; i++) begin
      longint unsigned rise;
      rise = pps.fs_of(pps.second_true(n));
      pps.second(n);
      n++;
      while (t_ck.now_fs() < rise) @(posedge t_ck.clk);
      wait_cycles(4);
      if (lock_sample != 0) begin
        if (phase_error_at(rise, err)) begin
          if ((err < 0 ? -err : err) > (worst < 0 ? -worst : worst)) worst = err;
        end else begin
          tb_error("the cycle of a reference edge is no longer in the history");
        end
      end
      wait_cycles(filter + 30);
      if (lock_sample == 0 && servo_state() == 3) lock_sample = i;
      while (t_ck.now_fs() + 64'd100 * t_ck.period_fs < pps.fs_of(pps.second_true(n)))
        @(posedge t_ck.clk);
    end
  endtask

  // ==========================================================================
  // servo_loop
  // ==========================================================================
  task servo_loop();
    int     lock_sample;
    longint worst;
    real    ppm;
    set_clocks(64'(urange(2_000_000, 4_000_000)), 64'(urange(2_000_000, 10_000_000)));
    start();
    ppm = real'(urange(-100_000, 100_000)) / 1000.0;
    loop_setup(ppm);
    run_loop(100, lock_sample, worst);
    $display("%s: reference %0.3f ppm, phase %0.0f ns: locked at sample %0d, worst true phase error after lock %0d/65536 ns (%0.3f periods)",
             test_name, ppm, pps.phase_ns, lock_sample, worst,
             real'(worst) / real'(pps_period >> 32));
    tb_check(lock_sample != 0 && lock_sample <= 64,
             $sformatf("locked at sample %0d, the target is 64", lock_sample));
    tb_check((worst < 0 ? -worst : worst) <= 2 * longint'(pps_period >> 32),
             $sformatf("true phase error %0d/65536 ns after lock, the target is two periods", worst));
    finish();
  endtask

  // ==========================================================================
  // holdover
  // ==========================================================================
  task holdover();
    int              lock_sample;
    longint          worst;
    longint          start_err;
    longint          end_err;
    longint unsigned entry_fs;
    longint unsigned end_fs;
    bit [31:0]       lo;
    bit [31:0]       hi;
    longint          adj;
    real             y;
    real             bound;
    real             p_true;
    set_clocks(64'(urange(2_000_000, 4_000_000)), 64'(urange(2_000_000, 10_000_000)));
    start();
    loop_setup(real'(urange(-100_000, 100_000)) / 1000.0);
    run_loop(70, lock_sample, worst);
    tb_check(lock_sample != 0, "the loop never locked before holdover");

    // no more pulses: holdover starts with the first missing pulse
    while (servo_state() != 4) @(posedge t_ck.clk);
    entry_fs = t_ck.edge_fs;
    wait_cycles(2);
    void'(phase_error_at(entry_fs, start_err));
    wait_cycles(40);
    apb.read(KT_TOD_REG_ADJ_LO, lo);
    apb.read(KT_TOD_REG_ADJ_HI, hi);
    adj    = longint'({hi, lo});
    p_true = pps.p_true_ns;
    y      = (ns_of_period(pps_period) + real'(adj) / 281474976710656.0) / p_true - 1.0;
    wait_cycles(20000);
    end_fs = t_ck.edge_fs;
    wait_cycles(2);
    void'(phase_error_at(end_fs, end_err));
    bound = (y < 0.0 ? -y : y) * (pps.true_of(end_fs) - pps.true_of(entry_fs)) * 65536.0 +
            real'(pps_period >> 32);
    $display("%s: holdover of %0.3f s: drift %0d/65536 ns, residual frequency error %0.4f ppb, bound %0.0f/65536 ns",
             test_name, (pps.true_of(end_fs) - pps.true_of(entry_fs)) * 1.0e-9,
             end_err - start_err, y * 1.0e9, bound);
    tb_check(servo_state() == 4, "the servo left holdover without a pulse");
    tb_check(real'((end_err - start_err) < 0 ? start_err - end_err : end_err - start_err) <= bound,
             "holdover drift beyond the residual frequency error times its duration plus one period");
    finish();
  endtask

  // ==========================================================================
  // Background register traffic, held during a register reset
  // ==========================================================================
  bit traffic_busy;

  task traffic();
    while (traffic_on) begin
      if (hold_traffic || !apb.prst_up) begin
        @(posedge p_ck.clk);
        continue;
      end
      traffic_busy = 1'b1;
      case (urange(0, 3))
        0: apb.write(KT_TOD_REG_PPS_OUT_LEAD, urange(0, 999_999));
        1: apb.write(KT_TOD_REG_KP, $urandom & 32'h003F_FFFF);
        2: apb.read_check(KT_TOD_REG_PPS_OUT_WIDTH);
        default: begin
          bit ok;
          apb.set_args($urandom, {16'd0, 16'(urange(0, 100))}, 0, 0);
          apb.command(KT_TOD_CMD_STEP, ok);
        end
      endcase
      traffic_busy = 1'b0;
      wait_pclk(urange(0, 20));
    end
  endtask

  task hold_apb();
    hold_traffic = 1'b1;
    while (traffic_busy) @(posedge p_ck.clk);
    apb.port.get();
    apb.port.put();
  endtask

  // ==========================================================================
  // commands
  // ==========================================================================
  task check_log();
    bit ok;
    ok = 1'b1;
    foreach (td.cands[0].log[i])
      if (i > 0 && td.cands[0].log[i] != td.cands[0].log[i - 1] + 8'd1) ok = 1'b0;
    tb_check(ok, "the time domain executed commands out of order or twice");
  endtask

  task commands();
    bit        ok;
    bit [31:0] v;
    longint unsigned c;
    c = 64'(urange(5_000_000, 8_000_000));
    set_clocks(c, c / 64'(urange(3, 4)));
    start();
    apb.set_apply(1'b1);
    wait_landing();

    // random commands, each after the last returned
    for (int k = 0; k < 30; k++) begin
      apb.wait_idle();
      case (urange(0, 4))
        0: apb.step(random_offset(), ok);
        1: apb.load(urand64() & 64'hFFFF_FFFF_FFFF, urange(0, 999_999_999), urange(0, 65535), ok);
        2: apb.slew(random_delta(P_NOMINAL), urange(0, 500), ok);
        3: apb.cancel(ok);
        default: apb.sample(random_sample(), ok);
      endcase
      wait_cycles(urange(0, 50));
    end

    // a command write while busy
    apb.wait_idle();
    apb.step(1000, ok, 0);
    apb.step(2000, ok, 1);
    apb.read(KT_TOD_REG_INT_STATUS, v);
    tb_check(v[KT_TOD_INT_CMD_ERROR], "no CMD_ERROR event after a refused command write");
    apb.write(KT_TOD_REG_INT_STATUS, 32'h0000_03FF);

    // a configuration and a command written together
    apb.wait_idle();
    apb.write(KT_TOD_REG_PERIOD_NS, 3);
    apb.step(-5000, ok);

    // a time-domain reset with a command in flight, a command write during
    // it and one just after it
    for (int r = 0; r < 4; r++) begin
      apb.wait_idle();
      apb.load(urand64() & 64'hFFFF_FFFF_FFFF, urange(0, 999_999_999), urange(0, 65535), ok, 0);
      if (r >= 2) wait_cycles(urange(0, 12));
      t_ck.reset_assert();
      wait_pclk(4);
      apb.step(1000, ok, 1);
      wait_cycles(urange(2, 10));
      t_ck.reset_release();
      apb.step(1000, ok);
      apb.wait_idle();
      check_commands();
      apb.read(KT_TOD_REG_INT_STATUS, v);
      if (apb.last_dropped_sure)
        tb_check(v[KT_TOD_INT_DROPPED], "no DROPPED event after a dropped command");
      apb.write(KT_TOD_REG_INT_STATUS, 32'h0000_03FF);
      apb.set_apply(1'b1);
      wait_landing();
    end
    tb_check(apb.drops_total_min >= 2, "too few commands dropped for sure by a reset");

    // a register reset alone with a non-nominal period and the servo in
    // holdover: nothing changes until software sets APPLY again
    loop_setup(real'(urange(-50_000, 50_000)) / 1000.0);
    begin
      int     lock_sample;
      longint worst;
      run_loop(6, lock_sample, worst);
    end
    while (servo_state() != 4) @(posedge t_ck.clk);
    wait_landing();
    check_status(KT_TOD_REG_STATUS, "STATUS in holdover", 32'h0000_0700);
    hold_apb();
    apb.prst_assert();
    wait_pclk(urange(1, 10));
    apb.prst_release(1'b1);
    hold_traffic = 1'b0;
    wait_cycles(2000);
    tb_check(servo_state() == 4, "the servo left holdover after a register reset");
    check_status(KT_TOD_REG_STATUS, "STATUS after the register reset", 32'h0000_0700);
    for (int i = 0; i < NUM_CFG_WORDS; i++) begin
      apb.read(KT_TOD_REG_IN_USE_BASE + cfg_addr(i), v);
      if (i == 0) v[KT_TOD_CTRL_APPLY] = 1'b0;
      apb.write(cfg_addr(i), v);
    end
    apb.set_apply(1'b1);
    wait_landing();
    wait_cycles(1000);
    tb_check(servo_state() == 4, "the servo left holdover when APPLY was set again");
    check_in_use();

    // counter clears
    apb.clear_counters(2'b11);
    wait_landing();
    check_counters();
    check_log();
    finish();
  endtask

  // ==========================================================================
  // clocks_resets
  // ==========================================================================
  task clocks_resets();
    bit [31:0] v;
    random_clocks();
    start();
    apply_period(random_period());
    apb.write(KT_TOD_REG_STALL_TIMEOUT, 40);
    apb.set_ctrl(1'b1, 0, 0, 1'b1);
    wait_landing();

    // a stopped clk_i raises STALLED, its event and the interrupt
    apb.write(KT_TOD_REG_INT_STATUS, 32'h0000_03FF);
    apb.write(KT_TOD_REG_INT_ENABLE, 32'h0000_0200);
    wait_pclk(4);
    tb_check(apb.bus.irq === 1'b0, "irq_o high with no enabled event");
    t_ck.stop = 1'b1;
    wait (t_ck.stopped);
    wait_pclk(60);
    apb.read(KT_TOD_REG_STATUS, v);
    tb_check(v[KT_TOD_ST_STALLED], "STALLED low with clk_i stopped");
    apb.read(KT_TOD_REG_INT_STATUS, v);
    tb_check(v[KT_TOD_INT_STALLED], "no STALL event with clk_i stopped");
    tb_check(apb.bus.irq === 1'b1, "irq_o low with the STALL event set and enabled");
    apb.read_check(KT_TOD_REG_PPS_OUT_WIDTH);
    t_ck.stop = 1'b0;
    wait_cycles(20);
    wait_pclk(20);
    apb.read(KT_TOD_REG_STATUS, v);
    tb_check(!v[KT_TOD_ST_STALLED], "STALLED high with clk_i running");
    apb.write(KT_TOD_REG_INT_STATUS, 32'h0000_03FF);
    wait_pclk(2);
    tb_check(apb.bus.irq === 1'b0, "irq_o high after the STALL event was cleared");
    apb.write(KT_TOD_REG_INT_ENABLE, 0);

    // random ratios and resets with the mirrors busy
    traffic_on = 1'b1;
    fork
      traffic();
    join_none
    for (int r = 0; r < 12; r++) begin
      wait_cycles(urange(50, 400));
      if (r % 4 == 3) begin
        p_ck.period_fs = (t_ck.period_fs * 64'(urange(300, 3000)) / 1000) & ~64'd1;
        td.pclk_period_fs = p_ck.period_fs;
      end
      if (urange(0, 1) != 0) begin
        // time-domain reset, a 1PPS edge in the first cycle after it
        t_ck.reset_assert();
        wait_cycles(2);
        apb.read(KT_TOD_REG_STATUS, v);
        tb_check(v[KT_TOD_ST_IN_RESET] && v[KT_TOD_ST_BUSY],
                 $sformatf("STATUS %h during the time-domain reset, expected IN_RESET and BUSY", v));
        wait_cycles(urange(0, 20));
        @(posedge t_ck.clk);
        t_ck.rst_n <= 1'b1;
        pps.pulse_cycles(t_ck.edge_fs + t_ck.period_fs + t_ck.period_fs / 2, urange(2, 30));
      end else begin
        // register reset, an access in the first cycle after it
        hold_apb();
        apb.prst_assert();
        wait_pclk(urange(1, 20));
        apb.prst_release(1'b1);
        hold_traffic = 1'b0;
      end
    end
    traffic_on = 1'b0;
    hold_apb();
    hold_traffic = 1'b0;
    apb.set_apply(1'b1);
    wait_landing();
    $display("%s: %0d accesses, %0d time-domain reset cycles", test_name, apb.accesses, td.reset_cycles);
    finish();
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  virtual task run(input string name);
    case (name)
      "servo_loop": begin
        watchdog(100000.0);
        servo_loop();
      end
      "holdover": begin
        watchdog(100000.0);
        holdover();
      end
      "commands": begin
        watchdog(50000.0);
        commands();
      end
      "clocks_resets": begin
        watchdog(50000.0);
        clocks_resets();
      end
      default: super.run(name);
    endcase
  endtask
endclass
