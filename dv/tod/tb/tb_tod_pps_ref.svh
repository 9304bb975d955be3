// ============================================================================
// tb_tod_pps_ref.svh : 1PPS reference and pps_i driver
// ============================================================================
// True time runs p_true_ns per clk_i cycle, so a frequency offset of the
// reference against the programmed period is p_true_ns against the period.
// Reference second n starts at phase_ns + n x 10^9 ns of true time.
class tb_tod_pps_ref;
  localparam longint unsigned EDGE_GUARD_FS = 2000;

  virtual tb_tod_clk_if  ck;
  virtual tb_tod_time_if tif;
  tb_tod_time_env        td;

  real             p_true_ns = 2.56;
  longint unsigned t0_fs;
  real             true0_ns;
  real             phase_ns;
  real             width_ns = 1.0e8;

  // Events to drive, in time order
  longint unsigned ev_fs[$];
  bit              ev_level[$];

  // Rises driven: time, true time, and the time of day at the rise, taken
  // from the ports once the cycle is seen
  longint unsigned rise_fs[$];
  real             rise_true[$];
  bit [127:0]      rise_tod[$];          // 2^-16 ns
  bit              rise_known[$];
  int unsigned     rises;
  int unsigned     falls;

  function new(input virtual tb_tod_clk_if c, input virtual tb_tod_time_if t,
               input tb_tod_time_env e);
    ck  = c;
    tif = t;
    td  = e;
  endfunction

  // ==========================================================================
  // True time
  // ==========================================================================
  // Ties true time true_ns to the clk_i edge at edge_fs
  function void anchor(input longint unsigned edge_fs, input real true_ns, input real p_true);
    t0_fs     = edge_fs;
    true0_ns  = true_ns;
    p_true_ns = p_true;
  endfunction

  function real true_of(input longint unsigned fs);
    return true0_ns + (real'(fs) - real'(t0_fs)) / real'(ck.period_fs) * p_true_ns;
  endfunction

  // Simulation time of a true time, kept at least 2 ps off any clk_i edge so
  // the edge that samples it is never in doubt in a zero-delay run
  function longint unsigned fs_of(input real true_ns);
    longint unsigned f;
    longint unsigned r;
    f = longint'(real'(t0_fs) + (true_ns - true0_ns) / p_true_ns * real'(ck.period_fs));
    r = (f - t0_fs) % ck.period_fs;
    if (r < 2000) f += 2000 - r;
    else if (r > ck.period_fs - 2000) f += ck.period_fs - r + 2000;
    return f;
  endfunction

  function real second_true(input longint n);
    return phase_ns + real'(n) * 1.0e9;
  endfunction

  // First reference second after true time t
  function longint next_second(input real t);
    longint n;
    n = longint'((t - phase_ns) / 1.0e9);
    while (second_true(n) <= t) n++;
    while (n > 0 && second_true(n - 1) > t) n--;
    return n;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function void add(input longint unsigned fs, input bit level);
    int i;
    i = ev_fs.size();
    while (i > 0 && ev_fs[i - 1] > fs) i--;
    ev_fs.insert(i, fs);
    ev_level.insert(i, level);
  endfunction

  // A high run from true time t, w ns long
  function void pulse_true(input real t, input real w);
    add(fs_of(t), 1'b1);
    add(fs_of(t + w), 1'b0);
  endfunction

  // A high run of a number of clk_i cycles from the simulation time at_fs
  function void pulse_cycles(input longint unsigned at_fs, input int cycles);
    add(at_fs, 1'b1);
    add(at_fs + 64'(cycles) * ck.period_fs, 1'b0);
  endfunction

  function void second(input longint n);
    pulse_true(second_true(n), width_ns);
  endfunction

  function int pending();
    return ev_fs.size();
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  // A change due at fs is moved past a rising edge of clk_i that lies within
  // 2 ps of it. A change in the time step of an edge would race the
  // synchronizer's first flop, and the checker takes every change at the
  // first edge after it.
  function longint unsigned off_edges(input longint unsigned fs);
    if (fs < ck.edge_fs + EDGE_GUARD_FS) return ck.edge_fs + 2 * EDGE_GUARD_FS;
    if (fs + EDGE_GUARD_FS > ck.next_edge_fs && fs < ck.next_edge_fs + EDGE_GUARD_FS)
      return ck.next_edge_fs + 2 * EDGE_GUARD_FS;
    return fs;
  endfunction

  task run();
    forever begin
      longint unsigned now;
      longint unsigned clear;
      if (ev_fs.size() == 0) begin
        @(posedge ck.clk);
        continue;
      end
      now   = ck.now_fs();
      clear = off_edges(now);
      /* verilator lint_off ZERODLY */
      if (ev_fs[0] > now) begin
        #(real'(ev_fs[0] - now) * 1.0e-6);
        continue;
      end
      if (clear != now) begin
        #(real'(clear - now) * 1.0e-6);
        continue;
      end
      /* verilator lint_on ZERODLY */
      if (ev_level[0] && !tif.pps_i) begin
        rise_fs.push_back(now);
        rise_true.push_back(true_of(now));
        rise_tod.push_back('0);
        rise_known.push_back(1'b0);
        rises++;
      end
      if (!ev_level[0] && tif.pps_i) falls++;
      tif.pps_i = ev_level[0];
      void'(ev_fs.pop_front());
      void'(ev_level.pop_front());
    end
  endtask

  // Time of day at simulation time fs, from the ports of the cycle holding
  // it and the next, in 2^-16 ns; 0 when those cycles are not in the history
  function bit tod_at(input longint unsigned fs, output bit [127:0] units);
    int n;
    n = td.ports.size();
    for (int i = n - 2; i >= 0; i--) begin
      if (td.ports[i].edge_fs <= fs && td.ports[i + 1].edge_fs > fs) begin
        bit [127:0] a;
        bit [127:0] b;
        real        f;
        a = tod_units(td.ports[i].tod);
        b = tod_units(td.ports[i + 1].tod);
        f = (real'(fs) - real'(td.ports[i].edge_fs)) /
            (real'(td.ports[i + 1].edge_fs) - real'(td.ports[i].edge_fs));
        units = a + 128'(longint'(f * real'(longint'(b - a))));
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Fills in the time of day of rises whose cycles have been seen
  function void resolve_rises();
    foreach (rise_fs[i]) begin
      bit [127:0] u;
      if (rise_known[i]) continue;
      if (tod_at(rise_fs[i], u)) begin
        rise_tod[i]   = u;
        rise_known[i] = 1'b1;
      end
    end
  endfunction
endclass
