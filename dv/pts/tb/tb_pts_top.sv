// ============================================================================
// tb_pts_top.sv : top-level testbench of the PCS timestamp unit
// ============================================================================
`timescale 1ns / 1fs

module tb_pts_top;
  import kt_pts_pkg::*;
  import tb_pts_pkg::*;

  tb_pts_clk_if tx_ck ();
  tb_pts_clk_if rx_ck ();
  tb_pts_clk_if p_ck ();
  tb_pts_tap_if tx_tap ();
  tb_pts_tap_if rx_tap ();
  tb_pts_apb_if apb ();

  // ==========================================================================
  // Block under test
  // ==========================================================================
  kt_pts_top u_dut (
    .tx_clk_i         (tx_ck.clk),
    .tx_rst_ni        (tx_ck.rst_n),
    .tx_time_i        (tx_ck.time_bus),
    .tx_tap_valid_i   (tx_tap.valid),
    .tx_tap_header_i  (tx_tap.header),
    .tx_tap_payload_i (tx_tap.payload),
    .tx_tap_mark_i    (tx_tap.mark),
    .tx_tap_align_i   (tx_tap.align),
    .tx_tap_phase_i   (tx_tap.phase),
    .tx_stamp_valid_o (tx_tap.stamp_valid),
    .tx_stamp_o       (tx_tap.stamp),
    .tx_stamp_flags_o (tx_tap.stamp_flags),
    .rx_clk_i         (rx_ck.clk),
    .rx_rst_ni        (rx_ck.rst_n),
    .rx_time_i        (rx_ck.time_bus),
    .rx_tap_valid_i   (rx_tap.valid),
    .rx_tap_header_i  (rx_tap.header),
    .rx_tap_payload_i (rx_tap.payload),
    .rx_tap_mark_i    (rx_tap.mark),
    .rx_tap_align_i   (rx_tap.align),
    .rx_tap_phase_i   (rx_tap.phase),
    .rx_stamp_valid_o (rx_tap.stamp_valid),
    .rx_stamp_o       (rx_tap.stamp),
    .rx_stamp_flags_o (rx_tap.stamp_flags),
    .pclk_i           (p_ck.clk),
    .prst_ni          (p_ck.rst_n),
    .apb_psel_i       (apb.psel),
    .apb_penable_i    (apb.penable),
    .apb_pwrite_i     (apb.pwrite),
    .apb_paddr_i      (apb.paddr),
    .apb_pwdata_i     (apb.pwdata),
    .apb_pstrb_i      (apb.pstrb),
    .apb_pprot_i      (apb.pprot),
    .apb_prdata_o     (apb.prdata),
    .apb_pready_o     (apb.pready),
    .apb_pslverr_o    (apb.pslverr),
    .irq_o            (apb.irq)
  );

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    tb_pts_tests_system tests;
    int unsigned seed;
    string       name;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "accuracy_tx";
    verbose   = $test$plusargs("VERBOSE");
    void'($value$plusargs("BOUND_CH=%d", bound_ch));
    void'($value$plusargs("BOUND_PCLK=%d", bound_pclk));
    void'($value$plusargs("BOUND_LOSS=%d", bound_loss));
    test_name = name;
    void'($urandom(seed));
    tests = new(tx_ck, rx_ck, p_ck, tx_tap, rx_tap, apb, seed);
    tests.run(name);
  end
endmodule
