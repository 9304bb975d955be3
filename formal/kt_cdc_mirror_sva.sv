// ============================================================================
// kt_cdc_mirror_sva.sv : state mirror properties for simulation
// ============================================================================
module kt_cdc_mirror_sva #(
  parameter int unsigned WIDTH = 1
) (
  input  logic                    src_clk_i,
  input  logic                    src_rst_ni,
  input  logic        [WIDTH-1:0] src_data_i,
  input  logic                    dst_clk_i,
  input  logic                    dst_rst_ni,
  input  logic        [WIDTH-1:0] dst_data_i,
  input  logic                    dst_valid_i,
  input  logic                    dst_update_i,
  input  logic                    src_local_rst_ni,
  input  logic                    dst_local_rst_ni,
  input  logic                    load_i,
  input  logic                    copy_i,
  input  logic                    req_i,
  input  logic                    ack_i,
  input  logic        [WIDTH-1:0] watch_i,
  output int unsigned             failures_o
);

  // ==========================================================================
  // Limits
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned COUNT_W    = 3;
  localparam int unsigned COPY_EDGES = 3;

  localparam logic [COUNT_W-1:0] EDGE_BOUND = COUNT_W'(COPY_EDGES - 1);
  localparam logic [COUNT_W-1:0] COUNT_MAX  = '1;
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
  // Sender record
  // ==========================================================================
  // watch_i may change only while both ends are in reset.
  logic             watch_loaded_q;
  logic [WIDTH-1:0] loaded_q;

  always_ff @(posedge src_clk_i or negedge src_local_rst_ni) begin
    if (!src_local_rst_ni) begin
      watch_loaded_q <= 1'b0;
    end else if (load_i && (src_data_i == watch_i)) begin
      watch_loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (load_i) begin
      loaded_q <= src_data_i;
    end
  end

  // ==========================================================================
  // Receiver record
  // ==========================================================================
  logic [COUNT_W-1:0] pending_edges_q;

  always_ff @(posedge dst_clk_i or negedge dst_local_rst_ni) begin
    if (!dst_local_rst_ni) begin
      pending_edges_q <= '0;
    end else if (copy_i || (req_i == ack_i)) begin
      pending_edges_q <= '0;
    end else if (pending_edges_q != COUNT_MAX) begin
      pending_edges_q <= pending_edges_q + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // verilog_format: off
  ValueFromSender: assert property (@(posedge dst_clk_i)
    disable iff (!dst_local_rst_ni || !$sampled(dst_local_rst_ni))
    dst_valid_i && (dst_data_i == watch_i) |-> watch_loaded_q)
  else fail("ValueFromSender");

  CopyIsLastLoad: assert property (@(posedge dst_clk_i)
    disable iff (!dst_local_rst_ni || !$sampled(dst_local_rst_ni))
    dst_valid_i && (req_i == ack_i) |-> (dst_data_i == loaded_q))
  else fail("CopyIsLastLoad");

  BundleHeldUntilCopy: assert property (@(posedge src_clk_i)
    disable iff (!src_local_rst_ni || !$sampled(src_local_rst_ni))
    load_i |-> (req_i == ack_i))
  else fail("BundleHeldUntilCopy");

  CopyFollowsLoad: assert property (@(posedge dst_clk_i)
    disable iff (!dst_local_rst_ni || !$sampled(dst_local_rst_ni))
    pending_edges_q <= EDGE_BOUND)
  else fail("CopyFollowsLoad");

  ValidLowInReset: assert property (@(posedge dst_clk_i)
    !(src_rst_ni && dst_rst_ni) |-> !dst_valid_i)
  else fail("ValidLowInReset");

  UpdateOnlyWhenValid: assert property (@(posedge dst_clk_i)
    disable iff (!dst_local_rst_ni || !$sampled(dst_local_rst_ni))
    dst_update_i |-> dst_valid_i)
  else fail("UpdateOnlyWhenValid");
  // verilog_format: on

endmodule
