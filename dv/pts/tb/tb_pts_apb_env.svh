// ============================================================================
// tb_pts_apb_env.svh : APB4 driver and register file model
// ============================================================================
class tb_pts_apb_env;
  virtual tb_pts_clk_if ck;
  virtual tb_pts_apb_if bus;
  tb_pts_chan_env       ch[2];
  semaphore             port;

  // Register values
  bit [31:0] ctrl;
  bit [31:0] delay[2];
  bit [15:0] timeout;
  bit [31:0] int_enable;
  bit [7:0]  clear_seq[2];
  bit        prst_up;

  int unsigned     accesses;
  longint unsigned setup_end;   // pclk edge that ended the last setup phase

  function new(input virtual tb_pts_clk_if c, input virtual tb_pts_apb_if b,
               input tb_pts_chan_env tx, input tb_pts_chan_env rx);
    ck    = c;
    bus   = b;
    ch[0] = tx;
    ch[1] = rx;
    port  = new(1);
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
    ctrl       = '0;
    delay[0]   = '0;
    delay[1]   = '0;
    timeout    = KT_PTS_TIMEOUT_RESET;
    int_enable = '0;
    clear_seq  = '{8'd0, 8'd0};
  endfunction

  function tb_cfg_t chan_cfg(input int c);
    tb_cfg_t cfg;
    cfg.configured = 1'b1;
    cfg.fec        = ctrl[8 * c + KT_PTS_CTRL_FEC];
    cfg.bypass     = ctrl[8 * c + KT_PTS_CTRL_BYPASS];
    cfg.delay      = delay[c];
    cfg.clear_seq  = clear_seq[c];
    return cfg;
  endfunction

  function void publish(input longint unsigned at_fs);
    for (int c = 0; c < 2; c++) begin
      ch[c].pclk_period_fs = ck.period_fs;
      ch[c].new_reg_cfg(chan_cfg(c), at_fs);
    end
  endfunction

  // ==========================================================================
  // Register map
  // ==========================================================================
  static function bit [11:0] word(input bit [11:0] addr);
    return {addr[11:2], 2'b00};
  endfunction

  static function bit is_chan_reg(input bit [11:0] a, input bit [11:0] base);
    return (a >= base && a <= base + 12'h014) ||
           (a >= base + 12'h020 && a <= base + 12'h028);
  endfunction

  static function bit mapped(input bit [11:0] addr);
    bit [11:0] a;
    a = word(addr);
    return a <= KT_PTS_REG_STATUS || is_chan_reg(a, KT_PTS_REG_TX_BASE) ||
           is_chan_reg(a, KT_PTS_REG_RX_BASE);
  endfunction

  static function bit writable(input bit [11:0] addr);
    bit [11:0] a;
    a = word(addr);
    return a >= KT_PTS_REG_CTRL && a <= KT_PTS_REG_INT_STATUS;
  endfunction

  static function bit [31:0] merge(input bit [31:0] old, input bit [31:0] wdata,
                                   input bit [3:0] strb);
    bit [31:0] v;
    v = old;
    for (int k = 0; k < 4; k++) if (strb[k]) v[8*k+:8] = wdata[8*k+:8];
    return v;
  endfunction

  // Read value of a register whose value the model holds; -1 in known is
  // returned for the others
  function bit model_read(input bit [11:0] addr, output bit [31:0] value);
    case (word(addr))
      KT_PTS_REG_ID:         value = KT_PTS_ID;
      KT_PTS_REG_CTRL:       value = ctrl & 32'h0000_0303;
      KT_PTS_REG_TX_DELAY:   value = delay[0];
      KT_PTS_REG_RX_DELAY:   value = delay[1];
      KT_PTS_REG_TIMEOUT:    value = {16'd0, timeout};
      KT_PTS_REG_CLEAR:      value = '0;
      KT_PTS_REG_INT_ENABLE: value = int_enable & 32'h0000_7F7F;
      default: begin
        value = '0;
        return mapped(addr) ? 1'b0 : 1'b1;
      end
    endcase
    return 1'b1;
  endfunction

  // Effect of a write at the edge that ends its access phase
  function void apply_write(input bit [11:0] addr, input bit [31:0] wdata, input bit [3:0] strb);
    case (word(addr))
      KT_PTS_REG_CTRL:       ctrl = merge(ctrl, wdata, strb) & 32'h0000_0303;
      KT_PTS_REG_TX_DELAY:   delay[0] = merge(delay[0], wdata, strb);
      KT_PTS_REG_RX_DELAY:   delay[1] = merge(delay[1], wdata, strb);
      KT_PTS_REG_TIMEOUT:    timeout = 16'(merge({16'd0, timeout}, wdata, strb));
      KT_PTS_REG_INT_ENABLE: int_enable = merge(int_enable, wdata, strb) & 32'h0000_7F7F;
      KT_PTS_REG_CLEAR: begin
        if (strb[0] && wdata[0]) clear_seq[0]++;
        if (strb[0] && wdata[1]) clear_seq[1]++;
      end
      default: ;
    endcase
    publish(ck.edge_fs);
  endfunction

  // ==========================================================================
  // Accesses, each starting at a rising edge of pclk
  // ==========================================================================
  task access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
              input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    port.get();
    @(posedge ck.clk);
    bus.psel    <= 1'b1;
    bus.penable <= 1'b0;
    bus.pwrite  <= write;
    bus.paddr   <= addr;
    bus.pwdata  <= write ? wdata : $urandom;
    bus.pstrb   <= write ? strb : 4'h0;
    bus.pprot   <= 3'(urange(0, 7));
    @(posedge ck.clk);
    setup_end    = ck.edges;
    bus.penable <= 1'b1;
    @(posedge ck.clk);
    if (bus.pready !== 1'b1)
      tb_error($sformatf("APB access to %h: pready %b in the access phase", addr, bus.pready));
    rdata = bus.prdata;
    err   = (bus.pslverr === 1'b1);
    if (write && mapped(addr) && writable(addr) && bus.pready === 1'b1)
      apply_write(addr, wdata, strb);
    if (verbose)
      tb_note($sformatf("APB %s %h data %h strobes %b: read %h, pslverr %b",
                        write ? "write" : "read", addr, write ? wdata : rdata, strb, rdata, err));
    bus.psel    <= 1'b0;
    bus.penable <= 1'b0;
    accesses++;
    port.put();
  endtask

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

  // Registers the model holds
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
  task set_mode(input int c, input bit fec, input bit bypass);
    bit [31:0] v;
    v = ctrl;
    v[8 * c + KT_PTS_CTRL_FEC]    = fec;
    v[8 * c + KT_PTS_CTRL_BYPASS] = bypass;
    write(KT_PTS_REG_CTRL, v);
  endtask

  task set_delay(input int c, input bit [31:0] value);
    write((c != 0) ? KT_PTS_REG_RX_DELAY : KT_PTS_REG_TX_DELAY, value);
  endtask

  task clear_counters(input bit [1:0] which);
    write(KT_PTS_REG_CLEAR, {30'd0, which});
  endtask

  // ==========================================================================
  // Register reset
  // ==========================================================================
  task prst_assert();
    ck.reset_assert();
    prst_up = 1'b0;
    reset_values();
    for (int c = 0; c < 2; c++) begin
      ch[c].prst_up = 1'b0;
      ch[c].push_entry(CFG_UNCONF, ENTRY_PRST, ck.edge_fs);
      ch[c].reg_cfg = chan_cfg(c);
    end
  endtask

  task prst_release();
    ck.reset_release();
    prst_up = 1'b1;
    for (int c = 0; c < 2; c++) begin
      ch[c].prst_up        = 1'b1;
      ch[c].pclk_period_fs = ck.period_fs;
      if (!ch[c].in_reset) ch[c].push_entry(chan_cfg(c), ENTRY_COPY, ck.edge_fs);
    end
  endtask

  // ==========================================================================
  // Channel registers against the scoreboard
  // ==========================================================================
  // Polls a counter until a surviving candidate explains it, for at most a
  // few mirror round trips
  task check_counter(input int c, input int index);
    bit [31:0]       rdata;
    bit [11:0]       addr;
    longint unsigned deadline_fs;
    addr        = ((c != 0) ? KT_PTS_REG_RX_BASE : KT_PTS_REG_TX_BASE) + 12'(4 * index);
    deadline_fs = ck.now_fs() + 64 * ck.period_fs + 64 * ch[c].ck.period_fs;
    forever begin
      read(addr, rdata);
      if (ch[c].counter_ok(index, rdata)) break;
      if (ck.now_fs() > deadline_fs) break;
    end
    tb_check(ch[c].counter_ok(index, rdata),
             $sformatf("%s counter %s is %0d, expected %0d", ch[c].name, CNT_NAMES[index], rdata,
                       ch[c].counter_expected(index)));
  endtask

  task check_counters(input int c);
    for (int i = 0; i < NUM_CNT; i++) check_counter(c, i);
  endtask

  // Last stamp: the low word holds the high word and flags of the same copy
  task check_last_stamp(input int c);
    bit [31:0]       lo;
    bit [31:0]       hi;
    bit [31:0]       flags;
    bit [11:0]       base;
    longint unsigned deadline_fs;
    base        = (c != 0) ? KT_PTS_REG_RX_BASE : KT_PTS_REG_TX_BASE;
    deadline_fs = ck.now_fs() + 64 * ck.period_fs + 64 * ch[c].ck.period_fs;
    forever begin
      read(base + KT_PTS_OFS_STAMP_LO, lo);
      read(base + KT_PTS_OFS_STAMP_HI, hi);
      read(base + KT_PTS_OFS_STAMP_FLAGS, flags);
      if ({hi, lo} == ch[c].last_stamp && flags == {28'd0, ch[c].last_flags}) break;
      if (ck.now_fs() > deadline_fs) break;
    end
    tb_check({hi, lo} == ch[c].last_stamp && flags == {28'd0, ch[c].last_flags},
             $sformatf("%s last stamp %h flags %h, expected %h flags %b", ch[c].name, {hi, lo},
                       flags, ch[c].last_stamp, ch[c].last_flags));
  endtask
endclass
