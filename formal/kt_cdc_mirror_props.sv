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
  // and copied on the third, so at most two edges pass without a copy.
  // verilog_format: off
  localparam int unsigned COUNT_W    = 3;
  localparam int unsigned COPY_EDGES = 3;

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

  logic src_rst_n;
  logic dst_rst_n;
  logic load;
  logic copy;
  logic req;
  logic ack;

  assign src_rst_n = u_dut.src_rst_n;
  assign dst_rst_n = u_dut.dst_rst_n;
  assign load      = u_dut.load;
  assign copy      = u_dut.copy;
  assign req       = u_dut.req_q;
  assign ack       = u_dut.ack_q;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Clocks, resets and data are free in every solver step. The only rule is
  // that some reset comes before the first clock edge, because the mirror
  // has no initial state of its own.
  logic any_rst_n;
  logic reset_seen_q = 1'b0;

  assign any_rst_n = src_rst_ni && dst_rst_ni;

  always_ff @(posedge src_clk_i or negedge any_rst_n) begin
    if (!any_rst_n) begin
      reset_seen_q <= 1'b1;
    end else begin
      reset_seen_q <= reset_seen_q;
    end
  end

  // verilog_format: off
  ResetFirstSrc: assume property (@(posedge src_clk_i) reset_seen_q);
  ResetFirstDst: assume property (@(posedge dst_clk_i) reset_seen_q);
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
  // Receiver record
  // ==========================================================================
  // Receiver edges without a copy while a request is outstanding, and
  // copies since reset
  logic [COUNT_W-1:0] pending_edges_q;
  logic [COUNT_W-1:0] copies_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      pending_edges_q <= '0;
      copies_q        <= '0;
    end else begin
      if (copy || (req == ack)) begin
        pending_edges_q <= '0;
      end else if (pending_edges_q != COUNT_MAX) begin
        pending_edges_q <= pending_edges_q + 1'b1;
      end

      if (copy && (copies_q != COUNT_MAX)) begin
        copies_q <= copies_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A valid copy of the watched value means the sender loaded it after the
  // last reset.
  // verilog_format: off
  ValueFromSender: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_n)
    !dst_valid || (dst_data != watch_q) || watch_loaded_q);

  // Once acknowledged, the copy is the last value the sender loaded
  CopyIsLastLoad: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_n)
    !dst_valid || (req != ack) || (dst_data == loaded_q));

  // The bundle is held from its load until the receiver has copied it
  BundleHeldUntilCopy: assert property (@(posedge src_clk_i) disable iff (!src_rst_n)
    !load || (req == ack));

  // A request is copied within three receiver edges unless a reset comes
  CopyFollowsLoad: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_n)
    pending_edges_q <= EDGE_BOUND);

  // Either reset clears the copy at once, and an update comes with it valid
  ValidLowInReset: assert property (@(posedge dst_clk_i)
    !dst_valid || (src_rst_ni && dst_rst_ni));

  UpdateOnlyWhenValid: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_n)
    !dst_update || dst_valid);
  // verilog_format: on

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // verilog_format: off
  CoverWatchCopied: cover property (@(posedge dst_clk_i) disable iff (!dst_rst_n)
    dst_update && (dst_data == watch_q));

  CoverThirdCopy: cover property (@(posedge dst_clk_i) disable iff (!dst_rst_n)
    dst_update && (copies_q == COUNT_W'(3)));

  CoverCopyAtBound: cover property (@(posedge dst_clk_i) disable iff (!dst_rst_n)
    copy && (pending_edges_q == EDGE_BOUND));

  CoverLoadInPeerReset: cover property (@(posedge src_clk_i) disable iff (!src_rst_n)
    load && !dst_rst_n);
  // verilog_format: on

endmodule
