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
  input  logic        [WIDTH-1:0] bundle_i,
  input  logic        [WIDTH-1:0] copy_data_i,
  input  logic        [WIDTH-1:0] watch_i,
  output int unsigned             failures_o
);

  // ==========================================================================
  // Limits
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned COUNT_W     = 3;
  localparam int unsigned COPY_EDGES  = 3;
  localparam int unsigned LAND_EDGES  = 5;
  localparam int unsigned RESET_EDGES = 3;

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
  // Reset record
  // ==========================================================================
  // A seen flag is high at a receiver edge if its reset was low at any time
  // since the edge before.
  logic                   src_reset_seen_q = 1'b0;
  logic                   dst_reset_seen_q = 1'b0;
  logic [RESET_EDGES-1:0] src_reset_edges_q = '0;
  logic                   src_reset_recent;
  logic                   any_reset_seen;

  always_ff @(posedge dst_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_reset_seen_q <= 1'b1;
    end else begin
      src_reset_seen_q <= 1'b0;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_reset_seen_q <= 1'b1;
    end else begin
      dst_reset_seen_q <= 1'b0;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    src_reset_edges_q <= {src_reset_edges_q[RESET_EDGES-2:0], src_reset_seen_q};
  end

  assign src_reset_recent = src_reset_seen_q || (|src_reset_edges_q[RESET_EDGES-2:0]);
  assign any_reset_seen   = src_reset_seen_q || dst_reset_seen_q;

  // ==========================================================================
  // Receiver record
  // ==========================================================================
  logic [   COUNT_W-1:0]            pending_edges_q;
  logic                             copied_q;
  logic [LAND_EDGES-1:0]            copy_edges_q = '0;
  logic [LAND_EDGES-1:0]            clean_edges_q = '0;
  logic [LAND_EDGES-1:0][WIDTH-1:0] copy_values_q;
  logic [     WIDTH-1:0]            data_before_q;
  logic                             data_known_q = 1'b0;

  always_ff @(posedge dst_clk_i or negedge dst_local_rst_ni) begin
    if (!dst_local_rst_ni) begin
      pending_edges_q <= '0;
      copied_q        <= 1'b0;
    end else begin
      if (copy_i || (req_i == ack_i)) begin
        pending_edges_q <= '0;
      end else if (pending_edges_q != COUNT_MAX) begin
        pending_edges_q <= pending_edges_q + 1'b1;
      end
      if (copy_i) begin
        copied_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge dst_clk_i) begin
    copy_edges_q  <= {copy_edges_q[LAND_EDGES-2:0], copy_i};
    clean_edges_q <= {clean_edges_q[LAND_EDGES-2:0] & {(LAND_EDGES - 1) {!any_reset_seen}},
                      !any_reset_seen};
    copy_values_q <= {copy_values_q[LAND_EDGES-2:0], bundle_i};
    data_before_q <= dst_data_i;
    data_known_q  <= 1'b1;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // verilog_format: off
  // Handshake core
  CopyFromSender: assert property (@(posedge dst_clk_i)
    disable iff (!dst_local_rst_ni || !$sampled(dst_local_rst_ni))
    copied_q && (copy_data_i == watch_i) |-> watch_loaded_q)
  else fail("CopyFromSender");

  CopyIsLastLoad: assert property (@(posedge dst_clk_i)
    disable iff (!dst_local_rst_ni || !$sampled(dst_local_rst_ni))
    copied_q && (req_i == ack_i) |-> (copy_data_i == loaded_q))
  else fail("CopyIsLastLoad");

  BundleHeldUntilCopy: assert property (@(posedge src_clk_i)
    disable iff (!src_local_rst_ni || !$sampled(src_local_rst_ni))
    load_i |-> (req_i == ack_i))
  else fail("BundleHeldUntilCopy");

  CopyFollowsLoad: assert property (@(posedge dst_clk_i)
    disable iff (!dst_local_rst_ni || !$sampled(dst_local_rst_ni))
    pending_edges_q <= EDGE_BOUND)
  else fail("CopyFollowsLoad");

  // Outputs
  ValueFromSender: assert property (@(posedge dst_clk_i)
    dst_valid_i && (dst_data_i == watch_i) && !src_reset_recent |-> watch_loaded_q)
  else fail("ValueFromSender");

  ValidFallsAfterSourceReset: assert property (@(posedge dst_clk_i)
    src_reset_edges_q[RESET_EDGES-1] |-> !dst_valid_i)
  else fail("ValidFallsAfterSourceReset");

  ValidLowInDstReset: assert property (@(posedge dst_clk_i)
    !dst_rst_ni |-> !dst_valid_i)
  else fail("ValidLowInDstReset");

  DataOnlyOnUpdate: assert property (@(posedge dst_clk_i)
    data_known_q && !dst_update_i && !dst_reset_seen_q |-> (dst_data_i === data_before_q))
  else fail("DataOnlyOnUpdate");

  UpdateOnlyWhenValid: assert property (@(posedge dst_clk_i)
    dst_update_i |-> dst_valid_i)
  else fail("UpdateOnlyWhenValid");

  LandsAfterCopy: assert property (@(posedge dst_clk_i)
    copy_edges_q[LAND_EDGES-1] && clean_edges_q[LAND_EDGES-1] && !any_reset_seen
    |-> dst_update_i && (dst_data_i == copy_values_q[LAND_EDGES-1]))
  else fail("LandsAfterCopy");

  UpdateFromCopy: assert property (@(posedge dst_clk_i)
    dst_update_i |-> copy_edges_q[LAND_EDGES-1] && (dst_data_i == copy_values_q[LAND_EDGES-1]))
  else fail("UpdateFromCopy");
  // verilog_format: on

endmodule
