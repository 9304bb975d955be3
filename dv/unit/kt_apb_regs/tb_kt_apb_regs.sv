// ============================================================================
// tb_kt_apb_regs.sv : unit testbench of the APB register file
// ============================================================================
module tb_kt_apb_regs;
  import kt_pkg::*;

  import "DPI-C" function int kt_tc_regs_lookup(
    input  string name,
    output int    value
  );

  // ==========================================================================
  // Register map as the specification gives it
  // ==========================================================================
  // verilog_format: off
  localparam logic [11:0] A_ID            = 12'h000;
  localparam logic [11:0] A_CTRL          = 12'h004;
  localparam logic [11:0] A_LATENCY       = 12'h008;
  localparam logic [11:0] A_LINK_DELAY_LO = 12'h00C;
  localparam logic [11:0] A_LINK_DELAY_HI = 12'h010;
  localparam logic [11:0] A_ASYMMETRY     = 12'h014;
  localparam logic [11:0] A_RATE_RATIO    = 12'h018;
  localparam logic [11:0] A_PACE_OVERHEAD = 12'h01C;
  localparam logic [11:0] A_COUNTER_CTRL  = 12'h020;
  localparam logic [11:0] A_COUNTER_BASE  = 12'h040;

  localparam logic [31:0] ID_VALUE        = 32'h4B54_0100;
  localparam logic [7:0]  OVERHEAD_RESET  = 8'd24;
  localparam int          NUM_COUNTERS    = 17;
  localparam logic [31:0] COUNT_MAX       = 32'hFFFF_FFFF;

  localparam int          WATCHDOG_CYCLES = 100_000;
  localparam string       TB_NAME         = "tb_kt_apb_regs";
  localparam int          MAX_WAITS       = 4;
  localparam int          SETTLE          = 1;   // before sampling combinational outputs
  // verilog_format: on

  localparam logic [11:0] WRITABLE[7] = '{
      A_CTRL,
      A_LATENCY,
      A_LINK_DELAY_LO,
      A_LINK_DELAY_HI,
      A_ASYMMETRY,
      A_RATE_RATIO,
      A_PACE_OVERHEAD
  };

  localparam string COUNTER_NAMES[NUM_COUNTERS] = '{
      "ING_FRAMES_IN",
      "ING_FRAMES_OUT",
      "ING_FCS_ERR",
      "ING_DROP_BEATS",
      "EGR_FRAMES_IN",
      "EGR_FRAMES_OUT",
      "EGR_DROP_BEATS",
      "CORRECTED",
      "SATURATED",
      "RES_ERR_RESIDENCE",
      "RES_ERR_PRODUCT",
      "RES_ERR_DELTA",
      "RES_ERR_CORRECTION",
      "RANGE_ERR",
      "RUNT",
      "FAB_GAP",
      "FAB_ERR"
  };

  function automatic logic [11:0] counter_addr(input int index);
    return A_COUNTER_BASE + 12'(4 * index);
  endfunction

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                          clk_i;
  logic                          rst_ni;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic       [            11:0] paddr;
  logic       [            31:0] pwdata;
  logic       [             3:0] pstrb;
  logic       [             2:0] pprot;
  logic       [            31:0] prdata;
  logic                          pready;
  logic                          pslverr;
  kt_cfg_t                       cfg;
  kt_events_t                    events;
  logic       [NUM_COUNTERS-1:0] ev_vec;

  `include "tb_unit.svh"

  kt_apb_regs u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_psel_i   (psel),
      .apb_penable_i(penable),
      .apb_pwrite_i (pwrite),
      .apb_paddr_i  (paddr),
      .apb_pwdata_i (pwdata),
      .apb_pstrb_i  (pstrb),
      .apb_pprot_i  (pprot),
      .apb_prdata_o (prdata),
      .apb_pready_o (pready),
      .apb_pslverr_o(pslverr),
      .cfg_o        (cfg),
      .events_i     (events)
  );

  // Counter index to event field, in the order of the counter list
  function automatic kt_events_t events_from_vec(input logic [NUM_COUNTERS-1:0] v);
    kt_events_t e;
    e                                = '0;
    e.ing_frame_in                   = v[0];
    e.ing_frame_out                  = v[1];
    e.ing_fcs_err                    = v[2];
    e.ing_drop_beat                  = v[3];
    e.egr_frame_in                   = v[4];
    e.egr_frame_out                  = v[5];
    e.egr_drop_beat                  = v[6];
    e.corrected                      = v[7];
    e.saturated                      = v[8];
    e.residue_err[KT_CHK_RESIDENCE]  = v[9];
    e.residue_err[KT_CHK_PRODUCT]    = v[10];
    e.residue_err[KT_CHK_DELTA]      = v[11];
    e.residue_err[KT_CHK_CORRECTION] = v[12];
    e.range_err                      = v[13];
    e.runt                           = v[14];
    e.fab_gap                        = v[15];
    e.fab_err                        = v[16];
    return e;
  endfunction

  assign events = events_from_vec(ev_vec);

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  function automatic void check_eq(input string what, input logic [63:0] got,
                                   input logic [63:0] expected);
    check(got === expected, $sformatf("%s: got 0x%0h, expected 0x%0h", what, got, expected));
  endfunction

  // Both sides widened to 64 bits
  `define CHECK_EQ(what, got, expected) check_eq(what, 64'(got), 64'(expected))

  // Residues by plain modulo, independent of the package functions
  function automatic kt_res_t ref_res_unsigned(input logic [31:0] value);
    longint  v;
    kt_res_t r;
    v     = longint'({32'b0, value});
    r.r3  = 2'(v % 3);
    r.r7  = 3'(v % 7);
    r.r31 = 5'(v % 31);
    return r;
  endfunction

  function automatic kt_res_t ref_res_signed(input logic [31:0] value);
    longint  v;
    kt_res_t r;
    v     = longint'(signed'(value));
    r.r3  = 2'(((v % 3) + 3) % 3);
    r.r7  = 3'(((v % 7) + 7) % 7);
    r.r31 = 5'(((v % 31) + 31) % 31);
    return r;
  endfunction

  // ==========================================================================
  // Reference model of the register file
  // ==========================================================================
  logic [ 1:0] m_mode;
  logic [31:0] m_latency;
  logic [31:0] m_link_low;
  logic [39:0] m_link_live;
  logic [31:0] m_asym;
  logic [31:0] m_rate_ratio;
  logic [ 7:0] m_overhead;
  logic [31:0] m_count      [NUM_COUNTERS];

  function automatic void model_reset();
    m_mode       = '0;
    m_latency    = '0;
    m_link_low   = '0;
    m_link_live  = '0;
    m_asym       = '0;
    m_rate_ratio = '0;
    m_overhead   = OVERHEAD_RESET;
    foreach (m_count[i]) m_count[i] = '0;
  endfunction

  // Address bits 1:0 are ignored
  function automatic logic [11:0] word_addr(input logic [11:0] addr);
    return {addr[11:2], 2'b00};
  endfunction

  function automatic bit is_counter(input logic [11:0] addr);
    return (word_addr(addr) >= A_COUNTER_BASE) &&
        (word_addr(addr) <= counter_addr(NUM_COUNTERS - 1));
  endfunction

  function automatic bit model_mapped(input logic [11:0] addr);
    return (word_addr(addr) <= A_COUNTER_CTRL) || is_counter(addr);
  endfunction

  function automatic bit model_read_only(input logic [11:0] addr);
    return (word_addr(addr) == A_ID) || is_counter(addr);
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] addr);
    logic [11:0] word;
    word = word_addr(addr);
    if (is_counter(addr)) return m_count[(int'(word)-int'(A_COUNTER_BASE))/4];
    case (word)
      A_ID:            return ID_VALUE;
      A_CTRL:          return {30'b0, m_mode};
      A_LATENCY:       return m_latency;
      A_LINK_DELAY_LO: return m_link_low;
      A_LINK_DELAY_HI: return {24'b0, m_link_live[39:32]};
      A_ASYMMETRY:     return m_asym;
      A_RATE_RATIO:    return m_rate_ratio;
      A_PACE_OVERHEAD: return {24'b0, m_overhead};
      default:         return '0;
    endcase
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    result = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) result[8*b+:8] = data[8*b+:8];
    end
    return result;
  endfunction

  function automatic void model_write(input logic [11:0] addr, input logic [31:0] data,
                                      input logic [3:0] strobe);
    logic [31:0] merged;
    logic [11:0] word;
    word = word_addr(addr);
    case (word)
      A_CTRL: begin
        merged = merge({30'b0, m_mode}, data, strobe);
        m_mode = merged[1:0];
      end
      A_LATENCY:       m_latency = merge(m_latency, data, strobe);
      A_LINK_DELAY_LO: m_link_low = merge(m_link_low, data, strobe);
      A_LINK_DELAY_HI: begin
        merged      = merge({24'b0, m_link_live[39:32]}, data, strobe);
        m_link_live = {merged[7:0], m_link_low};
      end
      A_ASYMMETRY:     m_asym = merge(m_asym, data, strobe);
      A_RATE_RATIO:    m_rate_ratio = merge(m_rate_ratio, data, strobe);
      A_PACE_OVERHEAD: begin
        merged     = merge({24'b0, m_overhead}, data, strobe);
        m_overhead = merged[7:0];
      end
      default: begin
      end
    endcase
  endfunction

  // ==========================================================================
  // Bus monitor: checks every completed transfer and every cycle of cfg_o
  // ==========================================================================
  bit          was_out_of_reset;
  bit          clear_seen;

  function automatic void check_cfg();
    `CHECK_EQ("cfg.mode", cfg.mode, m_mode);
    `CHECK_EQ("cfg.latency", cfg.latency, m_latency);
    `CHECK_EQ("cfg.link_delay", cfg.link_delay, m_link_live);
    `CHECK_EQ("cfg.asym", cfg.asym, m_asym);
    `CHECK_EQ("cfg.rate_ratio", cfg.rate_ratio, m_rate_ratio);
    `CHECK_EQ("cfg.overhead", cfg.overhead, m_overhead);
    `CHECK_EQ("cfg.latency_res", cfg.latency_res, ref_res_unsigned(cfg.latency));
    `CHECK_EQ("cfg.rate_ratio_res", cfg.rate_ratio_res, ref_res_signed(cfg.rate_ratio));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_reset();
      was_out_of_reset = 1'b0;
    end else begin
      bit done;
      bit error_expected;
      check_cfg();

      // Zero wait states from the first edge after reset
      if (was_out_of_reset) check(pready === 1'b1, "pready low out of reset");
      was_out_of_reset = 1'b1;

      // A read returns the content before any update at its last edge
      done             = psel && penable && pready;
      error_expected   = !model_mapped(paddr) || (pwrite && model_read_only(paddr));
      if (done) begin
        `CHECK_EQ($sformatf("pslverr at 0x%03h", paddr), pslverr, error_expected);
        if (!pwrite) `CHECK_EQ($sformatf("prdata at 0x%03h", paddr), prdata, model_read(paddr));
      end
      if (!(psel && penable)) begin
        check(pslverr === 1'b0, "pslverr outside an access phase");
        `CHECK_EQ("prdata outside an access phase", prdata, 0);
      end

      // Updates at this edge
      clear_seen = done && pwrite && (word_addr(paddr) == A_COUNTER_CTRL) && pstrb[0] && pwdata[0];
      if (done && pwrite && model_mapped(paddr) && !model_read_only(paddr)) begin
        model_write(paddr, pwdata, pstrb);
      end
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (clear_seen) m_count[i] = '0;
        else if (ev_vec[i] && (m_count[i] != COUNT_MAX)) m_count[i]++;
      end
    end
  end

  // ==========================================================================
  // Drivers, all changes at the falling edge
  // ==========================================================================
  bit background_events;
  int event_permille;

  always @(negedge clk_i) begin
    if (background_events) begin
      for (int i = 0; i < NUM_COUNTERS; i++) ev_vec[i] = ($urandom_range(999) < event_permille);
    end
  end

  // Called at a falling edge, returns at a falling edge with the bus idle
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strobe, output logic [31:0] rdata, output bit err,
                              output int waits);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : $urandom();
    pstrb   = write ? strobe : 4'b0;
    pprot   = 3'($urandom());
    @(negedge clk_i);
    penable = 1'b1;
    waits   = 0;
    #(SETTLE);
    while (!pready) begin
      waits++;
      if (waits > MAX_WAITS) $fatal(1, "APB transfer at 0x%03h never completed", addr);
      @(negedge clk_i);
      #(SETTLE);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk_i);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF, input bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit          err;
    int          waits;
    apb_transfer(1'b1, addr, data, strobe, rdata, err, waits);
    `CHECK_EQ($sformatf("write 0x%03h pslverr", addr), err, expect_err);
    `CHECK_EQ($sformatf("write 0x%03h wait states", addr), waits, 0);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_err = 1'b0);
    bit err;
    int waits;
    apb_transfer(1'b0, addr, '0, '0, data, err, waits);
    `CHECK_EQ($sformatf("read 0x%03h pslverr", addr), err, expect_err);
    `CHECK_EQ($sformatf("read 0x%03h wait states", addr), waits, 0);
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    apb_read(addr, data);
    `CHECK_EQ(what, data, expected);
  endtask

  task automatic idle(input int n);
    repeat (n) @(negedge clk_i);
  endtask

  // Reads every mapped register; the monitor compares each with the model
  task automatic read_all();
    logic [31:0] data;
    for (logic [11:0] a = 12'h000; a <= A_COUNTER_CTRL; a += 12'h004) apb_read(a, data);
    for (int i = 0; i < NUM_COUNTERS; i++) apb_read(counter_addr(i), data);
  endtask

  task automatic check_cfg_reset(input string when);
    `CHECK_EQ({when, ": cfg.mode"}, cfg.mode, KT_MODE_BYPASS);
    `CHECK_EQ({when, ": cfg.latency"}, cfg.latency, 0);
    `CHECK_EQ({when, ": cfg.latency_res"}, cfg.latency_res, 0);
    `CHECK_EQ({when, ": cfg.link_delay"}, cfg.link_delay, 0);
    `CHECK_EQ({when, ": cfg.asym"}, cfg.asym, 0);
    `CHECK_EQ({when, ": cfg.rate_ratio"}, cfg.rate_ratio, 0);
    `CHECK_EQ({when, ": cfg.rate_ratio_res"}, cfg.rate_ratio_res, 0);
    `CHECK_EQ({when, ": cfg.overhead"}, cfg.overhead, OVERHEAD_RESET);
  endtask

  // ==========================================================================
  // Counter forcing for the saturation test
  // ==========================================================================
  logic [NUM_COUNTERS-1:0] force_enable;
  logic [            31:0] force_value;

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : gen_force
    always @(force_enable[i]) begin
      if (force_enable[i]) force u_dut.gen_counter[i].count_q = force_value;
      else release u_dut.gen_counter[i].count_q;
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_reset_values();
    read_expect(A_ID, ID_VALUE, "ID reset");
    read_expect(A_CTRL, 32'h0, "CTRL reset");
    read_expect(A_LATENCY, 32'h0, "LATENCY reset");
    read_expect(A_LINK_DELAY_LO, 32'h0, "LINK_DELAY_LO reset");
    read_expect(A_LINK_DELAY_HI, 32'h0, "LINK_DELAY_HI reset");
    read_expect(A_ASYMMETRY, 32'h0, "ASYMMETRY reset");
    read_expect(A_RATE_RATIO, 32'h0, "RATE_RATIO reset");
    read_expect(A_PACE_OVERHEAD, 32'(OVERHEAD_RESET), "PACE_OVERHEAD reset");
    read_expect(A_COUNTER_CTRL, 32'h0, "COUNTER_CTRL reads 0");
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read_expect(counter_addr(i), 32'h0, {COUNTER_NAMES[i], " reset"});
    end
    check_cfg_reset("after reset");
  endtask

  function automatic void check_macro(input string name, input logic [31:0] expected);
    int value;
    int found;
    found = kt_tc_regs_lookup(name, value);
    check(found != 0, {"header defines ", name});
    `CHECK_EQ({"header ", name}, unsigned'(value), expected);
  endfunction

  // Every header value against the register map typed above
  task automatic test_header();
    int           value;
    int           found;
    string        name;
    logic  [11:0] addr;

    check_macro("KT_TC_TIME_FRAC_BITS", 16);
    check_macro("KT_TC_RATE_RATIO_FRAC_BITS", 41);
    check_macro("KT_TC_APB_ADDR_BITS", 12);

    check_macro("KT_TC_ID_OFFSET", 32'(A_ID));
    check_macro("KT_TC_ID_RESET", ID_VALUE);
    check_macro("KT_TC_ID_BLOCK_SHIFT", 16);
    check_macro("KT_TC_ID_BLOCK_MASK", 32'hFFFF_0000);
    check_macro("KT_TC_ID_MAJOR_SHIFT", 8);
    check_macro("KT_TC_ID_MAJOR_MASK", 32'h0000_FF00);
    check_macro("KT_TC_ID_MINOR_SHIFT", 0);
    check_macro("KT_TC_ID_MINOR_MASK", 32'h0000_00FF);
    check_macro("KT_TC_ID_BLOCK_VALUE", 32'h4B54);
    check_macro("KT_TC_VERSION_MAJOR", 1);
    check_macro("KT_TC_VERSION_MINOR", 0);

    check_macro("KT_TC_CTRL_OFFSET", 32'(A_CTRL));
    check_macro("KT_TC_CTRL_RESET", 0);
    check_macro("KT_TC_CTRL_MODE_SHIFT", 0);
    check_macro("KT_TC_CTRL_MODE_MASK", 32'h3);
    check_macro("KT_TC_MODE_BYPASS", 32'(KT_MODE_BYPASS));
    check_macro("KT_TC_MODE_E2E", 32'(KT_MODE_E2E));
    check_macro("KT_TC_MODE_P2P", 32'(KT_MODE_P2P));
    check_macro("KT_TC_MODE_RSVD", 32'(KT_MODE_RSVD));

    check_macro("KT_TC_LATENCY_OFFSET", 32'(A_LATENCY));
    check_macro("KT_TC_LATENCY_RESET", 0);
    check_macro("KT_TC_LATENCY_VALUE_SHIFT", 0);
    check_macro("KT_TC_LATENCY_VALUE_MASK", 32'hFFFF_FFFF);

    check_macro("KT_TC_LINK_DELAY_LO_OFFSET", 32'(A_LINK_DELAY_LO));
    check_macro("KT_TC_LINK_DELAY_LO_RESET", 0);
    check_macro("KT_TC_LINK_DELAY_LO_VALUE_SHIFT", 0);
    check_macro("KT_TC_LINK_DELAY_LO_VALUE_MASK", 32'hFFFF_FFFF);
    check_macro("KT_TC_LINK_DELAY_HI_OFFSET", 32'(A_LINK_DELAY_HI));
    check_macro("KT_TC_LINK_DELAY_HI_RESET", 0);
    check_macro("KT_TC_LINK_DELAY_HI_VALUE_SHIFT", 0);
    check_macro("KT_TC_LINK_DELAY_HI_VALUE_MASK", 32'hFF);
    check_macro("KT_TC_LINK_DELAY_BITS", 40);

    check_macro("KT_TC_ASYMMETRY_OFFSET", 32'(A_ASYMMETRY));
    check_macro("KT_TC_ASYMMETRY_RESET", 0);
    check_macro("KT_TC_ASYMMETRY_VALUE_SHIFT", 0);
    check_macro("KT_TC_ASYMMETRY_VALUE_MASK", 32'hFFFF_FFFF);

    check_macro("KT_TC_RATE_RATIO_OFFSET", 32'(A_RATE_RATIO));
    check_macro("KT_TC_RATE_RATIO_RESET", 0);
    check_macro("KT_TC_RATE_RATIO_VALUE_SHIFT", 0);
    check_macro("KT_TC_RATE_RATIO_VALUE_MASK", 32'hFFFF_FFFF);

    check_macro("KT_TC_PACE_OVERHEAD_OFFSET", 32'(A_PACE_OVERHEAD));
    check_macro("KT_TC_PACE_OVERHEAD_RESET", 32'(OVERHEAD_RESET));
    check_macro("KT_TC_PACE_OVERHEAD_VALUE_SHIFT", 0);
    check_macro("KT_TC_PACE_OVERHEAD_VALUE_MASK", 32'hFF);

    check_macro("KT_TC_COUNTER_CTRL_OFFSET", 32'(A_COUNTER_CTRL));
    check_macro("KT_TC_COUNTER_CTRL_RESET", 0);
    check_macro("KT_TC_COUNTER_CTRL_CLEAR_SHIFT", 0);
    check_macro("KT_TC_COUNTER_CTRL_CLEAR_MASK", 32'h1);

    check_macro("KT_TC_COUNTER_BASE", 32'(A_COUNTER_BASE));
    check_macro("KT_TC_COUNTER_STRIDE", 4);
    check_macro("KT_TC_COUNTER_NUM", NUM_COUNTERS);
    check_macro("KT_TC_COUNTER_RESET", 0);
    check_macro("KT_TC_COUNTER_MAX", COUNT_MAX);
    check_macro("KT_TC_COUNTER_OFFSET(0u)", 32'(counter_addr(0)));
    check_macro("KT_TC_COUNTER_OFFSET(16u)", 32'(counter_addr(16)));

    // Counter offsets, then one read through each header offset
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      name  = {"KT_TC_", COUNTER_NAMES[i], "_OFFSET"};
      found = kt_tc_regs_lookup(name, value);
      check(found != 0, {"header defines ", name});
      `CHECK_EQ({"header ", name}, unsigned'(value), 32'(counter_addr(i)));
      addr = 12'(value);
      read_expect(addr, m_count[i], {"read through ", name});
    end

    found = kt_tc_regs_lookup("KT_TC_NOT_A_REGISTER", value);
    check(found == 0, "lookup of an unknown name fails");
  endtask

  // One strobe lane at a time on every writable register
  task automatic test_strobes();
    logic [31:0] data;
    logic [31:0] previous;
    logic [31:0] expected;
    logic [31:0] field_mask;
    foreach (WRITABLE[r]) begin
      for (int b = 0; b < 4; b++) begin
        data = $urandom();
        apb_read(WRITABLE[r], previous);
        apb_write(WRITABLE[r], data, 4'(1 << b));
        case (WRITABLE[r])
          A_CTRL:                           field_mask = 32'h3;
          A_LINK_DELAY_HI, A_PACE_OVERHEAD: field_mask = 32'hFF;
          default:                          field_mask = 32'hFFFF_FFFF;
        endcase
        expected = merge(previous, data, 4'(1 << b)) & field_mask;
        read_expect(WRITABLE[r], expected, $sformatf("strobe lane %0d at 0x%03h", b, WRITABLE[r]));
      end

      // No strobe at all keeps the whole register
      apb_read(WRITABLE[r], previous);
      apb_write(WRITABLE[r], $urandom(), 4'b0000);
      read_expect(WRITABLE[r], previous, $sformatf("no strobe at 0x%03h", WRITABLE[r]));
    end
  endtask

  task automatic test_errors();
    logic [31:0] data;
    logic [11:0] unmapped[$];
    logic [11:0] addr;
    unmapped = '{
        12'h024,
        12'h028,
        12'h02C,
        12'h030,
        12'h034,
        12'h038,
        12'h03C,
        12'h084,
        12'h088,
        12'h0FC,
        12'h100,
        12'h400,
        12'h800,
        12'hFFC,
        12'h025,
        12'h03F,
        12'h086,
        12'hFFF
    };
    repeat (40) begin
      do addr = 12'($urandom()); while (model_mapped(addr));
      unmapped.push_back(addr);
    end

    // Unmapped reads and writes
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, 1'b1);
      `CHECK_EQ($sformatf("unmapped read 0x%03h data", unmapped[i]), data, 0);
      apb_write(unmapped[i], $urandom(), 4'($urandom()), 1'b1);
    end
    read_all();

    // Writes to read-only registers change nothing
    apb_write(A_ID, 32'h0, 4'hF, 1'b1);
    apb_write(A_ID, 32'hFFFF_FFFF, 4'hF, 1'b1);
    read_expect(A_ID, ID_VALUE, "ID after write attempts");
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      apb_write(counter_addr(i), 32'h0000_0000, 4'hF, 1'b1);
      apb_write(counter_addr(i), 32'hFFFF_FFFF, 4'hF, 1'b1);
      apb_read(counter_addr(i), data);
    end

    // Command register reads 0 without an error, and clears only with bit 0 strobed
    ev_vec = '1;
    repeat (3) @(negedge clk_i);
    ev_vec = '0;
    read_expect(A_COUNTER_CTRL, 32'h0, "COUNTER_CTRL reads 0");
    apb_write(A_COUNTER_CTRL, 32'hFFFF_FFFE, 4'hF);
    apb_write(A_COUNTER_CTRL, 32'h0000_0001, 4'hE);
    apb_write(A_COUNTER_CTRL, 32'h0000_0001, 4'h0);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read_expect(counter_addr(i), 32'd3, {COUNTER_NAMES[i], " kept by a write without clear"});
    end
  endtask

  // Byte offsets within a word reach the word's register
  task automatic test_unaligned();
    logic [31:0] data;
    for (int b = 1; b < 4; b++) begin
      read_expect(A_ID | 12'(b), ID_VALUE, $sformatf("ID at byte offset %0d", b));
      apb_write(A_LATENCY | 12'(b), 32'h0101_0101 * b);
      `CHECK_EQ($sformatf("LATENCY written at byte offset %0d", b), cfg.latency, 32'h0101_0101 * b);
      apb_write(A_ID | 12'(b), 32'h0, 4'hF, 1'b1);
      apb_write(counter_addr(NUM_COUNTERS - 1) | 12'(b), 32'h0, 4'hF, 1'b1);
      apb_read(counter_addr(NUM_COUNTERS - 1) | 12'(b), data);
      apb_read(A_COUNTER_CTRL | 12'(b), data);
      `CHECK_EQ("COUNTER_CTRL at a byte offset reads 0", data, 0);
    end
    apb_write(A_CTRL | 12'h3, 32'h1, 4'h1);
    `CHECK_EQ("CTRL written at byte offset 3", cfg.mode, KT_MODE_E2E);
  endtask

  task automatic test_link_delay_pair();
    logic [39:0] live;
    logic [39:0] hundred_us;
    hundred_us = 40'd100_000 << 16;

    apb_write(A_LINK_DELAY_LO, 32'h89AB_CDEF);
    live = cfg.link_delay;
    idle(3);
    `CHECK_EQ("low write alone keeps the live link delay", cfg.link_delay, live);
    read_expect(A_LINK_DELAY_LO, 32'h89AB_CDEF, "LINK_DELAY_LO reads the staged word");
    read_expect(A_LINK_DELAY_HI, {24'b0, live[39:32]}, "LINK_DELAY_HI reads the live byte");

    apb_write(A_LINK_DELAY_HI, 32'hFFFF_FF12);
    `CHECK_EQ("high write loads the pair", cfg.link_delay, 40'h12_89AB_CDEF);

    apb_write(A_LINK_DELAY_LO, 32'h1111_1111);
    idle(2);
    `CHECK_EQ("second low write alone", cfg.link_delay, 40'h12_89AB_CDEF);

    // A high write without strobe on its byte still moves the staged word
    apb_write(A_LINK_DELAY_HI, 32'h0000_0034, 4'b1110);
    `CHECK_EQ("high write without byte strobe", cfg.link_delay, 40'h12_1111_1111);

    apb_write(A_LINK_DELAY_LO, hundred_us[31:0]);
    apb_write(A_LINK_DELAY_HI, {24'b0, hundred_us[39:32]});
    `CHECK_EQ("100 us link delay", cfg.link_delay, hundred_us);

    apb_write(A_LINK_DELAY_LO, 32'hFFFF_FFFF);
    apb_write(A_LINK_DELAY_HI, 32'hFF);
    `CHECK_EQ("largest link delay", cfg.link_delay, 40'hFF_FFFF_FFFF);
  endtask

  task automatic test_residues();
    logic [31:0] corners[$];
    corners = '{
        32'h0,
        32'h1,
        32'h2,
        32'h3,
        32'h6,
        32'h7,
        32'h1E,
        32'h1F,
        32'h20,
        32'd651,
        -32'sd651,
        32'h7FFF_FFFF,
        32'h8000_0000,
        32'h8000_0001,
        32'hFFFF_FFFF,
        32'hFFFF_FFFE,
        32'hFFFF_FFFD,
        32'hFFFF_FFF9,
        32'hFFFF_FFE1,
        32'hAAAA_AAAA,
        32'h5555_5555
    };
    repeat (60) corners.push_back($urandom());
    foreach (corners[i]) begin
      apb_write(A_LATENCY, corners[i]);
      `CHECK_EQ("latency", cfg.latency, corners[i]);
      `CHECK_EQ($sformatf("latency residue of 0x%08h", corners[i]), cfg.latency_res,
                ref_res_unsigned(corners[i]));
      apb_write(A_RATE_RATIO, corners[i]);
      `CHECK_EQ("rate ratio", cfg.rate_ratio, corners[i]);
      `CHECK_EQ($sformatf("rate ratio residue of 0x%08h", corners[i]), cfg.rate_ratio_res,
                ref_res_signed(corners[i]));
    end

    // Partial writes recompute the residue from the merged value
    repeat (20) begin
      apb_write(A_LATENCY, $urandom(), 4'($urandom()));
      apb_write(A_RATE_RATIO, $urandom(), 4'($urandom()));
      `CHECK_EQ("partial latency residue", cfg.latency_res, ref_res_unsigned(cfg.latency));
      `CHECK_EQ("partial rate ratio residue", cfg.rate_ratio_res, ref_res_signed(cfg.rate_ratio));
    end
  endtask

  // Each event lands on its own counter only
  task automatic test_counter_order();
    string what;
    background_events = 1'b0;
    ev_vec            = '0;
    apb_write(A_COUNTER_CTRL, 32'h1, 4'h1);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      repeat (i + 1) begin
        ev_vec = NUM_COUNTERS'(1) << i;
        @(negedge clk_i);
      end
      ev_vec = '0;
      for (int j = 0; j < NUM_COUNTERS; j++) begin
        what = $sformatf("%s after events on %s", COUNTER_NAMES[j], COUNTER_NAMES[i]);
        read_expect(counter_addr(j), (j <= i) ? 32'(j + 1) : 32'h0, what);
      end
    end
  endtask

  // Reads while the counters move: the monitor checks each value
  task automatic test_counter_random();
    logic [31:0] data;
    background_events = 1'b1;
    event_permille    = 300;
    repeat (400) begin
      if ($urandom_range(15) == 0) begin
        apb_write(A_COUNTER_CTRL, 32'h1, 4'h1);
      end else begin
        apb_read(counter_addr($urandom_range(NUM_COUNTERS - 1)), data);
      end
      if ($urandom_range(3) == 0) idle($urandom_range(3));
    end
    background_events = 1'b0;
    ev_vec            = '0;
    read_all();
  endtask

  task automatic test_saturation();
    background_events = 1'b0;
    ev_vec            = '0;
    force_value       = COUNT_MAX - 32'd2;
    force_enable      = '1;
    @(negedge clk_i);
    @(negedge clk_i);
    force_enable = '0;
    foreach (m_count[i]) m_count[i] = COUNT_MAX - 32'd2;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read_expect(counter_addr(i), COUNT_MAX - 32'd2, {COUNTER_NAMES[i], " forced"});
    end

    // Every event line for longer than the headroom
    ev_vec = '1;
    repeat (6) @(negedge clk_i);
    ev_vec = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read_expect(counter_addr(i), COUNT_MAX, {COUNTER_NAMES[i], " saturated"});
    end
    ev_vec = '1;
    repeat (3) @(negedge clk_i);
    ev_vec = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read_expect(counter_addr(i), COUNT_MAX, {COUNTER_NAMES[i], " stays saturated"});
    end
  endtask

  // Clear with every event high in the access cycle of the clear
  task automatic test_clear_with_increment();
    logic [31:0] data;
    bit          err;

    background_events = 1'b0;
    ev_vec            = '1;
    repeat (5) @(negedge clk_i);
    ev_vec  = '0;

    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = A_COUNTER_CTRL;
    pwdata  = 32'h1;
    pstrb   = 4'h1;
    @(negedge clk_i);
    penable = 1'b1;
    ev_vec  = '1;
    #(SETTLE);
    check(pready === 1'b1, "clear access has no wait state");
    err = pslverr;
    @(negedge clk_i);
    psel    = 1'b0;
    penable = 1'b0;
    ev_vec  = '0;
    `CHECK_EQ("clear pslverr", err, 0);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read_expect(counter_addr(i), 32'h0, {COUNTER_NAMES[i], " clear wins over increment"});
    end

    // Increments in the cycle after the clear count again
    ev_vec = '1;
    @(negedge clk_i);
    ev_vec = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read_expect(counter_addr(i), 32'h1, {COUNTER_NAMES[i], " counts after clear"});
    end

    // An event in the setup cycle is seen, one in the access cycle is not
    ev_vec  = '0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = counter_addr(7);
    pwdata  = '0;
    pstrb   = '0;
    ev_vec  = NUM_COUNTERS'(1) << 7;
    @(negedge clk_i);
    penable = 1'b1;
    #(SETTLE);
    data = prdata;
    @(negedge clk_i);
    psel    = 1'b0;
    penable = 1'b0;
    ev_vec  = '0;
    `CHECK_EQ("read with an event in its access cycle", data, 32'h2);
    read_expect(counter_addr(7), 32'h3, "access-cycle increment seen by the next read");
    apb_write(A_COUNTER_CTRL, 32'h1, 4'h1);
    read_expect(counter_addr(7), 32'h0, "counter read right after a clear");
  endtask

  task automatic test_random_traffic();
    logic [31:0] data;
    logic [11:0] addr;
    int          action;
    background_events = 1'b1;
    event_permille    = 100;
    repeat (600) begin
      action = $urandom_range(9);
      unique case (action)
        0, 1, 2: apb_write(WRITABLE[$urandom_range(6)], $urandom(), 4'($urandom()));
        3, 4, 5: begin
          addr = 12'($urandom_range(32'h084) & ~32'h3);
          apb_read(addr, data, !model_mapped(addr));
        end
        6: begin
          addr = 12'($urandom());
          apb_read(addr, data, !model_mapped(addr));
        end
        7: begin
          addr = 12'($urandom());
          apb_write(addr, $urandom(), 4'($urandom()), !model_mapped(addr) || model_read_only(addr));
        end
        8:       if ($urandom_range(3) == 0) apb_write(A_COUNTER_CTRL, $urandom(), 4'($urandom()));
        default: idle($urandom_range(1, 4));
      endcase
    end
    background_events = 1'b0;
    ev_vec            = '0;
    read_all();
  endtask

  // Setup phase in the last cycle of reset, access phase in the first after it
  task automatic setup_in_reset(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                                input logic [31:0] expected_rdata);
    logic [31:0] data;
    bit          err;
    int          waits;
    rst_ni  = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk_i);
    rst_ni  = 1'b1;
    penable = 1'b1;
    waits   = 0;
    #(SETTLE);
    while (!pready) begin
      waits++;
      if (waits > MAX_WAITS) $fatal(1, "transfer started in reset never completed");
      @(negedge clk_i);
      #(SETTLE);
    end
    data = prdata;
    err  = pslverr;
    @(negedge clk_i);
    psel    = 1'b0;
    penable = 1'b0;
    `CHECK_EQ("setup in reset: wait states", waits, 1);
    `CHECK_EQ("setup in reset: pslverr", err, 0);
    if (!write) `CHECK_EQ("setup in reset: data", data, expected_rdata);
  endtask

  // Reset in the access phase of a write, with events running
  task automatic test_reset_mid_traffic();
    logic [31:0] data;

    apb_write(A_CTRL, 32'h2);
    apb_write(A_LATENCY, 32'h1234_5678);
    apb_write(A_RATE_RATIO, 32'hFFFF_F000);
    apb_write(A_PACE_OVERHEAD, 32'h40);
    apb_write(A_LINK_DELAY_LO, 32'hCAFE_F00D);
    apb_write(A_LINK_DELAY_HI, 32'h5A);
    background_events = 1'b1;
    event_permille    = 500;
    idle(10);

    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = A_LATENCY;
    pwdata  = 32'hDEAD_BEEF;
    pstrb   = 4'hF;
    @(negedge clk_i);
    penable = 1'b1;
    #(CLK_HALF / 2);
    rst_ni = 1'b0;
    #1;
    check(pready === 1'b0, "pready low at once in reset");
    check(pslverr === 1'b0, "pslverr low in reset");
    check_cfg_reset("asynchronous reset");

    @(negedge clk_i);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (3) begin
      @(negedge clk_i);
      check(pready === 1'b0, "pready low during reset");
      check_cfg_reset("during reset");
    end

    // Write in the first cycle after reset
    rst_ni = 1'b1;
    apb_write(A_LATENCY, 32'h0BAD_F00D);
    `CHECK_EQ("first-cycle write", cfg.latency, 32'h0BAD_F00D);
    background_events = 1'b0;
    ev_vec            = '0;
    read_all();
    read_expect(A_LATENCY, 32'h0BAD_F00D, "first-cycle write read back");
    read_expect(A_CTRL, 32'h0, "CTRL back at reset");
    read_expect(A_PACE_OVERHEAD, 32'(OVERHEAD_RESET), "PACE_OVERHEAD back at reset");

    // Read in the first cycle after a second reset
    rst_ni = 1'b0;
    idle(2);
    rst_ni = 1'b1;
    apb_read(A_PACE_OVERHEAD, data);
    `CHECK_EQ("first-cycle read", data, 32'(OVERHEAD_RESET));

    // Transfers whose setup falls in reset wait one cycle, then complete
    setup_in_reset(1'b0, A_ID, 32'h0, ID_VALUE);
    setup_in_reset(1'b1, A_LATENCY, 32'h7654_3210, 32'h0);
    `CHECK_EQ("LATENCY write started in reset", cfg.latency, 32'h7654_3210);
    setup_in_reset(1'b1, A_ASYMMETRY, 32'h8765_4321, 32'h0);
    `CHECK_EQ("ASYMMETRY write started in reset", cfg.asym, 32'h8765_4321);
    read_all();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    background_events = 1'b0;
    event_permille    = 0;
    force_enable      = '0;
    force_value       = '0;
    ev_vec            = '0;
    rst_ni            = 1'b0;
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    pstrb             = '0;
    pprot             = '0;

    repeat (3) @(negedge clk_i);
    check(pready === 1'b0, "pready low in reset");
    check_cfg_reset("in reset");

    // First access in the first cycle after reset
    rst_ni = 1'b1;
    read_expect(A_ID, ID_VALUE, "first-cycle read of ID");

    test_reset_values();
    test_header();
    test_strobes();
    test_errors();
    test_unaligned();
    test_link_delay_pair();
    test_residues();
    test_counter_order();
    test_counter_random();
    test_saturation();
    test_clear_with_increment();
    test_random_traffic();
    test_reset_mid_traffic();

    idle(2);
    finish_test();
  end

endmodule
