// ============================================================================
// kt_tc_top.sv : Kamet-TC transparent clock top level
// ============================================================================
module kt_tc_top
  import kt_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [KT_TIME_W-1:0] time_i,

  // MAC receive
  input  logic                 mac_rx_tvalid_i,
  input  logic [KT_DATA_W-1:0] mac_rx_tdata_i,
  input  logic [KT_KEEP_W-1:0] mac_rx_tkeep_i,
  input  logic                 mac_rx_tlast_i,
  input  kt_rx_user_t          mac_rx_tuser_i,

  // Toward the fabric
  output logic                 fab_tx_tvalid_o,
  output logic [KT_DATA_W-1:0] fab_tx_tdata_o,
  output logic [KT_KEEP_W-1:0] fab_tx_tkeep_o,
  output logic                 fab_tx_tlast_o,
  output kt_fab_user_t         fab_tx_tuser_o,

  // From the fabric
  input  logic                 fab_rx_tvalid_i,
  output logic                 fab_rx_tready_o,
  input  logic [KT_DATA_W-1:0] fab_rx_tdata_i,
  input  logic [KT_KEEP_W-1:0] fab_rx_tkeep_i,
  input  logic                 fab_rx_tlast_i,
  input  kt_fab_user_t         fab_rx_tuser_i,

  // MAC transmit
  output logic                 mac_tx_tvalid_o,
  output logic [KT_DATA_W-1:0] mac_tx_tdata_o,
  output logic [KT_KEEP_W-1:0] mac_tx_tkeep_o,
  output logic                 mac_tx_tlast_o,
  output logic                 mac_tx_stomp_o,
  input  logic                 mac_tx_ready_i,

  // APB4
  input  logic                 apb_psel_i,
  input  logic                 apb_penable_i,
  input  logic                 apb_pwrite_i,
  input  logic [KT_APB_AW-1:0] apb_paddr_i,
  input  logic [KT_APB_DW-1:0] apb_pwdata_i,
  input  logic [3:0]           apb_pstrb_i,
  input  logic [2:0]           apb_pprot_i,
  output logic [KT_APB_DW-1:0] apb_prdata_o,
  output logic                 apb_pready_o,
  output logic                 apb_pslverr_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Configuration and counters
  // ==========================================================================
  kt_cfg_t    cfg;
  kt_events_t events;

  kt_apb_regs u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .apb_psel_i    (apb_psel_i),
    .apb_penable_i (apb_penable_i),
    .apb_pwrite_i  (apb_pwrite_i),
    .apb_paddr_i   (apb_paddr_i),
    .apb_pwdata_i  (apb_pwdata_i),
    .apb_pstrb_i   (apb_pstrb_i),
    .apb_pprot_i   (apb_pprot_i),
    .apb_prdata_o  (apb_prdata_o),
    .apb_pready_o  (apb_pready_o),
    .apb_pslverr_o (apb_pslverr_o),
    .cfg_o         (cfg),
    .events_i      (events)
  );

  // ==========================================================================
  // Ingress path
  // ==========================================================================
  logic ing_frame_in;
  logic ing_frame_out;
  logic ing_fcs_err;
  logic ing_drop_beat;

  kt_ingress_tagger u_ingress (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .mac_rx_tvalid_i (mac_rx_tvalid_i),
    .mac_rx_tdata_i  (mac_rx_tdata_i),
    .mac_rx_tkeep_i  (mac_rx_tkeep_i),
    .mac_rx_tlast_i  (mac_rx_tlast_i),
    .mac_rx_tuser_i  (mac_rx_tuser_i),
    .cfg_i           (cfg),
    .fab_tx_tvalid_o (fab_tx_tvalid_o),
    .fab_tx_tdata_o  (fab_tx_tdata_o),
    .fab_tx_tkeep_o  (fab_tx_tkeep_o),
    .fab_tx_tlast_o  (fab_tx_tlast_o),
    .fab_tx_tuser_o  (fab_tx_tuser_o),
    .ev_frame_in_o   (ing_frame_in),
    .ev_frame_out_o  (ing_frame_out),
    .ev_fcs_err_o    (ing_fcs_err),
    .ev_drop_beat_o  (ing_drop_beat)
  );

  // ==========================================================================
  // Egress admission and residence
  // ==========================================================================
  kt_beat_t egr_beat;
  logic     egr_cut;
  logic     ctx_valid;
  kt_ctx_t  ctx;
  logic     egr_frame_in;
  logic     egr_drop_beat;
  logic     fab_gap;

  kt_egress_admit u_admit (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .time_i          (time_i),
    .fab_rx_tvalid_i (fab_rx_tvalid_i),
    .fab_rx_tready_o (fab_rx_tready_o),
    .fab_rx_tdata_i  (fab_rx_tdata_i),
    .fab_rx_tkeep_i  (fab_rx_tkeep_i),
    .fab_rx_tlast_i  (fab_rx_tlast_i),
    .fab_rx_tuser_i  (fab_rx_tuser_i),
    .mac_ready_i     (mac_tx_ready_i),
    .cfg_i           (cfg),
    .beat_o          (egr_beat),
    .cut_o           (egr_cut),
    .ctx_valid_o     (ctx_valid),
    .ctx_o           (ctx),
    .ev_frame_in_o   (egr_frame_in),
    .ev_drop_beat_o  (egr_drop_beat),
    .ev_gap_o        (fab_gap)
  );

  kt_hold_t            hold;
  logic                hold_mismatch;
  logic [2:0]          residence_residue_err;
  logic                hold_release;
  logic [KT_TAG_W-1:0] hold_release_tag;

  kt_residence u_residence (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctx_valid_i      (ctx_valid),
    .ctx_i            (ctx),
    .release_i        (hold_release),
    .release_tag_i    (hold_release_tag),
    .hold_o           (hold),
    .hold_mismatch_o  (hold_mismatch),
    .ev_residue_err_o (residence_residue_err)
  );

  // ==========================================================================
  // Egress parser
  // ==========================================================================
  logic                    verdict_valid;
  kt_parse_t               verdict;
  logic [KT_BEATIDX_W-1:0] verdict_beat;

  kt_hdr_parser u_egr_parser (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .beat_i          (egr_beat),
    .verdict_valid_o (verdict_valid),
    .verdict_o       (verdict),
    .verdict_beat_o  (verdict_beat)
  );

  // ==========================================================================
  // Egress edit side
  // ==========================================================================
  kt_beat_t             egr_stage [1:KT_DELAY_STAGES];
  logic                 corr_capture;
  logic [2:0]           corr_lane;
  logic                 corr_sync;
  logic                 corr_start;
  logic                 corr_check;
  logic [KT_CORR_W-1:0] corr_old;
  logic                 corr_ready;
  logic [KT_CORR_W-1:0] corr_new;
  logic                 corr_overflow;
  logic                 corr_mismatch;
  logic                 csum_capture;
  logic [1:0]           csum_word;
  logic                 csum_start;
  logic                 csum_ipv4;
  logic [KT_CSUM_W-1:0] csum_new;
  logic                 csum_valid;
  logic                 egr_frame_out;
  logic                 corrected;
  logic                 saturated;
  logic                 correction_err;
  logic                 range_err;
  logic                 runt;
  logic                 fab_err;

  kt_delay_line u_delay (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .beat_i  (egr_beat),
    .stage_o (egr_stage)
  );

  kt_corr_adder u_adder (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .capture_i        (corr_capture),
    .lane_i           (corr_lane),
    .sync_i           (corr_sync),
    .head_data_i      (egr_stage[1].data),
    .tail_data_i      (egr_beat.data),
    .start_i          (corr_start),
    .delta_e2e_i      (hold.delta_e2e),
    .delta_e2e_res_i  (hold.delta_e2e_res),
    .delta_sync_i     (hold.delta_sync),
    .delta_sync_res_i (hold.delta_sync_res),
    .check_i          (corr_check),
    .old_o            (corr_old),
    .ready_o          (corr_ready),
    .new_o            (corr_new),
    .overflow_o       (corr_overflow),
    .mismatch_o       (corr_mismatch)
  );

  kt_csum_repair u_csum (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .capture_i (csum_capture),
    .word_i    (csum_word),
    .data_i    (egr_stage[2].data),
    .start_i   (csum_start),
    .ipv4_i    (csum_ipv4),
    .old_i     (corr_old),
    .new_i     (corr_new),
    .csum_o    (csum_new),
    .valid_o   (csum_valid)
  );

  kt_lane_editor u_editor (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctx_valid_i      (ctx_valid),
    .ctx_tag_i        (ctx.tag),
    .ctx_mode_i       (ctx.mode),
    .intake_valid_i   (egr_beat.valid),
    .intake_sof_i     (egr_beat.sof),
    .intake_last_i    (egr_beat.last),
    .intake_keep_i    (egr_beat.keep),
    .intake_cut_i     (egr_cut),
    .verdict_valid_i  (verdict_valid),
    .verdict_i        (verdict),
    .verdict_beat_i   (verdict_beat),
    .hold_valid_i     (hold.valid),
    .hold_tag_i       (hold.tag),
    .hold_mode_i      (hold.mode),
    .hold_in_range_i  (hold.in_range),
    .hold_check_err_i (hold.check_err),
    .hold_mismatch_i    (hold_mismatch),
    .hold_release_o     (hold_release),
    .hold_release_tag_o (hold_release_tag),
    .capture_o        (corr_capture),
    .corr_lane_o      (corr_lane),
    .sync_o           (corr_sync),
    .start_o          (corr_start),
    .check_o          (corr_check),
    .sum_ready_i      (corr_ready),
    .new_corr_i       (corr_new),
    .overflow_i       (corr_overflow),
    .corr_mismatch_i  (corr_mismatch),
    .csum_capture_o   (csum_capture),
    .csum_word_o      (csum_word),
    .csum_start_o     (csum_start),
    .ipv4_o           (csum_ipv4),
    .csum_i           (csum_new),
    .csum_valid_i     (csum_valid),
    .beat_i           (egr_stage[KT_DELAY_STAGES]),
    .mac_tx_tvalid_o  (mac_tx_tvalid_o),
    .mac_tx_tdata_o   (mac_tx_tdata_o),
    .mac_tx_tkeep_o   (mac_tx_tkeep_o),
    .mac_tx_tlast_o   (mac_tx_tlast_o),
    .mac_tx_stomp_o   (mac_tx_stomp_o),
    .ev_frame_out_o   (egr_frame_out),
    .ev_corrected_o   (corrected),
    .ev_saturated_o   (saturated),
    .ev_corr_err_o    (correction_err),
    .ev_range_err_o   (range_err),
    .ev_runt_o        (runt),
    .ev_fab_err_o     (fab_err)
  );

  // ==========================================================================
  // Counter events
  // ==========================================================================
  always_comb begin
    events                                = '0;
    events.ing_frame_in                   = ing_frame_in;
    events.ing_frame_out                  = ing_frame_out;
    events.ing_fcs_err                    = ing_fcs_err;
    events.ing_drop_beat                  = ing_drop_beat;
    events.egr_frame_in                   = egr_frame_in;
    events.egr_frame_out                  = egr_frame_out;
    events.egr_drop_beat                  = egr_drop_beat;
    events.corrected                      = corrected;
    events.saturated                      = saturated;
    events.residue_err[KT_CHK_RESIDENCE]  = residence_residue_err[KT_CHK_RESIDENCE];
    events.residue_err[KT_CHK_PRODUCT]    = residence_residue_err[KT_CHK_PRODUCT];
    events.residue_err[KT_CHK_DELTA]      = residence_residue_err[KT_CHK_DELTA];
    events.residue_err[KT_CHK_CORRECTION] = correction_err;
    events.range_err                      = range_err;
    events.runt                           = runt;
    events.fab_gap                        = fab_gap;
    events.fab_err                        = fab_err;
  end

  // ==========================================================================
  // Port assertions
  // ==========================================================================
  // Rules on the MAC receive, fabric receive and APB inputs check the
  // environment. The others check the block.
`ifndef KT_NO_ASSERT
  logic fab_tx_open_q;
  logic apb_access;
  logic apb_done;

  function automatic logic keep_contiguous(input logic [KT_KEEP_W-1:0] keep);
    return keep[0] && ((keep & (keep + 1'b1)) == '0);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fab_tx_open_q <= 1'b0;
    end else if (fab_tx_tvalid_o) begin
      fab_tx_open_q <= !fab_tx_tlast_o;
    end
  end

  assign apb_access = apb_psel_i && apb_penable_i;
  assign apb_done   = apb_access && apb_pready_o;

  // MAC receive
  `KT_ASSERT(MacRxKeepContiguous, mac_rx_tvalid_i |-> keep_contiguous(mac_rx_tkeep_i))
  `KT_ASSERT(MacRxKeepFull, mac_rx_tvalid_i && !mac_rx_tlast_i |-> &mac_rx_tkeep_i)

  // Toward the fabric
  `KT_ASSERT(FabTxKeepContiguous, fab_tx_tvalid_o |-> keep_contiguous(fab_tx_tkeep_o))
  `KT_ASSERT(FabTxKeepFull, fab_tx_tvalid_o && !fab_tx_tlast_o |-> &fab_tx_tkeep_o)
  `KT_ASSERT(FabTxSofOnFirst, fab_tx_tvalid_o |-> fab_tx_tuser_o.sof == !fab_tx_open_q)
  `KT_ASSERT(FabTxFirstFieldsClear, fab_tx_tvalid_o && fab_tx_open_q |->
             (fab_tx_tuser_o.ts == '0) && (fab_tx_tuser_o.link_delay == '0) &&
             (fab_tx_tuser_o.asym == '0))
  `KT_ASSERT(FabTxLastFieldsClear, fab_tx_tvalid_o && !fab_tx_tlast_o |->
             (fab_tx_tuser_o.cls == KT_CLASS_DATA) && !fab_tx_tuser_o.err)

  // From the fabric
  `KT_ASSERT(FabRxKeepContiguous, fab_rx_tvalid_i |-> keep_contiguous(fab_rx_tkeep_i))
  `KT_ASSERT(FabRxKeepFull, fab_rx_tvalid_i && !fab_rx_tlast_i |-> &fab_rx_tkeep_i)
  `KT_ASSERT(FabRxValidHeld, fab_rx_tvalid_i && !fab_rx_tready_o |=> fab_rx_tvalid_i)
  `KT_ASSERT(FabRxBeatHeld, fab_rx_tvalid_i && !fab_rx_tready_o |=>
             $stable({fab_rx_tdata_i, fab_rx_tkeep_i, fab_rx_tlast_i}))
  `KT_ASSERT(FabRxUserHeld, fab_rx_tvalid_i && !fab_rx_tready_o |=> $stable(fab_rx_tuser_i))

  // MAC transmit
  `KT_ASSERT(MacTxKeepContiguous, mac_tx_tvalid_o |-> keep_contiguous(mac_tx_tkeep_o))
  `KT_ASSERT(MacTxKeepFull, mac_tx_tvalid_o && !mac_tx_tlast_o |-> &mac_tx_tkeep_o)
  `KT_ASSERT(MacTxNoGap, mac_tx_tvalid_o && !mac_tx_tlast_o |=> mac_tx_tvalid_o)
  `KT_ASSERT(MacTxStompOnLast, mac_tx_tvalid_o && mac_tx_stomp_o |-> mac_tx_tlast_o)

  // APB requests
  `KT_ASSERT(ApbEnableInTransfer, apb_penable_i |-> apb_psel_i)
  `KT_ASSERT(ApbAccessFollows, apb_psel_i && !apb_done |=> apb_access)
  `KT_ASSERT(ApbRequestHeld, apb_psel_i && !apb_done |=>
             $stable({apb_paddr_i, apb_pwrite_i, apb_pprot_i}) &&
             (!apb_pwrite_i || $stable({apb_pwdata_i, apb_pstrb_i})))
  `KT_ASSERT(ApbEnableDrops, apb_done |=> !apb_penable_i)

  // APB responses
  `KT_ASSERT(ApbReadyAfterReset, $past(rst_ni) |-> apb_pready_o)
  `KT_ASSERT(ApbErrorInAccess, apb_pslverr_o |-> apb_access)
  `KT_ASSERT(ApbReadDataKnown, apb_done && !apb_pwrite_i |-> !$isunknown(apb_prdata_o))

  // Quiet in reset. These run while rst_ni is low, because the MAC and the
  // fabric may sample the outputs in every cycle of a reset.
  `KT_ASSERT_ALWAYS(FabReadyLowInReset, !rst_ni |-> !fab_rx_tready_o)
  `KT_ASSERT_ALWAYS(FabValidLowInReset, !rst_ni |-> !fab_tx_tvalid_o)
  `KT_ASSERT_ALWAYS(MacValidLowInReset, !rst_ni |-> !mac_tx_tvalid_o)
  `KT_ASSERT_ALWAYS(ApbReadyLowInReset, !rst_ni |-> !apb_pready_o)
`endif

endmodule
