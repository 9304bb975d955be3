// ============================================================================
// tb_top.sv : top-level testbench of the transparent clock
// ============================================================================
module tb_top;
  import kt_pkg::*;
  import tb_pkg::*;

  // ==========================================================================
  // Clock, reset and time
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  logic        pause;
  logic [63:0] time_q;
  logic [63:0] time_next;
  int          time_frac;
  // set by a test, cleared once taken
  /* verilator lint_off MULTIDRIVEN */
  logic        time_load;
  /* verilator lint_on MULTIDRIVEN */
  logic [63:0] time_load_value;

  // Power-on reset falls just after time zero, so that every flop sees its edge
  initial begin
    clk = 1'b0;
    rst_n <= 1'b1;
    #1;
    rst_n <= 1'b0;
  end

  always #1280 clk = ~clk;

  // time_i advances 2.56 ns a cycle, the 0.16 of an LSB carried in hundredths
  always @(posedge clk) begin
    logic [63:0] base;
    base = (time_load === 1'b1) ? time_load_value : time_next;
    time_q    <= base;
    time_next <= base + CYCLE_TIME + ((time_frac >= 84) ? 64'd1 : 64'd0);
    time_frac <= (time_frac >= 84) ? time_frac - 84 : time_frac + 16;
    if (time_load === 1'b1) time_load <= 1'b0;
    tb_cycle  <= tb_cycle + 1;
    if (rst_n !== 1'b1) sb.reset_counts();
  end

  // ==========================================================================
  // Block under test
  // ==========================================================================
  logic         mac_rx_tvalid;
  logic [63:0]  mac_rx_tdata;
  logic [7:0]   mac_rx_tkeep;
  logic         mac_rx_tlast;
  kt_rx_user_t  mac_rx_tuser;
  logic         fab_tx_tvalid;
  logic [63:0]  fab_tx_tdata;
  logic [7:0]   fab_tx_tkeep;
  logic         fab_tx_tlast;
  kt_fab_user_t fab_tx_tuser;
  logic         fab_rx_tvalid;
  logic         fab_rx_tready;
  logic [63:0]  fab_rx_tdata;
  logic [7:0]   fab_rx_tkeep;
  logic         fab_rx_tlast;
  kt_fab_user_t fab_rx_tuser;
  logic         mac_tx_tvalid;
  logic [63:0]  mac_tx_tdata;
  logic [7:0]   mac_tx_tkeep;
  logic         mac_tx_tlast;
  logic         mac_tx_stomp;
  logic         mac_tx_ready;
  tb_apb_if     apb_bus (.clk(clk));

  assign apb_bus.rst_n = rst_n;

  kt_tc_top u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .time_i          (time_q),
    .mac_rx_tvalid_i (mac_rx_tvalid),
    .mac_rx_tdata_i  (mac_rx_tdata),
    .mac_rx_tkeep_i  (mac_rx_tkeep),
    .mac_rx_tlast_i  (mac_rx_tlast),
    .mac_rx_tuser_i  (mac_rx_tuser),
    .fab_tx_tvalid_o (fab_tx_tvalid),
    .fab_tx_tdata_o  (fab_tx_tdata),
    .fab_tx_tkeep_o  (fab_tx_tkeep),
    .fab_tx_tlast_o  (fab_tx_tlast),
    .fab_tx_tuser_o  (fab_tx_tuser),
    .fab_rx_tvalid_i (fab_rx_tvalid),
    .fab_rx_tready_o (fab_rx_tready),
    .fab_rx_tdata_i  (fab_rx_tdata),
    .fab_rx_tkeep_i  (fab_rx_tkeep),
    .fab_rx_tlast_i  (fab_rx_tlast),
    .fab_rx_tuser_i  (fab_rx_tuser),
    .mac_tx_tvalid_o (mac_tx_tvalid),
    .mac_tx_tdata_o  (mac_tx_tdata),
    .mac_tx_tkeep_o  (mac_tx_tkeep),
    .mac_tx_tlast_o  (mac_tx_tlast),
    .mac_tx_stomp_o  (mac_tx_stomp),
    .mac_tx_ready_i  (mac_tx_ready),
    .apb_psel_i      (apb_bus.psel),
    .apb_penable_i   (apb_bus.penable),
    .apb_pwrite_i    (apb_bus.pwrite),
    .apb_paddr_i     (apb_bus.paddr),
    .apb_pwdata_i    (apb_bus.pwdata),
    .apb_pstrb_i     (apb_bus.pstrb),
    .apb_pprot_i     (apb_bus.pprot),
    .apb_prdata_o    (apb_bus.prdata),
    .apb_pready_o    (apb_bus.pready),
    .apb_pslverr_o   (apb_bus.pslverr)
  );

  // ==========================================================================
  // Models
  // ==========================================================================
  tb_mac_rx u_mac_rx (
    .clk           (clk),
    .rst_n         (rst_n),
    .time_next     (time_next),
    .pause         (pause),
    .mac_rx_tvalid (mac_rx_tvalid),
    .mac_rx_tdata  (mac_rx_tdata),
    .mac_rx_tkeep  (mac_rx_tkeep),
    .mac_rx_tlast  (mac_rx_tlast),
    .mac_rx_tuser  (mac_rx_tuser),
    .fab_tx_tvalid (fab_tx_tvalid),
    .fab_tx_tdata  (fab_tx_tdata),
    .fab_tx_tkeep  (fab_tx_tkeep),
    .fab_tx_tlast  (fab_tx_tlast),
    .fab_tx_tuser  (fab_tx_tuser)
  );

  tb_fabric u_fabric (
    .clk           (clk),
    .rst_n         (rst_n),
    .time_next     (time_next),
    .pause         (pause),
    .fab_tx_tvalid (fab_tx_tvalid),
    .fab_tx_tdata  (fab_tx_tdata),
    .fab_tx_tkeep  (fab_tx_tkeep),
    .fab_tx_tlast  (fab_tx_tlast),
    .fab_tx_tuser  (fab_tx_tuser),
    .fab_rx_tvalid (fab_rx_tvalid),
    .fab_rx_tready (fab_rx_tready),
    .fab_rx_tdata  (fab_rx_tdata),
    .fab_rx_tkeep  (fab_rx_tkeep),
    .fab_rx_tlast  (fab_rx_tlast),
    .fab_rx_tuser  (fab_rx_tuser)
  );

  tb_mac_tx u_mac_tx (
    .clk           (clk),
    .rst_n         (rst_n),
    .time_i        (time_q),
    .fab_rx_tvalid (fab_rx_tvalid),
    .fab_rx_tready (fab_rx_tready),
    .fab_rx_tdata  (fab_rx_tdata),
    .fab_rx_tkeep  (fab_rx_tkeep),
    .fab_rx_tlast  (fab_rx_tlast),
    .fab_rx_tuser  (fab_rx_tuser),
    .mac_tx_tvalid (mac_tx_tvalid),
    .mac_tx_tdata  (mac_tx_tdata),
    .mac_tx_tkeep  (mac_tx_tkeep),
    .mac_tx_tlast  (mac_tx_tlast),
    .mac_tx_stomp  (mac_tx_stomp),
    .mac_tx_ready  (mac_tx_ready)
  );

  tb_apb u_apb (
    .bus (apb_bus)
  );

  // ==========================================================================
  // Known inputs and outputs
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if ($isunknown({fab_tx_tvalid, fab_rx_tready, mac_tx_tvalid, apb_bus.pready})) begin
        tb_error("a valid, ready or pready output is unknown");
      end
      if (fab_tx_tvalid === 1'b1 && $isunknown({fab_tx_tkeep, fab_tx_tlast, fab_tx_tuser})) begin
        tb_error("fabric beat with unknown keep, last or sideband");
      end
      if (mac_tx_tvalid === 1'b1 && $isunknown({mac_tx_tkeep, mac_tx_tlast, mac_tx_stomp})) begin
        tb_error("MAC beat with unknown keep, last or stomp");
      end
      if (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && $isunknown({apb_bus.prdata, apb_bus.pslverr})) begin
        tb_error("APB read data or pslverr unknown in an access phase");
      end
      if ($isunknown({mac_rx_tvalid, mac_rx_tdata, mac_rx_tkeep, mac_rx_tlast, mac_rx_tuser,
                      fab_rx_tvalid, fab_rx_tdata, fab_rx_tkeep, fab_rx_tlast, fab_rx_tuser,
                      mac_tx_ready, time_q, apb_bus.psel, apb_bus.penable})) begin
        tb_error("testbench drives an unknown value into the block");
      end
      if (apb_bus.psel === 1'b1 && $isunknown({apb_bus.pwrite, apb_bus.paddr, apb_bus.pwdata,
                                                apb_bus.pstrb, apb_bus.pprot})) begin
        tb_error("testbench drives an unknown APB value");
      end
    end
  end

  // ==========================================================================
  // Test control
  // ==========================================================================
  tb_rng           rng;
  tb_apb_drv       apb;
  string           pcap_dir;
  longint unsigned watchdog_limit;
  bit              finished;

  `include "tb_tests.svh"
  `include "tb_tests_error.svh"
  // The fault tests force registers inside the block, which a netlist lacks
`ifndef KT_GATE_LEVEL
  `include "tb_tests_fault.svh"
`endif

  task automatic run_test(input string name);
    tb_tests       main_tests;
    tb_tests_error error_tests;
`ifndef KT_GATE_LEVEL
    tb_tests_fault fault_tests;
`endif
    bit            found;
    main_tests = new();
    main_tests.run(name, found);
    if (!found) begin
      error_tests = new();
      error_tests.run(name, found);
    end
`ifndef KT_GATE_LEVEL
    if (!found) begin
      fault_tests = new();
      fault_tests.run(name, found);
    end
`endif
    if (!found) tb_error($sformatf("unknown test %s", name));
  endtask

  always @(posedge clk) begin
    if (watchdog_limit != 0 && tb_cycle >= watchdog_limit && !finished) begin
      tb_error($sformatf("watchdog: %s still running after %0d cycles", test_name, tb_cycle));
      finish_test();
    end
  end

  initial begin
    string       name;
    int unsigned seed_value;
    pause          <= 1'b0;
    time_load       = 1'b0;
    time_frac       = 0;
    tb_cycle        = 0;
    watchdog_limit  = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "e2e_smoke";
    if (!$value$plusargs("SEED=%d", seed_value)) seed_value = 1;
    if (!$value$plusargs("PCAPDIR=%s", pcap_dir)) begin
      if (!$value$plusargs("OUT_DIR=%s", pcap_dir)) pcap_dir = "build/pcap";
    end
    test_name = name;
    verbose   = $test$plusargs("VERBOSE");
    sb        = new();
    rng       = new(64'(seed_value), 0);
    u_mac_rx.seed(64'(seed_value));
    u_fabric.seed(64'(seed_value));
    u_mac_tx.seed(64'(seed_value));
    apb = new(apb_bus, 64'(seed_value));
    time_next = rng.next64() >> 2;
    time_q    = time_next;
    $display("%s: seed %0d", name, seed_value);

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_test(name);
    finish_test();
  end

endmodule
