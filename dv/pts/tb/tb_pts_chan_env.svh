// ============================================================================
// tb_pts_chan_env.svh : tap driver, predictors and scoreboard of one channel
// ============================================================================
class tb_pts_chan_env;
  string                name;
  bit                   receive;
  virtual tb_pts_clk_if ck;
  virtual tb_pts_tap_if tap;
  chandle               line;
  chandle               pred;

  // ==========================================================================
  // Predicted state and configuration history
  // ==========================================================================
  tb_pts_cand      cands[$];
  tb_entry_t       entries[$];
  tb_cfg_t         reg_cfg;           // register value, kept by the APB side
  bit              prst_up;
  longint unsigned pclk_period_fs = 64'd2_560_000;
  longint unsigned edge_index;
  bit              in_reset = 1'b1;
  tb_tap_t         cur;               // tap values for the coming edge
  tb_cfg_t         pred_cfg;
  bit              pred_cfg_valid;
  int              settle;            // edges before the two predictors are compared

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  bit              traffic;
  int              len_lo = 8, len_hi = 200, short_pct = 60, short_hi = 24;
  int              idle_lo = 0, idle_hi = 6;
  int              lane4_pct = 50;
  int              raw_pct;           // a raw start, data and control run instead of a frame
  bit              line_fec;
  bit              line_scramble = 1'b1;
  int              marker_period = 1024;
  bit [6:0]        phase;
  int              align_low;         // edges left with alignment valid low
  int              gap;               // edges left whose slots are dropped
  bit              hold_align_low;
  bit              hold_gap;
  int              force_mark;
  int              drop_mark;
  int              bad_header;
  int              taint_left;
  real             ppm;

  // ==========================================================================
  // Results
  // ==========================================================================
  int unsigned     stamps;
  int unsigned     exact;
  int unsigned     flagged;
  int unsigned     line_checked;
  int unsigned     line_skipped;
  int unsigned     pred_compared;
  int unsigned     x_compared;
  int unsigned     cut_groups;              // exact stamps with x = 1 after a mark in the group
  longint unsigned model_points[$];         // point blocks of the C predictor, by edge
  int unsigned     windows;
  int unsigned     max_cands;
  real             worst_formula;
  real             worst_line;
  real             worst_line_short;        // delays up to 300 ns
  real             worst_margin = -1.0e9;   // line error minus budget
  bit [1:0]        seen_x[80][2];             // x values seen per slot and lane
  bit              seen_clear[2];           // lanes seen without RS-FEC
  longint unsigned last_stamp;
  bit [3:0]        last_flags;

  function new(input string n, input bit rx, input virtual tb_pts_clk_if c,
               input virtual tb_pts_tap_if t, input int seed);
    tb_pts_cand cand;
    name    = n;
    receive = rx;
    ck      = c;
    tap     = t;
    line    = kpm_line_new(seed);
    pred    = kpm_chan_new(int'(rx));
    cand    = new(rx);
    cands.push_back(cand);
    line_mode(1'b0, 1'b1, 1024);
  endfunction

  // ==========================================================================
  // Stimulus controls
  // ==========================================================================
  function void line_mode(input bit fec, input bit scramble, input int period);
    line_fec      = fec;
    line_scramble = scramble;
    marker_period = period;
    kpm_line_mode(line, int'(fec), int'(scramble), period);
  endfunction

  function void frame(input int length, input int start_type, input int idles);
    kpm_line_frame(line, length, start_type, idles);
  endfunction

  function void raw(input bit [1:0] header, input longint unsigned clear_payload);
    kpm_line_block(line, int'(header), clear_payload);
  endfunction

  static function longint unsigned start_payload(input bit [7:0] start_type);
    if (start_type == 8'h78) return 64'hD555_5555_5555_5578;
    return {24'h55_5555, 8'hFB, 24'h00_0000, start_type};
  endfunction

  function int random_start_type();
    if (urange(0, 99) >= lane4_pct) return 'h78;
    return (urange(0, 1) != 0) ? 'h33 : 'h66;
  endfunction

  // Keep a few blocks queued on the line
  function void feed();
    while (traffic && kpm_line_pending(line) < 4) begin
      if (raw_pct != 0 && urange(0, 99) < raw_pct) begin
        // start, a few data blocks and a control block at a random place
        raw(2'b10, start_payload(8'(random_start_type())));
        repeat (urange(0, 3)) raw(2'b01, urand64());
        raw(2'b10, 64'h0000_0000_0000_001E);
      end else begin
        frame((urange(0, 99) < short_pct) ? urange(len_lo, short_hi) : urange(len_lo, len_hi),
              random_start_type(), urange(idle_lo, idle_hi));
      end
    end
  endfunction

  function real exact_ppm();
    return (real'(ck.period_fs) - 2560000.0) / 2.56;
  endfunction

  // ==========================================================================
  // Configuration entries, from the APB side
  // ==========================================================================
  function void push_entry(input tb_cfg_t cfg, input int kind, input longint unsigned avail_fs);
    tb_entry_t e;
    e.cfg        = cfg;
    e.kind       = kind;
    e.avail_fs   = avail_fs;
    e.edges_seen = 0;
    e.bound_ch   = (kind == ENTRY_COPY) ? bound_ch : bound_loss;
    e.bound_fs   = (kind == ENTRY_COPY) ?
                   64'(bound_pclk) * pclk_period_fs + 64'(bound_ch) * ck.period_fs : 0;
    entries.push_back(e);
    if (kind == ENTRY_COPY) windows++;
  endfunction

  function void new_reg_cfg(input tb_cfg_t cfg, input longint unsigned avail_fs);
    if (cfg == reg_cfg) return;
    reg_cfg = cfg;
    if (!in_reset) push_entry(cfg, ENTRY_COPY, avail_fs);
  endfunction

  // ==========================================================================
  // Edge
  // ==========================================================================
  function void on_edge();
    bit          out_valid;
    bit [63:0]   out_stamp;
    bit [3:0]    out_flags;
    tb_pts_cand  alive[$];
    tb_point_t   p;
    tb_point_t   first_p;
    string       why;
    string       first_why;
    bit          matched;

    edge_index++;
    cur.time_value = ck.time_bus;
    cur.edge_fs    = ck.edge_fs;
    out_valid      = tap.stamp_valid;
    out_stamp      = tap.stamp;
    out_flags      = tap.stamp_flags;

    // channel reset
    if (ck.rst_n !== 1'b1) begin
      if (tap.stamp_valid !== 1'b0)
        tb_error($sformatf("%s: stamp valid %b during reset", name, tap.stamp_valid));
      if (cands.size() > 1) cands = '{cands[0]};
      cands[0].reset();
      push_entry(CFG_UNCONF, ENTRY_CHRST, ck.edge_fs);
      cands[0].entry = entries.size() - 1;
      kpm_chan_reset(pred);
      model_points.delete();
      pred_cfg_valid = 1'b0;
      in_reset       = 1'b1;
      last_stamp     = '0;
      last_flags     = '0;
      next_tap();
      return;
    end
    if (in_reset) begin
      in_reset = 1'b0;
      if (prst_up) push_entry(reg_cfg, ENTRY_COPY, ck.edge_fs - 1);
    end

    // stamp output against every candidate
    matched = 1'b0;
    foreach (cands[i]) begin
      if (cands[i].check(edge_index, out_valid, out_stamp, out_flags, why, p)) begin
        if (!matched) first_p = p;
        matched = 1'b1;
        alive.push_back(cands[i]);
      end else if (i == 0) begin
        first_why = why;
      end
    end
    if (!matched) begin
      tb_error($sformatf("%s: %s", name, first_why));
      alive = '{cands[0]};
    end else if (out_valid) begin
      n_pass++;
      score(first_p, out_stamp, out_flags);
    end
    cands = alive;
    if (out_valid) begin
      stamps++;
      last_stamp = out_stamp;
      last_flags = out_flags;
    end

    configure();
    step_all();
    next_tap();
  endfunction

  // ==========================================================================
  // Configuration copies: every candidate may take any newer copy in this edge
  // ==========================================================================
  function void configure();
    tb_pts_cand grown[$];
    tb_pts_cand c;
    int         lo;
    int         hi;

    lo = cands[0].entry;
    foreach (cands[i]) if (cands[i].entry < lo) lo = cands[i].entry;
    if (lo < 0) lo = 0;
    hi = lo;
    for (int j = lo + 1; j < entries.size(); j++) begin
      if (entries[j].avail_fs >= ck.edge_fs) break;
      entries[j].edges_seen++;
      hi = j;
    end
    if (hi == lo) return;

    foreach (cands[i]) begin
      grown.push_back(cands[i]);
      for (int j = cands[i].entry + 1; j <= hi; j++) begin
        c = cands[i].clone();
        c.take(j, entries[j]);
        grown.push_back(c);
        // Section 17 leaves open whether a mark in the cycle that turns
        // RS-FEC on synchronizes the tracker, so both are kept
        if (cur.mark && c.cfg.fec && !cands[i].cfg.fec) begin
          c = c.clone();
          c.mark_lost_now = 1'b1;
          grown.push_back(c);
        end
        if (entries[j].kind != ENTRY_COPY) break;
      end
    end

    // a copy past its bound must have landed
    for (int j = hi; j > lo; j--) begin
      if (entries[j].edges_seen >= entries[j].bound_ch &&
          ck.edge_fs >= entries[j].avail_fs + entries[j].bound_fs) begin
        tb_pts_cand kept[$];
        foreach (grown[i]) if (grown[i].entry >= j) kept.push_back(grown[i]);
        grown = kept;
        break;
      end
    end

    cands  = grown;
    settle = 400;
  endfunction

  function void dedup();
    tb_pts_cand kept[$];
    bit         dup;
    foreach (cands[i]) begin
      dup = 1'b0;
      foreach (kept[k]) begin
        if (kept[k].same(cands[i])) begin
          dup = 1'b1;
          break;
        end
      end
      if (!dup) kept.push_back(cands[i]);
    end
    cands = kept;
    if (cands.size() > max_cands) max_cands = cands.size();
  endfunction

  // ==========================================================================
  // Both predictors take this edge's tap
  // ==========================================================================
  function void step_all();
    int         made;
    int         flags;
    int         slot;
    int         lane;
    tb_cfg_t    cfg;
    tb_point_t  p;

    foreach (cands[i]) cands[i].step(edge_index, cur);
    dedup();

    // the C predictor runs on the configuration of the first candidate
    cfg = cands[0].cfg;
    if (!pred_cfg_valid || cfg.fec != pred_cfg.fec || cfg.bypass != pred_cfg.bypass ||
        cfg.configured != pred_cfg.configured) begin
      kpm_chan_config(pred, int'(cfg.fec), int'(cfg.bypass), int'(cfg.configured));
      pred_cfg       = cfg;
      pred_cfg_valid = 1'b1;
    end
    made = kpm_chan_step(pred, cur.valid, cur.header, cur.payload, cur.mark, cur.align,
                         int'(cur.phase), flags, slot, lane);
    if (made != 0) model_points.push_back(edge_index);
    if (cands.size() > 1) settle = 400;
    compare_x();
    if (settle > 0) begin
      settle--;
      return;
    end
    pred_compared++;
    if (cands[0].pend.size() != 0 && cands[0].pend[$].point_edge == edge_index) begin
      p = cands[0].pend[$];
      if (made == 0) begin
        ref_error($sformatf("%s: the testbench takes edge %0d as a point block, the model does not",
                            name, edge_index));
      end else if (flags != int'(p.flags)) begin
        ref_error($sformatf("%s: point block in edge %0d, flags %b in the testbench, %b in the model",
                            name, edge_index, p.flags, 4'(flags)));
      end else if ((p.flags & FLAG_ANY) == 0 && p.cfg.fec && slot != int'(p.slot)) begin
        ref_error($sformatf("%s: point block in edge %0d, slot %0d in the testbench, %0d in the model",
                            name, edge_index, p.slot, slot));
      end
    end else if (made != 0) begin
      ref_error($sformatf("%s: the model takes edge %0d as a point block (flags %b), the testbench does not",
                          name, edge_index, 4'(flags)));
    end
  endfunction

  // The C predictor settles x of a point once its group is complete, from
  // the tap's sync headers alone
  function void compare_x();
    int              delta;
    int              x;
    longint unsigned e;
    while (kpm_chan_pop_delta(pred, delta, x) != 0) begin
      if (model_points.size() == 0) begin
        ref_error($sformatf("%s: the model settled x of a point block it never took", name));
        continue;
      end
      e = model_points.pop_front();
      if (settle > 0) continue;
      foreach (cands[0].pend[i]) begin
        if (cands[0].pend[i].point_edge == e) begin
          x_compared++;
          if (!cands[0].pend[i].x_done || int'(cands[0].pend[i].x) != x)
            ref_error($sformatf("%s: point block in edge %0d, x %0b (settled %0b) in the testbench, %0d in the model",
                                name, e, cands[0].pend[i].x, cands[0].pend[i].x_done, x));
        end
      end
    end
  endfunction

  // ==========================================================================
  // Accuracy of a stamp that matched
  // ==========================================================================
  function void score(input tb_point_t p, input bit [63:0] stamp, input bit [3:0] flags);
    bit              x;
    int              delta;
    int              count;
    int              line_delta;
    int              delay;
    longint unsigned ref_value;
    real             err;
    real             budget;

    if ((flags & FLAG_ANY) != 0) begin
      flagged++;
      return;
    end
    exact++;
    x = p.x;
    if (p.x_cut && x) cut_groups++;
    delta = spec_delta(p.cfg.fec, int'(p.slot), p.flags[0], x);
    count = spec_count(receive, delta, int'(p.phase));
    delay = int'(signed'(p.cfg.delay));

    if (p.cfg.fec) seen_x[p.slot][p.flags[0]][x] = 1'b1;
    else seen_clear[p.flags[0]] = 1'b1;

    // the model's arithmetic
    ref_value = kpm_spec_stamp(int'(receive), p.time_value, delay, count);
    if (ref_value != spec_value(receive, p.time_value, p.cfg.delay, count))
      ref_error($sformatf("%s: stamp formula %h in the model, %h in the testbench", name, ref_value,
                          spec_value(receive, p.time_value, p.cfg.delay, count)));
    if (kpm_chan_delta(pred, int'(p.cfg.fec), int'(p.slot), p.flags[0] ? 4 : 0, int'(x)) != delta)
      ref_error($sformatf("%s: delta differs for slot %0d lane4 %0b x %0b", name, p.slot,
                          p.flags[0], x));

    err = kpm_formula_error(int'(receive), stamp, p.time_value, delay, count);
    if (err < 0.0) err = -err;
    if (err > worst_formula) worst_formula = err;
    tb_check(err <= 0.51, $sformatf("%s: stamp %h is %0.3f LSB from the exact-UI formula",
                                    name, stamp, err));

    // the line, where the tap carried the line as generated
    if (p.tainted || p.cfg.fec != (signed'(p.line_slot) >= 0) ||
        (p.cfg.fec && int'(p.slot) != signed'(p.line_slot)) || signed'(p.block_id) < 0) begin
      line_skipped++;
      return;
    end
    line_delta = kpm_line_delta(line, longint'(p.block_id), p.flags[0] ? 4 : 0);
    if (line_delta == -100000) begin
      tb_error($sformatf("%s: the line model has no delta for block %0d", name, p.block_id));
      return;
    end
    err = kpm_line_error(int'(receive), stamp - ck.time_offset + 64'h1_0000_0000,
                         longint'(p.edge_fs) + 64'sd65_536_000_000, delay, int'(p.phase),
                         line_delta, ppm);
    budget = kpm_line_budget(int'(receive), count, delay, ppm);
    line_checked++;
    if (err < 0.0) err = -err;
    if (err > worst_line) worst_line = err;
    if ((delay < 0 ? -longint'(delay) : longint'(delay)) <= 19_660_800 && err > worst_line_short)
      worst_line_short = err;
    if (err - budget > worst_margin) worst_margin = err - budget;
    tb_check(err <= budget,
             $sformatf("%s: stamp %h is %0.3f LSB from the line, budget %0.3f (delta %0d on the line, %0d by formula)",
                       name, stamp, err, budget, line_delta, delta));
  endfunction

  // ==========================================================================
  // Tap values for the next edge
  // ==========================================================================
  function void taint_recent();
    foreach (cands[i])
      foreach (cands[i].pend[k])
        if (cands[i].pend[k].point_edge + 4 > edge_index) cands[i].pend[k].tainted = 1'b1;
    foreach (cands[i]) cands[i].start_rec.tainted = 1'b1;
    taint_left = 8;
  endfunction

  function void next_tap();
    bit              valid;
    bit [1:0]        header;
    longint unsigned payload;
    bit              mark;
    int              slot;
    longint          block_id;

    feed();
    kpm_line_next(line, valid, header, payload, mark, slot, block_id);
    cur.valid     = valid;
    cur.header    = header;
    cur.payload   = payload;
    cur.mark      = mark;
    cur.align     = !(hold_align_low || align_low > 0);
    cur.phase     = phase;
    cur.block_id  = 64'(block_id);
    cur.line_slot = 32'(slot);
    cur.tainted   = 1'b0;
    if (align_low > 0) align_low--;

    if (hold_gap || gap > 0) begin
      if (gap > 0) gap--;
      if (cur.valid) taint_recent();
      cur.valid   = 1'b0;
      cur.header  = 2'(urange(0, 3));
      cur.payload = urand64();
    end
    if (force_mark > 0 && !cur.mark) begin
      force_mark--;
      cur.mark = 1'b1;
    end
    if (drop_mark > 0 && cur.mark) begin
      drop_mark--;
      cur.mark = 1'b0;
    end
    if (bad_header > 0 && cur.valid) begin
      bad_header--;
      cur.header = (urange(0, 1) != 0) ? 2'b00 : 2'b11;
      taint_recent();
    end
    if (taint_left > 0) begin
      taint_left--;
      cur.tainted = 1'b1;
    end

    tap.valid   <= cur.valid;
    tap.header  <= cur.header;
    tap.payload <= cur.payload;
    tap.mark    <= cur.mark;
    tap.align   <= cur.align;
    tap.phase   <= cur.phase;
  endfunction

  // ==========================================================================
  // Queries for the register checks
  // ==========================================================================
  // A counter value any surviving candidate explains
  function bit counter_ok(input int index, input int unsigned value);
    foreach (cands[i]) begin
      if (cands[i].cnt[index] == value) return 1'b1;
      if (index < 3 && cands[i].cnt_made[index] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function int unsigned counter_expected(input int index);
    return cands[0].cnt[index];
  endfunction

  function bit idle();
    foreach (cands[i]) if (cands[i].pend.size() != 0 || cands[i].start_pending) return 1'b0;
    return 1'b1;
  endfunction

  function bit locked();
    return cands[0].locked;
  endfunction

  // Every stamp expected must have left: stamps seen against starts passed
  function void final_checks();
    int unsigned passes;
    passes = cands[0].passes;
    tb_check(idle(), $sformatf("%s: %0d stamps still expected at the end", name,
                               cands[0].pend.size()));
    tb_check(stamps + cands[0].lost == passes,
             $sformatf("%s: %0d stamps and %0d lost to resets for %0d frame starts passed on",
                       name, stamps, cands[0].lost, passes));
  endfunction

  function void report();
    $display("%s: %s: %0d stamps (%0d exact, %0d flagged), %0d starts passed on, %0d lost to resets",
             test_name, name, stamps, exact, flagged, cands[0].passes, cands[0].lost);
    $display("%s: %s: worst formula error %0.4f LSB, worst line error %0.3f LSB (%0.3f LSB with delays up to 300 ns) over %0d stamps (%0d not line-checked), worst margin to budget %0.3f LSB",
             test_name, name, worst_formula, worst_line, worst_line_short, line_checked,
             line_skipped, worst_margin);
    $display("%s: %s: %0d predictor comparisons, %0d configuration windows, at most %0d candidates",
             test_name, name, pred_compared, windows, max_cands);
    $display("%s: %s: x compared with the model on %0d point blocks, %0d exact stamps with x = 1 after a mark inside the group",
             test_name, name, x_compared, cut_groups);
  endfunction

  function int slots_covered(input bit lane4, input bit x);
    int n;
    n = 0;
    for (int s = 0; s < 80; s++) if (seen_x[s][lane4][x]) n++;
    return n;
  endfunction

  task run();
    forever begin
      @(posedge ck.clk);
      on_edge();
    end
  endtask
endclass
