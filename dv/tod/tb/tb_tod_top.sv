// ============================================================================
// tb_tod_top.sv : top-level testbench of the time-of-day counter
// ============================================================================
`timescale 1ns / 1fs

module tb_tod_top;
  import kt_tod_pkg::*;
  import tb_tod_pkg::*;

  tb_tod_clk_if  t_ck ();
  tb_tod_clk_if  p_ck ();
  tb_tod_time_if tif ();
  tb_tod_apb_if  apb ();

  // ==========================================================================
  // Block under test
  // ==========================================================================
  kt_tod_top u_dut (
    .clk_i         (t_ck.clk),
    .rst_ni        (t_ck.rst_n),
    .pps_i         (tif.pps_i),
    .tod_o         (tif.tod),
    .time_o        (tif.time_bus),
    .pps_o         (tif.pps_o),
    .pclk_i        (p_ck.clk),
    .prst_ni       (p_ck.rst_n),
    .apb_psel_i    (apb.psel),
    .apb_penable_i (apb.penable),
    .apb_pwrite_i  (apb.pwrite),
    .apb_paddr_i   (apb.paddr),
    .apb_pwdata_i  (apb.pwdata),
    .apb_pstrb_i   (apb.pstrb),
    .apb_pprot_i   (apb.pprot),
    .apb_prdata_o  (apb.prdata),
    .apb_pready_o  (apb.pready),
    .apb_pslverr_o (apb.pslverr),
    .irq_o         (apb.irq)
  );

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    tb_tod_tests_system tests;
    int unsigned seed;
    string       name;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "counter";
    verbose = $test$plusargs("VERBOSE");
    void'($value$plusargs("BOUND_CLK=%d", bound_clk));
    void'($value$plusargs("BOUND_PCLK=%d", bound_pclk));
    test_name = name;
    void'($urandom(seed));
    tests = new(t_ck, p_ck, tif, apb, seed);
    tests.run(name);
  end
endmodule
