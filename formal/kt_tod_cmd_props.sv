// ============================================================================
// kt_tod_cmd_props.sv : command once-only proof harness
// ============================================================================
module kt_tod_cmd_props
  import kt_tod_pkg::*;
(
  input logic        pclk_i,
  input logic        prst_ni,
  input logic        write_i,
  input kt_tod_cmd_e code_i,
  input logic        pick_i,
  input logic        clk_i,
  input logic        rst_ni,
  input logic        servo_busy_i
);

  // ==========================================================================
  // Command path
  // ==========================================================================
  logic                    accept;
  logic                    refused;
  logic [KT_TOD_SEQ_W-1:0] accept_seq;
  logic                    busy;
  logic                    drop;
  logic                    execute;
  logic [KT_TOD_SEQ_W-1:0] execute_seq;
  logic                    copy;
  logic                    first_copy;
  logic [KT_TOD_SEQ_W-1:0] copy_seq;

  kt_tod_cmd_path u_path (
    .pclk_i       (pclk_i),
    .prst_ni      (prst_ni),
    .write_i      (write_i),
    .code_i       (code_i),
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .servo_busy_i (servo_busy_i),
    .accept_o     (accept),
    .refused_o    (refused),
    .accept_seq_o (accept_seq),
    .busy_o       (busy),
    .drop_o       (drop),
    .execute_o    (execute),
    .execute_seq_o(execute_seq),
    .copy_o       (copy),
    .first_copy_o (first_copy),
    .copy_seq_o   (copy_seq)
  );

  // ==========================================================================
  // Record
  // ==========================================================================
  logic                    watch_live;
  logic [KT_TOD_SEQ_W-1:0] watch_seq;
  logic                    watch_pending;
  logic                    watch_dropped;
  logic                    watch_done;
  logic                    watch_execute;
  logic [             1:0] watch_executions;
  logic                    first_live;
  logic                    first_execute;

  kt_tod_cmd_record u_record (
    .pclk_i            (pclk_i),
    .prst_ni           (prst_ni),
    .pick_i            (pick_i),
    .accept_i          (accept),
    .accept_seq_i      (accept_seq),
    .busy_i            (busy),
    .drop_i            (drop),
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .execute_i         (execute),
    .execute_seq_i     (execute_seq),
    .copy_i            (copy),
    .first_copy_i      (first_copy),
    .copy_seq_i        (copy_seq),
    .watch_live_o      (watch_live),
    .watch_seq_o       (watch_seq),
    .watch_pending_o   (watch_pending),
    .watch_dropped_o   (watch_dropped),
    .watch_done_o      (watch_done),
    .watch_execute_o   (watch_execute),
    .watch_executions_o(watch_executions),
    .first_live_o      (first_live),
    .first_execute_o   (first_execute)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Resets, writes, codes, picks and the servo's busy level are free. Both
  // resets must come before the first edge of either clock, because the
  // mirrors' output stages have no other reset.
  logic prst_seen_q = 1'b0;
  logic rst_seen_q = 1'b0;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      prst_seen_q <= 1'b1;
    end else begin
      prst_seen_q <= prst_seen_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_seen_q <= 1'b1;
    end else begin
      rst_seen_q <= rst_seen_q;
    end
  end

  // verilog_format: off
  PclkAfterResets: assume property (@(posedge pclk_i) prst_seen_q && rst_seen_q);
  ClkAfterResets:  assume property (@(posedge clk_i) prst_seen_q && rst_seen_q);
  // verilog_format: on

  // ==========================================================================
  // Properties
  // ==========================================================================
  // verilog_format: off
  // The watched command never executes twice
  NeverTwice: assert property (@(posedge clk_i)
    !watch_live || (watch_executions <= 2'd1));

  // and never after it was reported dropped
  NotAfterDrop: assert property (@(posedge clk_i)
    !(watch_execute && watch_dropped));

  // When BUSY falls without a drop, it has executed exactly once
  DoneExecutedOnce: assert property (@(posedge pclk_i) disable iff (!prst_ni)
    !watch_done || (watch_executions == 2'd1));

  // The number of the first copy after a reset is never executed
  FirstCopyNotExecuted: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !first_execute);
  // verilog_format: on

  // ==========================================================================
  // Reachability
  // ==========================================================================
  logic busy_before_q;

  always_ff @(posedge clk_i) begin
    busy_before_q <= servo_busy_i;
  end

  // verilog_format: off
  CoverDone: cover property (@(posedge pclk_i) disable iff (!prst_ni)
    watch_done && (watch_executions == 2'd1));

  CoverDropped: cover property (@(posedge pclk_i) disable iff (!prst_ni)
    watch_pending && drop && (watch_executions == 2'd0));

  CoverExecutedThenDropped: cover property (@(posedge pclk_i) disable iff (!prst_ni)
    watch_pending && drop && (watch_executions == 2'd1));

  CoverRefused: cover property (@(posedge pclk_i) disable iff (!prst_ni)
    refused && watch_pending);

  CoverFirstCopyWithPending: cover property (@(posedge clk_i) disable iff (!rst_ni)
    first_copy && watch_live && (copy_seq == watch_seq));

  CoverSampleWaited: cover property (@(posedge clk_i) disable iff (!rst_ni)
    watch_execute && (u_path.u_counter.cmd_q.op == KT_TOD_CMD_SAMPLE) && busy_before_q);
  // verilog_format: on

endmodule
