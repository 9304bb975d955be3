// ============================================================================
// tb_pts_tests_system.svh : clock, reset and register tests
// ============================================================================
class tb_pts_tests_system extends tb_pts_tests_error;

  // Stamps seen on the outputs, with their flags
  bit [3:0]        tx_emitted[bit [63:0]];
  bit [3:0]        rx_emitted[bit [63:0]];
  int unsigned     unconf_stamps[2];
  bit              irq_at[longint unsigned];   // irq_o sampled at each pclk edge
  bit              monitors_on;

  function new(input virtual tb_pts_clk_if txc, input virtual tb_pts_clk_if rxc,
               input virtual tb_pts_clk_if pc, input virtual tb_pts_tap_if txt,
               input virtual tb_pts_tap_if rxt, input virtual tb_pts_apb_if bus,
               input int unsigned s);
    super.new(txc, rxc, pc, txt, rxt, bus, s);
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================
  task stamp_monitor(input int c);
    forever begin
      @(posedge ch[c].ck.clk);
      if (ch[c].ck.rst_n === 1'b1 && ch[c].tap.stamp_valid === 1'b1) begin
        if (c == 0) tx_emitted[ch[c].tap.stamp] = ch[c].tap.stamp_flags;
        else rx_emitted[ch[c].tap.stamp] = ch[c].tap.stamp_flags;
        if (ch[c].tap.stamp_flags[2]) unconf_stamps[c]++;
      end
    end
  endtask

  // A value sampled at a rising edge is the one of the cycle before it
  task pclk_monitor();
    forever begin
      @(posedge p_ck.clk);
      irq_at[p_ck.edges] = apb.bus.irq;
      if (p_ck.rst_n === 1'b0 && apb.prst_up == 1'b0 && p_ck.edges > 2) begin
        tb_check(apb.bus.pready === 1'b0 && apb.bus.irq === 1'b0,
                 $sformatf("pready %b irq %b while prst_ni is low", apb.bus.pready, apb.bus.irq));
      end
    end
  endtask

  function void start_watch();
    monitors_on = 1'b1;
    fork
      stamp_monitor(0);
      stamp_monitor(1);
      pclk_monitor();
    join_none
  endfunction

  function bit emitted_has(input int c, input bit [63:0] stamp, input bit [3:0] flags);
    if (c == 0) return tx_emitted.exists(stamp) && tx_emitted[stamp] == flags;
    return rx_emitted.exists(stamp) && rx_emitted[stamp] == flags;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  static function bit [11:0] chan_base(input int c);
    return (c != 0) ? KT_PTS_REG_RX_BASE : KT_PTS_REG_TX_BASE;
  endfunction

  static function bit [5:0] levels(input bit [31:0] status, input int c);
    return status[8 * c +: 6];
  endfunction

  static function bit stalled(input bit [31:0] status, input int c);
    return status[8 * c + KT_PTS_ST_STALLED];
  endfunction

  static function bit [11:0] any_low(input bit [11:0] addr);
    return {addr[11:2], 2'(urange(0, 3))};
  endfunction

  // Longest mirror crossing either way, so a wait of one covers a status
  // copy as well as a configuration copy
  function longint unsigned trip_fs(input int c);
    return 64'(bound_ch) * (p_ck.period_fs + ch[c].ck.period_fs);
  endfunction

  function int trip_pclk(input int c);
    return int'((trip_fs(c) + p_ck.period_fs - 1) / p_ck.period_fs);
  endfunction

  task wait_trips(input int c, input int n);
    longint unsigned until_fs;
    until_fs = p_ck.now_fs() + 64'(n) * trip_fs(c);
    while (p_ck.now_fs() < until_fs) @(posedge p_ck.clk);
  endtask

  task wait_pclk_edge(input longint unsigned n);
    while (p_ck.edges < n) @(posedge p_ck.clk);
  endtask

  function int unsigned starts_low(input int c);
    int unsigned v;
    v = ch[c].cands[0].cnt[CNT_STARTS];
    foreach (ch[c].cands[i]) if (ch[c].cands[i].cnt[CNT_STARTS] < v) v = ch[c].cands[i].cnt[CNT_STARTS];
    return v;
  endfunction

  function int unsigned starts_high(input int c);
    int unsigned v;
    v = 0;
    foreach (ch[c].cands[i]) begin
      if (ch[c].cands[i].cnt[CNT_STARTS] > v) v = ch[c].cands[i].cnt[CNT_STARTS];
      if (ch[c].cands[i].cnt_made[CNT_STARTS] > v) v = ch[c].cands[i].cnt_made[CNT_STARTS];
    end
    return v;
  endfunction

  task read_status(output bit [31:0] status);
    apb.read(any_low(KT_PTS_REG_STATUS), status);
  endtask

  task read_int_status(output bit [31:0] value);
    apb.read(any_low(KT_PTS_REG_INT_STATUS), value);
  endtask

  // Levels of a running channel whose configuration has landed
  task check_running(input int c, input string where);
    bit [31:0] status;
    bit [5:0]  l;
    read_status(status);
    l = levels(status, c);
    tb_check(l[KT_PTS_ST_IN_RESET] == 1'b0 && l[KT_PTS_ST_MIRROR] && !l[KT_PTS_ST_STALLED] &&
             l[KT_PTS_ST_CONFIGURED],
             $sformatf("%s: %s status levels %b, expected running, valid, not stalled, configured",
                       where, ch[c].name, l));
  endtask

  // The counters restart at the first configuration copy after the reset,
  // so STARTS counts every configured stamp since the release and none, some
  // or all of the unconfigured ones, by the cycle the copy landed in. The
  // shared counter check pins that cycle down.
  task check_starts_since(input int c, input int unsigned stamps_at, input int unsigned unconf_at,
                          input string where);
    bit [31:0]   value;
    int unsigned all;
    int unsigned configured;
    apb.read(chan_base(c) + KT_PTS_OFS_STARTS, value);
    all        = ch[c].stamps - stamps_at;
    configured = all - (unconf_stamps[c] - unconf_at);
    tb_check(value >= configured && value <= all,
             $sformatf("%s STARTS %0d %s, %0d stamps left since the release, %0d configured",
                       ch[c].name, value, where, all, configured));
  endtask

  // Lets one channel's line empty and its stamps leave
  task quiet(input int c);
    int n;
    ch[c].traffic = 1'b0;
    n = 0;
    while ((kpm_line_pending(ch[c].line) != 0 || !ch[c].idle()) && n < 20000) begin
      @(posedge ch[c].ck.clk);
      n++;
    end
    wait_edges(c, 2 * LATENCY);
    wait_trips(c, 3);
  endtask

  task quiet_both();
    for (int c = 0; c < 2; c++) ch[c].traffic = 1'b0;
    quiet(0);
    quiet(1);
  endtask

  task traffic_on(input int c);
    ch[c].short_pct = 70;
    ch[c].traffic   = 1'b1;
  endtask

  // A write whose access phase ends at pclk edge end_edge
  task write_at(input longint unsigned end_edge, input bit [11:0] addr, input bit [31:0] data);
    wait_pclk_edge(end_edge - 3);
    tb_check(p_ck.edges == end_edge - 3,
             $sformatf("write to %h cannot end at pclk edge %0d, now %0d", addr, end_edge, p_ck.edges));
    apb.write(addr, data);
  endtask

  function longint unsigned pick_pclk();
    case (urange(0, 4))
      0:       return 64'd2_000_000;
      1:       return 64'd20_000_000;
      2:       return 64'd2_560_000;
      default: return 64'(urange(2_000_000, 20_000_000));
    endcase
  endfunction

  function void set_pclk(input longint unsigned period);
    p_ck.period_fs = period & ~64'd1;
    for (int c = 0; c < 2; c++) ch[c].pclk_period_fs = p_ck.period_fs;
  endfunction

  // ==========================================================================
  // clocks
  // ==========================================================================
  // STARTS read back lies between the scoreboard's count one round trip
  // before the read and its count at the read
  task check_starts_live(input int c);
    int unsigned lo;
    int unsigned hi;
    bit [31:0]   value;
    lo = starts_low(c);
    wait_trips(c, 1);
    apb.read(any_low(chan_base(c) + KT_PTS_OFS_STARTS), value);
    hi = starts_high(c);
    tb_check(value >= lo && value <= hi,
             $sformatf("%s STARTS read %0d during traffic, expected %0d to %0d", ch[c].name, value,
                       lo, hi));
  endtask

  task live_reads(input int n);
    bit [11:0] config_regs[5];
    config_regs = '{KT_PTS_REG_ID, KT_PTS_REG_CTRL, KT_PTS_REG_TX_DELAY, KT_PTS_REG_RX_DELAY,
                    KT_PTS_REG_TIMEOUT};
    repeat (n) begin
      int c;
      c = urange(0, 1);
      case (urange(0, 2))
        0:       apb.read_check(any_low(config_regs[urange(0, 4)]));
        1:       check_starts_live(c);
        default: check_running(c, "live read");
      endcase
      wait_pclk(urange(0, 20));
    end
  endtask

  task stall(input int c);
    int              o;
    longint          timeout;
    longint          rt;
    longint unsigned p0;
    longint unsigned first;
    longint unsigned deadline;
    int unsigned     other_before;
    bit [31:0]       status;
    bit [31:0]       events;
    bit [31:0]       value;
    bit [31:0]       again;
    bit [5:0]        l;
    bit              seen;

    o       = 1 - c;
    timeout = longint'(urange(64, 400));
    apb.write(any_low(KT_PTS_REG_TIMEOUT), 32'(timeout));
    apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
    apb.write(KT_PTS_REG_INT_ENABLE, 32'(1) << (8 * c + KT_PTS_INT_STALLED));
    wait_trips(c, 2);
    read_int_status(events);
    tb_check(events[6] == 1'b0 && events[14] == 1'b0,
             $sformatf("stall events %b %b before any clock stopped", events[14], events[6]));

    // stop the channel clock
    ch[c].ck.stop = 1'b1;
    wait (ch[c].ck.stopped);
    p0           = p_ck.edges;
    rt           = longint'(trip_pclk(c));
    other_before = ch[o].stamps;
    tb_note($sformatf("%s clock stopped at pclk edge %0d, STALL_TIMEOUT %0d, round trip %0d pclk cycles",
                      ch[c].name, p0, timeout, rt));

    // not yet stalled a round trip before the timeout
    if (timeout > rt + 4) begin
      wait_pclk_edge(p0 + 64'(timeout - rt - 4));
      read_status(status);
      tb_check(!stalled(status, c),
               $sformatf("%s STALLED %0d pclk cycles after its clock stopped, timeout %0d",
                         ch[c].name, p_ck.edges - p0, timeout));
    end

    // the stall event shows on irq_o one cycle after INT_STATUS
    deadline = p0 + 64'(timeout + 2 * rt + 20);
    seen     = 1'b0;
    while (!seen && p_ck.edges < deadline) begin
      @(posedge p_ck.clk);
      if (apb.bus.irq === 1'b1) begin
        seen  = 1'b1;
        first = p_ck.edges - 2;
      end
    end
    tb_check(seen, $sformatf("%s: no stall event within %0d pclk cycles of the clock stop, timeout %0d",
                             ch[c].name, deadline - p0, timeout));
    if (seen) begin
      tb_check(first + 64'(rt) >= p0 + 64'(timeout) && first <= p0 + 64'(timeout + rt + 2),
               $sformatf("%s stall event %0d pclk cycles after the clock stopped, timeout %0d, round trip %0d",
                         ch[c].name, first - p0, timeout, rt));
      tb_note($sformatf("%s stall event %0d pclk cycles after the clock stopped", ch[c].name,
                        first - p0));
    end

    // the port goes on reading the last copy, with no wait states
    read_status(status);
    l = levels(status, c);
    tb_check(l[KT_PTS_ST_STALLED] && l[KT_PTS_ST_MIRROR] && !l[KT_PTS_ST_IN_RESET],
             $sformatf("%s stopped: levels %b, expected stalled with a valid mirror", ch[c].name, l));
    tb_check(!stalled(status, o),
             $sformatf("%s STALLED while only the %s clock is stopped", ch[o].name, ch[c].name));
    read_int_status(events);
    tb_check(events[8 * c + KT_PTS_INT_STALLED] && !events[8 * o + KT_PTS_INT_STALLED],
             $sformatf("INT_STATUS %h with the %s clock stopped", events, ch[c].name));
    apb.read(any_low(chan_base(c) + KT_PTS_OFS_STARTS), value);
    for (int k = 0; k < 8; k++) begin
      wait_pclk(urange(0, 10));
      apb.read(any_low(chan_base(c) + KT_PTS_OFS_STARTS), again);
      tb_check(again == value, $sformatf("%s STARTS moved from %0d to %0d with its clock stopped",
                                         ch[c].name, value, again));
      check_starts_live(o);
    end

    // the bit clears and stays clear while STALLED stays high
    apb.write(KT_PTS_REG_INT_STATUS, 32'(1) << (8 * c + KT_PTS_INT_STALLED));
    wait_pclk(3);
    tb_check(apb.bus.irq === 1'b0, $sformatf("irq_o %b after the stall event was cleared", apb.bus.irq));
    wait_pclk(urange(20, 100));
    read_status(status);
    read_int_status(events);
    tb_check(stalled(status, c) && !events[8 * c + KT_PTS_INT_STALLED],
             $sformatf("%s still stopped: STALLED %b, stall event %b, expected 1 and 0", ch[c].name,
                       stalled(status, c), events[8 * c + KT_PTS_INT_STALLED]));
    tb_check(ch[o].stamps > other_before,
             $sformatf("%s made no stamp while the %s clock was stopped", ch[o].name, ch[c].name));

    // restart: the stall clears within a round trip and raises no event
    ch[c].ck.stop = 1'b0;
    wait (!ch[c].ck.stopped);
    p0       = p_ck.edges;
    deadline = p0 + 64'(2 * rt + 10);
    do read_status(status);
    while (stalled(status, c) && p_ck.edges < deadline);
    tb_check(!stalled(status, c),
             $sformatf("%s STALLED %0d pclk cycles after its clock restarted", ch[c].name,
                       p_ck.edges - p0));
    wait_trips(c, 2);
    read_int_status(events);
    tb_check(!events[8 * c + KT_PTS_INT_STALLED] && !events[8 * o + KT_PTS_INT_STALLED],
             $sformatf("INT_STATUS %h after the %s clock restarted, expected no stall event", events,
                       ch[c].name));
    tb_check(apb.bus.irq === 1'b0, "irq_o high after the stall cleared");
    check_running(c, "after restart");
    apb.write(KT_PTS_REG_INT_ENABLE, 32'd0);
  endtask

  task clocks();
    set_clocks(pick_pclk(), real'(urange(-100_000, 100_000)) / 1000.0);
    start_watch();
    start();
    for (int s = 0; s < 3; s++) begin
      if (s > 0) begin
        quiet_both();
        set_pclk(pick_pclk());
      end
      for (int c = 0; c < 2; c++)
        retune(c, urange(0, 1) != 0, urange(0, 3) != 0, random_delay(), 7'(urange(0, 127)),
               real'(urange(-100_000, 100_000)) / 1000.0, random_marker_period());
      tb_note($sformatf("segment %0d: pclk %0d fs, receive clock %0d fs (%0.3f ppm)", s,
                        p_ck.period_fs, rx_ck.period_fs, ch[1].ppm));
      traffic_on(0);
      traffic_on(1);
      wait_edges(0, 200);
      live_reads(40);
    end
    stall(1);
    stall(0);
    live_reads(10);
    finish();
  endtask

  // ==========================================================================
  // resets
  // ==========================================================================
  // One channel reset, long enough to read the register file during it
  task channel_reset_alone(input int c);
    int          o;
    int unsigned other_unconf;
    int unsigned stamps_at;
    int unsigned unconf_at;
    bit [31:0]   lo;
    bit [31:0]   hi;
    bit [31:0]   flags;
    bit [31:0]   status;
    bit [31:0]   value;
    bit [5:0]    l;

    o            = 1 - c;
    other_unconf = unconf_stamps[o];

    // the low word loads the holding register, which the reset leaves alone
    apb.read(chan_base(c) + KT_PTS_OFS_STAMP_LO, lo);
    ch[c].ck.reset_assert();
    wait_trips(c, 2);
    apb.read(chan_base(c) + KT_PTS_OFS_STAMP_HI, hi);
    apb.read(chan_base(c) + KT_PTS_OFS_STAMP_FLAGS, flags);
    tb_check(emitted_has(c, {hi, lo}, flags[3:0]) && flags[31:4] == 0,
             $sformatf("%s: held stamp %h flags %h across the channel reset is no stamp made",
                       ch[c].name, {hi, lo}, flags));

    read_status(status);
    l = levels(status, c);
    tb_check(l[KT_PTS_ST_IN_RESET] && !l[KT_PTS_ST_MIRROR] && !l[KT_PTS_ST_LOCK] &&
             !l[KT_PTS_ST_ALIGN] && !l[KT_PTS_ST_CONFIGURED],
             $sformatf("%s in reset: levels %b", ch[c].name, l));
    l = levels(status, o);
    tb_check(!l[KT_PTS_ST_IN_RESET] && l[KT_PTS_ST_MIRROR] && l[KT_PTS_ST_CONFIGURED],
             $sformatf("%s levels %b while the other channel is in reset", ch[o].name, l));
    for (int i = 0; i < NUM_CNT; i++) begin
      apb.read(any_low(chan_base(c) + 12'(4 * i)), value);
      tb_check(value == 0, $sformatf("%s in reset: %s reads %0d", ch[c].name, CNT_NAMES[i], value));
    end
    apb.read(chan_base(c) + KT_PTS_OFS_STAMP_LO, lo);
    apb.read(chan_base(c) + KT_PTS_OFS_STAMP_HI, hi);
    apb.read(chan_base(c) + KT_PTS_OFS_STAMP_FLAGS, flags);
    tb_check({hi, lo, flags} == '0,
             $sformatf("%s in reset: last stamp %h flags %h", ch[c].name, {hi, lo}, flags));
    ch[c].ck.reset_release();
    stamps_at = ch[c].stamps;
    unconf_at = unconf_stamps[c];

    wait_trips(c, 2);
    check_running(c, "after its reset");
    tb_check(unconf_stamps[o] == other_unconf,
             $sformatf("%s: %0d unconfigured stamps during the other channel's reset", ch[o].name,
                       unconf_stamps[o] - other_unconf));
    quiet(c);
    check_starts_since(c, stamps_at, unconf_at, "after its reset");
    apb.check_counters(c);
    apb.check_last_stamp(c);
    traffic_on(c);
  endtask

  // prst_ni low for a few cycles with an access in the first cycle after it
  // rises; the port is held so that no other access meets the reset
  task register_reset(input int cycles, input bit first_access);
    bit        write;
    bit [31:0] wdata;
    bit [11:0] addr;
    apb.port.get();
    apb.prst_assert();
    repeat (cycles - 1) @(posedge p_ck.clk);
    if (!first_access) begin
      apb.prst_release();
    end else begin
      write = urange(0, 1) != 0;
      wdata = $urandom;
      addr  = write ? any_low(KT_PTS_REG_TX_DELAY) : any_low(KT_PTS_REG_ID);
      fork
        apb.prst_release();
        begin
          @(posedge p_ck.clk);
          apb.bus.psel    <= 1'b1;
          apb.bus.penable <= 1'b0;
          apb.bus.pwrite  <= write;
          apb.bus.paddr   <= addr;
          apb.bus.pwdata  <= wdata;
          apb.bus.pstrb   <= write ? 4'hF : 4'h0;
          @(posedge p_ck.clk);
          apb.bus.penable <= 1'b1;
          @(posedge p_ck.clk);
          tb_check(apb.bus.pready === 1'b1 && apb.bus.pslverr === 1'b0 &&
                   (write || apb.bus.prdata === KT_PTS_ID),
                   $sformatf("%s %h in the first cycle after prst_ni rose: pready %b pslverr %b data %h",
                             write ? "write" : "read", addr, apb.bus.pready, apb.bus.pslverr,
                             apb.bus.prdata));
          if (write) apb.apply_write(addr, wdata, 4'hF);
          apb.bus.psel    <= 1'b0;
          apb.bus.penable <= 1'b0;
        end
      join
    end
    apb.port.put();
  endtask

  task register_reset_alone();
    bit [31:0]   value;
    bit [11:0]   regs[8];
    int unsigned unconf_before[2];
    regs = '{KT_PTS_REG_ID, KT_PTS_REG_CTRL, KT_PTS_REG_TX_DELAY, KT_PTS_REG_RX_DELAY,
             KT_PTS_REG_TIMEOUT, KT_PTS_REG_CLEAR, KT_PTS_REG_INT_ENABLE, KT_PTS_REG_CTRL};
    for (int c = 0; c < 2; c++) unconf_before[c] = unconf_stamps[c];
    apb.write(KT_PTS_REG_INT_ENABLE, 32'h0000_7F7F);
    apb.write(KT_PTS_REG_TIMEOUT, 32'(urange(300, 2000)));
    register_reset(urange(2, 20), 1'b0);

    // every register back to its reset value, the holding register included
    read_int_status(value);
    tb_check(value == 0, $sformatf("INT_STATUS %h right after the register reset", value));
    for (int c = 0; c < 2; c++) begin
      apb.read(chan_base(c) + KT_PTS_OFS_STAMP_HI, value);
      tb_check(value == 0, $sformatf("%s STAMP_HI %h after the register reset", ch[c].name, value));
      apb.read(chan_base(c) + KT_PTS_OFS_STAMP_FLAGS, value);
      tb_check(value == 0, $sformatf("%s STAMP_FLAGS %h after the register reset", ch[c].name, value));
    end
    foreach (regs[i]) apb.read_check(any_low(regs[i]));
    tb_check(apb.bus.irq === 1'b0, "irq_o high after the register reset");

    wait_trips(0, 2);
    wait_trips(1, 2);
    for (int c = 0; c < 2; c++) check_running(c, "after the register reset");
    for (int c = 0; c < 2; c++)
      tb_note($sformatf("%s: %0d unconfigured stamps around the register reset", ch[c].name,
                        unconf_stamps[c] - unconf_before[c]));
    quiet_both();
    for (int c = 0; c < 2; c++) begin
      apb.check_counters(c);
      apb.check_last_stamp(c);
    end
  endtask

  // Receive reset under minimum frames, with a slow pclk and a long delay
  task receive_reset_short_frames();
    int unsigned unconf_before;
    int unsigned stamps_at;
    int unsigned passes_at;
    int unsigned lost_at;
    int          n;
    quiet_both();
    set_pclk(64'd20_000_000);
    retune(1, 1'b0, 1'b1, 32'd16_384_000, 7'(urange(0, 127)), real'(urange(-100, 100)), 0);
    for (int k = 0; k < 400; k++) ch[1].frame(64, ch[1].random_start_type(), urange(0, 1));
    wait_edges(1, 300);

    unconf_before = unconf_stamps[1];
    lost_at       = ch[1].cands[0].lost;
    rx_ck.reset_pulse(urange(1, 6));
    stamps_at = ch[1].stamps;
    passes_at = ch[1].cands[0].passes;
    tb_check(ch[1].cands[0].lost > lost_at,
             $sformatf("receive reset under minimum frames lost no stamp in flight"));

    n = 0;
    while (kpm_line_pending(ch[1].line) != 0 && n < 100000) begin
      @(posedge rx_ck.clk);
      n++;
    end
    quiet(1);
    tb_check(unconf_stamps[1] > unconf_before,
             "no unconfigured stamp after the receive reset under minimum frames");
    tb_check(ch[1].stamps - stamps_at == ch[1].cands[0].passes - passes_at,
             $sformatf("%0d stamps after the receive reset for %0d frame starts passed on",
                       ch[1].stamps - stamps_at, ch[1].cands[0].passes - passes_at));
    tb_note($sformatf("receive reset under minimum frames: %0d unconfigured stamps, %0d stamps after release",
                      unconf_stamps[1] - unconf_before, ch[1].stamps - stamps_at));
    check_starts_since(1, stamps_at, unconf_before, "after the reset under minimum frames");
    apb.check_counters(1);
    apb.check_last_stamp(1);
  endtask

  // A start block in the first cycle after the channel reset ends, on a line
  // sent in the clear so that the reset configuration's descrambler, which
  // starts from zeros, still reads its type
  task start_after_reset(input int c);
    int          type_code;
    int unsigned unconf_before;
    quiet(c);
    retune(c, 1'b0, 1'b0, random_delay(), 7'(urange(0, 127)), real'(urange(-100, 100)), 0);
    wait_edges(c, 20);
    type_code = ch[c].random_start_type();
    unconf_before = unconf_stamps[c];
    ch[c].ck.reset_assert();
    wait_edges(c, urange(1, 8));
    // queued between edges, so the tap of the release edge takes it
    @(negedge ch[c].ck.clk);
    tb_check(kpm_line_pending(ch[c].line) == 0, $sformatf("%s line not empty", ch[c].name));
    ch[c].frame(64, type_code, 4);
    ch[c].ck.reset_release();
    wait_edges(c, 1 + 1 + LATENCY);
    tb_check(ch[c].tap.stamp_valid === 1'b1 && ch[c].tap.stamp_flags[2] === 1'b1 &&
             ch[c].tap.stamp_flags[0] === (type_code != 'h78),
             $sformatf("%s start block in the first cycle after reset: stamp valid %b flags %b",
                       ch[c].name, ch[c].tap.stamp_valid, ch[c].tap.stamp_flags));
    quiet(c);
    retune(c, 1'b0, 1'b1, random_delay(), 7'(urange(0, 127)), real'(urange(-100, 100)), 0);
  endtask

  // Random reset pulses on every domain while the mirrors are busy
  task random_pulses();
    bit done;
    for (int c = 0; c < 2; c++)
      retune(c, urange(0, 1) != 0, 1'b1, random_delay(), 7'(urange(0, 127)),
             real'(urange(-100, 100)), random_marker_period());
    set_pclk(64'(urange(2_000_000, 12_000_000)));
    wait_landing(0);
    wait_landing(1);
    traffic_on(0);
    traffic_on(1);
    done = 1'b0;
    fork
      begin
        repeat (30) begin
          wait_edges(0, urange(0, 120));
          tx_ck.reset_pulse(urange(1, 12));
        end
      end
      begin
        repeat (30) begin
          wait_edges(1, urange(0, 120));
          rx_ck.reset_pulse(urange(1, 12));
        end
      end
      begin
        repeat (12) begin
          wait_pclk(urange(5, 150));
          register_reset(urange(1, 6), urange(0, 1) != 0);
        end
        done = 1'b1;
      end
      begin
        while (!done) begin
          int c;
          c = urange(0, 1);
          case (urange(0, 5))
            0, 1, 2: apb.set_delay(c, random_delay());
            3:       apb.set_mode(c, ch[c].line_fec, !ch[c].line_scramble);
            4:       apb.clear_counters(2'(urange(1, 3)));
            default: apb.read_check(any_low(KT_PTS_REG_CTRL));
          endcase
          wait_pclk(urange(0, 6));
        end
      end
    join
    for (int c = 0; c < 2; c++) apb.set_mode(c, ch[c].line_fec, !ch[c].line_scramble);
    wait_edges(0, 2000);
    quiet_both();
    for (int c = 0; c < 2; c++) begin
      check_running(c, "after the reset pulses");
      apb.check_counters(c);
      apb.check_last_stamp(c);
    end
  endtask

  // ==========================================================================
  // Register reset with the line quiet
  // ==========================================================================
  task read_counters(input int c, output bit [31:0] values[NUM_CNT]);
    for (int i = 0; i < NUM_CNT; i++) apb.read(any_low(chan_base(c) + 12'(4 * i)), values[i]);
  endtask

  // Moves every counter of both channels, then lets the line go quiet. The
  // mark faults need RS-FEC on the line and in the channel.
  task raise_counters();
    for (int c = 0; c < 2; c++) begin
      traffic_on(c);
      ch[c].raw_pct = 20;
    end
    wait_edges(0, 300);
    for (int c = 0; c < 2; c++) begin
      ch[c].bad_header = urange(1, 4);
      ch[c].force_mark = 1;
    end
    wait_edges(0, 400);
    for (int c = 0; c < 2; c++) ch[c].drop_mark = 1;
    wait_edges(0, 400);
    quiet_both();
    for (int c = 0; c < 2; c++) ch[c].raw_pct = 0;
  endtask

  // The clear that a register reset brings raises no event, whether the
  // clear number before it was 0 or not
  task reset_without_events(input bit clear_first);
    bit [31:0]       values[NUM_CNT];
    bit [31:0]       value;
    bit [31:0]       status;
    bit [5:0]        l;
    longint unsigned enabled_edge;
    int              irq_edges;

    for (int c = 0; c < 2; c++)
      retune(c, 1'b1, 1'b1, random_delay(), 7'(urange(0, 127)), real'(urange(-100, 100)),
             random_marker_period());
    if (clear_first) begin
      repeat (urange(1, 3)) begin
        apb.clear_counters(2'b11);
        wait_trips(0, 2);
        wait_trips(1, 2);
      end
    end
    raise_counters();

    for (int c = 0; c < 2; c++) begin
      apb.check_counters(c);
      read_counters(c, values);
      foreach (values[i])
        tb_check(values[i] != 0, $sformatf("%s %s reads 0 before the register reset, clear number %0d",
                                           ch[c].name, CNT_NAMES[i], apb.clear_seq[c]));
    end
    apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
    read_int_status(value);
    tb_check(value == 0, $sformatf("INT_STATUS %h after writing 1s with the line quiet", value));

    // the reset clears INT_ENABLE, so enable every event after it
    register_reset(urange(1, 12), 1'b0);
    apb.write(KT_PTS_REG_INT_ENABLE, 32'hFFFF_FFFF);
    enabled_edge = p_ck.edges;
    wait_trips(0, 6);
    wait_trips(1, 6);

    read_int_status(value);
    tb_check(value == 0,
             $sformatf("INT_STATUS %h after a register reset with the line quiet, clear number %0s",
                       value, clear_first ? "past 0" : "0"));
    irq_edges = 0;
    for (longint unsigned e = enabled_edge + 1; e <= p_ck.edges; e++)
      if (irq_at.exists(e) && irq_at[e]) irq_edges++;
    tb_check(irq_edges == 0 && apb.bus.irq === 1'b0,
             $sformatf("irq_o high in %0d pclk cycles after a register reset with every event enabled",
                       irq_edges));
    apb.read_check(KT_PTS_REG_INT_ENABLE);
    read_status(status);
    for (int c = 0; c < 2; c++) begin
      l = levels(status, c);
      tb_check(l[KT_PTS_ST_MIRROR] && l[KT_PTS_ST_CONFIGURED],
               $sformatf("%s levels %b after the register reset, no status copy since", ch[c].name, l));
      read_counters(c, values);
      foreach (values[i])
        tb_check(values[i] == 0, $sformatf("%s %s reads %0d after the register reset",
                                           ch[c].name, CNT_NAMES[i], values[i]));
      apb.check_counters(c);
    end
    apb.write(KT_PTS_REG_INT_ENABLE, 32'd0);
  endtask

  // ==========================================================================
  // STATUS in the first cycle after prst_ni rises
  // ==========================================================================
  // A read whose setup phase is the first cycle after prst_ni rises
  task register_reset_read(input int cycles, input bit [11:0] addr, output bit [31:0] rdata);
    apb.port.get();
    apb.prst_assert();
    repeat (cycles - 1) @(posedge p_ck.clk);
    fork
      apb.prst_release();
      begin
        @(posedge p_ck.clk);
        apb.bus.psel    <= 1'b1;
        apb.bus.penable <= 1'b0;
        apb.bus.pwrite  <= 1'b0;
        apb.bus.paddr   <= addr;
        apb.bus.pstrb   <= 4'h0;
        @(posedge p_ck.clk);
        apb.bus.penable <= 1'b1;
        @(posedge p_ck.clk);
        tb_check(apb.bus.pready === 1'b1 && apb.bus.pslverr === 1'b0,
                 $sformatf("read %h in the first cycle after prst_ni rose: pready %b pslverr %b",
                           addr, apb.bus.pready, apb.bus.pslverr));
        rdata = apb.bus.prdata;
        apb.bus.psel    <= 1'b0;
        apb.bus.penable <= 1'b0;
      end
    join
    apb.port.put();
  endtask

  // IN_RESET follows the channel resets only, whatever prst_ni does
  task check_first_status(input bit [31:0] status, input int held, input string where);
    bit [5:0] l;
    for (int c = 0; c < 2; c++) begin
      l = levels(status, c);
      tb_check(l[KT_PTS_ST_IN_RESET] == (c == held),
               $sformatf("%s: %s IN_RESET %b in the first cycle after prst_ni rose, expected %b",
                         where, ch[c].name, l[KT_PTS_ST_IN_RESET], c == held));
      tb_check(l[KT_PTS_ST_MIRROR] || l[KT_PTS_ST_CONFIGURED:KT_PTS_ST_LOCK] == 0,
               $sformatf("%s: %s levels %b, LOCK, ALIGN and CONFIGURED set without a status copy",
                         where, ch[c].name, l));
    end
  endtask

  task status_first_cycle();
    bit [31:0] status;
    traffic_on(0);
    traffic_on(1);
    wait_edges(0, 200);
    repeat (3) begin
      register_reset_read(urange(1, 6), any_low(KT_PTS_REG_STATUS), status);
      check_first_status(status, -1, "both channels running");
      wait_trips(0, 2);
      wait_trips(1, 2);
    end

    // one channel held in reset across the register reset
    for (int c = 0; c < 2; c++) begin
      ch[c].ck.reset_assert();
      wait_pclk(urange(3, 10));
      register_reset_read(urange(1, 6), any_low(KT_PTS_REG_STATUS), status);
      check_first_status(status, c, $sformatf("%s in reset", ch[c].name));
      wait_pclk(urange(0, 20));
      ch[c].ck.reset_release();
      wait_trips(0, 3);
      wait_trips(1, 3);
      check_running(0, "after the register reset with a channel in reset");
      check_running(1, "after the register reset with a channel in reset");
    end
  endtask

  // ==========================================================================
  // Register reset soon after a channel reset
  // ==========================================================================
  // prst_ni falls a few pclk cycles after the channel leaves reset, before
  // the channel's first configuration copy can land, while bad headers and a
  // few frames reach the tap. With hold set, prst_ni stays low until those
  // stamps have left, so every event of the window comes before the copy
  // that follows the register reset and the counters must read exactly what
  // comes after it. A short pulse is checked against the scoreboard, whose
  // candidates cover every landing cycle.
  task register_reset_after_channel(input int c, input bit hold);
    int          window_bad;
    int          later_bad;
    int          later_frames;
    int          kept;
    int unsigned unconf_at;
    int unsigned stamps_at;
    bit [31:0]   values[NUM_CNT];
    bit [31:0]   expected[NUM_CNT];

    quiet(c);
    unconf_at  = unconf_stamps[c];
    window_bad = urange(1, 4);
    ch[c].ck.reset_assert();
    wait_edges(c, urange(2, 10));

    // queued between edges, so the first tap cycle after the release takes it
    @(negedge ch[c].ck.clk);
    repeat (window_bad) ch[c].raw(2'b10, 64'h0000_0000_0000_001E);
    repeat (2) ch[c].raw(2'b10, 64'h0000_0000_0000_001E);
    repeat (urange(1, 3)) ch[c].frame(64, ch[c].random_start_type(), 2);
    ch[c].bad_header = window_bad;
    if (!hold) traffic_on(c);
    ch[c].ck.reset_release();

    wait_pclk(hold ? 0 : urange(0, 2));
    apb.port.get();
    apb.prst_assert();
    if (hold) begin
      kept = 0;
      while ((ch[c].bad_header != 0 || kpm_line_pending(ch[c].line) != 0 || !ch[c].idle()) &&
             kept < 5000) begin
        @(posedge ch[c].ck.clk);
        kept++;
      end
      wait_edges(c, 4);
    end
    repeat (urange(0, 2)) @(posedge p_ck.clk);
    apb.prst_release();
    apb.port.put();
    wait_trips(c, 6);

    if (hold) begin
      tb_check(unconf_stamps[c] > unconf_at,
               $sformatf("%s: no unconfigured stamp between its release and the register reset",
                         ch[c].name));
      read_counters(c, values);
      foreach (values[i])
        tb_check(values[i] == 0,
                 $sformatf("%s %s reads %0d after a register reset soon after its own reset",
                           ch[c].name, CNT_NAMES[i], values[i]));

      // only what follows the copy is counted
      later_bad    = urange(1, 5);
      later_frames = urange(2, 6);
      stamps_at    = ch[c].stamps;
      repeat (later_bad) ch[c].raw(2'b10, 64'h0000_0000_0000_001E);
      repeat (2) ch[c].raw(2'b10, 64'h0000_0000_0000_001E);
      repeat (later_frames) ch[c].frame(64, ch[c].random_start_type(), 2);
      ch[c].bad_header = later_bad;
      quiet(c);
      tb_check(ch[c].stamps - stamps_at == later_frames,
               $sformatf("%s: %0d stamps for %0d frames after the register reset", ch[c].name,
                         ch[c].stamps - stamps_at, later_frames));
      expected = '{default: 0};
      expected[CNT_STARTS] = later_frames;
      expected[CNT_BADHDR] = later_bad;
      read_counters(c, values);
      foreach (values[i])
        tb_check(values[i] == expected[i],
                 $sformatf("%s %s reads %0d, expected %0d after the register reset soon after its own reset",
                           ch[c].name, CNT_NAMES[i], values[i], expected[i]));
    end else begin
      quiet(c);
    end
    apb.check_counters(c);
    apb.check_last_stamp(c);
  endtask

  task resets();
    int order[$];
    set_clocks(64'(urange(2_560_000, 20_000_000)), real'(urange(-100, 100)));
    start_watch();
    start();
    for (int c = 0; c < 2; c++)
      retune(c, urange(0, 1) != 0, 1'b1, random_delay(), 7'(urange(0, 127)),
             real'(urange(-100, 100)), random_marker_period());
    traffic_on(0);
    traffic_on(1);
    wait_edges(0, 500);

    // each reset alone in mid-traffic, in random order
    order = '{0, 1, 2};
    order.shuffle();
    foreach (order[i]) begin
      wait_edges(0, urange(100, 600));
      if (order[i] < 2) channel_reset_alone(order[i]);
      else register_reset_alone();
      traffic_on(0);
      traffic_on(1);
    end

    // no counter clear has been written yet, so the clear number is still 0
    reset_without_events(1'b0);
    reset_without_events(1'b1);
    status_first_cycle();
    for (int c = 0; c < 2; c++) begin
      register_reset_after_channel(c, 1'b1);
      register_reset_after_channel(c, 1'b0);
    end

    receive_reset_short_frames();
    start_after_reset(0);
    start_after_reset(1);
    random_pulses();
    finish();
  endtask

  // ==========================================================================
  // registers
  // ==========================================================================
  task reset_values();
    bit [31:0] value;
    bit [11:0] regs[7];
    regs = '{KT_PTS_REG_ID, KT_PTS_REG_CTRL, KT_PTS_REG_TX_DELAY, KT_PTS_REG_RX_DELAY,
             KT_PTS_REG_TIMEOUT, KT_PTS_REG_CLEAR, KT_PTS_REG_INT_ENABLE};
    apb.read(KT_PTS_REG_ID, value);
    tb_check(value == 32'h5054_0100, $sformatf("ID %h", value));
    foreach (regs[i]) apb.read_check(regs[i]);
    read_int_status(value);
    tb_check(value == 0, $sformatf("INT_STATUS %h after reset with no traffic", value));
    read_status(value);
    tb_check(value == 32'h0000_3232,
             $sformatf("STATUS %h with both channels running, aligned and configured", value));
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < NUM_CNT; i++) begin
        apb.read(chan_base(c) + 12'(4 * i), value);
        tb_check(value == 0, $sformatf("%s %s %0d after reset", ch[c].name, CNT_NAMES[i], value));
      end
      for (int i = 0; i < 3; i++) begin
        apb.read(chan_base(c) + KT_PTS_OFS_STAMP_LO + 12'(4 * i), value);
        tb_check(value == 0, $sformatf("%s stamp word %0d %h after reset", ch[c].name, i, value));
      end
    end
  endtask

  task read_write();
    bit [11:0] rw[5];
    bit [11:0] ro[20];
    bit [31:0] value;
    bit [31:0] data;
    int        k;
    rw = '{KT_PTS_REG_CTRL, KT_PTS_REG_TX_DELAY, KT_PTS_REG_RX_DELAY, KT_PTS_REG_TIMEOUT,
           KT_PTS_REG_INT_ENABLE};

    // byte strobes, reserved bits and paddr[1:0]
    repeat (80) begin
      bit [11:0] addr;
      addr = rw[urange(0, 4)];
      data = (urange(0, 3) == 0) ? 32'hFFFF_FFFF : $urandom;
      // a short timeout would stall the mirrors
      if (addr == KT_PTS_REG_TIMEOUT) data[15:8] = 8'(urange(2, 255));
      apb.write_strb(any_low(addr), data, 4'(urange(0, 15)));
      apb.read_check(any_low(addr));
    end

    // the map's gaps and everything past it
    k = 0;
    for (int a = 0; a < 'h1000; a += 4) begin
      if (a >= 'h100 && urange(0, 15) != 0) continue;
      if (tb_pts_apb_env::mapped(12'(a))) continue;
      apb.write_strb(any_low(12'(a)), $urandom, 4'(urange(1, 15)));
      apb.read(any_low(12'(a)), value);
      tb_check(value == 0, $sformatf("unmapped %h reads %h", a, value));
      k++;
    end
    tb_note($sformatf("%0d unmapped words accessed", k));

    // read-only registers
    k = 0;
    ro[k++] = KT_PTS_REG_ID;
    ro[k++] = KT_PTS_REG_STATUS;
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < NUM_CNT; i++) ro[k++] = chan_base(c) + 12'(4 * i);
      for (int i = 0; i < 3; i++) ro[k++] = chan_base(c) + KT_PTS_OFS_STAMP_LO + 12'(4 * i);
    end
    foreach (ro[i]) apb.write_strb(any_low(ro[i]), $urandom, 4'hF);
    apb.read_check(KT_PTS_REG_ID);
    foreach (rw[i]) apb.read_check(rw[i]);
    read_status(value);
    tb_check(value[KT_PTS_ST_MIRROR] && value[8 + KT_PTS_ST_MIRROR],
             $sformatf("STATUS %h after writes to read-only registers", value));
  endtask

  // Counters of a quiet channel read 0 two round trips after a clear, and
  // the clear alone raises no event
  task counter_clear();
    bit [31:0] value;
    bit [31:0] events;
    bit [31:0] prior[2][NUM_CNT];
    traffic_on(0);
    traffic_on(1);
    ch[0].bad_header = 3;
    ch[1].bad_header = 3;
    wait_edges(0, 2000);
    quiet_both();
    for (int c = 0; c < 2; c++) apb.check_counters(c);
    apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
    wait_trips(0, 2);
    wait_trips(1, 2);
    read_int_status(events);
    tb_check(events == 0, $sformatf("INT_STATUS %h with both channels quiet", events));

    for (int c = 0; c < 2; c++) begin
      int o;
      o = 1 - c;
      for (int i = 0; i < NUM_CNT; i++) begin
        apb.read(chan_base(o) + 12'(4 * i), prior[o][i]);
        apb.read(chan_base(c) + 12'(4 * i), prior[c][i]);
      end
      tb_check(prior[c][CNT_STARTS] != 0 && prior[c][CNT_BADHDR] != 0,
               $sformatf("%s STARTS %0d BAD_HEADER %0d before the clear", ch[c].name,
                         prior[c][CNT_STARTS], prior[c][CNT_BADHDR]));
      // a clear with the other byte strobed only does nothing
      apb.write_strb(any_low(KT_PTS_REG_CLEAR), 32'h0000_0003, 4'b1110);
      apb.clear_counters(2'(1 << c));
      apb.read(any_low(KT_PTS_REG_CLEAR), value);
      tb_check(value == 0, $sformatf("COUNTER_CLEAR reads %h", value));
      wait_trips(c, 2);
      for (int i = 0; i < NUM_CNT; i++) begin
        apb.read(chan_base(c) + 12'(4 * i), value);
        tb_check(value == 0, $sformatf("%s %s %0d two round trips after its clear", ch[c].name,
                                       CNT_NAMES[i], value));
        apb.read(chan_base(o) + 12'(4 * i), value);
        tb_check(value == prior[o][i], $sformatf("%s %s went from %0d to %0d on the %s clear",
                                                  ch[o].name, CNT_NAMES[i], prior[o][i], value,
                                                  ch[c].name));
      end
      wait_trips(c, 2);
      read_int_status(events);
      tb_check(events == 0, $sformatf("INT_STATUS %h after a clear alone", events));
    end

    // two clears within a round trip, then counting goes on from 0
    traffic_on(0);
    traffic_on(1);
    wait_edges(0, 1000);
    quiet_both();
    apb.clear_counters(2'b11);
    apb.clear_counters(2'b11);
    wait_trips(0, 3);
    wait_trips(1, 3);
    for (int c = 0; c < 2; c++)
      for (int i = 0; i < NUM_CNT; i++) begin
        apb.read(chan_base(c) + 12'(4 * i), value);
        tb_check(value == 0, $sformatf("%s %s %0d after two clears", ch[c].name, CNT_NAMES[i], value));
      end
    traffic_on(0);
    traffic_on(1);
    wait_edges(0, 1000);
    quiet_both();
    for (int c = 0; c < 2; c++) apb.check_counters(c);
  endtask

  // Counter events, W1C with byte strobes, and irq_o one cycle after
  // INT_STATUS and INT_ENABLE
  task events_and_irq();
    bit [31:0]       events;
    bit [31:0]       expected;
    int unsigned     cnt_before[2][NUM_CNT];
    longint unsigned e;

    quiet_both();
    apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
    apb.write(KT_PTS_REG_INT_ENABLE, 32'd0);
    for (int c = 0; c < 2; c++)
      for (int i = 0; i < NUM_CNT; i++) cnt_before[c][i] = ch[c].counter_expected(i);

    // a few frames on transmit and a bad header on receive
    repeat (3) ch[0].frame(64, ch[0].random_start_type(), 2);
    ch[1].bad_header = 1;
    ch[1].frame(64, 'h78, 2);
    quiet_both();
    expected = '0;
    for (int c = 0; c < 2; c++)
      for (int i = 0; i < NUM_CNT; i++)
        if (ch[c].counter_expected(i) != cnt_before[c][i]) expected[8 * c + i] = 1'b1;
    read_int_status(events);
    tb_check(events == expected && expected[0] && expected[8 + CNT_BADHDR],
             $sformatf("INT_STATUS %h after frames and a bad header, expected %h", events, expected));
    tb_check(apb.bus.irq === 1'b0, "irq_o high with INT_ENABLE 0");

    // enabling raises irq_o one cycle after the register
    apb.write(KT_PTS_REG_INT_ENABLE, 32'h0000_7F7F);
    e = p_ck.edges;
    wait_pclk(3);
    tb_check(irq_at[e + 1] == 1'b0 && irq_at[e + 2] == 1'b1,
             $sformatf("irq_o %b %b in the two cycles after INT_ENABLE was written, expected 0 1",
                       irq_at[e + 1], irq_at[e + 2]));

    // each byte clears only its own bits
    apb.write_strb(any_low(KT_PTS_REG_INT_STATUS), 32'hFFFF_FFFF, 4'b0010);
    read_int_status(events);
    tb_check(events == (expected & 32'h0000_00FF),
             $sformatf("INT_STATUS %h after clearing the receive byte, expected %h", events,
                       expected & 32'h0000_00FF));
    tb_check(apb.bus.irq === 1'b1, "irq_o low with a transmit event enabled");
    apb.write_strb(any_low(KT_PTS_REG_INT_STATUS), 32'h0000_0000, 4'b0001);
    read_int_status(events);
    tb_check(events == (expected & 32'h0000_00FF),
             $sformatf("INT_STATUS %h after writing 0, expected %h", events, expected & 32'h0000_00FF));
    apb.write(KT_PTS_REG_INT_STATUS, 32'h0000_00FF);
    e = p_ck.edges;
    wait_pclk(3);
    tb_check(irq_at[e + 1] == 1'b1 && irq_at[e + 2] == 1'b0,
             $sformatf("irq_o %b %b in the two cycles after INT_STATUS was cleared, expected 1 0",
                       irq_at[e + 1], irq_at[e + 2]));
    read_int_status(events);
    tb_check(events == 0, $sformatf("INT_STATUS %h after clearing every bit", events));

    // a disabled event does not reach irq_o
    apb.write(KT_PTS_REG_INT_ENABLE, 32'h0000_7F7E);
    ch[0].frame(64, 'h78, 2);
    quiet(0);
    read_int_status(events);
    tb_check(events[0] && apb.bus.irq === 1'b0,
             $sformatf("INT_STATUS %h irq_o %b after a transmit stamp with its event disabled", events,
                       apb.bus.irq));
    apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
    apb.write(KT_PTS_REG_INT_ENABLE, 32'd0);
  endtask

  // The stall event of a stopped receive clock rises at a cycle set by
  // STALL_TIMEOUT, so a write of 1 can be placed in that exact cycle
  task stall_set_wins();
    longint unsigned p0;
    longint unsigned set_edge;
    longint unsigned target;
    int              margin;
    int              calib;
    bit [31:0]       events;
    bit              seen;
    int              offsets[$];

    apb.write(KT_PTS_REG_INT_ENABLE, 32'(1) << (8 + KT_PTS_INT_STALLED));
    apb.write(KT_PTS_REG_TIMEOUT, 32'h0000_FFFF);
    apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
    rx_ck.stop = 1'b1;
    wait (rx_ck.stopped);
    p0     = p_ck.edges;
    margin = trip_pclk(1) + 10;
    wait_pclk(margin);

    // calibration: the event edge for a timeout written now
    calib = int'(p_ck.edges - p0) + margin + 30;
    apb.write(KT_PTS_REG_TIMEOUT, 32'(calib));
    seen = 1'b0;
    for (int k = 0; k < 4 * margin + 100 && !seen; k++) begin
      @(posedge p_ck.clk);
      if (apb.bus.irq === 1'b1) begin
        seen     = 1'b1;
        set_edge = p_ck.edges - 2;
      end
    end
    tb_check(seen, $sformatf("no stall event with the receive clock stopped and STALL_TIMEOUT %0d",
                             calib));
    if (!seen) begin
      rx_ck.stop = 1'b0;
      return;
    end
    tb_check(set_edge > p0 + 64'(calib) - 64'(margin) && set_edge <= p0 + 64'(calib + margin),
             $sformatf("stall event %0d pclk cycles after the clock stopped, STALL_TIMEOUT %0d",
                       set_edge - p0, calib));

    // the event set in the cycle of a write of 1 survives it; one cycle later
    // the write clears it, and one cycle earlier the event sets it again
    offsets = '{0, 1, -1};
    offsets.shuffle();
    foreach (offsets[i]) begin
      bit exp;
      apb.write(KT_PTS_REG_TIMEOUT, 32'h0000_FFFF);
      wait_pclk(4);
      apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
      wait_pclk(4);
      tb_check(apb.bus.irq === 1'b0, "irq_o high with the stall cleared and STALL_TIMEOUT 0xFFFF");
      target = p_ck.edges + 40;
      apb.write(KT_PTS_REG_TIMEOUT, 32'(64'(calib) + (target - set_edge)));
      write_at(target + 64'(offsets[i]), KT_PTS_REG_INT_STATUS, 32'(1) << (8 + KT_PTS_INT_STALLED));
      wait_pclk(3);
      read_int_status(events);
      exp = offsets[i] != 1;
      tb_check(events[8 + KT_PTS_INT_STALLED] == exp,
               $sformatf("stall event %b after a write of 1 %0d cycles from its set, expected %b",
                         events[8 + KT_PTS_INT_STALLED], offsets[i], exp));
      tb_check(irq_at[target + 1] == 1'b0 && irq_at[target + 2] == 1'b1 ||
               offsets[i] == 1,
               $sformatf("irq_o %b %b around the stall event, expected 0 1", irq_at[target + 1],
                         irq_at[target + 2]));
    end
    apb.write(KT_PTS_REG_TIMEOUT, 32'd256);
    rx_ck.stop = 1'b0;
    wait (!rx_ck.stopped);
    wait_trips(1, 3);
    apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
    apb.write(KT_PTS_REG_INT_ENABLE, 32'd0);
    check_running(1, "after the stall");
  endtask

  // A short timeout shows both mirrors stalled between copies
  task short_timeout();
    bit [31:0] status;
    bit [31:0] events;
    bit        seen_stall[2];
    apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
    apb.write(KT_PTS_REG_TIMEOUT, 32'd0);
    seen_stall = '{1'b0, 1'b0};
    repeat (40) begin
      read_status(status);
      for (int c = 0; c < 2; c++) if (stalled(status, c)) seen_stall[c] = 1'b1;
      wait_pclk(urange(0, 7));
    end
    read_int_status(events);
    apb.write(KT_PTS_REG_TIMEOUT, 32'd256);
    tb_check(seen_stall[0] && seen_stall[1] && events[6] && events[14],
             $sformatf("STALL_TIMEOUT 0: stalled seen %b %b, stall events %b %b", seen_stall[0],
                       seen_stall[1], events[6], events[14]));
    wait_trips(0, 2);
    wait_trips(1, 2);
    apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
    wait_trips(0, 2);
    wait_trips(1, 2);
    read_status(status);
    read_int_status(events);
    tb_check(!stalled(status, 0) && !stalled(status, 1) &&
             events[6] == 1'b0 && events[14] == 1'b0,
             $sformatf("STALL_TIMEOUT 256: STATUS %h INT_STATUS %h", status, events));
  endtask

  // STAMP_LO holds the rest of its stamp while new stamps land
  task last_stamp_hold();
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] flags;
    bit [31:0] again;
    traffic_on(0);
    traffic_on(1);
    wait_edges(0, 300);
    repeat (60) begin
      int c;
      c = urange(0, 1);
      apb.read(any_low(chan_base(c) + KT_PTS_OFS_STAMP_LO), lo);
      wait_pclk(urange(0, 3 * trip_pclk(c)));
      apb.read(any_low(chan_base(c) + KT_PTS_OFS_STAMP_HI), hi);
      apb.read(any_low(chan_base(c) + KT_PTS_OFS_STAMP_FLAGS), flags);
      apb.read(any_low(chan_base(c) + KT_PTS_OFS_STAMP_HI), again);
      tb_check(emitted_has(c, {hi, lo}, flags[3:0]) && flags[31:4] == 0 && again == hi,
               $sformatf("%s last stamp read as %h flags %h (high word again %h) was never made",
                         ch[c].name, {hi, lo}, flags, again));
    end
    quiet_both();
    for (int c = 0; c < 2; c++) apb.check_last_stamp(c);
  endtask

  task registers();
    set_clocks(64'(urange(2_560_000, 20_000_000)), real'(urange(-100, 100)));
    start_watch();
    start();
    reset_values();
    read_write();
    for (int c = 0; c < 2; c++)
      retune(c, 1'b0, 1'b1, random_delay(), 7'(urange(0, 127)), real'(urange(-100, 100)), 0);
    counter_clear();
    events_and_irq();
    short_timeout();
    stall_set_wins();
    last_stamp_hold();
    finish();
  endtask

  // ==========================================================================
  // status_copies
  // ==========================================================================
  // Reads back to back around the status copy that carries one new stamp.
  // That copy sets the STARTS event, which reaches irq_o one pclk cycle
  // after INT_STATUS, so irq_o gives the edge at which the event was set.
  // The specification does not say whether the event is set at the copy's
  // landing edge or one edge later, so a read whose setup phase ends at the
  // event edge may return either copy. Every read before it must return the
  // copy before, every read after it the copy after, and a STAMP_LO read
  // must hold the high word and flags of the same stamp. Consecutive stamps
  // alternate lanes, so a holding register loaded from the other copy shows
  // in the flags.
  task landing_reads(input int c, input int trials);
    bit [31:0]       value;
    bit [31:0]       word_hi;
    bit [31:0]       word_flags;
    bit [31:0]       reads[$];
    bit [31:0]       highs[$];
    bit [31:0]       flag_words[$];
    longint unsigned ends[$];
    bit [63:0]       old_stamp;
    bit [3:0]        old_flags;
    bit [31:0]       old_count;
    bit [11:0]       addr;
    longint unsigned first_irq;
    longint unsigned event_edge;
    bit              stamp_reads;
    bit              was_new;
    int              event_reads[2];

    quiet_both();
    apb.write(KT_PTS_REG_INT_ENABLE, 32'(1) << (8 * c + CNT_STARTS));
    event_reads = '{0, 0};
    for (int t = 0; t < trials; t++) begin
      stamp_reads = t[0];
      addr        = chan_base(c) + (stamp_reads ? KT_PTS_OFS_STAMP_LO : KT_PTS_OFS_STARTS);
      apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
      apb.read(chan_base(c) + KT_PTS_OFS_STARTS, old_count);
      tb_check(old_count == ch[c].counter_expected(CNT_STARTS),
               $sformatf("%s STARTS %0d before the landing reads, expected %0d", ch[c].name,
                         old_count, ch[c].counter_expected(CNT_STARTS)));
      old_stamp = ch[c].last_stamp;
      old_flags = ch[c].last_flags;
      wait_pclk(urange(0, 2));
      ch[c].frame(64, t[1] ? 'h33 : 'h78, 2);

      // reads until a few edges after the event
      reads.delete();
      highs.delete();
      flag_words.delete();
      ends.delete();
      first_irq = 0;
      while (reads.size() < 200) begin
        apb.read(addr, value);
        ends.push_back(apb.setup_end);
        reads.push_back(value);
        if (stamp_reads) begin
          apb.read(chan_base(c) + KT_PTS_OFS_STAMP_HI, word_hi);
          apb.read(chan_base(c) + KT_PTS_OFS_STAMP_FLAGS, word_flags);
          highs.push_back(word_hi);
          flag_words.push_back(word_flags);
        end
        if (first_irq == 0) begin
          for (longint unsigned e = ends[0]; e <= p_ck.edges; e++) begin
            if (irq_at.exists(e) && irq_at[e]) begin
              first_irq = e;
              break;
            end
          end
        end else if (ends[$] > first_irq + 4) begin
          break;
        end
      end
      tb_check(first_irq != 0, $sformatf("%s: no STARTS event within %0d reads of a stamp",
                                         ch[c].name, reads.size()));
      if (first_irq == 0) continue;
      quiet(c);

      // irq_o is sampled at the edge after the cycle it is high in
      event_edge = first_irq - 2;
      was_new    = 1'b0;
      foreach (reads[i]) begin
        bit is_old;
        bit is_new;
        if (ends[i] == event_edge - 1) event_reads[0]++;
        if (ends[i] == event_edge) event_reads[1]++;
        if (stamp_reads) begin
          is_old = {highs[i], reads[i]} == old_stamp && flag_words[i] == {28'd0, old_flags};
          is_new = {highs[i], reads[i]} == ch[c].last_stamp &&
                   flag_words[i] == {28'd0, ch[c].last_flags};
        end else begin
          is_old = reads[i] == old_count;
          is_new = reads[i] == old_count + 1;
        end
        tb_check((is_old && ends[i] <= event_edge && !was_new) ||
                 (is_new && ends[i] >= event_edge),
                 $sformatf("%s %s read with its setup phase ending at pclk edge %0d: %s, the copy set its event at edge %0d",
                           ch[c].name, stamp_reads ? "STAMP_LO" : "STARTS", ends[i],
                           is_old ? "the copy before" : is_new ? "the copy after" :
                           $sformatf("%h, %s", reads[i], stamp_reads ? "no whole stamp" : "no count"),
                           event_edge));
        was_new = was_new || is_new;
      end
    end
    tb_check(event_reads[0] > 0 && event_reads[1] > 0,
             $sformatf("%s: %0d reads with the setup phase ending one edge before the STARTS event, %0d at it",
                       ch[c].name, event_reads[0], event_reads[1]));
    $display("%s: %s: %0d reads with the setup phase ending one edge before the STARTS event, %0d at it",
             test_name, ch[c].name, event_reads[0], event_reads[1]);
    apb.write(KT_PTS_REG_INT_ENABLE, 32'd0);
    apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
  endtask

  // The channel reset is asserted by a channel edge inside the access phase
  // of a STATUS read. IN_RESET is set at once, so a read that took its data
  // at the end of its setup phase returns it clear.
  task reset_in_access(input int c, input int trials);
    bit [31:0]       status;
    longint unsigned setup_edge;
    longint unsigned setup_fs;
    longint unsigned assert_fs;
    int              hits;

    quiet_both();
    hits = 0;
    for (int t = 0; t < trials; t++) begin
      wait_pclk(urange(1, 4));
      fork
        read_status(status);
        begin
          @(posedge p_ck.clk);
          @(posedge p_ck.clk);
          setup_edge = p_ck.edges;
          setup_fs   = p_ck.edge_fs;
          ch[c].ck.reset_assert();
          assert_fs = ch[c].ck.edge_fs;
        end
      join
      if (setup_edge == apb.setup_end && assert_fs > setup_fs &&
          assert_fs < setup_fs + p_ck.period_fs) begin
        hits++;
        tb_check(!status[8 * c + KT_PTS_ST_IN_RESET],
                 $sformatf("%s reset asserted %0d fs into the access phase of a STATUS read: STATUS %h",
                           ch[c].name, assert_fs - setup_fs, status));
      end
      read_status(status);
      tb_check(status[8 * c + KT_PTS_ST_IN_RESET],
               $sformatf("%s in reset: STATUS %h", ch[c].name, status));
      wait_pclk(urange(1, 10));
      ch[c].ck.reset_release();
      wait_trips(c, 3);
      check_running(c, "after a reset inside a read");
    end
    tb_check(hits > 0, $sformatf("%s: no reset inside the access phase of a read in %0d trials",
                                   ch[c].name, trials));
    $display("%s: %s: %0d of %0d resets asserted inside the access phase of a STATUS read",
             test_name, ch[c].name, hits, trials);
  endtask

  // Both channel clocks stopped for longer than the stall count can hold.
  // A count that wrapped would let STALLED fall, and its next rise would set
  // the stall event again, which the sticky bit keeps even between reads.
  task stall_saturation(input longint unsigned cycles);
    longint unsigned p0;
    longint unsigned cleared;
    longint unsigned deadline;
    bit [31:0]       status;
    bit [31:0]       events;
    bit              both;
    int              reads;
    int              low_reads;
    int              irq_edges;

    quiet_both();
    set_pclk(64'd2_000_000);
    wait_trips(0, 2);
    apb.write(KT_PTS_REG_TIMEOUT, 32'h0000_FFFF);
    apb.write(KT_PTS_REG_INT_ENABLE, 32'(1) << KT_PTS_INT_STALLED |
                                     32'(1) << (8 + KT_PTS_INT_STALLED));
    apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
    for (int c = 0; c < 2; c++) ch[c].ck.stop = 1'b1;
    wait (tx_ck.stopped && rx_ck.stopped);
    p0 = p_ck.edges;

    // both stall after STALL_TIMEOUT cycles, and their events are cleared
    deadline = p0 + 64'h1_0000 + 64'(2 * trip_pclk(0)) + 100;
    do begin
      wait_pclk(50);
      read_status(status);
      both = stalled(status, 0) && stalled(status, 1);
    end while (!both && p_ck.edges < deadline);
    tb_check(both, $sformatf("STATUS %h %0d pclk cycles after both channel clocks stopped", status,
                             p_ck.edges - p0));
    read_int_status(events);
    tb_check(events[KT_PTS_INT_STALLED] && events[8 + KT_PTS_INT_STALLED] && apb.bus.irq === 1'b1,
             $sformatf("INT_STATUS %h irq_o %b once both channels stalled", events, apb.bus.irq));
    apb.write(KT_PTS_REG_INT_STATUS, 32'hFFFF_FFFF);
    cleared = p_ck.edges;

    // STALLED stays high past any wrap of the count, whatever the timeout
    reads     = 0;
    low_reads = 0;
    while (p_ck.edges < p0 + cycles) begin
      wait_pclk(urange(200, 2000));
      if (urange(0, 9) == 0) apb.write(KT_PTS_REG_TIMEOUT, (urange(0, 1) != 0) ? 32'h0000_FFFF : $urandom);
      read_status(status);
      reads++;
      if (!stalled(status, 0) || !stalled(status, 1)) low_reads++;
    end
    apb.write(KT_PTS_REG_TIMEOUT, 32'h0000_FFFF);
    read_status(status);
    read_int_status(events);
    irq_edges = 0;
    for (longint unsigned e = cleared + 3; e <= p_ck.edges; e++)
      if (irq_at.exists(e) && irq_at[e]) irq_edges++;
    tb_check(low_reads == 0 && stalled(status, 0) && stalled(status, 1),
             $sformatf("STALLED low in %0d of %0d reads over %0d pclk cycles without a status copy",
                       low_reads, reads + 1, p_ck.edges - p0));
    tb_check(events[KT_PTS_INT_STALLED] == 1'b0 && events[8 + KT_PTS_INT_STALLED] == 1'b0 &&
             irq_edges == 0,
             $sformatf("stall events %b %b and irq_o high in %0d cycles after %0d pclk cycles without a status copy",
                       events[14], events[6], irq_edges, p_ck.edges - p0));
    tb_note($sformatf("both channel clocks stopped for %0d pclk cycles, %0d STATUS reads",
                      p_ck.edges - p0, reads + 1));

    // the next copy clears the stall and raises no event
    for (int c = 0; c < 2; c++) ch[c].ck.stop = 1'b0;
    wait (!tx_ck.stopped && !rx_ck.stopped);
    wait_trips(0, 2);
    wait_trips(1, 2);
    read_status(status);
    read_int_status(events);
    tb_check(!stalled(status, 0) && !stalled(status, 1) && events == 0,
             $sformatf("STATUS %h INT_STATUS %h after the channel clocks restarted", status, events));
    apb.write(KT_PTS_REG_INT_ENABLE, 32'd0);
    apb.write(KT_PTS_REG_TIMEOUT, 32'd256);
    check_running(0, "after the long stall");
    check_running(1, "after the long stall");
  endtask

  task status_copies();
    set_clocks(pick_pclk(), real'(urange(-100, 100)));
    start_watch();
    start();
    for (int c = 0; c < 2; c++)
      retune(c, urange(0, 1) != 0, 1'b1, random_delay(), 7'(urange(0, 127)),
             real'(urange(-100, 100)), random_marker_period());
    landing_reads(0, 40);
    landing_reads(1, 40);
    set_pclk(64'(urange(6_000_000, 20_000_000)));
    reset_in_access(0, 6);
    reset_in_access(1, 6);
    stall_saturation(64'd300_000);
    for (int c = 0; c < 2; c++) traffic_on(c);
    wait_edges(0, 2000);
    finish();
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  virtual task run(input string name);
    case (name)
      "clocks": begin
        watchdog(2000.0);
        clocks();
      end
      "resets": begin
        watchdog(2000.0);
        resets();
      end
      "registers": begin
        watchdog(2000.0);
        registers();
      end
      "status_copies": begin
        watchdog(3000.0);
        status_copies();
      end
      default: super.run(name);
    endcase
  endtask
endclass
