// ============================================================================
// kt_pts_top.sv : PCS timestamp unit top level
// ============================================================================
module kt_pts_top
  import kt_pts_pkg::*;
(
  // Transmit domain
  input  logic                        tx_clk_i,
  input  logic                        tx_rst_ni,
  input  logic [   KT_PTS_TIME_W-1:0] tx_time_i,
  input  logic                        tx_tap_valid_i,
  input  logic [ KT_PTS_HEADER_W-1:0] tx_tap_header_i,
  input  logic [KT_PTS_PAYLOAD_W-1:0] tx_tap_payload_i,
  input  logic                        tx_tap_mark_i,
  input  logic                        tx_tap_align_i,
  input  logic [  KT_PTS_PHASE_W-1:0] tx_tap_phase_i,
  output logic                        tx_stamp_valid_o,
  output logic [   KT_PTS_TIME_W-1:0] tx_stamp_o,
  output kt_pts_flags_t               tx_stamp_flags_o,

  // Receive domain
  input  logic                        rx_clk_i,
  input  logic                        rx_rst_ni,
  input  logic [   KT_PTS_TIME_W-1:0] rx_time_i,
  input  logic                        rx_tap_valid_i,
  input  logic [ KT_PTS_HEADER_W-1:0] rx_tap_header_i,
  input  logic [KT_PTS_PAYLOAD_W-1:0] rx_tap_payload_i,
  input  logic                        rx_tap_mark_i,
  input  logic                        rx_tap_align_i,
  input  logic [  KT_PTS_PHASE_W-1:0] rx_tap_phase_i,
  output logic                        rx_stamp_valid_o,
  output logic [   KT_PTS_TIME_W-1:0] rx_stamp_o,
  output kt_pts_flags_t               rx_stamp_flags_o,

  // APB4 and interrupt
  input  logic                        pclk_i,
  input  logic                        prst_ni,
  input  logic                        apb_psel_i,
  input  logic                        apb_penable_i,
  input  logic                        apb_pwrite_i,
  input  logic [   KT_PTS_APB_AW-1:0] apb_paddr_i,
  input  logic [   KT_PTS_APB_DW-1:0] apb_pwdata_i,
  input  logic [                 3:0] apb_pstrb_i,
  input  logic [                 2:0] apb_pprot_i,
  output logic [   KT_PTS_APB_DW-1:0] apb_prdata_o,
  output logic                        apb_pready_o,
  output logic                        apb_pslverr_o,
  output logic                        irq_o
);

  `include "kt_assert.svh"

  localparam int unsigned CFG_W    = $bits(kt_pts_cfg_t);
  localparam int unsigned STATUS_W = $bits(kt_pts_status_t);

  // ==========================================================================
  // Tap bundles
  // ==========================================================================
  kt_pts_slot_t tx_tap;
  kt_pts_slot_t rx_tap;

  assign tx_tap = '{
    valid:   tx_tap_valid_i,
    header:  tx_tap_header_i,
    payload: tx_tap_payload_i,
    mark:    tx_tap_mark_i,
    align:   tx_tap_align_i,
    phase:   tx_tap_phase_i
  };

  assign rx_tap = '{
    valid:   rx_tap_valid_i,
    header:  rx_tap_header_i,
    payload: rx_tap_payload_i,
    mark:    rx_tap_mark_i,
    align:   rx_tap_align_i,
    phase:   rx_tap_phase_i
  };

  // ==========================================================================
  // Register file
  // ==========================================================================
  kt_pts_cfg_t    reg_tx_cfg;
  kt_pts_cfg_t    reg_rx_cfg;
  kt_pts_status_t reg_tx_status;
  kt_pts_status_t reg_rx_status;
  logic           reg_tx_status_valid;
  logic           reg_rx_status_valid;
  logic           reg_tx_status_update;
  logic           reg_rx_status_update;
  logic           reg_tx_out_of_reset;
  logic           reg_rx_out_of_reset;

  kt_pts_regs u_regs (
    .clk_i              (pclk_i),
    .rst_ni             (prst_ni),
    .apb_psel_i         (apb_psel_i),
    .apb_penable_i      (apb_penable_i),
    .apb_pwrite_i       (apb_pwrite_i),
    .apb_paddr_i        (apb_paddr_i),
    .apb_pwdata_i       (apb_pwdata_i),
    .apb_pstrb_i        (apb_pstrb_i),
    .apb_pprot_i        (apb_pprot_i),
    .apb_prdata_o       (apb_prdata_o),
    .apb_pready_o       (apb_pready_o),
    .apb_pslverr_o      (apb_pslverr_o),
    .irq_o              (irq_o),
    .tx_cfg_o           (reg_tx_cfg),
    .rx_cfg_o           (reg_rx_cfg),
    .tx_status_i        (reg_tx_status),
    .tx_status_valid_i  (reg_tx_status_valid),
    .tx_status_update_i (reg_tx_status_update),
    .rx_status_i        (reg_rx_status),
    .rx_status_valid_i  (reg_rx_status_valid),
    .rx_status_update_i (reg_rx_status_update),
    .tx_out_of_reset_i  (reg_tx_out_of_reset),
    .rx_out_of_reset_i  (reg_rx_out_of_reset)
  );

  // Channel reset levels seen from the register domain. A reset synchronizer
  // of each channel reset, not of the register reset, so the level is right
  // from the first cycle after a register reset.
  kt_cdc_reset_sync u_tx_reset_level (
    .clk_i  (pclk_i),
    .rst_ni (tx_rst_ni),
    .rst_no (reg_tx_out_of_reset)
  );

  kt_cdc_reset_sync u_rx_reset_level (
    .clk_i  (pclk_i),
    .rst_ni (rx_rst_ni),
    .rst_no (reg_rx_out_of_reset)
  );

  // ==========================================================================
  // Transmit channel
  // ==========================================================================
  logic [CFG_W-1:0]    tx_cfg_bits;
  logic [STATUS_W-1:0] tx_status_bits;
  kt_pts_cfg_t         tx_cfg;
  logic                tx_cfg_valid;
  logic                tx_cfg_update;
  kt_pts_status_t      tx_status;

  kt_cdc_mirror #(
    .WIDTH (CFG_W)
  ) u_tx_cfg_mirror (
    .src_clk_i    (pclk_i),
    .src_rst_ni   (prst_ni),
    .src_data_i   (reg_tx_cfg),
    .dst_clk_i    (tx_clk_i),
    .dst_rst_ni   (tx_rst_ni),
    .dst_data_o   (tx_cfg_bits),
    .dst_valid_o  (tx_cfg_valid),
    .dst_update_o (tx_cfg_update)
  );

  assign tx_cfg = kt_pts_cfg_t'(tx_cfg_bits);

  kt_pts_channel #(
    .RECEIVE (1'b0)
  ) u_tx (
    .clk_i         (tx_clk_i),
    .rst_ni        (tx_rst_ni),
    .time_i        (tx_time_i),
    .tap_i         (tx_tap),
    .cfg_i         (tx_cfg),
    .cfg_valid_i   (tx_cfg_valid),
    .cfg_update_i  (tx_cfg_update),
    .stamp_valid_o (tx_stamp_valid_o),
    .stamp_o       (tx_stamp_o),
    .stamp_flags_o (tx_stamp_flags_o),
    .status_o      (tx_status)
  );

  kt_cdc_mirror #(
    .WIDTH (STATUS_W)
  ) u_tx_status_mirror (
    .src_clk_i    (tx_clk_i),
    .src_rst_ni   (tx_rst_ni),
    .src_data_i   (tx_status),
    .dst_clk_i    (pclk_i),
    .dst_rst_ni   (prst_ni),
    .dst_data_o   (tx_status_bits),
    .dst_valid_o  (reg_tx_status_valid),
    .dst_update_o (reg_tx_status_update)
  );

  assign reg_tx_status = kt_pts_status_t'(tx_status_bits);

  // ==========================================================================
  // Receive channel
  // ==========================================================================
  logic [CFG_W-1:0]    rx_cfg_bits;
  logic [STATUS_W-1:0] rx_status_bits;
  kt_pts_cfg_t         rx_cfg;
  logic                rx_cfg_valid;
  logic                rx_cfg_update;
  kt_pts_status_t      rx_status;

  kt_cdc_mirror #(
    .WIDTH (CFG_W)
  ) u_rx_cfg_mirror (
    .src_clk_i    (pclk_i),
    .src_rst_ni   (prst_ni),
    .src_data_i   (reg_rx_cfg),
    .dst_clk_i    (rx_clk_i),
    .dst_rst_ni   (rx_rst_ni),
    .dst_data_o   (rx_cfg_bits),
    .dst_valid_o  (rx_cfg_valid),
    .dst_update_o (rx_cfg_update)
  );

  assign rx_cfg = kt_pts_cfg_t'(rx_cfg_bits);

  kt_pts_channel #(
    .RECEIVE (1'b1)
  ) u_rx (
    .clk_i         (rx_clk_i),
    .rst_ni        (rx_rst_ni),
    .time_i        (rx_time_i),
    .tap_i         (rx_tap),
    .cfg_i         (rx_cfg),
    .cfg_valid_i   (rx_cfg_valid),
    .cfg_update_i  (rx_cfg_update),
    .stamp_valid_o (rx_stamp_valid_o),
    .stamp_o       (rx_stamp_o),
    .stamp_flags_o (rx_stamp_flags_o),
    .status_o      (rx_status)
  );

  kt_cdc_mirror #(
    .WIDTH (STATUS_W)
  ) u_rx_status_mirror (
    .src_clk_i    (rx_clk_i),
    .src_rst_ni   (rx_rst_ni),
    .src_data_i   (rx_status),
    .dst_clk_i    (pclk_i),
    .dst_rst_ni   (prst_ni),
    .dst_data_o   (rx_status_bits),
    .dst_valid_o  (reg_rx_status_valid),
    .dst_update_o (reg_rx_status_update)
  );

  assign reg_rx_status = kt_pts_status_t'(rx_status_bits);

  // ==========================================================================
  // Port assertions
  // ==========================================================================
  // Outputs quiet in reset
  `KT_ASSERT_ALWAYS_CLK(TxStampQuietInReset, !tx_rst_ni |-> !tx_stamp_valid_o, tx_clk_i)
  `KT_ASSERT_ALWAYS_CLK(RxStampQuietInReset, !rx_rst_ni |-> !rx_stamp_valid_o, rx_clk_i)
  `KT_ASSERT_ALWAYS_CLK(PreadyLowInReset, !prst_ni |-> !apb_pready_o, pclk_i)
  `KT_ASSERT_ALWAYS_CLK(IrqLowInReset, !prst_ni |-> !irq_o, pclk_i)

  // A stamp follows a valid slot at the tap by the fixed latency
  `KT_ASSERT_CLK(TxStampAfterSlot,
                 tx_stamp_valid_o |-> $past(tx_tap_valid_i, KT_PTS_LATENCY),
                 tx_clk_i, tx_rst_ni)
  `KT_ASSERT_CLK(RxStampAfterSlot,
                 rx_stamp_valid_o |-> $past(rx_tap_valid_i, KT_PTS_LATENCY),
                 rx_clk_i, rx_rst_ni)

  // Stamps are known
  `KT_ASSERT_KNOWN_CLK(TxStampValidKnown, tx_stamp_valid_o, tx_clk_i, tx_rst_ni)
  `KT_ASSERT_KNOWN_CLK(RxStampValidKnown, rx_stamp_valid_o, rx_clk_i, rx_rst_ni)
  `KT_ASSERT_CLK(TxStampKnown,
                 tx_stamp_valid_o |-> !$isunknown({tx_stamp_o, tx_stamp_flags_o}),
                 tx_clk_i, tx_rst_ni)
  `KT_ASSERT_CLK(RxStampKnown,
                 rx_stamp_valid_o |-> !$isunknown({rx_stamp_o, rx_stamp_flags_o}),
                 rx_clk_i, rx_rst_ni)

  // APB phases
  `KT_ASSERT_CLK(ApbEnableAfterSetup,
                 (apb_psel_i && !apb_penable_i) |=> (apb_psel_i && apb_penable_i),
                 pclk_i, prst_ni)
  `KT_ASSERT_CLK(ApbNoWaitStates,
                 (apb_psel_i && apb_penable_i) |-> apb_pready_o,
                 pclk_i, prst_ni)
  `KT_ASSERT_CLK(ApbSlverrInAccess,
                 apb_pslverr_o |-> (apb_psel_i && apb_penable_i),
                 pclk_i, prst_ni)
  `KT_ASSERT_CLK(ApbReadDataKnown,
                 (apb_psel_i && apb_penable_i && !apb_pwrite_i) |-> !$isunknown(apb_prdata_o),
                 pclk_i, prst_ni)
  `KT_ASSERT_KNOWN_CLK(IrqKnown, irq_o, pclk_i, prst_ni)

endmodule
