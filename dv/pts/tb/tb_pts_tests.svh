// ============================================================================
// tb_pts_tests.svh : top-level tests
// ============================================================================
class tb_pts_tests;
  virtual tb_pts_clk_if tx_ck;
  virtual tb_pts_clk_if rx_ck;
  virtual tb_pts_clk_if p_ck;
  tb_pts_chan_env       ch[2];
  tb_pts_apb_env        apb;
  int unsigned          seed;

  function new(input virtual tb_pts_clk_if txc, input virtual tb_pts_clk_if rxc,
               input virtual tb_pts_clk_if pc, input virtual tb_pts_tap_if txt,
               input virtual tb_pts_tap_if rxt, input virtual tb_pts_apb_if bus,
               input int unsigned s);
    tx_ck = txc;
    rx_ck = rxc;
    p_ck  = pc;
    seed  = s;
    ch[0] = new("transmit", 1'b0, txc, txt, int'(s * 2 + 1));
    ch[1] = new("receive", 1'b1, rxc, rxt, int'(s * 2 + 2));
    apb   = new(pc, bus, ch[0], ch[1]);
  endfunction

  // ==========================================================================
  // Clocks, resets and the end of a test
  // ==========================================================================
  static function longint unsigned period_of_ppm(input real ppm);
    longint unsigned p;
    p = longint'(2560000.0 * (1.0 + ppm * 1.0e-6));
    return p & ~64'd1;
  endfunction

  function longint unsigned random_offset();
    case (urange(0, 3))
      0:       return 64'd0;
      1:       return urand64();
      2:       return 64'd0 - 64'(urange(1, 2_000_000_000));
      default: return 64'h0000_1000_0000_0000 + 64'(urange(0, 1 << 30));
    endcase
  endfunction

  // Clocks must be set before time zero has passed: the generators read
  // their start time and period at their first edge
  function void set_clocks(input longint unsigned pclk_fs, input real rx_ppm);
    tx_ck.period_fs   = 64'd2_560_000;
    rx_ck.period_fs   = period_of_ppm(rx_ppm);
    p_ck.period_fs    = pclk_fs & ~64'd1;
    tx_ck.start_fs    = 64'(urange(1_000_000, 3_000_000));
    rx_ck.start_fs    = 64'(urange(1_000_000, 3_000_000));
    p_ck.start_fs     = 64'(urange(1_000_000, 3_000_000));
    tx_ck.time_offset = random_offset();
    rx_ck.time_offset = random_offset();
    ch[0].ppm         = 0.0;
    ch[1].ppm         = ch[1].exact_ppm();
    tx_ck.go          = 1'b1;
    rx_ck.go          = 1'b1;
    p_ck.go           = 1'b1;
  endfunction

  task wait_edges(input int c, input int n);
    repeat (n) @(posedge ch[c].ck.clk);
  endtask

  task wait_pclk(input int n);
    repeat (n) @(posedge p_ck.clk);
  endtask

  // Long enough for any configuration copy to land
  task wait_landing(input int c);
    longint unsigned until_fs;
    until_fs = p_ck.now_fs() + 64'd20 * p_ck.period_fs + 64'd20 * ch[c].ck.period_fs;
    wait_edges(c, 20);
    while (p_ck.now_fs() < until_fs) @(posedge ch[c].ck.clk);
  endtask

  task start();
    fork
      ch[0].run();
      ch[1].run();
    join_none
    // power-on resets, released by each domain's own flop
    fork
      begin
        repeat (urange(3, 8)) @(posedge p_ck.clk);
        apb.prst_release();
      end
      begin
        repeat (urange(3, 8)) @(posedge tx_ck.clk);
        tx_ck.reset_release();
      end
      begin
        repeat (urange(3, 8)) @(posedge rx_ck.clk);
        rx_ck.reset_release();
      end
    join
    wait_landing(0);
    wait_landing(1);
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

  // Lets traffic end and every stamp leave
  task drain();
    for (int c = 0; c < 2; c++) ch[c].traffic = 1'b0;
    for (int c = 0; c < 2; c++) begin
      int n;
      n = 0;
      while ((kpm_line_pending(ch[c].line) != 0 || !ch[c].idle()) && n < 20000) begin
        @(posedge ch[c].ck.clk);
        n++;
      end
      wait_edges(c, 2 * LATENCY);
    end
  endtask

  task finish();
    drain();
    for (int c = 0; c < 2; c++) begin
      ch[c].final_checks();
      apb.check_counters(c);
      apb.check_last_stamp(c);
    end
    for (int c = 0; c < 2; c++) ch[c].report();
    if (n_ref_fail != 0)
      $display("%s: %0d failures are disagreements between the testbench and the C model",
               test_name, n_ref_fail);
    if (n_pass == 0) tb_error("no check was made");
    $display("%s: %0d passed, %0d failed", test_name, n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function bit [31:0] random_delay();
    case (urange(0, 9))
      0, 1, 2, 3: return 32'(urange(0, 19_660_800));            // up to 300 ns
      4:          return -32'(urange(0, 19_660_800));
      5:          return (urange(0, 1) != 0) ? 32'h7FFF_FFFF : 32'h8000_0000;
      default:    return $urandom;
    endcase
  endfunction

  function int random_marker_period();
    case (urange(0, 2))
      0:       return 1024;
      1:       return urange(2, 6);
      default: return 0;
    endcase
  endfunction

  // Changes a channel's mode, delay, phase and rate while its tap carries no
  // slot and alignment is low, so the change lands in a quiet stretch
  task retune(input int c, input bit fec, input bit scramble, input bit [31:0] delay,
              input bit [6:0] phase, input real ppm, input int marker_period);
    tb_pts_chan_env env;
    int             n;
    env         = ch[c];
    env.traffic = 1'b0;
    n = 0;
    while (kpm_line_pending(env.line) != 0 && n < 5000) begin
      @(posedge env.ck.clk);
      n++;
    end
    wait_edges(c, 4);
    env.hold_gap       = 1'b1;
    env.hold_align_low = 1'b1;
    wait_edges(c, 2 * LATENCY);
    apb.set_mode(c, fec, !scramble);
    apb.set_delay(c, delay);
    env.line_mode(fec, scramble, marker_period);
    env.phase = phase;
    if (c == 1) begin
      env.ck.period_fs = period_of_ppm(ppm);
      env.ppm          = env.exact_ppm();
    end
    wait_landing(c);
    wait_edges(c, 200);
    env.hold_gap       = 1'b0;
    env.hold_align_low = 1'b0;
  endtask

  // ==========================================================================
  // accuracy_tx, accuracy_rx
  // ==========================================================================
  task accuracy(input int c);
    int      segs;
    bit      fec;
    bit      scramble;
    real     ppm;
    int      lanes_x0;
    int      lanes_x1;
    set_clocks(64'(urange(2_000_000, 20_000_000)), 0.0);
    start();
    segs = 8;
    for (int s = 0; s < segs; s++) begin
      fec      = (s % 4) != 2;
      scramble = (s % 2) == 0;
      case (s % 3)
        0:       ppm = 0.0;
        1:       ppm = 100.0;
        default: ppm = -100.0;
      endcase
      if (s >= 6) ppm = real'(urange(-100000, 100000)) / 1000.0;
      retune(c, fec, scramble, random_delay(), (s == 0) ? 7'd0 : (s == 1) ? 7'd127 : 7'(urange(0, 127)),
             ppm, random_marker_period());
      ch[c].traffic   = 1'b1;
      ch[c].short_pct = urange(40, 80);
      ch[c].raw_pct   = urange(0, 20);
      tb_note($sformatf("%s segment %0d: fec %0b scramble %0b delay %0d phase %0d ppm %0.3f",
                        ch[c].name, s, fec, scramble, signed'(apb.delay[c]), ch[c].phase, ch[c].ppm));
      wait_edges(c, fec ? 9000 : 3000);
    end
    // Every slot in both lanes with x = 0, and x = 1 in every group. The start
    // block comes just before its point block, so x = 1 needs m = 0.
    for (int l = 0; l < 2; l++) begin
      int x1;
      x1 = 0;
      for (int s = 0; s < 80; s += 4) if (ch[c].seen_x[s][l][1]) x1++;
      tb_check(ch[c].slots_covered(l[0], 1'b0) == 80,
               $sformatf("%s lane %0d: exact stamps with x = 0 in %0d of 80 slots", ch[c].name,
                         4 * l, ch[c].slots_covered(l[0], 1'b0)));
      tb_check(x1 == 20, $sformatf("%s lane %0d: exact stamps with x = 1 in %0d of 20 groups",
                                   ch[c].name, 4 * l, x1));
      tb_check(ch[c].seen_clear[l], $sformatf("%s lane %0d: no exact stamp without RS-FEC",
                                               ch[c].name, 4 * l));
      $display("%s: %s lane %0d: slots with x = 0: %0d, groups with x = 1: %0d", test_name, ch[c].name,
               4 * l, ch[c].slots_covered(l[0], 1'b0), x1);
    end
    finish();
  endtask

  // ==========================================================================
  // line_rate
  // ==========================================================================
  task line_rate();
    set_clocks(64'(urange(2_000_000, 8_000_000)), real'(urange(-100, 100)));
    start();
    for (int s = 0; s < 4; s++) begin
      bit fec;
      fec = (s < 2);
      for (int c = 0; c < 2; c++)
        retune(c, fec, s % 2 == 0, random_delay(), 7'(urange(0, 127)),
               real'(urange(-100, 100)), fec ? random_marker_period() : 0);
      wait_edges(0, 200);
      // back-to-back minimum frames, then runs of start blocks in consecutive slots
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < 300; k++) ch[c].frame(64, ch[c].random_start_type(), 0);
        for (int r = 0; r < 6; r++) begin
          repeat (urange(2, 120)) ch[c].raw(2'b10, ch[c].start_payload(8'(ch[c].random_start_type())));
          ch[c].raw(2'b01, urand64());
          for (int k = 0; k < 40; k++) ch[c].frame(64, ch[c].random_start_type(), urange(0, 1));
        end
      end
      for (int c = 0; c < 2; c++) begin
        int n;
        n = 0;
        while (kpm_line_pending(ch[c].line) != 0 && n < 100000) begin
          @(posedge ch[c].ck.clk);
          n++;
        end
      end
    end
    finish();
  endtask

  // ==========================================================================
  // config_change
  // ==========================================================================
  task config_change();
    set_clocks(64'(urange(2_000_000, 20_000_000)), real'(urange(-100, 100)));
    start();
    for (int c = 0; c < 2; c++) begin
      retune(c, 1'b1, 1'b1, random_delay(), 7'(urange(0, 127)), real'(urange(-100, 100)), 1024);
      ch[c].traffic   = 1'b1;
      ch[c].short_pct = 70;
    end
    wait_edges(0, 400);
    for (int k = 0; k < 120; k++) begin
      int c;
      c = urange(0, 1);
      wait_edges(c, urange(0, 300));
      case (urange(0, 9))
        0, 1, 2: apb.set_delay(c, random_delay());
        3: begin
          apb.set_delay(c, random_delay());
          apb.set_delay(c, random_delay());
        end
        4: apb.write(KT_PTS_REG_CTRL, $urandom & 32'h0303);
        5: apb.set_mode(c, !apb.ctrl[8 * c], apb.ctrl[8 * c + 1]);
        6: apb.set_mode(c, apb.ctrl[8 * c], !apb.ctrl[8 * c + 1]);
        7: apb.clear_counters(2'(urange(1, 3)));
        8: begin
          apb.set_delay(0, random_delay());
          apb.set_delay(1, random_delay());
          apb.set_mode(c, ch[c].line_fec, !ch[c].line_scramble);
        end
        default: begin
          apb.read_check(KT_PTS_REG_CTRL);
          apb.read_check(KT_PTS_REG_TX_DELAY);
          apb.read_check(KT_PTS_REG_RX_DELAY);
        end
      endcase
    end
    // back to the line's own mode for the last stretch
    for (int c = 0; c < 2; c++) apb.set_mode(c, ch[c].line_fec, !ch[c].line_scramble);
    wait_edges(0, 2000);
    finish();
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  virtual task run(input string name);
    case (name)
      "accuracy_tx": begin
        watchdog(2000.0);
        accuracy(0);
      end
      "accuracy_rx": begin
        watchdog(2000.0);
        accuracy(1);
      end
      "line_rate": begin
        watchdog(2000.0);
        line_rate();
      end
      "config_change": begin
        watchdog(2000.0);
        config_change();
      end
      default: begin
        $display("%s: unknown test", name);
        $display("%s: 0 passed, 1 failed", name);
        $fatal(1, "unknown test %s", name);
      end
    endcase
  endtask
endclass
