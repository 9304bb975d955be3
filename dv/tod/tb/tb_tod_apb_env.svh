// ============================================================================
// tb_tod_apb_env.svh : APB4 driver, register model and command scoreboard
// ============================================================================
class tb_tod_apb_env;
  virtual tb_tod_clk_if ck;
  virtual tb_tod_apb_if bus;
  tb_tod_time_env       td;
  semaphore             port;

  // ==========================================================================
  // Register values
  // ==========================================================================
  bit [31:0]       image[NUM_CFG_WORDS];
  bit [15:0]       stall_timeout;
  bit [31:0]       args[4];
  bit [31:0]       int_enable;
  bit [7:0]        seq;
  bit [2:0]        cmd_op;
  bit [31:0]       cmd_arg[4];
  bit [7:0]        clear_seq;
  bit              prst_up;
  longint unsigned prst_release_fs;

  // ==========================================================================
  // Command scoreboard
  // ==========================================================================
  int unsigned     cmd_writes;
  int unsigned     cmd_accepted;
  int unsigned     cmd_refused;          // since the last clear of the command counters
  int unsigned     cmd_refused_total;
  int unsigned     cmd_refused_sure;     // refusals the testbench predicted
  int unsigned     cmd_accepted_sure;
  int unsigned     drop_min;             // drops since the last clear, at least and at most
  int unsigned     drop_max;
  int unsigned     drops_total_min;
  int unsigned     drops_total_max;
  bit              last_dropped_sure;    // the last accepted command was dropped
  bit              last_kept_sure;       // it was not
  bit              outstanding;          // accepted, not yet known to be done
  longint unsigned rst_fall_fs;
  int unsigned     accesses;
  int unsigned     errors_seen;

  function new(input virtual tb_tod_clk_if c, input virtual tb_tod_apb_if b,
               input tb_tod_time_env t);
    ck   = c;
    bus  = b;
    td   = t;
    port = new(1);
    reset_values();
    bus.psel    = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite  = 1'b0;
    bus.paddr   = '0;
    bus.pwdata  = '0;
    bus.pstrb   = '0;
    bus.pprot   = '0;
  endfunction

  function void reset_values();
    foreach (image[i]) image[i] = '0;
    image[cfg_index(KT_TOD_REG_PERIOD_FRAC_LO)] = 32'h28F5_C28F;
    image[cfg_index(KT_TOD_REG_PERIOD_FRAC_HI)] = 32'h0000_8F5C;
    image[cfg_index(KT_TOD_REG_PERIOD_NS)]      = 32'd2;
    image[cfg_index(KT_TOD_REG_PPS_FILTER)]     = 32'(KT_TOD_FILTER_RESET);
    image[cfg_index(KT_TOD_REG_PPS_HOLDOFF)]    = 32'(KT_TOD_HOLDOFF_RESET);
    image[cfg_index(KT_TOD_REG_PPS_TIMEOUT)]    = 32'(KT_TOD_TIMEOUT_RESET);
    image[cfg_index(KT_TOD_REG_PPS_OUT_WIDTH)]  = 32'(KT_TOD_WIDTH_RESET);
    stall_timeout = KT_TOD_STALL_RESET;
    args          = '{default: '0};
    int_enable    = '0;
    seq           = '0;
    cmd_op        = '0;
    cmd_arg       = '{default: '0};
    clear_seq     = '0;
    cmd_refused   = 0;
    drop_min      = 0;
    drop_max      = 0;
    last_dropped_sure = 1'b0;
    last_kept_sure    = 1'b1;
  endfunction

  function tb_entry_t bundle();
    tb_entry_t e;
    e.image     = image;
    e.apply     = image[0][KT_TOD_CTRL_APPLY];
    e.seq       = seq;
    e.op        = cmd_op;
    e.arg       = cmd_arg;
    e.clear_seq = clear_seq;
    return e;
  endfunction

  function void publish();
    td.pclk_period_fs = ck.period_fs;
    td.new_bundle(bundle(), ck.edge_fs);
  endfunction

  // ==========================================================================
  // Register map
  // ==========================================================================
  static function bit [11:0] word(input bit [11:0] addr);
    return {addr[11:2], 2'b00};
  endfunction

  static function int cfg_index(input bit [11:0] addr);
    bit [11:0] a;
    a = word(addr);
    if (a >= KT_TOD_REG_LOCK_TH_HI) return 22 + (int'(a) - int'(KT_TOD_REG_LOCK_TH_HI)) / 4;
    return int'(a) / 4 - 1;
  endfunction

  static function bit is_cfg(input bit [11:0] addr);
    bit [11:0] a;
    a = word(addr);
    return (a >= KT_TOD_REG_CTRL && a <= KT_TOD_REG_PPS_OUT_WIDTH) ||
           (a >= KT_TOD_REG_LOCK_TH_HI && a <= KT_TOD_REG_PPS_COMP_HI);
  endfunction

  static function bit [31:0] cfg_mask(input int index);
    case (index)
      0:               return 32'h0000_1331;
      2:               return 32'h0000_FFFF;
      3:               return 32'h000F_FFFF;
      7:               return 32'h7FFF_FFFF;
      8, 9:            return 32'h003F_FFFF;
      11:              return 32'h0000_7FFF;
      14, 15:          return 32'h0000_00FF;
      17, 20, 21:      return 32'h3FFF_FFFF;
      22, 23:          return 32'h0000_7FFF;
      24:              return 32'h0000_3FFF;
      default:         return 32'hFFFF_FFFF;
    endcase
  endfunction

  static function bit mapped(input bit [11:0] addr);
    bit [11:0] a;
    a = word(addr);
    return a <= KT_TOD_REG_CMD_STATUS ||
           (a >= KT_TOD_REG_STATUS && a <= KT_TOD_REG_PPS_COMP_HI) ||
           (a >= KT_TOD_REG_TOD_FRAC && a <= KT_TOD_REG_TIME_HI) ||
           (a >= KT_TOD_REG_CAPTURE_FRAC && a <= KT_TOD_REG_INTEG_HI) ||
           (a >= KT_TOD_REG_IN_USE_BASE + KT_TOD_REG_CTRL &&
            a <= KT_TOD_REG_IN_USE_BASE + KT_TOD_REG_PPS_OUT_WIDTH) ||
           (a >= KT_TOD_REG_IN_USE_BASE + KT_TOD_REG_LOCK_TH_HI &&
            a <= KT_TOD_REG_IN_USE_BASE + KT_TOD_REG_PPS_COMP_HI);
  endfunction

  static function bit writable(input bit [11:0] addr);
    bit [11:0] a;
    a = word(addr);
    return (a >= KT_TOD_REG_CTRL && a <= KT_TOD_REG_CMD) || a == KT_TOD_REG_INT_ENABLE ||
           a == KT_TOD_REG_INT_STATUS || a == KT_TOD_REG_COUNTER_CLEAR ||
           (a >= KT_TOD_REG_LOCK_TH_HI && a <= KT_TOD_REG_PPS_COMP_HI);
  endfunction

  static function bit [31:0] merge(input bit [31:0] old, input bit [31:0] wdata,
                                   input bit [3:0] strb);
    bit [31:0] v;
    v = old;
    for (int k = 0; k < 4; k++) if (strb[k]) v[8*k+:8] = wdata[8*k+:8];
    return v;
  endfunction

  // Value of a register the testbench holds exactly; 0 for the others
  function bit model_read(input bit [11:0] addr, output bit [31:0] value);
    bit [11:0] a;
    a     = word(addr);
    value = '0;
    if (!mapped(a)) return 1'b1;
    if (is_cfg(a)) begin
      value = image[cfg_index(a)];
      return 1'b1;
    end
    case (a)
      KT_TOD_REG_ID:            value = KT_TOD_ID;
      KT_TOD_REG_STALL_TIMEOUT: value = {16'd0, stall_timeout};
      KT_TOD_REG_CMD_ARG0:      value = args[0];
      KT_TOD_REG_CMD_ARG1:      value = args[1];
      KT_TOD_REG_CMD_ARG2:      value = args[2];
      KT_TOD_REG_CMD_ARG3:      value = args[3];
      KT_TOD_REG_CMD:           value = '0;
      KT_TOD_REG_INT_ENABLE:    value = int_enable;
      KT_TOD_REG_COUNTER_CLEAR: value = '0;
      default:                  return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Effect of a write at the edge that ends its access phase. A command write
  // is handled by its own task.
  function void apply_write(input bit [11:0] addr, input bit [31:0] wdata, input bit [3:0] strb);
    bit [11:0] a;
    a = word(addr);
    if (is_cfg(a)) begin
      int i;
      i = cfg_index(a);
      image[i] = merge(image[i], wdata, strb) & cfg_mask(i);
      publish();
      return;
    end
    case (a)
      KT_TOD_REG_STALL_TIMEOUT: stall_timeout = 16'(merge({16'd0, stall_timeout}, wdata, strb));
      KT_TOD_REG_CMD_ARG0:      args[0] = merge(args[0], wdata, strb);
      KT_TOD_REG_CMD_ARG1:      args[1] = merge(args[1], wdata, strb);
      KT_TOD_REG_CMD_ARG2:      args[2] = merge(args[2], wdata, strb);
      KT_TOD_REG_CMD_ARG3:      args[3] = merge(args[3], wdata, strb);
      KT_TOD_REG_INT_ENABLE:    int_enable = merge(int_enable, wdata, strb) & 32'h0000_03FF;
      KT_TOD_REG_COUNTER_CLEAR: begin
        if (wdata[0]) begin
          clear_seq++;
          publish();
        end
        if (wdata[1]) begin
          cmd_refused = 0;
          drop_min    = 0;
          drop_max    = 0;
        end
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Accesses, each starting at a rising edge of pclk_i
  // ==========================================================================
  // Setup phase from the next edge, or from this one when now is set (for an
  // access in the first cycle after a register reset)
  task access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
              input bit [3:0] strb, output bit [31:0] rdata, output bit err,
              input bit now = 1'b0);
    port.get();
    if (!now) @(posedge ck.clk);
    bus.psel    <= 1'b1;
    bus.penable <= 1'b0;
    bus.pwrite  <= write;
    bus.paddr   <= addr;
    bus.pwdata  <= write ? wdata : $urandom;
    bus.pstrb   <= write ? strb : 4'h0;
    bus.pprot   <= 3'(urange(0, 7));
    @(posedge ck.clk);
    bus.penable <= 1'b1;
    access_phase();
    @(posedge ck.clk);
    tb_check(bus.pready === 1'b1,
             $sformatf("APB access to %h: pready %b in the access phase", addr, bus.pready));
    rdata = bus.prdata;
    err   = (bus.pslverr === 1'b1);
    if (err) errors_seen++;
    if (write && mapped(addr) && writable(addr) && word(addr) != KT_TOD_REG_CMD &&
        bus.pready === 1'b1)
      apply_write(addr, wdata, strb);
    if (verbose)
      tb_note($sformatf("APB %s %h data %h strobes %b: read %h, pslverr %b",
                        write ? "write" : "read", addr, write ? wdata : rdata, strb, rdata, err));
    bus.psel    <= 1'b0;
    bus.penable <= 1'b0;
    accesses++;
    port.put();
  endtask

  // Hook for the command task: the state at the start of the access phase
  bit cmd_busy_at_setup;
  bit cmd_idle_at_setup;

  function void access_phase();
    cmd_busy_at_setup = busy_sure();
    cmd_idle_at_setup = idle_sure();
  endfunction

  task write_strb(input bit [11:0] addr, input bit [31:0] wdata, input bit [3:0] strb);
    bit [31:0] rdata;
    bit        err;
    bit        exp_err;
    exp_err = !mapped(addr) || !writable(addr);
    access(1'b1, addr, wdata, strb, rdata, err);
    tb_check(err == exp_err, $sformatf("APB write %h: pslverr %b, expected %b", addr, err, exp_err));
  endtask

  task write(input bit [11:0] addr, input bit [31:0] wdata);
    write_strb(addr, wdata, 4'hF);
  endtask

  task read(input bit [11:0] addr, output bit [31:0] rdata);
    bit err;
    access(1'b0, addr, 32'd0, 4'h0, rdata, err);
    tb_check(err == !mapped(addr),
             $sformatf("APB read %h: pslverr %b, expected %b", addr, err, !mapped(addr)));
  endtask

  task read_check(input bit [11:0] addr);
    bit [31:0] rdata;
    bit [31:0] expected;
    read(addr, rdata);
    if (model_read(addr, expected))
      tb_check(rdata === expected, $sformatf("APB read %h: %h, expected %h", addr, rdata, expected));
  endtask

  // ==========================================================================
  // Configuration
  // ==========================================================================
  function bit [31:0] cfg(input bit [11:0] addr);
    return image[cfg_index(addr)];
  endfunction

  task set_ctrl(input bit apply, input int servo_mode, input int step_mode, input bit pps_out_en);
    bit [31:0] v;
    v = '0;
    v[KT_TOD_CTRL_APPLY]                     = apply;
    v[KT_TOD_CTRL_SERVO_LSB+:2]              = 2'(servo_mode);
    v[KT_TOD_CTRL_STEP_LSB+:2]               = 2'(step_mode);
    v[KT_TOD_CTRL_PPS_OUT_EN]                = pps_out_en;
    write(KT_TOD_REG_CTRL, v);
  endtask

  task set_apply(input bit apply);
    bit [31:0] v;
    v = image[0];
    v[KT_TOD_CTRL_APPLY] = apply;
    write(KT_TOD_REG_CTRL, v);
  endtask

  // Period in 2^-48 ns
  task set_period(input bit [67:0] p);
    write(KT_TOD_REG_PERIOD_FRAC_LO, p[31:0]);
    write(KT_TOD_REG_PERIOD_FRAC_HI, {16'd0, p[47:32]});
    write(KT_TOD_REG_PERIOD_NS, {12'd0, p[67:48]});
  endtask

  task set_freq_adj(input longint a);
    write(KT_TOD_REG_FREQ_ADJ_LO, a[31:0]);
    write(KT_TOD_REG_FREQ_ADJ_HI, a[63:32]);
  endtask

  task set_freq_limit(input longint unsigned l);
    write(KT_TOD_REG_FREQ_LIMIT_LO, l[31:0]);
    write(KT_TOD_REG_FREQ_LIMIT_HI, {1'b0, l[62:32]});
  endtask

  task set_gain(input bit ki, input int mantissa, input int shift);
    write(ki ? KT_TOD_REG_KI : KT_TOD_REG_KP, {10'd0, 6'(shift), 16'(mantissa)});
  endtask

  task set_step_threshold(input longint unsigned t);
    write(KT_TOD_REG_STEP_TH_LO, t[31:0]);
    write(KT_TOD_REG_STEP_TH_HI, {17'd0, t[46:32]});
  endtask

  task set_comp(input longint c);
    write(KT_TOD_REG_PPS_COMP, c[31:0]);
    write(KT_TOD_REG_PPS_COMP_HI, {18'd0, c[45:32]});
  endtask

  task set_lock_thresholds(input longint unsigned lock, input longint unsigned unlock);
    write(KT_TOD_REG_LOCK_TH, lock[31:0]);
    write(KT_TOD_REG_LOCK_TH_HI, {17'd0, lock[46:32]});
    write(KT_TOD_REG_UNLOCK_TH, unlock[31:0]);
    write(KT_TOD_REG_UNLOCK_TH_HI, {17'd0, unlock[46:32]});
  endtask

  task clear_counters(input bit [1:0] which);
    write(KT_TOD_REG_COUNTER_CLEAR, {30'd0, which});
  endtask

  // ==========================================================================
  // Commands
  // ==========================================================================
  static function bit operands_ok(input bit [2:0] code, input bit [31:0] a[4]);
    longint o;
    case (code)
      KT_TOD_CMD_STEP: begin
        o = longint'(signed'({a[1][15:0], a[0]}));
        return (o <= ERR_MAX) && (o >= -ERR_MAX);
      end
      KT_TOD_CMD_LOAD:   return a[1][29:0] < 30'd1_000_000_000;
      KT_TOD_CMD_SLEW, KT_TOD_CMD_CANCEL, KT_TOD_CMD_SAMPLE: return 1'b1;
      default:           return 1'b0;
    endcase
  endfunction

  // The register file certainly refuses a command now: the time domain is in
  // reset or no hypothesis has executed the last command
  function bit busy_sure();
    return !prst_up || !td.any_done;
  endfunction

  // It certainly accepts one: every hypothesis executed the last command
  // longer ago than a status copy takes, and no reset is near
  function bit idle_sure();
    longint unsigned settle_fs;
    settle_fs = 64'(bound_clk + 2) * td.ck.period_fs + 64'(bound_pclk + 4) * ck.period_fs;
    return prst_up && td.done_since_fs != 0 && td.ck.rst_n === 1'b1 && !td.ck.stopped &&
           ck.now_fs() > td.done_since_fs + 2 * settle_fs &&
           ck.now_fs() > prst_release_fs + 2 * settle_fs;
  endfunction

  task set_args(input bit [31:0] a0, input bit [31:0] a1, input bit [31:0] a2, input bit [31:0] a3);
    write(KT_TOD_REG_CMD_ARG0, a0);
    write(KT_TOD_REG_CMD_ARG1, a1);
    write(KT_TOD_REG_CMD_ARG2, a2);
    write(KT_TOD_REG_CMD_ARG3, a3);
  endtask

  // Writes CMD with the operands in place. expect_err: 0 accepted, 1 refused,
  // 2 the testbench predicts from the state
  task command(input bit [2:0] code, output bit accepted, input int expect_err = 2);
    bit [31:0] rdata;
    bit        err;
    bit        range_ok;
    bit        busy;
    bit        idle;
    range_ok = operands_ok(code, args);
    access(1'b1, KT_TOD_REG_CMD, {29'd0, code}, 4'(urange(0, 15)), rdata, err);
    cmd_writes++;
    busy = !range_ok || (cmd_busy_at_setup && busy_sure());
    idle = range_ok && cmd_idle_at_setup && idle_sure();
    if (expect_err == 1) busy = 1'b1;
    if (expect_err == 0) idle = 1'b1;
    if (busy) begin
      cmd_refused_sure++;
      tb_check(err, $sformatf("command %0d: accepted, expected refused (%s)", code,
                              range_ok ? "busy" : "operands"));
    end
    if (idle) begin
      cmd_accepted_sure++;
      tb_check(!err, $sformatf("command %0d: refused, expected accepted", code));
    end
    accepted = !err;
    if (err) begin
      cmd_refused++;
      cmd_refused_total++;
      return;
    end
    cmd_accepted++;
    seq++;
    cmd_op            = code;
    cmd_arg           = args;
    last_dropped_sure = 1'b0;
    last_kept_sure    = 1'b0;
    outstanding       = 1'b1;
    td.any_done       = 1'b0;
    td.done_since_fs  = 0;
    publish();
  endtask

  task step(input longint o, output bit accepted, input int expect_err = 2);
    set_args(o[31:0], {16'd0, o[47:32]}, $urandom, $urandom);
    command(KT_TOD_CMD_STEP, accepted, expect_err);
  endtask

  task load(input longint unsigned sec, input int ns, input int frac, output bit accepted,
            input int expect_err = 2);
    set_args({$urandom & 32'hFFFF_0000} | 32'(frac & 16'hFFFF), {2'(urange(0, 3)), 30'(ns)},
             sec[31:0], {16'($urandom), sec[47:32]});
    command(KT_TOD_CMD_LOAD, accepted, expect_err);
  endtask

  task slew(input longint d, input int unsigned n, output bit accepted, input int expect_err = 2);
    set_args(d[31:0], d[63:32], n, $urandom);
    command(KT_TOD_CMD_SLEW, accepted, expect_err);
  endtask

  task cancel(output bit accepted, input int expect_err = 2);
    set_args($urandom, $urandom, $urandom, $urandom);
    command(KT_TOD_CMD_CANCEL, accepted, expect_err);
  endtask

  task sample(input longint e, output bit accepted, input int expect_err = 2);
    set_args(e[31:0], {16'($urandom), e[47:32]}, $urandom, $urandom);
    command(KT_TOD_CMD_SAMPLE, accepted, expect_err);
  endtask

  // Waits until a command can be accepted for sure, at most limit_us
  task wait_idle(input real limit_us = 200.0);
    longint unsigned deadline;
    deadline = ck.now_fs() + longint'(limit_us * 1.0e9);
    while (!idle_sure() && ck.now_fs() < deadline) @(posedge ck.clk);
    tb_check(idle_sure(), "the last command never returned");
    outstanding = 1'b0;
  endtask

  // ==========================================================================
  // Time-domain reset seen from the register file
  // ==========================================================================
  // A command still pending when rst_ni falls is dropped. It is pending for
  // sure while no hypothesis has executed it, and done for sure once its
  // status has had time to return.
  function void time_reset_falls();
    rst_fall_fs = ck.now_fs();
    if (!outstanding) return;
    outstanding = 1'b0;
    if (idle_sure()) begin
      last_kept_sure = 1'b1;
      return;
    end
    drop_max++;
    drops_total_max++;
    if (!td.any_done) begin
      drop_min++;
      drops_total_min++;
      last_dropped_sure = 1'b1;
    end
  endfunction

  // ==========================================================================
  // Register reset
  // ==========================================================================
  task prst_assert();
    ck.reset_assert();
    prst_up     = 1'b0;
    outstanding = 1'b0;
    reset_values();
    td.prst_asserted(ck.edge_fs);
  endtask

  // With access set, an access starts in the first cycle after the release
  task prst_release(input bit with_access = 1'b0);
    bit [31:0] rdata;
    bit        err;
    @(posedge ck.clk);
    ck.rst_n        <= 1'b1;
    prst_up          = 1'b1;
    prst_release_fs  = ck.edge_fs;
    td.pclk_period_fs = ck.period_fs;
    td.prst_released(bundle(), ck.edge_fs);
    if (with_access) begin
      access(1'b0, KT_TOD_REG_ID, 32'd0, 4'h0, rdata, err, 1'b1);
      tb_check(rdata == KT_TOD_ID && !err,
               $sformatf("ID read in the first cycle after the register reset: %h pslverr %b",
                         rdata, err));
    end
  endtask
endclass
