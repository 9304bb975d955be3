// ============================================================================
// kt_cdc_mirror.sv : bundled-data state mirror across two clocks
// ============================================================================
module kt_cdc_mirror #(
  parameter int unsigned WIDTH = 1
) (
  input  logic             src_clk_i,
  input  logic             src_rst_ni,
  input  logic [WIDTH-1:0] src_data_i,
  input  logic             dst_clk_i,
  input  logic             dst_rst_ni,
  output logic [WIDTH-1:0] dst_data_o,
  output logic             dst_valid_o,
  output logic             dst_update_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Handshake state
  // ==========================================================================
  logic             req_q;
  logic             ack_sync;
  logic             load;
  logic [WIDTH-1:0] bundle_q;
  logic             req_sync;
  logic             ack_q;
  logic             copy;
  logic             update_q;
  logic [WIDTH-1:0] data_q;

  // ==========================================================================
  // Local resets
  // ==========================================================================
  // Either reset clears both ends at once. Each end is released on its own
  // clock, and only once the reset of the other side has also gone, so the
  // two toggles always restart equal.
  logic             src_peer_rst_n;
  logic             dst_peer_rst_n;
  logic             src_rst_n;
  logic             dst_rst_n;

  kt_cdc_reset_sync u_src_peer_rst (
    .clk_i (src_clk_i),
    .rst_ni(dst_rst_ni),
    .rst_no(src_peer_rst_n)
  );

  kt_cdc_reset_sync u_dst_peer_rst (
    .clk_i (dst_clk_i),
    .rst_ni(src_rst_ni),
    .rst_no(dst_peer_rst_n)
  );

  assign src_rst_n = src_rst_ni && src_peer_rst_n;
  assign dst_rst_n = dst_rst_ni && dst_peer_rst_n;

  // ==========================================================================
  // Sender
  // ==========================================================================
  kt_cdc_sync #(
    .WIDTH      (1),
    .RESET_VALUE(1'b0)
  ) u_ack_sync (
    .clk_i (src_clk_i),
    .rst_ni(src_rst_n),
    .d_i   (ack_q),
    .q_o   (ack_sync)
  );

  assign load = (ack_sync == req_q);

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      req_q <= 1'b0;
    end else if (load) begin
      req_q <= !req_q;
    end
  end

  // The bundle has no reset. It is read by the receiver only after a request
  // that follows a load.
  always_ff @(posedge src_clk_i) begin
    if (load) begin
      bundle_q <= src_data_i;
    end
  end

  // ==========================================================================
  // Receiver
  // ==========================================================================
  kt_cdc_sync #(
    .WIDTH      (1),
    .RESET_VALUE(1'b0)
  ) u_req_sync (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_n),
    .d_i   (req_q),
    .q_o   (req_sync)
  );

  assign copy = (req_sync != ack_q);

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      ack_q    <= 1'b0;
      update_q <= 1'b0;
    end else begin
      update_q <= copy;
      if (copy) begin
        ack_q <= !ack_q;
      end
    end
  end

  // bundle_q reaches data_q without a synchronizer. Constrain that path to
  // one receiver period with a maximum delay, not a false path: the request
  // sent with the bundle is copied two receiver edges after it arrives.
  always_ff @(posedge dst_clk_i) begin
    if (copy) begin
      data_q <= bundle_q;
    end
  end

  // ==========================================================================
  // Output stage
  // ==========================================================================
  // The receiver flops above are cleared by the peer reset at any point of a
  // dst_clk_i period, so only this stage, which only dst_rst_ni resets, drives
  // the outputs. The peer reset reaches it through a synchronizer.
  localparam int unsigned COMMIT = 3;

  logic              peer_alive_q;
  logic [COMMIT-1:0] commit_q;
  logic              commit;
  logic [ WIDTH-1:0] hold_q;
  logic [ WIDTH-1:0] out_data_q;
  logic              out_valid_q;
  logic              out_update_q;

  kt_cdc_sync #(
    .WIDTH      (1),
    .RESET_VALUE(1'b0)
  ) u_peer_alive_sync (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_ni),
    .d_i   (dst_peer_rst_n),
    .q_o   (peer_alive_q)
  );

  // Hold register
  // A copy taken at edge T is moved to hold_q at T+1, because data_q is not
  // safe to read later. When the peer reset clears req_sync and ack_q with
  // some skew, copy can glitch and tear data_q at T+1 or T+2, and the next
  // real copy can land at T+3. The same reset can tear hold_q at T+1 through
  // update_q, and peer_alive_q is only sure to be low two edges after that
  // (its first flop may resolve late), so the commit is taken at T+4. Two
  // stages would leave this to a race between two reset paths.
  always_ff @(posedge dst_clk_i) begin
    if (update_q) begin
      hold_q <= data_q;
    end
  end

  // Commit
  assign commit = commit_q[COMMIT-1] && peer_alive_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      commit_q     <= '0;
      out_valid_q  <= 1'b0;
      out_update_q <= 1'b0;
    end else begin
      commit_q     <= {commit_q[COMMIT-2:0], update_q};
      out_update_q <= commit;
      if (!peer_alive_q) begin
        out_valid_q <= 1'b0;
      end else if (commit) begin
        out_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (commit) begin
      out_data_q <= hold_q;
    end
  end

  assign dst_data_o   = out_data_q;
  assign dst_valid_o  = out_valid_q;
  assign dst_update_o = out_update_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (WIDTH < 1) begin : g_width_check
    $error("kt_cdc_mirror: WIDTH %0d is below 1", WIDTH);
  end

  // Sender
  // verilog_format: off
  `KT_ASSERT_CLK(BundleHeldWhilePending, $past(req_q != ack_sync) |-> $stable(bundle_q),
                 src_clk_i, src_rst_n)

  // Receiver
  `KT_ASSERT_CLK(CopyOnRequestChange, $changed(ack_q) |-> $past(req_sync != ack_q),
                 dst_clk_i, dst_rst_n)
  `KT_ASSERT_CLK(DataOnlyOnCopy, $changed(data_q) |-> $past(copy), dst_clk_i, dst_rst_n)
  `KT_ASSERT_CLK(UpdateAfterCopy, update_q == $past(copy), dst_clk_i, dst_rst_n)

  // Output stage
  `KT_ASSERT_CLK(OutputOnlyOnUpdate, $changed(dst_data_o) |-> dst_update_o,
                 dst_clk_i, dst_rst_ni)
  `KT_ASSERT_CLK(UpdateOnlyWhenValid, dst_update_o |-> dst_valid_o, dst_clk_i, dst_rst_ni)
  `KT_ASSERT_CLK(ValidLowWithoutPeer, !$past(peer_alive_q) |-> !dst_valid_o,
                 dst_clk_i, dst_rst_ni)
  `KT_ASSERT_CLK(ValidKnown, !$isunknown({dst_valid_o, dst_update_o}), dst_clk_i, dst_rst_ni)
  // verilog_format: on

endmodule
