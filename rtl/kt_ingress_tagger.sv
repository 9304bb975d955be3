// ============================================================================
// kt_ingress_tagger.sv : MAC receive to fabric stamping path
// ============================================================================
module kt_ingress_tagger
  import kt_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         mac_rx_tvalid_i,
  input  logic         [KT_DATA_W-1:0] mac_rx_tdata_i,
  input  logic         [KT_KEEP_W-1:0] mac_rx_tkeep_i,
  input  logic                         mac_rx_tlast_i,
  input  kt_rx_user_t                  mac_rx_tuser_i,
  input  kt_cfg_t                      cfg_i,
  output logic                         fab_tx_tvalid_o,
  output logic         [KT_DATA_W-1:0] fab_tx_tdata_o,
  output logic         [KT_KEEP_W-1:0] fab_tx_tkeep_o,
  output logic                         fab_tx_tlast_o,
  output kt_fab_user_t                 fab_tx_tuser_o,
  output logic                         ev_frame_in_o,
  output logic                         ev_frame_out_o,
  output logic                         ev_fcs_err_o,
  output logic                         ev_drop_beat_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Input register
  // ==========================================================================
  kt_beat_t                 rx_q;
  kt_beat_t                 rx_d;
  logic     [KT_TIME_W-1:0] rx_ts_q;
  logic                     rx_p2p_q;
  logic     [KT_LINK_W-1:0] rx_link_delay_q;
  logic     [KT_ASYM_W-1:0] rx_asym_q;
  logic                     rx_start;

  always_comb begin
    rx_d       = rx_q;
    rx_d.valid = mac_rx_tvalid_i;
    if (mac_rx_tvalid_i) begin
      rx_d.sof  = mac_rx_tuser_i.sof;
      rx_d.data = mac_rx_tdata_i;
      rx_d.keep = mac_rx_tkeep_i;
      rx_d.last = mac_rx_tlast_i;
      rx_d.err  = mac_rx_tuser_i.fcs_err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_q <= '0;
    end else begin
      rx_q <= rx_d;
    end
  end

  // The configuration is taken in the cycle a first beat is presented, so
  // it is registered beside the beat before the filter has decided on it.
  assign rx_start = mac_rx_tvalid_i && mac_rx_tuser_i.sof;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_p2p_q <= 1'b0;
    end else if (rx_start) begin
      rx_p2p_q <= (cfg_i.mode == KT_MODE_P2P);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_start) begin
      rx_ts_q         <= mac_rx_tuser_i.ts;
      rx_link_delay_q <= (cfg_i.mode == KT_MODE_P2P) ? cfg_i.link_delay : '0;
      rx_asym_q       <= (cfg_i.mode == KT_MODE_P2P) ? cfg_i.asym : '0;
    end
  end

  // ==========================================================================
  // Frame filter
  // ==========================================================================
  // A beat between frames opens a frame only with sof. Without it the beat
  // and the rest of its frame up to tlast are discarded.
  logic     open_q;
  logic     open_d;
  logic     drop_q;
  logic     drop_d;
  logic     first;
  logic     accept;
  logic     discard;
  kt_beat_t parse_beat;

  always_comb begin
    first   = rx_q.valid && !open_q && !drop_q && rx_q.sof;
    accept  = rx_q.valid && !drop_q && (open_q || rx_q.sof);
    discard = rx_q.valid && !accept;

    open_d  = open_q;
    drop_d  = drop_q;
    if (accept) begin
      open_d = !rx_q.last;
    end
    if (discard) begin
      drop_d = !rx_q.last;
    end

    parse_beat       = rx_q;
    parse_beat.valid = accept;
    parse_beat.sof   = first;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      open_q <= open_d;
      drop_q <= drop_d;
    end
  end

  // ==========================================================================
  // Header parser
  // ==========================================================================
  logic                         verdict_valid;
  kt_parse_t                    verdict;
  logic      [KT_BEATIDX_W-1:0] verdict_beat;

  kt_hdr_parser u_parser (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_i         (parse_beat),
      .verdict_valid_o(verdict_valid),
      .verdict_o      (verdict),
      .verdict_beat_o (verdict_beat)
  );

  // ==========================================================================
  // Mode of the open frame
  // ==========================================================================
  logic p2p_q;
  logic p2p_d;

  assign p2p_d = first ? rx_p2p_q : p2p_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2p_q <= 1'b0;
    end else begin
      p2p_q <= p2p_d;
    end
  end

  // ==========================================================================
  // Class from the verdict
  // ==========================================================================
  function automatic kt_class_e classify(input logic ptp, input kt_msg_e msg_type, input logic p2p);
    kt_class_e cls;
    cls = KT_CLASS_DATA;
    if (ptp) begin
      unique case (msg_type)
        KT_MSG_SYNC, KT_MSG_DELAY_REQ: begin
          cls = KT_CLASS_EVENT;
        end
        KT_MSG_PDELAY_REQ, KT_MSG_PDELAY_RESP: begin
          cls = p2p ? KT_CLASS_CPU : KT_CLASS_EVENT;
        end
        KT_MSG_PDELAY_FUP: begin
          cls = p2p ? KT_CLASS_CPU : KT_CLASS_GENERAL;
        end
        KT_MSG_FOLLOW_UP, KT_MSG_DELAY_RESP, KT_MSG_ANNOUNCE, KT_MSG_SIGNALING,
            KT_MSG_MANAGEMENT: begin
          cls = KT_CLASS_GENERAL;
        end
        default: begin
          cls = KT_CLASS_DATA;
        end
      endcase
    end
    return cls;
  endfunction

  kt_class_e cls_q;
  kt_class_e cls_d;

  // A frame decided at its last beat has its verdict arrive together with
  // that beat in the middle stage, so the output takes cls_d, not cls_q.
  assign cls_d = verdict_valid ? classify(verdict.ptp, verdict.msg_type, p2p_q) : cls_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cls_q <= KT_CLASS_DATA;
    end else begin
      cls_q <= cls_d;
    end
  end

  // ==========================================================================
  // Middle stage
  // ==========================================================================
  kt_beat_t                 mid_q;
  kt_beat_t                 mid_d;
  logic     [KT_TIME_W-1:0] mid_ts_q;
  logic     [KT_LINK_W-1:0] mid_link_delay_q;
  logic     [KT_ASYM_W-1:0] mid_asym_q;

  always_comb begin
    mid_d       = mid_q;
    mid_d.valid = accept;
    if (accept) begin
      mid_d.sof  = first;
      mid_d.data = rx_q.data;
      mid_d.keep = rx_q.keep;
      mid_d.last = rx_q.last;
      mid_d.err  = rx_q.last && rx_q.err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q <= '0;
    end else begin
      mid_q <= mid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first) begin
      mid_ts_q         <= rx_ts_q;
      mid_link_delay_q <= rx_link_delay_q;
      mid_asym_q       <= rx_asym_q;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  logic                         out_valid_q;
  logic         [KT_DATA_W-1:0] out_data_q;
  logic         [KT_KEEP_W-1:0] out_keep_q;
  logic                         out_last_q;
  kt_fab_user_t                 out_user_q;
  kt_fab_user_t                 out_user_d;

  always_comb begin
    out_user_d     = '0;
    out_user_d.err = mid_q.err;
    if (mid_q.sof) begin
      out_user_d.sof        = 1'b1;
      out_user_d.ts         = mid_ts_q;
      out_user_d.link_delay = mid_link_delay_q;
      out_user_d.asym       = mid_asym_q;
    end
    if (mid_q.last) begin
      out_user_d.cls = cls_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_keep_q  <= '0;
      out_last_q  <= 1'b0;
      out_user_q  <= '0;
    end else begin
      out_valid_q <= mid_q.valid;
      if (mid_q.valid) begin
        out_keep_q <= mid_q.keep;
        out_last_q <= mid_q.last;
        out_user_q <= out_user_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mid_q.valid) begin
      out_data_q <= mid_q.data;
    end
  end

  assign fab_tx_tvalid_o = out_valid_q;
  assign fab_tx_tdata_o  = out_data_q;
  assign fab_tx_tkeep_o  = out_keep_q;
  assign fab_tx_tlast_o  = out_last_q;
  assign fab_tx_tuser_o  = out_user_q;

  // ==========================================================================
  // Events
  // ==========================================================================
  logic ev_frame_in_q;
  logic ev_frame_out_q;
  logic ev_fcs_err_q;
  logic ev_drop_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_frame_in_q  <= 1'b0;
      ev_frame_out_q <= 1'b0;
      ev_fcs_err_q   <= 1'b0;
      ev_drop_beat_q <= 1'b0;
    end else begin
      ev_frame_in_q  <= first;
      ev_frame_out_q <= mid_q.valid && mid_q.last;
      ev_fcs_err_q   <= mid_q.valid && mid_q.err;
      ev_drop_beat_q <= discard;
    end
  end

  assign ev_frame_in_o  = ev_frame_in_q;
  assign ev_frame_out_o = ev_frame_out_q;
  assign ev_fcs_err_o   = ev_fcs_err_q;
  assign ev_drop_beat_o = ev_drop_beat_q;

  // Settings of the egress path and the verdict fields the class does not use
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.latency, cfg_i.latency_res, cfg_i.rate_ratio,
                           cfg_i.rate_ratio_res, cfg_i.overhead, verdict.encap,
                           verdict.vlans, verdict.corr_offset, verdict.csum_offset,
                           verdict_beat};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef KT_NO_ASSERT
  localparam int unsigned LATENCY = KT_ING_LATENCY;

  logic out_open_q;
  logic first_fields_clear;
  logic last_fields_clear;
  logic out_known;

  assign last_fields_clear = (fab_tx_tuser_o.cls == KT_CLASS_DATA) && !fab_tx_tuser_o.err;
  assign out_known         = !$isunknown({fab_tx_tdata_o, fab_tx_tkeep_o, fab_tx_tuser_o});

  assign first_fields_clear = (fab_tx_tuser_o.ts == '0) && (fab_tx_tuser_o.link_delay == '0) &&
                              (fab_tx_tuser_o.asym == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= 1'b0;
    end else if (fab_tx_tvalid_o) begin
      out_open_q <= !fab_tx_tlast_o;
    end
  end

  `KT_ASSERT(a_filter_exclusive, !(open_q && drop_q))
  `KT_ASSERT(a_accept_or_discard, rx_q.valid |-> (accept != discard))

  // Three cycles from the MAC port to the fabric port
  `KT_ASSERT(a_latency_valid, fab_tx_tvalid_o |-> $past(mac_rx_tvalid_i, LATENCY))
  `KT_ASSERT(a_latency_data, fab_tx_tvalid_o |-> fab_tx_tdata_o == $past(mac_rx_tdata_i, LATENCY))
  `KT_ASSERT(a_latency_last, fab_tx_tvalid_o |-> fab_tx_tlast_o == $past(mac_rx_tlast_i, LATENCY))

  // Fabric framing and sideband placement
  `KT_ASSERT(a_out_sof_opens, fab_tx_tvalid_o |-> (fab_tx_tuser_o.sof == !out_open_q))
  `KT_ASSERT(a_out_first_fields, fab_tx_tvalid_o && !fab_tx_tuser_o.sof |-> first_fields_clear)
  `KT_ASSERT(a_out_last_fields, fab_tx_tvalid_o && !fab_tx_tlast_o |-> last_fields_clear)
  `KT_ASSERT(a_verdict_in_frame, verdict_valid |-> mid_q.valid)
  `KT_ASSERT(a_event_out, ev_frame_out_o == (fab_tx_tvalid_o && fab_tx_tlast_o))
  `KT_ASSERT(a_event_exclusive, !(ev_frame_in_o && ev_drop_beat_o))

  `KT_ASSERT_KNOWN(a_valid_known, fab_tx_tvalid_o)
  `KT_ASSERT_KNOWN(a_events_known, {ev_frame_in_o, ev_frame_out_o, ev_fcs_err_o, ev_drop_beat_o})
  `KT_ASSERT(a_beat_known, fab_tx_tvalid_o |-> out_known)
  `KT_ASSERT(a_last_known, fab_tx_tvalid_o |-> !$isunknown(fab_tx_tlast_o))

  `KT_COVER(c_drop_run, ev_drop_beat_o && $past(ev_drop_beat_o))
  `KT_COVER(c_cpu_class, fab_tx_tvalid_o && fab_tx_tlast_o && (fab_tx_tuser_o.cls == KT_CLASS_CPU))
  `KT_COVER(c_gap_in_frame, !fab_tx_tvalid_o && out_open_q)
`endif

endmodule
