// ============================================================================
// tb_apb_drv.svh : APB4 driver and register map model
// ============================================================================
class tb_apb_drv;
  virtual tb_apb_if vif;
  tb_rng            rng;
  longint unsigned  write_cycles[$];   // access phases of rate-ratio writes
  bit               record_writes;

  function new(virtual tb_apb_if bus, input longint unsigned seed);
    vif = bus;
    rng = new(seed, 4);
  endfunction

  // ==========================================================================
  // Register map
  // ==========================================================================
  function bit mapped(input logic [11:0] addr);
    logic [11:0] a;
    a = {addr[11:2], 2'b00};
    return a <= REG_COUNTER_CTRL || (a >= REG_COUNTER_BASE && a <= 12'h080);
  endfunction

  function bit writable(input logic [11:0] addr);
    logic [11:0] a;
    a = {addr[11:2], 2'b00};
    return a >= REG_CTRL && a <= REG_COUNTER_CTRL;
  endfunction

  function logic [31:0] merge(input logic [31:0] old, input logic [31:0] wdata,
                              input logic [3:0] strb);
    logic [31:0] v;
    v = old;
    for (int k = 0; k < 4; k++) begin
      if (strb[k]) v[8*k+:8] = wdata[8*k+:8];
    end
    return v;
  endfunction

  // Value a read returns, for registers other than counters
  function logic [31:0] expected_read(input logic [11:0] addr);
    case ({addr[11:2], 2'b00})
      REG_ID:            return KT_ID_VALUE;
      REG_CTRL:          return {30'd0, cfg_mode};
      REG_LATENCY:       return cfg_latency;
      REG_LINK_DELAY_LO: return cfg_link_lo_staged;
      REG_LINK_DELAY_HI: return {24'd0, cfg_link_delay[39:32]};
      REG_ASYMMETRY:     return cfg_asym;
      REG_RATE_RATIO:    return cfg_rate_ratio;
      REG_PACE_OVERHEAD: return {24'd0, cfg_overhead};
      default:           return 32'd0;
    endcase
  endfunction

  // Effect of a write, at the edge that ends its access phase
  function void apply_write(input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb);
    logic [31:0] v;
    case ({addr[11:2], 2'b00})
      REG_CTRL: begin
        v = merge({30'd0, cfg_mode}, wdata, strb);
        cfg_mode <= v[1:0];
      end
      REG_LATENCY:       cfg_latency <= merge(cfg_latency, wdata, strb);
      REG_LINK_DELAY_LO: cfg_link_lo_staged <= merge(cfg_link_lo_staged, wdata, strb);
      REG_LINK_DELAY_HI: begin
        v = merge({24'd0, cfg_link_delay[39:32]}, wdata, strb);
        cfg_link_delay <= {v[7:0], cfg_link_lo_staged};
      end
      REG_ASYMMETRY:     cfg_asym <= merge(cfg_asym, wdata, strb);
      REG_RATE_RATIO: begin
        cfg_rate_ratio <= merge(cfg_rate_ratio, wdata, strb);
        if (record_writes) write_cycles.push_back(tb_cycle);
      end
      REG_PACE_OVERHEAD: begin
        v = merge({24'd0, cfg_overhead}, wdata, strb);
        cfg_overhead <= v[7:0];
      end
      REG_COUNTER_CTRL: begin
        if (strb[0] && wdata[0]) sb.reset_counts();
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Accesses, started at a rising edge
  // ==========================================================================
  task access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
              input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : rng.next32();
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'(rng.below(8));
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    @(posedge vif.clk);
    waits = 0;
    while (vif.pready !== 1'b1 && waits < 16) begin
      waits++;
      @(posedge vif.clk);
    end
    if (waits != 0) tb_error($sformatf("APB access to %h took %0d wait states", addr, waits));
    rdata = vif.prdata;
    err   = (vif.pslverr === 1'b1);
    if (write && mapped(addr) && writable(addr)) apply_write(addr, wdata, strb);
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
  endtask

  task write_strb(input logic [11:0] addr, input logic [31:0] wdata, input logic [3:0] strb);
    logic [31:0] rdata;
    bit          err;
    bit          exp_err;
    exp_err = !mapped(addr) || !writable(addr);
    access(1'b1, addr, wdata, strb, rdata, err);
    tb_check(err == exp_err,
             $sformatf("APB write %h: pslverr %b, expected %b", addr, err, exp_err));
  endtask

  task write(input logic [11:0] addr, input logic [31:0] wdata);
    write_strb(addr, wdata, 4'hF);
  endtask

  task read(input logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    access(1'b0, addr, 32'd0, 4'h0, rdata, err);
    tb_check(err == !mapped(addr),
             $sformatf("APB read %h: pslverr %b, expected %b", addr, err, !mapped(addr)));
  endtask

  // Registers other than counters
  task read_check(input logic [11:0] addr);
    logic [31:0] rdata;
    logic [31:0] expected;
    read(addr, rdata);
    expected = expected_read(addr);
    tb_check(rdata === expected,
             $sformatf("APB read %h: %h, expected %h", addr, rdata, expected));
  endtask

  // Every counter, once both paths are idle
  task check_counters();
    logic [31:0] rdata;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read(REG_COUNTER_BASE + 12'(4 * i), rdata);
      tb_check(rdata >= sb.exp_lo[i] && rdata <= sb.exp_hi[i],
               (sb.exp_lo[i] == sb.exp_hi[i]) ?
               $sformatf("counter %s is %0d, expected %0d", COUNTER_NAMES[i], rdata, sb.exp_lo[i]) :
               $sformatf("counter %s is %0d, expected %0d to %0d", COUNTER_NAMES[i], rdata,
                         sb.exp_lo[i], sb.exp_hi[i]));
    end
  endtask

  task print_counters();
    logic [31:0] rdata;
    bit          err;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      access(1'b0, REG_COUNTER_BASE + 12'(4 * i), 32'd0, 4'h0, rdata, err);
      $display("  %s %0d (expected %0d to %0d)", COUNTER_NAMES[i], rdata, sb.exp_lo[i],
               sb.exp_hi[i]);
    end
  endtask

endclass
