// ============================================================================
// kt_cdc_mirror_props.sv : state mirror proof harness
// ============================================================================
module kt_cdc_mirror_props #(
  parameter int unsigned WIDTH = 2
) (
  input logic             src_clk_i,
  input logic             src_rst_ni,
  input logic [WIDTH-1:0] src_data_i,
  input logic             dst_clk_i,
  input logic             dst_rst_ni
);

  // ==========================================================================
  // Limits
  // ==========================================================================
  // A request is synchronized on the second receiver edge after it changes
  // and copied on the third, so at most two edges pass without a copy. A
  // copy taken at one edge is on the outputs at the edge where LAND_EDGES
  // of them have been sampled, and a source reset first seen at one edge
  // has cleared dst_valid_o by the time RESET_EDGES more have been sampled.
  // verilog_format: off
  localparam int unsigned COUNT_W     = 3;
  localparam int unsigned COPY_EDGES  = 3;
  localparam int unsigned LAND_EDGES  = 5;
  localparam int unsigned RESET_EDGES = 3;

  localparam logic [COUNT_W-1:0] EDGE_BOUND = COUNT_W'(COPY_EDGES - 1);
  localparam logic [COUNT_W-1:0] COUNT_MAX  = '1;
  // verilog_format: on

  // ==========================================================================
  // Mirror
  // ==========================================================================
  logic [WIDTH-1:0] dst_data;
  logic             dst_valid;
  logic             dst_update;

  kt_cdc_mirror #(
    .WIDTH(WIDTH)
  ) u_dut (
    .src_clk_i   (src_clk_i),
    .src_rst_ni  (src_rst_ni),
    .src_data_i  (src_data_i),
    .dst_clk_i   (dst_clk_i),
    .dst_rst_ni  (dst_rst_ni),
    .dst_data_o  (dst_data),
    .dst_valid_o (dst_valid),
    .dst_update_o(dst_update)
  );

  logic             src_rst_n;
  logic             dst_rst_n;
  logic             load;
  logic             copy;
  logic             req;
  logic             ack;
  logic [WIDTH-1:0] bundle;
  logic [WIDTH-1:0] copy_data;

  assign src_rst_n = u_dut.src_rst_n;
  assign dst_rst_n = u_dut.dst_rst_n;
  assign load      = u_dut.load;
  assign copy      = u_dut.copy;
  assign req       = u_dut.req_q;
  assign ack       = u_dut.ack_q;
  assign bundle    = u_dut.bundle_q;
  assign copy_data = u_dut.data_q;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Clocks, resets and data are free in every solver step. The destination
  // reset must come before the first clock edge, because the output stage
  // has no other reset and the mirror has no initial state of its own.
  logic dst_reset_done_q = 1'b0;

  always_ff @(posedge src_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_reset_done_q <= 1'b1;
    end else begin
      dst_reset_done_q <= dst_reset_done_q;
    end
  end

  // verilog_format: off
  ResetFirstSrc: assume property (@(posedge src_clk_i) dst_reset_done_q);
  ResetFirstDst: assume property (@(posedge dst_clk_i) dst_reset_done_q);
  // verilog_format: on

  // ==========================================================================
  // Sender record
  // ==========================================================================
  // read_slang ignores the anyconst attribute, so the watched value is a
  // register with no reset that only holds, and the solver picks it once.
  // Its flag is set when the sender loads the value and cleared by the reset
  // of the sender end, which every reset asserts.
  logic [WIDTH-1:0] watch_q;
  logic             watch_loaded_q;
  logic [WIDTH-1:0] loaded_q;

  always_ff @(posedge src_clk_i) begin
    watch_q <= watch_q;
  end

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      watch_loaded_q <= 1'b0;
    end else if (load && (src_data_i == watch_q)) begin
      watch_loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (load) begin
      loaded_q <= src_data_i;
    end
  end

  // ==========================================================================
  // Reset record
  // ==========================================================================
  // A seen flag is high at a receiver edge if its reset was low at any time
  // since the edge before. The source flags of the last RESET_EDGES edges
  // are kept.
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
  // Receiver edges without a copy while a request is outstanding, copies
  // since reset, and whether the receiver end has copied since its reset
  logic [COUNT_W-1:0] pending_edges_q;
  logic [COUNT_W-1:0] copies_q;
  logic               copied_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      pending_edges_q <= '0;
      copies_q        <= '0;
      copied_q        <= 1'b0;
    end else begin
      if (copy || (req == ack)) begin
        pending_edges_q <= '0;
      end else if (pending_edges_q != COUNT_MAX) begin
        pending_edges_q <= pending_edges_q + 1'b1;
      end

      if (copy && (copies_q != COUNT_MAX)) begin
        copies_q <= copies_q + 1'b1;
      end

      if (copy) begin
        copied_q <= 1'b1;
      end
    end
  end

  // Copies of the last LAND_EDGES edges with their values, each marked
  // clean while no reset has been seen since
  logic [LAND_EDGES-1:0]             copy_edges_q = '0;
  logic [LAND_EDGES-1:0]             clean_edges_q = '0;
  logic [LAND_EDGES-1:0][WIDTH-1:0] copy_values_q;

  always_ff @(posedge dst_clk_i) begin
    copy_edges_q     <= {copy_edges_q[LAND_EDGES-2:0], copy};
    clean_edges_q    <= {clean_edges_q[LAND_EDGES-2:0] & {(LAND_EDGES - 1) {!any_reset_seen}},
                         !any_reset_seen};
    copy_values_q    <= {copy_values_q[LAND_EDGES-2:0], bundle};
  end

  // Output updates and output data at the edge before, once known
  logic [   COUNT_W-1:0] updates_q;
  logic [COPY_EDGES-1:0] update_edges_q = '0;
  logic [     WIDTH-1:0] data_before_q;
  logic                  data_known_q = 1'b0;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      updates_q <= '0;
    end else if (dst_update && (updates_q != COUNT_MAX)) begin
      updates_q <= updates_q + 1'b1;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    update_edges_q <= {update_edges_q[COPY_EDGES-2:0], dst_update};
    data_before_q  <= dst_data;
    data_known_q   <= 1'b1;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // verilog_format: off
  // Handshake core
  CopyFromSender: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_n)
    !copied_q || (copy_data != watch_q) || watch_loaded_q);

  CopyIsLastLoad: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_n)
    !copied_q || (req != ack) || (copy_data == loaded_q));

  BundleHeldUntilCopy: assert property (@(posedge src_clk_i) disable iff (!src_rst_n)
    !load || (req == ack));

  CopyFollowsLoad: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_n)
    pending_edges_q <= EDGE_BOUND);

  // A valid output holds a value that the sender loaded after the last reset
  // of either side. A source reset seen in the last RESET_EDGES edges may
  // not have reached the outputs yet.
  ValueFromSender: assert property (@(posedge dst_clk_i)
    !dst_valid || (dst_data != watch_q) || watch_loaded_q || src_reset_recent);

  ValidFallsAfterSourceReset: assert property (@(posedge dst_clk_i)
    !src_reset_edges_q[RESET_EDGES-1] || !dst_valid);

  ValidLowInDstReset: assert property (@(posedge dst_clk_i)
    dst_rst_ni || !dst_valid);

  DataOnlyOnUpdate: assert property (@(posedge dst_clk_i)
    !data_known_q || dst_update || dst_reset_seen_q || (dst_data == data_before_q));

  UpdateOnlyWhenValid: assert property (@(posedge dst_clk_i)
    !dst_update || dst_valid);

  // Every copy lands whole after exactly LAND_EDGES edges unless a reset
  // came, and nothing else lands.
  LandsAfterCopy: assert property (@(posedge dst_clk_i)
    !(copy_edges_q[LAND_EDGES-1] && clean_edges_q[LAND_EDGES-1] && !any_reset_seen)
    || (dst_update && (dst_data == copy_values_q[LAND_EDGES-1])));

  UpdateFromCopy: assert property (@(posedge dst_clk_i)
    !dst_update || (copy_edges_q[LAND_EDGES-1] && (dst_data == copy_values_q[LAND_EDGES-1])));
  // verilog_format: on

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // verilog_format: off
  CoverWatchCopied: cover property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_update && (dst_data == watch_q));

  CoverThirdUpdate: cover property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_update && (updates_q == COUNT_W'(2)));

  CoverUpdatesBackToBack: cover property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_update && update_edges_q[COPY_EDGES-1]);

  CoverCopyAtBound: cover property (@(posedge dst_clk_i) disable iff (!dst_rst_n)
    copy && (pending_edges_q == EDGE_BOUND));

  CoverLoadInPeerReset: cover property (@(posedge src_clk_i) disable iff (!src_rst_n)
    load && !dst_rst_n);

  CoverLandAfterSourceReset: cover property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_update && src_reset_recent);

  CoverValidAtResetBound: cover property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_valid && src_reset_edges_q[RESET_EDGES-2]);

  CoverShortSourcePulse: cover property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_valid && src_reset_edges_q[0] && !src_reset_edges_q[1] && !src_reset_seen_q);
  // verilog_format: on

endmodule
