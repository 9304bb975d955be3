// ============================================================================
// tb_tod_tests.svh : common steps of the top-level tests
// ============================================================================
class tb_tod_tests;
  virtual tb_tod_clk_if  t_ck;
  virtual tb_tod_clk_if  p_ck;
  virtual tb_tod_time_if tif;
  tb_tod_time_env        td;
  tb_tod_apb_env         apb;
  tb_tod_pps_ref         pps;
  int unsigned           seed;

  localparam bit [67:0] P_NOMINAL = 68'd720_575_940_379_279;

  function new(input virtual tb_tod_clk_if tc, input virtual tb_tod_clk_if pc,
               input virtual tb_tod_time_if t, input virtual tb_tod_apb_if bus,
               input int unsigned s);
    t_ck = tc;
    p_ck = pc;
    tif  = t;
    seed = s;
    td   = new(tc, t);
    apb  = new(pc, bus, td);
    pps  = new(tc, t, td);
  endfunction

  // ==========================================================================
  // Clocks, resets and the end of a test
  // ==========================================================================
  static function bit [67:0] period_of_ns(input real ns);
    longint whole;
    whole = longint'($floor(ns));
    return (68'(whole) << 48) + 68'(longint'((ns - real'(whole)) * 281474976710656.0));
  endfunction

  static function real ns_of_period(input bit [67:0] p);
    return real'(p >> 48) + real'(p[47:0]) / 281474976710656.0;
  endfunction

  function void set_clocks(input longint unsigned clk_fs, input longint unsigned pclk_fs);
    t_ck.period_fs = clk_fs & ~64'd1;
    p_ck.period_fs = pclk_fs & ~64'd1;
    t_ck.start_fs  = 64'(urange(1_000_000, 3_000_000));
    p_ck.start_fs  = 64'(urange(1_000_000, 3_000_000));
    td.pclk_period_fs = p_ck.period_fs;
    t_ck.go = 1'b1;
    p_ck.go = 1'b1;
  endfunction

  // Random clocks: clk_i from 2 to 8 ns, pclk_i at a random ratio to it
  function void random_clocks();
    longint unsigned c;
    c = 64'(urange(2_000_000, 8_000_000));
    case (urange(0, 3))
      0:       set_clocks(c, c * 64'(urange(2, 6)) + 64'(urange(0, 999)) * 2);
      1:       set_clocks(c, c / 64'(urange(2, 4)) + 64'(urange(0, 999)) * 2);
      2:       set_clocks(c, c + 64'(urange(1, 500)) * 2);
      default: set_clocks(c, 64'(urange(2_000_000, 20_000_000)));
    endcase
  endfunction

  task wait_cycles(input int n);
    repeat (n) @(posedge t_ck.clk);
  endtask

  task wait_pclk(input int n);
    repeat (n) @(posedge p_ck.clk);
  endtask

  // Hypotheses that differ only in the hidden fraction bits can last for
  // thousands of cycles. A load clears those bits in all of them, so a test
  // that may move the time of day ends them with one.
  bit          load_resolves = 1'b1;
  int unsigned resolved_by_load;

  task resolve(input int limit = 300);
    int n;
    n = 0;
    while (td.cands.size() > 1 && n < limit) begin
      @(posedge t_ck.clk);
      n++;
    end
    // 1PPS hypotheses differ in the capture or the counters, which the
    // registers show once the input has been quiet
    if (td.cands.size() > 1) begin
      tb_tod_t got;
      check_capture(got);
      for (int i = 0; i < NUM_CNT && td.cands.size() > 1; i++) prune_counter(i);
      if (td.cands.size() > 1) prune_pair(KT_TOD_REG_SAMPLE_LO);
      if (td.cands.size() > 1) prune_pair(KT_TOD_REG_INTEG_LO);
      if (td.cands.size() > 1) prune_pair(KT_TOD_REG_ADJ_LO);
      if (td.cands.size() > 1) prune_state();
    end
    if (td.cands.size() > 1 && load_resolves) begin
      bit ok;
      resolved_by_load++;
      apb.wait_idle();
      apb.load(urand64() & 64'hFFFF_FFFF_FFFF, urange(0, 999_999_999), urange(0, 65535), ok);
      n = 0;
      while (td.cands.size() > 1 && n < limit) begin
        @(posedge t_ck.clk);
        n++;
      end
    end
  endtask

  // Until every hypothesis has taken every copy, and a status copy has had
  // time to come back
  task wait_landing(input int limit = 4000);
    int n;
    n = 0;
    while (!td.settled() && n < limit) begin
      @(posedge t_ck.clk);
      n++;
      if (n == limit / 2) resolve();
    end
    tb_check(td.settled(), $sformatf("configuration still in flight after %0d cycles (%0d hypotheses)",
                                     n, td.cands.size()));
    if (!td.settled() && verbose) td.dump();
    wait_cycles(bound_clk + 4);
    wait_pclk(bound_pclk + 16);
  endtask

  task watch_resets();
    forever begin
      @(negedge t_ck.rst_n);
      apb.time_reset_falls();
    end
  endtask

  task start();
    fork
      td.run();
      pps.run();
      watch_resets();
    join_none
    fork
      begin
        repeat (urange(3, 8)) @(posedge p_ck.clk);
        apb.prst_release();
      end
      begin
        repeat (urange(3, 8)) @(posedge t_ck.clk);
        t_ck.reset_release();
      end
    join
    wait_landing();
  endtask

  task watchdog(input real limit_us);
    fork
      begin
        /* verilator lint_off ZERODLY */
        #(limit_us * 1000.0);
        /* verilator lint_on ZERODLY */
        $display("%s: watchdog expired after %0.1f us", test_name, limit_us);
        $display("%s: %0d passed, %0d failed", test_name, n_pass, n_fail + 1);
        $fatal(1, "%s: watchdog", test_name);
      end
    join_none
  endtask

  task finish();
    wait_landing();
    check_registers();
    td.report();
    report_commands();
    if (n_pass == 0) tb_error("no check was made");
    $display("%s: %0d passed, %0d failed", test_name, n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  function void report_commands();
    $display("%s: %0d loads issued to end hypotheses that differed only in hidden fraction bits",
             test_name, resolved_by_load);
    $display("%s: commands: %0d written, %0d accepted, %0d refused (%0d predicted refused, %0d predicted accepted), drops %0d to %0d",
             test_name, apb.cmd_writes, apb.cmd_accepted, apb.cmd_refused_total,
             apb.cmd_refused_sure, apb.cmd_accepted_sure, apb.drops_total_min, apb.drops_total_max);
  endfunction

  // ==========================================================================
  // Registers against the hypotheses
  // ==========================================================================
  // Deadline for a status value to show: a few round trips of the mirrors
  function longint unsigned status_deadline();
    return p_ck.now_fs() + 64'd64 * p_ck.period_fs + 64'd64 * t_ck.period_fs;
  endfunction

  // Value a register of the status copy must show for one hypothesis
  function bit [31:0] status_value(input tb_tod_cand c, input bit [11:0] addr, input bit hi_half);
    longint unsigned sec;
    int              ns;
    int              frac;
    int              st;
    int              lc;
    longint          integ;
    longint          adj;
    longint          smp;
    bit              busy;
    ktm_servo(c.h, st, lc, integ, adj, smp, busy);
    case (addr)
      KT_TOD_REG_PPS_ACCEPTED, KT_TOD_REG_PPS_REJECTED, KT_TOD_REG_PPS_GLITCHED,
      KT_TOD_REG_PPS_MISSING, KT_TOD_REG_SERVO_STEPS, KT_TOD_REG_FREQ_CLAMPS:
        return ktm_counter(c.h, (int'(addr) - int'(KT_TOD_REG_PPS_ACCEPTED)) / 4);
      KT_TOD_REG_SAMPLE_LO: return hi_half ? smp[63:32] : smp[31:0];
      KT_TOD_REG_ADJ_LO:    return hi_half ? adj[63:32] : adj[31:0];
      KT_TOD_REG_INTEG_LO:  return hi_half ? integ[63:32] : integ[31:0];
      KT_TOD_REG_STATUS: begin
        bit [31:0] v;
        v = '0;
        v[KT_TOD_ST_MIRROR]           = 1'b1;
        v[KT_TOD_ST_CONFIGURED]       = c.copy_valid;
        v[KT_TOD_ST_TIME_SET]         = ktm_time_set(c.h);
        v[KT_TOD_ST_STATE_LSB+:3]     = 3'(st);
        return v;
      end
      default: begin
        if (addr >= KT_TOD_REG_IN_USE_BASE) return ktm_in_use_reg(c.h, int'(addr));
        return '0;
      end
    endcase
  endfunction

  // Polls a register until a hypothesis explains it, for a few round trips.
  // mask selects the bits compared.
  task check_status(input bit [11:0] addr, input string name, input bit [31:0] mask = '1);
    bit [31:0]       rdata;
    bit              ok;
    longint unsigned deadline;
    bit [31:0]       expected;
    deadline = status_deadline();
    forever begin
      apb.read(addr, rdata);
      ok = 1'b0;
      foreach (td.cands[i]) begin
        expected = status_value(td.cands[i], addr, 1'b0);
        if (((rdata ^ expected) & mask) == 0) ok = 1'b1;
      end
      if (ok || p_ck.now_fs() > deadline) break;
    end
    expected = status_value(td.cands[0], addr, 1'b0);
    tb_check(ok, $sformatf("%s (%h) reads %h, expected %h", name, addr, rdata & mask,
                           expected & mask));
  endtask

  // Drops the hypotheses whose servo state STATUS does not show
  task prune_state();
    bit [31:0]  rdata;
    tb_tod_cand kept[$];
    apb.read(KT_TOD_REG_STATUS, rdata);
    foreach (td.cands[i])
      if (status_value(td.cands[i], KT_TOD_REG_STATUS, 1'b0)[KT_TOD_ST_STATE_LSB+:3] ==
          rdata[KT_TOD_ST_STATE_LSB+:3])
        kept.push_back(td.cands[i]);
    if (kept.size() == 0 || kept.size() == td.cands.size()) return;
    foreach (td.cands[i]) begin
      bit k;
      k = 1'b0;
      foreach (kept[j]) if (kept[j] == td.cands[i]) k = 1'b1;
      if (!k) td.cands[i].free();
    end
    td.cands = kept;
  endtask

  // A pair of words read low first, the high word from the holding register
  task check_pair(input bit [11:0] addr, input string name);
    bit [31:0]       lo;
    bit [31:0]       hi;
    bit              ok;
    longint unsigned deadline;
    deadline = status_deadline();
    forever begin
      apb.read(addr, lo);
      apb.read(addr + 12'h4, hi);
      ok = 1'b0;
      foreach (td.cands[i])
        if (lo == status_value(td.cands[i], addr, 1'b0) &&
            hi == status_value(td.cands[i], addr, 1'b1)) ok = 1'b1;
      if (ok || p_ck.now_fs() > deadline) break;
    end
    tb_check(ok, $sformatf("%s reads %h, expected %h", name, {hi, lo},
                           {status_value(td.cands[0], addr, 1'b1),
                            status_value(td.cands[0], addr, 1'b0)}));
  endtask

  // CAPTURE read as a group; hypotheses with another capture are dropped
  task check_capture(output tb_tod_t got);
    bit [31:0]       w[4];
    bit              ok;
    longint unsigned deadline;
    tb_tod_cand      kept[$];
    deadline = status_deadline();
    forever begin
      for (int i = 0; i < 4; i++) apb.read(KT_TOD_REG_CAPTURE_FRAC + 12'(4 * i), w[i]);
      got.frac = w[0][15:0];
      got.ns   = w[1][29:0];
      got.sec  = {w[3][15:0], w[2]};
      kept.delete();
      foreach (td.cands[i]) begin
        longint unsigned sec;
        int              ns;
        int              frac;
        ktm_capture(td.cands[i].h, sec, ns, frac);
        if (got.sec == sec[47:0] && got.ns == ns[29:0] && got.frac == frac[15:0])
          kept.push_back(td.cands[i]);
      end
      ok = kept.size() != 0;
      if (ok || p_ck.now_fs() > deadline) break;
    end
    tb_check(ok, $sformatf("CAPTURE reads %s, which no hypothesis holds", tod_str(got)));
    if (ok && kept.size() < td.cands.size()) begin
      foreach (td.cands[i]) begin
        bit k;
        k = 1'b0;
        foreach (kept[j]) if (kept[j] == td.cands[i]) k = 1'b1;
        if (!k) td.cands[i].free();
      end
      td.cands = kept;
    end
  endtask

  // Drops the hypotheses whose counter the register does not show
  task prune_counter(input int index);
    bit [31:0]  rdata;
    tb_tod_cand kept[$];
    apb.read(KT_TOD_REG_PPS_ACCEPTED + 12'(4 * index), rdata);
    foreach (td.cands[i])
      if (ktm_counter(td.cands[i].h, index) == int'(rdata)) kept.push_back(td.cands[i]);
    if (kept.size() == 0 || kept.size() == td.cands.size()) return;
    foreach (td.cands[i]) begin
      bit k;
      k = 1'b0;
      foreach (kept[j]) if (kept[j] == td.cands[i]) k = 1'b1;
      if (!k) td.cands[i].free();
    end
    td.cands = kept;
  endtask

  // Drops the hypotheses whose servo value the register pair does not show
  task prune_pair(input bit [11:0] addr);
    bit [31:0]  lo;
    bit [31:0]  hi;
    tb_tod_cand kept[$];
    apb.read(addr, lo);
    apb.read(addr + 12'h4, hi);
    foreach (td.cands[i])
      if (status_value(td.cands[i], addr, 1'b0) == lo && status_value(td.cands[i], addr, 1'b1) == hi)
        kept.push_back(td.cands[i]);
    if (kept.size() == 0 || kept.size() == td.cands.size()) return;
    foreach (td.cands[i]) begin
      bit k;
      k = 1'b0;
      foreach (kept[j]) if (kept[j] == td.cands[i]) k = 1'b1;
      if (!k) td.cands[i].free();
    end
    td.cands = kept;
  endtask

  // TOD group: tod_o and time_o of one recent cycle
  task check_tod_pair();
    bit [31:0]       w[6];
    tb_tod_t         tod;
    bit [63:0]       tv;
    longint unsigned at;
    longint unsigned first_fs;
    int              depth;
    first_fs = p_ck.now_fs();
    for (int i = 0; i < 6; i++) apb.read(KT_TOD_REG_TOD_FRAC + 12'(4 * i), w[i]);
    tod.frac = w[0][15:0];
    tod.ns   = w[1][29:0];
    tod.sec  = {w[3][15:0], w[2]};
    tv       = {w[5], w[4]};
    depth    = int'((p_ck.now_fs() - first_fs) / t_ck.period_fs) + bound_clk + 8 +
               int'(64'(bound_pclk + 4) * p_ck.period_fs / t_ck.period_fs);
    tb_check(td.pair_seen(tod, tv, depth, at),
             $sformatf("TOD pair %s / %h is not the tod_o and time_o of one of the last %0d cycles",
                       tod_str(tod), tv, depth));
  endtask

  task check_counters();
    for (int i = 0; i < NUM_CNT; i++) begin
      string name;
      name = counter_name(i);
      check_status(KT_TOD_REG_PPS_ACCEPTED + 12'(4 * i), name, 32'hFFFF_FFFF);
    end
  endtask

  task check_servo_regs();
    check_status(KT_TOD_REG_STATUS, "STATUS", 32'h0000_071A);
    check_pair(KT_TOD_REG_SAMPLE_LO, "SAMPLE");
    check_pair(KT_TOD_REG_ADJ_LO, "ADJ");
    check_pair(KT_TOD_REG_INTEG_LO, "INTEG");
    check_status(KT_TOD_REG_SERVO_STEPS, "SERVO_STEPS");
    check_status(KT_TOD_REG_FREQ_CLAMPS, "FREQ_CLAMPS");
  endtask

  task check_in_use();
    for (int i = 0; i < NUM_CFG_WORDS; i++)
      check_status(KT_TOD_REG_IN_USE_BASE + cfg_addr(i), $sformatf("in-use register %h", cfg_addr(i)));
  endtask

  task check_commands();
    bit [31:0] v;
    apb.read(KT_TOD_REG_CMD_STATUS, v);
    tb_check(v[7:0] == apb.seq, $sformatf("CMD_STATUS SEQ %0d, expected %0d", v[7:0], apb.seq));
    if (apb.idle_sure()) begin
      tb_check(v[15:8] == apb.seq && !v[16],
               $sformatf("CMD_STATUS EXECUTED %0d BUSY %b after the last command returned, expected %0d and 0",
                         v[15:8], v[16], apb.seq));
      if (apb.last_dropped_sure || apb.last_kept_sure)
        tb_check(v[17] == apb.last_dropped_sure,
                 $sformatf("CMD_STATUS DROPPED %b, expected %b", v[17], apb.last_dropped_sure));
    end
    apb.read(KT_TOD_REG_CMD_ERRORS, v);
    tb_check(v == apb.cmd_refused, $sformatf("CMD_ERRORS %0d, expected %0d", v, apb.cmd_refused));
    apb.read(KT_TOD_REG_CMD_DROPPED, v);
    tb_check(v >= apb.drop_min && v <= apb.drop_max,
             $sformatf("CMD_DROPPED %0d, expected %0d to %0d", v, apb.drop_min, apb.drop_max));
  endtask

  task check_registers();
    check_counters();
    check_servo_regs();
    check_in_use();
    check_tod_pair();
    check_commands();
    for (bit [11:0] a = KT_TOD_REG_CTRL; a <= KT_TOD_REG_STALL_TIMEOUT; a += 4) apb.read_check(a);
    for (bit [11:0] a = KT_TOD_REG_LOCK_TH_HI; a <= KT_TOD_REG_PPS_COMP_HI; a += 4) apb.read_check(a);
    apb.read_check(KT_TOD_REG_ID);
    apb.read_check(KT_TOD_REG_INT_ENABLE);
  endtask

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // Writes a register with APPLY clear, then sets APPLY, so the change lands
  // in one copy
  task apply_write(input bit [11:0] addr, input bit [31:0] value);
    apb.set_apply(1'b0);
    apb.write(addr, value);
    apb.set_apply(1'b1);
  endtask

  task apply_period(input bit [67:0] p);
    apb.set_apply(1'b0);
    apb.set_period(p);
    apb.set_apply(1'b1);
  endtask

  function bit [67:0] random_period();
    case (urange(0, 5))
      0:       return P_NOMINAL;
      1:       return 68'(urange(1, 12)) << 48 | 68'(urand64() & 64'hFFFF_FFFF_FFFF);
      2:       return 68'(urange(12, 5000)) << 48 | 68'(urand64() & 64'hFFFF_FFFF_FFFF);
      3:       return 68'(urange(5000, 1_000_000)) << 48 | 68'(urand64() & 64'hFFFF_FFFF_FFFF);
      4:       return 68'd1_000_000 << 48;
      default: return 68'(urange(1, 1_048_575)) << 48 | 68'(urand64() & 64'hFFFF_FFFF_FFFF);
    endcase
  endfunction

  // ==========================================================================
  // A command aimed at a cycle
  // ==========================================================================
  // The landing latency of a command, in clk_i cycles, as last measured
  int latency = 10;

  // Writes CMD so that the command executes near the clk_i edge at exec_fs,
  // offset by skew cycles, with the operands already written. The measured
  // latency aims the next command.
  task aimed_command(input bit [2:0] code, input longint unsigned exec_fs, input int skew);
    longint unsigned write_fs;
    longint unsigned write_cycle;
    longint unsigned back;
    bit              ok;
    back = 64'(latency + skew) * t_ck.period_fs + 64'd2 * p_ck.period_fs;
    write_fs = (exec_fs > back) ? exec_fs - back : 0;
    while (p_ck.now_fs() + p_ck.period_fs < write_fs) @(posedge p_ck.clk);
    apb.command(code, ok);
    write_cycle = td.cycle;
    if (!ok) return;
    wait_cycles(bound_clk + 2 + int'(64'(bound_pclk) * p_ck.period_fs / t_ck.period_fs));
    begin
      longint executed_at;
      executed_at = (code == KT_TOD_CMD_LOAD) ? td.cands[0].cmd_load_cycle : td.cands[0].cmd_step_cycle;
      if (executed_at > longint'(write_cycle)) latency = int'(executed_at - longint'(write_cycle));
    end
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  virtual task run(input string name);
    $display("%s: unknown test", name);
    $display("%s: 0 passed, 1 failed", name);
    $fatal(1, "unknown test %s", name);
  endtask
endclass
