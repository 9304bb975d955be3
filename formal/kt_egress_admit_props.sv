// ============================================================================
// kt_egress_admit_props.sv : egress admission proof harness
// ============================================================================
module kt_egress_admit_props
  import kt_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic         [KT_TIME_W-1:0] time_i,
  input logic                         fab_rx_tvalid_i,
  input logic         [KT_DATA_W-1:0] fab_rx_tdata_i,
  input logic         [KT_KEEP_W-1:0] fab_rx_tkeep_i,
  input logic                         fab_rx_tlast_i,
  input kt_fab_user_t                 fab_rx_tuser_i,
  input logic                         mac_ready_i,
  input kt_cfg_t                      cfg_i
);

  // ==========================================================================
  // Credit bound
  // ==========================================================================
  // A frame ends with a credit below one beat, and its end charge is at most
  // a padded minimum frame plus the largest overhead, less one beat drained.
  // verilog_format: off
  localparam int unsigned CREDIT_BOUND = (KT_KEEP_W - 1) + KT_MIN_FRAME + (2 ** KT_OVH_W - 1)
                                         - KT_KEEP_W;

  localparam logic [KT_CREDIT_W-1:0] BOUND = KT_CREDIT_W'(CREDIT_BOUND);
  // verilog_format: on

  // ==========================================================================
  // Admission
  // ==========================================================================
  logic                       fab_rx_tready;
  kt_beat_t                   beat;
  logic                       cut;
  logic                       ctx_valid;
  kt_ctx_t                    ctx;
  logic                       ev_frame_in;
  logic                       ev_drop_beat;
  logic                       ev_gap;
  logic     [KT_CREDIT_W-1:0] credit;

  kt_egress_admit u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .time_i         (time_i),
    .fab_rx_tvalid_i(fab_rx_tvalid_i),
    .fab_rx_tready_o(fab_rx_tready),
    .fab_rx_tdata_i (fab_rx_tdata_i),
    .fab_rx_tkeep_i (fab_rx_tkeep_i),
    .fab_rx_tlast_i (fab_rx_tlast_i),
    .fab_rx_tuser_i (fab_rx_tuser_i),
    .mac_ready_i    (mac_ready_i),
    .cfg_i          (cfg_i),
    .beat_o         (beat),
    .cut_o          (cut),
    .ctx_valid_o    (ctx_valid),
    .ctx_o          (ctx),
    .ev_frame_in_o  (ev_frame_in),
    .ev_drop_beat_o (ev_drop_beat),
    .ev_gap_o       (ev_gap)
  );

  assign credit = u_dut.credit_q;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The first cycle is in reset. Every other input is free in every cycle,
  // with no AXI4-Stream hold rule, so the properties hold for any fabric.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // verilog_format: off
  ResetFirst: assume property (@(posedge clk_i) !first_q || !rst_ni);
  // verilog_format: on

  // ==========================================================================
  // Fabric frames seen at the port
  // ==========================================================================
  // A frame is open from the transfer of its first beat until its tlast beat
  // is transferred. It is admitted when that first beat carries sof, and
  // dropped otherwise. A cut frame stays open, because the rest of it is
  // taken and dropped up to its tlast.
  logic transfer;
  logic open_q;
  logic admitted_q;
  logic open_d;
  logic admitted_d;

  assign transfer = fab_rx_tvalid_i && fab_rx_tready;

  always_comb begin
    open_d     = open_q;
    admitted_d = admitted_q;

    if (transfer && !open_q) begin
      admitted_d = fab_rx_tuser_i.sof;
    end
    if (transfer) begin
      open_d = !fab_rx_tlast_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      admitted_q <= 1'b0;
    end else begin
      open_q     <= open_d;
      admitted_q <= admitted_d;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // verilog_format: off
  ReadyInAdmittedFrame: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(open_q && admitted_q) || fab_rx_tready);

  ReadyWhileDropping: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(open_q && !admitted_q) || fab_rx_tready);

  CreditBound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit <= BOUND);
  // verilog_format: on

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // verilog_format: off
  CoverCreditAtBound: cover property (@(posedge clk_i) disable iff (!rst_ni)
    credit == BOUND);

  CoverCutFrame: cover property (@(posedge clk_i) disable iff (!rst_ni)
    open_q && admitted_q && !fab_rx_tvalid_i);

  CoverDroppedFrame: cover property (@(posedge clk_i) disable iff (!rst_ni)
    open_q && !admitted_q && fab_rx_tvalid_i);

  CoverCreditWait: cover property (@(posedge clk_i) disable iff (!rst_ni)
    !open_q && fab_rx_tvalid_i && !fab_rx_tready && (credit != '0));
  // verilog_format: on

endmodule
