// ============================================================================
// kt_egress_admit_sva.sv : admission properties for simulation
// ============================================================================
module kt_egress_admit_sva
  import kt_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          fab_rx_tvalid_i,
  input  logic                          fab_rx_tready_i,
  input  logic                          fab_rx_tlast_i,
  input  logic                          fab_rx_sof_i,
  input  logic        [KT_CREDIT_W-1:0] credit_i,
  output int unsigned                   failures_o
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
  // Failure count
  // ==========================================================================
  int unsigned failures;

  initial begin
    failures = 0;
  end

  assign failures_o = failures;

  function automatic void fail(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // ==========================================================================
  // Fabric frames seen at the port
  // ==========================================================================
  // A frame opens with the transfer of a first beat and closes with the
  // transfer of its tlast beat, whether it is admitted, cut or dropped.
  logic transfer;
  logic end_beat;
  logic open_q;
  logic first_admitted;
  logic first_dropped;

  assign transfer       = fab_rx_tvalid_i && fab_rx_tready_i;
  assign end_beat       = transfer && fab_rx_tlast_i;
  assign first_admitted = !open_q && transfer && fab_rx_sof_i && !fab_rx_tlast_i;
  assign first_dropped  = !open_q && transfer && !fab_rx_sof_i && !fab_rx_tlast_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (transfer) begin
      open_q <= !fab_rx_tlast_i;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // verilog_format: off
  ReadyInAdmittedFrame: assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_admitted |=> (fab_rx_tready_i until end_beat))
  else fail("ReadyInAdmittedFrame");

  ReadyWhileDropping: assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_dropped |=> (fab_rx_tready_i until end_beat))
  else fail("ReadyWhileDropping");

  CreditBound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_i <= BOUND)
  else fail("CreditBound");
  // verilog_format: on

endmodule
