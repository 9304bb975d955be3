// ============================================================================
// tb_pts_tests_error.svh : line error tests
// ============================================================================
class tb_pts_tests_error extends tb_pts_tests;

  typedef struct {
    longint unsigned point_edge;
    bit [3:0]        flags;
    bit              after_gap;     // the cycle before the point block had valid low
    bit [63:0]       stamp;
  } tb_seen_t;

  // Tap and stamp outputs as the block sampled them, by channel edge
  tb_seen_t        seen[2][$];
  longint unsigned mark_edges[2][$];
  bit              valid_ring[2][64];
  bit              align_last[2];
  longint unsigned align_rise[2];

  // Expected values of the directed checks
  int unsigned     want_cnt[2][NUM_CNT];

  function new(input virtual tb_pts_clk_if txc, input virtual tb_pts_clk_if rxc,
               input virtual tb_pts_clk_if pc, input virtual tb_pts_tap_if txt,
               input virtual tb_pts_tap_if rxt, input virtual tb_pts_apb_if bus,
               input int unsigned s);
    super.new(txc, rxc, pc, txt, rxt, bus, s);
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  task monitor(input int c);
    virtual tb_pts_clk_if ck;
    virtual tb_pts_tap_if t;
    tb_seen_t             r;
    longint unsigned      e;
    ck = ch[c].ck;
    t  = ch[c].tap;
    forever begin
      @(posedge ck.clk);
      e = ck.edges;
      valid_ring[c][6'(e)] = (t.valid === 1'b1);
      if (t.mark === 1'b1) mark_edges[c].push_back(e);
      if (t.align === 1'b1 && !align_last[c]) align_rise[c] = e;
      align_last[c] = (t.align === 1'b1);
      if (t.stamp_valid === 1'b1 && ck.rst_n === 1'b1) begin
        r.point_edge = e - 64'(LATENCY);
        r.flags      = t.stamp_flags;
        r.after_gap  = !valid_ring[c][6'(e - 64'(LATENCY) - 1)];
        r.stamp      = t.stamp;
        seen[c].push_back(r);
      end
    end
  endtask

  function void start_monitors();
    fork
      monitor(0);
      monitor(1);
    join_none
  endfunction

  // ==========================================================================
  // Tap control
  // ==========================================================================
  // Returns just after a channel edge, once the driver has put the next
  // cycle on the tap. That cycle is sampled by edge ck.edges + 1.
  task wait_cur(input int c);
    @(posedge ch[c].ck.clk);
    #0.001;
  endtask

  function longint unsigned cur_edge(input int c);
    return ch[c].ck.edges + 1;
  endfunction

  // Replaces the cycle on the tap. The testbench's own copy is replaced too,
  // and the stamps near it are kept out of the line check.
  function void poke(input int c, input bit valid, input bit [1:0] header,
                     input longint unsigned payload, input bit align);
    tb_pts_chan_env env;
    env = ch[c];
    env.cur.valid    = valid;
    env.cur.header   = header;
    env.cur.payload  = payload;
    env.cur.align    = align;
    env.cur.block_id = '1;
    env.cur.tainted  = 1'b1;
    env.taint_recent();
    env.tap.valid   = valid;
    env.tap.header  = header;
    env.tap.payload = payload;
    env.tap.align   = align;
  endfunction

  task wait_line_empty(input int c);
    int n;
    n = 0;
    while (kpm_line_pending(ch[c].line) != 0 && n < 20000) begin
      wait_cur(c);
      n++;
    end
  endtask

  task wait_quiet(input int c);
    int n;
    wait_line_empty(c);
    n = 0;
    while (!ch[c].idle() && n < 20000) begin
      wait_cur(c);
      n++;
    end
    wait_edges(c, LATENCY + 4);
  endtask

  // Waits for the cycle before the one with line slot `slot`
  task wait_slot(input int c, input int slot);
    int n;
    n = 0;
    do begin
      wait_cur(c);
      n++;
    end while (ch[c].cur.line_slot != 32'((slot + 79) % 80) && n < 1000);
    if (n >= 1000) tb_error($sformatf("%s: line slot %0d never came", ch[c].name, slot));
  endtask

  // ==========================================================================
  // Directed checks on the stamps seen
  // ==========================================================================
  // Every stamp with its point block in [from, to) must carry UNLOCKED as
  // given. Returns the number of stamps looked at.
  function int check_unlocked(input int c, input longint unsigned from, input longint unsigned to,
                              input bit want, input string label);
    int n;
    n = 0;
    for (int i = 0; i < seen[c].size(); i++) begin
      if (seen[c][i].point_edge >= from && seen[c][i].point_edge < to) begin
        n++;
        tb_check(seen[c][i].flags[1] == want,
                 $sformatf("%s %s: stamp with point block in edge %0d has flags %b, UNLOCKED should be %0b (window %0d to %0d)",
                           ch[c].name, label, seen[c][i].point_edge, seen[c][i].flags, want,
                           from, to));
      end
    end
    return n;
  endfunction

  function bit mark_at(input int c, input longint unsigned e);
    for (int i = 0; i < mark_edges[c].size(); i++) if (mark_edges[c][i] == e) return 1'b1;
    return 1'b0;
  endfunction

  function longint unsigned first_mark_from(input int c, input longint unsigned e);
    for (int i = 0; i < mark_edges[c].size(); i++) if (mark_edges[c][i] >= e) return mark_edges[c][i];
    return '1;
  endfunction

  // Stamps seen since index `from`, against the flags expected in order
  function void expect_flags(input int c, input int from, input bit [3:0] want[$],
                             input string label);
    string got;
    string exp;
    got = "";
    exp = "";
    for (int i = from; i < seen[c].size(); i++) got = {got, $sformatf(" %b", seen[c][i].flags)};
    foreach (want[i]) exp = {exp, $sformatf(" %b", want[i])};
    tb_check(seen[c].size() - from == want.size() && got == exp,
             $sformatf("%s %s: stamps with flags {%s }, expected {%s }", ch[c].name, label, got,
                       exp));
    foreach (want[i]) begin
      want_cnt[c][CNT_STARTS]++;
      if (want[i][1]) want_cnt[c][CNT_UNLOCK]++;
      if (want[i][3]) want_cnt[c][CNT_PTERR]++;
    end
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  function bit [11:0] counter_addr(input int c, input int index);
    return ((c != 0) ? KT_PTS_REG_RX_BASE : KT_PTS_REG_TX_BASE) + 12'(4 * index);
  endfunction

  // Lets every status copy settle before a read that must be exact
  task settle_status(input int c);
    wait_landing(c);
    wait_landing(c);
  endtask

  task expect_counter(input int c, input int index, input string label);
    bit [31:0] value;
    apb.read(counter_addr(c, index), value);
    tb_check(value == want_cnt[c][index],
             $sformatf("%s %s: %s reads %0d, expected %0d", ch[c].name, label, CNT_NAMES[index],
                       value, want_cnt[c][index]));
  endtask

  task clear_counts(input int c);
    apb.clear_counters(c != 0 ? 2'b10 : 2'b01);
    settle_status(c);
    for (int i = 0; i < NUM_CNT; i++) want_cnt[c][i] = 0;
  endtask

  // Polls the LOCK level until it reads as given, for a few round trips
  task expect_lock(input int c, input bit want, input string label);
    bit [31:0]       value;
    longint unsigned deadline_fs;
    deadline_fs = p_ck.now_fs() + 64 * p_ck.period_fs + 64 * ch[c].ck.period_fs;
    do apb.read(KT_PTS_REG_STATUS, value);
    while (value[8 * c + KT_PTS_ST_LOCK] != want && p_ck.now_fs() < deadline_fs);
    tb_check(value[8 * c + KT_PTS_ST_LOCK] == want,
             $sformatf("%s %s: STATUS %h, LOCK should be %0b", ch[c].name, label, value, want));
  endtask

  // Stamps made so far, and those on their way, against the frame starts
  // the testbench's decoder has passed on
  function void check_pairing(input int c);
    tb_pts_cand k;
    if (ch[c].cands.size() != 1) return;
    k = ch[c].cands[0];
    tb_check(ch[c].stamps + k.lost + k.pend.size() + int'(k.start_pending) == k.passes,
             $sformatf("%s: %0d stamps and %0d on their way for %0d frame starts passed on",
                       ch[c].name, ch[c].stamps, k.pend.size() + int'(k.start_pending), k.passes));
  endfunction

  // ==========================================================================
  // marks
  // ==========================================================================
  // A stray mark at slot k leaves lock until the line mark after next
  task stray_mark(input int c, input int k, input bit place_start);
    longint unsigned at;
    longint unsigned relock;
    wait_slot(c, k);
    ch[c].force_mark = 1;
    at     = cur_edge(c) + 1;
    relock = at + 64'(160 - k);
    if (place_start) begin
      // start at slot k + 12, point block 13 cycles after the stray mark
      wait_slot(c, k + 12);
      ch[c].frame(urange(20, 60), ch[c].random_start_type(), 4);
    end
    wait_edges(c, 160 - k + 120);
    tb_check(mark_at(c, at) && mark_at(c, at + 64'(80 - k)) && mark_at(c, relock),
             $sformatf("%s stray mark at slot %0d: marks not at edges %0d, %0d and %0d", ch[c].name,
                       k, at, at + 64'(80 - k), relock));
    if (place_start) begin
      int n;
      n = 0;
      for (int i = 0; i < seen[c].size(); i++) begin
        if (seen[c][i].point_edge == at + 13) begin
          n++;
          tb_check(seen[c][i].flags[1],
                   $sformatf("%s stray mark at slot %0d: point block at slot %0d stamped with flags %b",
                             ch[c].name, k, k + 13, seen[c][i].flags));
        end
      end
      tb_check(n == 1, $sformatf("%s stray mark: %0d stamps with the point block 13 cycles later",
                                 ch[c].name, n));
    end
    void'(check_unlocked(c, at, relock, 1'b1, "after a stray mark"));
    void'(check_unlocked(c, relock, relock + 100, 1'b0, "after relock"));
    want_cnt[c][CNT_MISPL] += 2;
  endtask

  // Drops `n` line marks in a row; the count stays right, so the next mark
  // relocks at once
  task missing_marks(input int c, input int n, input bit poll);
    longint unsigned at;
    longint unsigned relock;
    wait_slot(c, 70);
    ch[c].drop_mark = n;
    at = cur_edge(c) + 64'(80 - int'(ch[c].cur.line_slot));
    if (poll) begin
      wait_edges(c, 100);
      expect_lock(c, 1'b0, "marks missing");
    end
    while (ch[c].drop_mark != 0) wait_cur(c);
    wait_edges(c, 80 + 120);
    relock = at + 64'(80 * n);
    tb_check(!mark_at(c, at) && mark_at(c, relock),
             $sformatf("%s missing marks: a mark at edge %0d or none at %0d", ch[c].name, at,
                       relock));
    void'(check_unlocked(c, at, relock, 1'b1, "after a missing mark"));
    void'(check_unlocked(c, relock, relock + 100, 1'b0, "after relock"));
    want_cnt[c][CNT_MISS] += n;
  endtask

  // The codeword restarts k cycles after its old slot 0, alignment valid
  // staying high
  task jump_phase(input int c, input int k);
    longint unsigned at;
    longint unsigned relock;
    ch[c].line_mode(1'b0, ch[c].line_scramble, ch[c].marker_period);
    do wait_cur(c); while (signed'(ch[c].cur.line_slot) >= 0);
    at = cur_edge(c);
    repeat (k - 1) wait_cur(c);
    ch[c].line_mode(1'b1, ch[c].line_scramble, ch[c].marker_period);
    relock = at + 64'(k + 80);
    wait_edges(c, k + 80 + 120);
    tb_check(!mark_at(c, at) && mark_at(c, at + 64'(k)) && mark_at(c, relock),
             $sformatf("%s phase jump by %0d: marks not as planned from edge %0d", ch[c].name, k,
                       at));
    void'(check_unlocked(c, at, relock, 1'b1, "after a phase jump"));
    void'(check_unlocked(c, relock, relock + 100, 1'b0, "after relock"));
    want_cnt[c][CNT_MISPL]++;
    want_cnt[c][CNT_MISS]++;
  endtask

  // Alignment valid low while the codeword phase moves: the tracker starts
  // over, the first mark synchronizes and the second locks
  task realign(input int c, input int k);
    longint unsigned first;
    ch[c].hold_align_low = 1'b1;
    ch[c].line_mode(1'b0, ch[c].line_scramble, ch[c].marker_period);
    do wait_cur(c); while (signed'(ch[c].cur.line_slot) >= 0);
    repeat (k) wait_cur(c);
    ch[c].line_mode(1'b1, ch[c].line_scramble, ch[c].marker_period);
    wait_edges(c, urange(1, 120));
    ch[c].hold_align_low = 1'b0;
    wait_edges(c, 2);
    first = first_mark_from(c, align_rise[c]);
    wait_edges(c, 80 + 80 + 140);
    first = first_mark_from(c, align_rise[c]);
    tb_check(mark_at(c, first + 80),
             $sformatf("%s realignment: no mark 80 cycles after edge %0d", ch[c].name, first));
    void'(check_unlocked(c, align_rise[c], first + 80, 1'b1, "after realignment"));
    void'(check_unlocked(c, first + 80, first + 180, 1'b0, "after relock"));
  endtask

  // A point block at block 0 of its group, a stray mark `mark_after` cycles
  // later and the group's only control block `control_after` cycles later.
  // The mark moves the count, not the group, so x is 1 while the control
  // block is inside the four cycles from the point block. The tracker is
  // locked at the point block, so the stamp is exact.
  task mark_in_group(input int c, input int mark_after, input int control_after);
    int              from;
    int              group;
    int              stray_slot;
    bit              lane4;
    bit              x;
    longint unsigned point_edge;
    longint unsigned time_value;
    string           label;

    label = $sformatf("stray mark %0d and control block %0d cycles after a point block at block 0",
                      mark_after, control_after);
    lane4 = urange(0, 1) != 0;
    x     = control_after <= 3;
    group = urange(2, 18);
    from  = seen[c].size();
    wait_slot(c, 4 * group - 1);
    ch[c].raw(2'b10, ch[c].start_payload(lane4 ? 8'h33 : 8'h78));
    ch[c].raw(2'b01, urand64());
    for (int k = 1; k <= 3; k++) ch[c].raw((k == control_after) ? 2'b10 : 2'b01,
                                           (k == control_after) ? 64'h1E : urand64());
    ch[c].raw(2'b10, 64'h1E);
    wait_cur(c);
    wait_cur(c);
    point_edge = cur_edge(c);
    tb_check(ch[c].cur.line_slot == 32'(4 * group),
             $sformatf("%s %s: point block at line slot %0d, planned %0d", ch[c].name, label,
                       signed'(ch[c].cur.line_slot), 4 * group));
    if (mark_after == 1) ch[c].force_mark = 1;
    wait_cur(c);
    time_value = ch[c].cur.time_value;
    if (mark_after > 1) begin
      repeat (mark_after - 2) wait_cur(c);
      ch[c].force_mark = 1;
    end
    stray_slot = 4 * group + mark_after;
    wait_edges(c, 160 - stray_slot + 120);
    expect_flags(c, from, '{lane4 ? FLAG_LANE4 : 4'b0000}, label);
    expect_stamp(c, from, point_edge,
                 spec_value(c != 0, time_value, apb.delay[c],
                            spec_count(c != 0, spec_delta(1'b1, 4 * group, lane4, x),
                                       int'(ch[c].phase))), label);
    want_cnt[c][CNT_MISPL] += 2;
  endtask

  // Starts at slot 79, their point blocks after the marker slots of the
  // next codeword when it carries them
  task marker_starts(input int c, input int n);
    for (int i = 0; i < n; i++) begin
      wait_slot(c, 79);
      ch[c].frame(urange(8, 40), ch[c].random_start_type(), 2);
    end
    wait_quiet(c);
  endtask

  task marks();
    int across[2];
    set_clocks(64'(urange(2_000_000, 8_000_000)), real'(urange(-100, 100)));
    start();
    start_monitors();
    for (int c = 0; c < 2; c++) begin
      retune(c, 1'b1, 1'b1, random_delay(), 7'(urange(0, 127)), real'(urange(-100, 100)), 2);
      ch[c].short_pct = 80;
      ch[c].idle_hi   = 3;
      ch[c].raw_pct   = 20;
      ch[c].traffic   = 1'b1;
    end
    wait_edges(0, 300);

    for (int c = 0; c < 2; c++) begin
      // lock once alignment rises: the second mark locks
      begin
        longint unsigned first;
        int              n;
        first = first_mark_from(c, align_rise[c]);
        n = check_unlocked(c, align_rise[c], first + 80, 1'b1, "before lock");
        tb_check(n > 0, $sformatf("%s: no stamp before lock", ch[c].name));
        n = check_unlocked(c, first + 80, first + 200, 1'b0, "after lock");
        tb_check(n > 0, $sformatf("%s: no stamp after lock", ch[c].name));
      end
      expect_lock(c, 1'b1, "locked");
      clear_counts(c);

      // design review case: stray mark 37 cycles into a codeword, point block 13 later
      ch[c].traffic = 1'b0;
      wait_quiet(c);
      stray_mark(c, 37, 1'b1);

      // the same in mid-traffic, at random slots
      ch[c].traffic = 1'b1;
      repeat (6) stray_mark(c, urange(1, 79), 1'b0);
      missing_marks(c, 1, 1'b0);
      missing_marks(c, urange(2, 3), 1'b0);
      jump_phase(c, urange(1, 79));
      realign(c, urange(1, 79));
      jump_phase(c, urange(1, 79));
      ch[c].traffic = 1'b0;
      wait_quiet(c);

      // lock seen through the register file
      missing_marks(c, 12, 1'b1);
      expect_lock(c, 1'b1, "relocked");

      // stray marks inside the group of an exact stamp
      for (int k = 1; k <= 3; k++)
        for (int j = k; j <= 4; j++) mark_in_group(c, k, j);
      tb_check(ch[c].cut_groups >= 6,
               $sformatf("%s: %0d exact stamps with x = 1 after a stray mark inside the group",
                         ch[c].name, ch[c].cut_groups));

      marker_starts(c, 16);
      settle_status(c);
      expect_counter(c, CNT_MISPL, "mark errors");
      expect_counter(c, CNT_MISS, "mark errors");
    end

    // both channels under traffic for the rest
    for (int c = 0; c < 2; c++) ch[c].traffic = 1'b1;
    wait_edges(0, 3000);
    for (int c = 0; c < 2; c++) begin
      across[c] = 0;
      for (int i = 0; i < seen[c].size(); i++) if (seen[c][i].after_gap && (seen[c][i].flags & FLAG_ANY) == 0) across[c]++;
      tb_check(across[c] > 0, $sformatf("%s: no exact stamp with marker slots before its point block",
                                        ch[c].name));
      $display("%s: %s: %0d exact stamps with marker slots before the point block", test_name,
               ch[c].name, across[c]);
    end
    finish();
  endtask

  // ==========================================================================
  // align_episodes
  // ==========================================================================
  // A block with header 2'b10 whose type reads as `btype` when descrambled
  // against zeros, as the first valid slot after a restart is
  function longint unsigned fresh_block(input bit [7:0] btype);
    longint unsigned value;
    value      = urand64();
    value[7:0] = btype;
    return value;
  endfunction

  // Alignment valid low for `n` cycles. With `gap` the slots are lost too,
  // as on a loss of block lock; without it the slots go on, as under hi_ber.
  // A slot read against a restarted descrambler is given an idle type so
  // that no start appears by chance, except at index `start_at`.
  // Returns at the cycle after the episode, not yet sampled.
  task episode(input int c, input int n, input bit gap, input int start_at,
               input bit [7:0] start_type);
    bit              first;
    bit              valid;
    bit [1:0]        header;
    longint unsigned payload;
    first = 1'b1;
    for (int i = 0; i < n; i++) begin
      wait_cur(c);
      valid   = ch[c].cur.valid;
      header  = ch[c].cur.header;
      payload = ch[c].cur.payload;
      if (gap) begin
        valid   = 1'b0;
        header  = 2'(urange(0, 3));
        payload = urand64();
      end else if (i == start_at) begin
        header  = 2'b10;
        payload = fresh_block(start_type);
      end else if (i == start_at + 1) begin
        header  = 2'b01;
      end else if (!first && header == 2'b10) begin
        // the first slot of the stretch is read against the old history
        payload = fresh_block(8'h1E);
      end
      if (valid) first = 1'b0;
      poke(c, valid, header, payload, 1'b0);
    end
    wait_cur(c);
  endtask

  // Keeps the line's payload, so the descrambler stays in step with it
  function void set_header(input int c, input bit [1:0] header);
    poke(c, 1'b1, header, ch[c].cur.payload, ch[c].cur.align);
  endfunction

  task directed_episodes(input int c);
    int          from;
    bit [3:0]    want[$];
    bit [3:0]    none[$];
    bit [3:0]    lane;
    bit          rx;
    rx = (c != 0);

    // back-to-back starts: the receive decoder passes only the first
    from = seen[c].size();
    wait_cur(c);
    ch[c].raw(2'b10, ch[c].start_payload(8'h78));
    ch[c].raw(2'b10, ch[c].start_payload(8'h33));
    ch[c].raw(2'b01, urand64());
    ch[c].raw(2'b10, 64'h0000_0000_0000_0087);
    wait_quiet(c);
    if (rx) want = '{FLAG_PTERR};
    else want = '{FLAG_PTERR, FLAG_LANE4};
    expect_flags(c, from, want, "two start blocks in a row");

    from = seen[c].size();
    wait_cur(c);
    ch[c].raw(2'b10, ch[c].start_payload(8'h66));
    ch[c].raw(2'b10, ch[c].start_payload(8'h78));
    ch[c].raw(2'b10, ch[c].start_payload(8'h33));
    ch[c].raw(2'b01, urand64());
    ch[c].raw(2'b01, urand64());
    ch[c].raw(2'b10, 64'h0000_0000_0000_00FF);
    wait_quiet(c);
    if (rx) want = '{FLAG_PTERR | FLAG_LANE4};
    else want = '{FLAG_PTERR | FLAG_LANE4, FLAG_PTERR, FLAG_LANE4};
    expect_flags(c, from, want, "three start blocks in a row");

    // a frame after a terminate is passed again
    from = seen[c].size();
    wait_cur(c);
    ch[c].raw(2'b10, ch[c].start_payload(8'h78));
    ch[c].raw(2'b01, urand64());
    ch[c].raw(2'b10, 64'h0000_0000_0000_0087);
    ch[c].raw(2'b10, ch[c].start_payload(8'h33));
    ch[c].raw(2'b01, urand64());
    ch[c].raw(2'b10, 64'h0000_0000_0000_00CC);
    wait_quiet(c);
    expect_flags(c, from, '{4'b0000, FLAG_LANE4}, "start after a terminate");

    // start followed by a control block
    from = seen[c].size();
    wait_cur(c);
    ch[c].raw(2'b10, ch[c].start_payload(8'h66));
    wait_quiet(c);
    expect_flags(c, from, '{FLAG_PTERR | FLAG_LANE4}, "start before an idle block");

    // invalid sync headers, counted while alignment valid is high
    from = seen[c].size();
    wait_edges(c, 3);
    wait_cur(c);
    set_header(c, 2'b00);
    wait_edges(c, 5);
    wait_cur(c);
    set_header(c, 2'b11);
    want_cnt[c][CNT_BADHDR] += 2;
    wait_edges(c, 5);
    episode(c, 8, 1'b0, -1, 8'h00);
    poke(c, 1'b1, 2'b10, fresh_block(8'h1E), 1'b1);
    wait_cur(c);
    set_header(c, 2'b11);
    want_cnt[c][CNT_BADHDR]++;
    wait_edges(c, 5);
    // ... and not while it is low
    for (int i = 0; i < 6; i++) begin
      wait_cur(c);
      poke(c, 1'b1, (i % 2 != 0) ? 2'b11 : 2'b00, fresh_block(8'h1E), 1'b0);
    end
    wait_cur(c);
    poke(c, 1'b1, 2'b10, fresh_block(8'h1E), 1'b1);
    wait_quiet(c);
    expect_flags(c, from, none, "invalid sync headers");

    // start as the first slot after a restart, after hi_ber and after a gap
    for (int g = 0; g < 2; g++) begin
      from = seen[c].size();
      lane = (g != 0) ? FLAG_LANE4 : 4'b0000;
      episode(c, urange(3, 20), g[0], -1, 8'h00);
      poke(c, 1'b1, 2'b10, fresh_block((g != 0) ? 8'h66 : 8'h78), 1'b1);
      wait_cur(c);
      set_header(c, 2'b01);
      wait_quiet(c);
      expect_flags(c, from, '{FLAG_UNLOCK | lane},
                   (g != 0) ? "start first after a gap" : "start first after hi_ber");
    end

    // the slot after the first one is exact
    begin
      longint unsigned first_payload;
      longint unsigned start_block;
      from = seen[c].size();
      episode(c, urange(3, 20), 1'b1, -1, 8'h00);
      first_payload = fresh_block(8'h1E);
      poke(c, 1'b1, 2'b10, first_payload, 1'b1);
      wait_cur(c);
      start_block = urand64();
      start_block[7:0] = 8'h33 ^ first_payload[32:25] ^ first_payload[13:6];
      poke(c, 1'b1, 2'b10, start_block, 1'b1);
      wait_cur(c);
      set_header(c, 2'b01);
      wait_quiet(c);
      expect_flags(c, from, '{FLAG_LANE4}, "start second after a restart");
    end

    // starts inside hi_ber: the first slot of the stretch is still exact
    from = seen[c].size();
    wait_cur(c);
    ch[c].raw(2'b10, ch[c].start_payload(8'h78));
    ch[c].raw(2'b01, urand64());
    episode(c, 12, 1'b0, 5, 8'h33);
    poke(c, 1'b1, 2'b10, fresh_block(8'h1E), 1'b1);
    wait_quiet(c);
    if (rx) want = none;
    else want = '{FLAG_UNLOCK, FLAG_UNLOCK | FLAG_LANE4};
    expect_flags(c, from, want, "starts while alignment valid is low");

    // a start passed on is stamped when alignment falls at its point block
    from = seen[c].size();
    wait_cur(c);
    ch[c].raw(2'b10, ch[c].start_payload(8'h78));
    ch[c].raw(2'b01, urand64());
    wait_cur(c);
    episode(c, 4, 1'b0, -1, 8'h00);
    poke(c, 1'b1, 2'b10, fresh_block(8'h1E), 1'b1);
    wait_quiet(c);
    expect_flags(c, from, '{FLAG_UNLOCK}, "alignment falling at the point block");
  endtask

  // ==========================================================================
  // Starts after a descrambler restart, the tap carrying no slot in between
  // ==========================================================================
  static function bit [63:0] descramble(input bit [63:0] payload, input bit [63:0] history);
    bit [127:0] line;
    bit [63:0]  clear;
    line = {payload, history};
    for (int i = 0; i < 64; i++) clear[i] = line[64 + i] ^ line[25 + i] ^ line[6 + i];
    return clear;
  endfunction

  // A random payload whose type byte reads as `btype` after `history`
  function longint unsigned typed_block(input bit [63:0] history, input bit [7:0] btype);
    bit [63:0] value;
    bit [63:0] clear;
    value      = urand64();
    clear      = descramble(value, history);
    value[7:0] = value[7:0] ^ clear[7:0] ^ btype;
    clear      = descramble(value, history);
    if (clear[7:0] != btype)
      tb_error($sformatf("typed block %h reads as type %h, not %h", value, clear[7:0], btype));
    return value;
  endfunction

  function longint unsigned stamp_of(input int c, input bit fec, input int slot, input bit lane4,
                                     input longint unsigned time_value);
    int delta;
    delta = spec_delta(fec, slot, lane4, 1'b0);
    return spec_value(c != 0, time_value, apb.delay[c],
                      spec_count(c != 0, delta, int'(ch[c].phase)));
  endfunction

  // The stamp at `index` of those seen: its point block and its value
  function void expect_stamp(input int c, input int index, input longint unsigned point_edge,
                             input longint unsigned value, input string label);
    if (index >= seen[c].size()) begin
      tb_error($sformatf("%s %s: no stamp to check against point block %0d", ch[c].name, label,
                         point_edge));
      return;
    end
    tb_check(seen[c][index].point_edge == point_edge,
             $sformatf("%s %s: stamp %0d cycles after edge %0d, the point block was at edge %0d",
                       ch[c].name, label, LATENCY, seen[c][index].point_edge, point_edge));
    tb_check(seen[c][index].stamp == value,
             $sformatf("%s %s: stamp %h, expected %h", ch[c].name, label, seen[c][index].stamp,
                       value));
  endfunction

  static function string order(input bit second);
    if (second) return "second";
    return "first";
  endfunction

  // Puts a start on the tap in the current cycle and its point block, with
  // the line's payload, in the next one. With `second` an idle block comes
  // first. Returns the point block's edge, slot and time value.
  task start_at(input int c, input bit second, input bit [7:0] btype, input bit [63:0] history,
                output longint unsigned point_edge, output int slot,
                output longint unsigned time_value);
    bit [63:0] first;
    if (second) begin
      first = typed_block(history, 8'h1E);
      poke(c, 1'b1, 2'b10, first, 1'b1);
      wait_cur(c);
      history = first;
    end
    poke(c, 1'b1, 2'b10, typed_block(history, btype), 1'b1);
    wait_cur(c);
    point_edge = cur_edge(c);
    slot       = int'(signed'(ch[c].cur.line_slot));
    set_header(c, 2'b01);
    wait_cur(c);
    time_value = ch[c].cur.time_value;
  endtask

  // Alignment low for `low` cycles, then `idle` cycles of valid low with
  // alignment high, then the start. With RS-FEC the gap is the marker slots
  // of the next codeword, and slot 79 for a gap of five.
  task late_start(input int c, input int low, input bit gap, input int idle, input bit second,
                  input bit lane4);
    int              from;
    int              slot;
    int              quiet;
    bit              fec;
    bit [3:0]        flags;
    longint unsigned point_edge;
    longint unsigned time_value;
    string           label;

    fec   = ch[c].line_fec;
    label = $sformatf("start %s after %0d cycles of alignment low and %0d of valid low",
                      order(second), low, idle);
    if (gap) label = {label, ", no slots while low"};
    from  = seen[c].size();
    if (fec) wait_slot(c, (164 - idle - low) % 80);
    episode(c, low, gap, -1, 8'h00);

    quiet = 0;
    if (fec) begin
      while (ch[c].cur.line_slot != 32'd4) begin
        if (ch[c].cur.valid) poke(c, 1'b0, 2'(urange(0, 3)), urand64(), 1'b1);
        wait_cur(c);
        quiet++;
      end
    end else begin
      repeat (idle) begin
        poke(c, 1'b0, 2'(urange(0, 3)), urand64(), 1'b1);
        wait_cur(c);
        quiet++;
      end
    end
    if (quiet != idle) tb_error($sformatf("%s %s: %0d cycles of valid low", ch[c].name, label, quiet));

    start_at(c, second, lane4 ? 8'h33 : 8'h78, '0, point_edge, slot, time_value);
    wait_quiet(c);

    // with RS-FEC the realignment also costs the slot lock
    flags = lane4 ? FLAG_LANE4 : 4'b0000;
    if (!second || fec) flags |= FLAG_UNLOCK;
    expect_flags(c, from, '{flags}, label);
    expect_stamp(c, from, point_edge, stamp_of(c, fec, slot, lane4, time_value), label);
  endtask

  // The descrambler restarts where a BYPASS change lands, the tap carrying no
  // slot meanwhile. Lock and alignment stay, so only the restart can flag.
  task bypass_start(input int c, input bit second, input bit lane4);
    int              from;
    int              slot;
    int              target;
    bit              fec;
    bit [3:0]        flags;
    bit [7:0]        btype;
    longint unsigned point_edge;
    longint unsigned time_value;
    string           label;

    fec   = ch[c].line_fec;
    btype = lane4 ? 8'h66 : 8'h78;
    flags = lane4 ? FLAG_LANE4 : 4'b0000;
    // long enough for the tracker to relock after the last realignment
    ch[c].hold_gap = 1'b1;
    wait_edges(c, 200);

    // bypassed: the start is read as it is and is never flagged unlocked
    apb.set_mode(c, fec, 1'b1);
    wait_landing(c);
    label  = "start first after BYPASS set";
    from   = seen[c].size();
    target = 4 * urange(1, 18) + urange(0, 2);
    if (fec) wait_slot(c, target + 1);
    else wait_cur(c);
    start_at(c, 1'b0, btype, '0, point_edge, slot, time_value);
    // terminate and idle, so the receive decoder passes the next start
    poke(c, 1'b1, 2'b10, (urand64() << 8) | 64'h87, 1'b1);
    wait_cur(c);
    poke(c, 1'b1, 2'b10, (urand64() << 8) | 64'h1E, 1'b1);
    wait_quiet(c);
    expect_flags(c, from, '{flags}, label);
    expect_stamp(c, from, point_edge, stamp_of(c, fec, slot, lane4, time_value), label);

    // descrambling again: a start read against zeros is flagged
    apb.set_mode(c, fec, 1'b0);
    wait_landing(c);
    label  = $sformatf("start %s after BYPASS cleared", order(second));
    from   = seen[c].size();
    target = 4 * urange(1, 18) + urange(int'(second), 2);
    if (fec) wait_slot(c, target - int'(second));
    else wait_cur(c);
    ch[c].hold_gap = 1'b0;
    wait_cur(c);
    start_at(c, second, btype, '0, point_edge, slot, time_value);
    wait_quiet(c);
    if (!second) flags |= FLAG_UNLOCK;
    expect_flags(c, from, '{flags}, label);
    expect_stamp(c, from, point_edge, stamp_of(c, fec, slot, lane4, time_value), label);
  endtask

  task restart_episodes(input int c);
    for (int idle = 1; idle <= 5; idle++) begin
      late_start(c, 1, 1'b0, idle, 1'b0, idle[0]);
      late_start(c, urange(2, 20), urange(0, 1) != 0, idle, 1'b0, !idle[0]);
      late_start(c, urange(1, 20), urange(0, 1) != 0, idle, 1'b1, urange(0, 1) != 0);
    end
    bypass_start(c, 1'b0, 1'b0);
    bypass_start(c, 1'b0, 1'b1);
    bypass_start(c, 1'b1, urange(0, 1) != 0);
  endtask

  // ALIGN and LOCK as the register file shows them, alignment held low for
  // well over a status crossing
  task align_status(input int c);
    bit [31:0] value;
    int        other;
    other = 1 - c;
    expect_lock(c, 1'b1, "before the alignment loss");
    ch[c].hold_align_low = 1'b1;
    wait_edges(c, 60);
    settle_status(c);
    apb.read(KT_PTS_REG_STATUS, value);
    tb_check(!value[8 * c + KT_PTS_ST_ALIGN] && !value[8 * c + KT_PTS_ST_LOCK],
             $sformatf("%s alignment low: STATUS %h, ALIGN and LOCK should be 0", ch[c].name, value));
    tb_check(value[8 * other + KT_PTS_ST_ALIGN],
             $sformatf("%s alignment low: STATUS %h, ALIGN of the %s channel should be 1",
                       ch[c].name, value, ch[other].name));

    ch[c].hold_align_low = 1'b0;
    wait_edges(c, 60);
    settle_status(c);
    apb.read(KT_PTS_REG_STATUS, value);
    tb_check(value[8 * c + KT_PTS_ST_ALIGN] && value[8 * other + KT_PTS_ST_ALIGN],
             $sformatf("%s alignment back: STATUS %h, both ALIGN should be 1", ch[c].name, value));
    expect_lock(c, 1'b1, "after the alignment loss");
  endtask

  task align_episodes();
    set_clocks(64'(urange(2_000_000, 12_000_000)), real'(urange(-100, 100)));
    start();
    start_monitors();

    // directed, without RS-FEC and with the line otherwise idle
    for (int c = 0; c < 2; c++) begin
      retune(c, 1'b0, 1'b1, random_delay(), 7'(urange(0, 127)), real'(urange(-100, 100)), 0);
      wait_edges(c, 50);
      clear_counts(c);
      directed_episodes(c);
      restart_episodes(c);
      settle_status(c);
      for (int i = 0; i < NUM_CNT; i++) expect_counter(c, i, "directed line errors");
    end

    // the same restarts with RS-FEC, every codeword carrying marker slots
    for (int c = 0; c < 2; c++) begin
      retune(c, 1'b1, 1'b1, random_delay(), 7'(urange(0, 127)), real'(urange(-100, 100)), 1);
      wait_edges(c, 200);
      clear_counts(c);
      restart_episodes(c);
      settle_status(c);
      for (int i = 0; i < NUM_CNT; i++) expect_counter(c, i, "restarts with RS-FEC");
      align_status(c);
    end

    // random episodes in mid-traffic on both channels, with and without RS-FEC
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 2; c++) begin
        retune(c, s == 0, 1'b1, random_delay(), 7'(urange(0, 127)), real'(urange(-100, 100)),
               (s == 0) ? urange(2, 6) : 0);
        ch[c].traffic   = 1'b1;
        ch[c].short_pct = 70;
        ch[c].raw_pct   = 25;
      end
      for (int k = 0; k < 150; k++) begin
        int c;
        c = urange(0, 1);
        wait_edges(c, urange(5, 60));
        case (urange(0, 7))
          0, 1: ch[c].align_low = urange(1, 40);
          2: begin
            int n;
            n = urange(1, 60);
            ch[c].align_low = n;
            ch[c].gap       = n;
          end
          3: ch[c].gap = urange(1, 8);
          4: ch[c].bad_header = urange(1, 3);
          5: begin
            ch[c].align_low  = urange(2, 10);
            ch[c].bad_header = urange(1, 3);
          end
          default: begin
            repeat (urange(2, 5)) ch[c].raw(2'b10, ch[c].start_payload(8'(ch[c].random_start_type())));
            if (urange(0, 1) != 0) ch[c].raw(2'b10, 64'h1E);
            else ch[c].raw(2'b01, urand64());
          end
        endcase
        check_pairing(0);
        check_pairing(1);
      end
    end
    finish();
  endtask

  // ==========================================================================
  // fec_change
  // ==========================================================================
  // Writes the channel's FEC bit right after a line mark and returns the
  // edges of the write and of the latest landing of its copy
  task change_fec(input int c, input bit fec, output longint unsigned wrote,
                  output longint unsigned landed);
    longint unsigned t_fs;
    int              n;
    do wait_cur(c); while (!ch[c].cur.mark);
    wrote = ch[c].ck.edges;
    apb.set_mode(c, fec, 1'b0);
    t_fs = p_ck.edge_fs + 64'(bound_pclk) * p_ck.period_fs + 64'(bound_ch) * ch[c].ck.period_fs;
    n = 0;
    while (n < bound_ch || ch[c].ck.now_fs() < t_fs) begin
      wait_cur(c);
      n++;
    end
    landed = ch[c].ck.edges;
  endtask

  task fec_change();
    int in_flight[2];
    set_clocks(64'(urange(2_000_000, 4_000_000)), real'(urange(-100, 100)));
    start();
    start_monitors();
    for (int c = 0; c < 2; c++) begin
      retune(c, 1'b1, 1'b1, random_delay(), 7'(urange(0, 127)), real'(urange(-100, 100)),
             urange(2, 6));
      ch[c].traffic   = 1'b1;
      ch[c].short_pct = 90;
      ch[c].short_hi  = 16;
      ch[c].idle_hi   = 1;
      in_flight[c]    = 0;
    end
    wait_edges(0, 400);

    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 2; c++) begin
        longint unsigned wrote;
        longint unsigned landed;
        longint unsigned first;
        int              n;

        // RS-FEC off: stamps after the copy are never flagged for lock
        change_fec(c, 1'b0, wrote, landed);
        for (int i = 0; i < seen[c].size(); i++)
          if (seen[c][i].point_edge >= wrote && seen[c][i].point_edge <= landed) in_flight[c]++;
        wait_edges(c, 300);
        n = check_unlocked(c, wrote - 100, wrote, 1'b0, "before RS-FEC off");
        n = check_unlocked(c, landed + 6, landed + 300, 1'b0, "after RS-FEC off");
        tb_check(n > 0, $sformatf("%s: no stamp after RS-FEC off", ch[c].name));
        expect_lock(c, 1'b0, "RS-FEC off");

        // RS-FEC on: unlocked until two marks 80 cycles apart
        change_fec(c, 1'b1, wrote, landed);
        for (int i = 0; i < seen[c].size(); i++)
          if (seen[c][i].point_edge >= wrote && seen[c][i].point_edge <= landed) in_flight[c]++;
        wait_edges(c, 300);
        first = first_mark_from(c, landed + 1);
        n = check_unlocked(c, wrote - 100, wrote, 1'b0, "before RS-FEC on");
        if (first_mark_from(c, wrote + 2) > landed) begin
          n = check_unlocked(c, landed + 6, first + 80, 1'b1, "after RS-FEC on");
        end else begin
          n = check_unlocked(c, landed + 6, first, 1'b1, "after RS-FEC on");
          tb_note($sformatf("%s: a mark fell inside the landing window", ch[c].name));
        end
        tb_check(n > 0, $sformatf("%s: no stamp between RS-FEC on and relock", ch[c].name));
        n = check_unlocked(c, first + 80, first + 200, 1'b0, "after relock");
        tb_check(n > 0, $sformatf("%s: no stamp after relock", ch[c].name));
        expect_lock(c, 1'b1, "RS-FEC on");
      end
    end

    // RS-FEC on ahead of the line: no lock until the line sends marks
    for (int c = 0; c < 2; c++) begin
      longint unsigned wrote;
      longint unsigned landed;
      longint unsigned first;
      change_fec(c, 1'b0, wrote, landed);
      ch[c].line_mode(1'b0, 1'b1, 0);
      wait_edges(c, 200);
      apb.set_mode(c, 1'b1, 1'b0);
      wait_landing(c);
      landed = ch[c].ck.edges;
      wait_edges(c, 400);
      expect_lock(c, 1'b0, "RS-FEC on without marks");
      ch[c].line_mode(1'b1, 1'b1, urange(2, 6));
      do wait_cur(c); while (!ch[c].cur.mark);
      first = cur_edge(c);
      wait_edges(c, 300);
      void'(check_unlocked(c, landed, first + 80, 1'b1, "before the line's marks"));
      void'(check_unlocked(c, first + 80, first + 280, 1'b0, "after the line's marks"));
      expect_lock(c, 1'b1, "line marks");
    end

    for (int c = 0; c < 2; c++) begin
      tb_check(in_flight[c] > 0, $sformatf("%s: no point block inside a landing window", ch[c].name));
      $display("%s: %s: %0d point blocks inside the landing windows", test_name, ch[c].name,
               in_flight[c]);
    end
    finish();
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  virtual task run(input string name);
    case (name)
      "marks": begin
        watchdog(3000.0);
        marks();
      end
      "align_episodes": begin
        watchdog(3000.0);
        align_episodes();
      end
      "fec_change": begin
        watchdog(3000.0);
        fec_change();
      end
      default: super.run(name);
    endcase
  endtask
endclass
