// ============================================================================
// kt_tod_cmd_sva.sv : command once-only properties for simulation
// ============================================================================

// ============================================================================
// Command path
// ============================================================================
// Also read by the proof harness. The register file's command handshake, the
// two state mirrors and the time counter, with the APB phases of a command
// write around the handshake as the register file builds them. The mirrors
// carry only the command and the status fields that the handshake reads.
// The operands are zero, which every code accepts. Execution is taken from
// inside the counter, since a cancel shows at no port.
module kt_tod_cmd_path
  import kt_tod_pkg::*;
(
  input  logic                           pclk_i,
  input  logic                           prst_ni,
  input  logic                           write_i,
  input  kt_tod_cmd_e                    code_i,
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           servo_busy_i,
  output logic                           accept_o,
  output logic                           refused_o,
  output logic        [KT_TOD_SEQ_W-1:0] accept_seq_o,
  output logic                           busy_o,
  output logic                           drop_o,
  output logic                           execute_o,
  output logic        [KT_TOD_SEQ_W-1:0] execute_seq_o,
  output logic                           copy_o,
  output logic                           first_copy_o,
  output logic        [KT_TOD_SEQ_W-1:0] copy_seq_o
);

  // verilog_format: off
  localparam int unsigned CODE_W   = $bits(kt_tod_cmd_e);
  localparam int unsigned CTL_W    = KT_TOD_SEQ_W + CODE_W;
  localparam int unsigned STATUS_W = 1 + KT_TOD_SEQ_W;
  // verilog_format: on

  // ==========================================================================
  // APB phases of a command write
  // ==========================================================================
  // The answer is taken at the end of the setup phase and decides the write
  // at the end of the access phase.
  logic        access_q;
  logic        refused_q;
  kt_tod_cmd_e code_q;
  kt_tod_cmd_e code;
  logic        refuse;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      access_q  <= 1'b0;
      refused_q <= 1'b0;
      code_q    <= KT_TOD_CMD_NONE;
    end else begin
      access_q <= write_i && !access_q;
      if (write_i && !access_q) begin
        refused_q <= refuse;
        code_q    <= code_i;
      end
    end
  end

  assign code = access_q ? code_q : code_i;

  // ==========================================================================
  // Register side
  // ==========================================================================
  logic                           out_of_reset;
  kt_tod_cmd_t                    cmd;
  logic        [       CTL_W-1:0] ctl_bits;
  logic        [    STATUS_W-1:0] status_bits;
  logic                           status_valid;
  logic                           status_update;
  logic                           configured;
  logic        [KT_TOD_SEQ_W-1:0] executed;
  logic                           busy;
  logic                           drop;
  logic                           dropped;
  logic        [KT_TOD_CNT_W-1:0] dropped_count;
  logic        [KT_TOD_CNT_W-1:0] error_count;

  kt_cdc_reset_sync u_time_reset_level (
    .clk_i (pclk_i),
    .rst_ni(rst_ni),
    .rst_no(out_of_reset)
  );

  assign configured = status_valid && status_bits[KT_TOD_SEQ_W];
  assign executed   = status_valid ? status_bits[KT_TOD_SEQ_W-1:0] : '0;

  kt_tod_regs_cmd u_cmd (
    .clk_i              (pclk_i),
    .rst_ni             (prst_ni),
    .code_i             (code),
    .operands_i         ('0),
    .refuse_o           (refuse),
    .write_i            (access_q),
    .refused_i          (refused_q),
    .clear_i            (1'b0),
    .time_out_of_reset_i(out_of_reset),
    .status_valid_i     (status_valid),
    .status_update_i    (status_update),
    .configured_i       (configured),
    .executed_i         (executed),
    .cmd_o              (cmd),
    .busy_o             (busy),
    .dropped_o          (dropped),
    .drop_o             (drop),
    .dropped_count_o    (dropped_count),
    .error_count_o      (error_count)
  );

  // ==========================================================================
  // Crossings
  // ==========================================================================
  logic [CTL_W-1:0] ctl_data;
  logic             ctl_valid;
  logic             ctl_update;

  kt_cdc_mirror #(
      .WIDTH(CTL_W)
  ) u_ctl_mirror (
    .src_clk_i   (pclk_i),
    .src_rst_ni  (prst_ni),
    .src_data_i  ({cmd.seq, cmd.op}),
    .dst_clk_i   (clk_i),
    .dst_rst_ni  (rst_ni),
    .dst_data_o  (ctl_data),
    .dst_valid_o (ctl_valid),
    .dst_update_o(ctl_update)
  );

  logic                    time_configured;
  logic [KT_TOD_SEQ_W-1:0] time_executed;

  kt_cdc_mirror #(
      .WIDTH(STATUS_W)
  ) u_status_mirror (
    .src_clk_i   (clk_i),
    .src_rst_ni  (rst_ni),
    .src_data_i  ({time_configured, time_executed}),
    .dst_clk_i   (pclk_i),
    .dst_rst_ni  (prst_ni),
    .dst_data_o  (status_bits),
    .dst_valid_o (status_valid),
    .dst_update_o(status_update)
  );

  // ==========================================================================
  // Time side
  // ==========================================================================
  kt_tod_ctl_t ctl;

  always_comb begin
    ctl         = '0;
    ctl.cfg     = KT_TOD_CFG_RESET;
    ctl.cmd.seq = ctl_data[CODE_W+:KT_TOD_SEQ_W];
    ctl.cmd.op  = kt_tod_cmd_e'(ctl_data[CODE_W-1:0]);
  end

  kt_tod_counter u_counter (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctl_i        (ctl),
    .ctl_valid_i  (ctl_valid),
    .ctl_update_i (ctl_update),
    .adj_i        ('0),
    .servo_step_i ('0),
    .servo_busy_i (servo_busy_i),
    .cfg_o        (),
    .configured_o (time_configured),
    .freq_limit_o (),
    .sample_o     (),
    .event_o      (),
    .executed_o   (time_executed),
    .time_set_o   (),
    .clear_o      (),
    .clear_count_o(),
    .tod_early_o  (),
    .time_early_o (),
    .tod_o        (),
    .time_o       ()
  );

  // The first copy after a reset lands while the registered valid is low
  logic copy_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= 1'b0;
    end else begin
      copy_valid_q <= ctl_valid;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign accept_o      = access_q && !refused_q;
  assign refused_o     = access_q && refused_q;
  assign accept_seq_o  = cmd.seq + KT_TOD_SEQ_W'(1);
  assign busy_o        = busy;
  assign drop_o        = drop;
  assign execute_o     = u_counter.execute;
  assign execute_seq_o = u_counter.cmd_q.seq;
  assign copy_o        = ctl_update && ctl_valid;
  assign first_copy_o  = ctl_update && ctl_valid && !copy_valid_q;
  assign copy_seq_o    = ctl.cmd.seq;

endmodule

// ============================================================================
// Record of the watched command and of the first copy after a reset
// ============================================================================
// Also read by the proof harness. An accepted command with pick_i high
// becomes the watched one and stays watched until the next accepted write,
// because a number repeats after a register reset but no command is accepted
// before the one in flight is done, dropped or forgotten by that reset.
// Executions of the watched number are counted on the time side, modulo 4,
// and the count at the pick is kept, so the difference is the executions of
// the watched command.
module kt_tod_cmd_record
  import kt_tod_pkg::*;
(
  // Register side
  input  logic                    pclk_i,
  input  logic                    prst_ni,
  input  logic                    pick_i,
  input  logic                    accept_i,
  input  logic [KT_TOD_SEQ_W-1:0] accept_seq_i,
  input  logic                    busy_i,
  input  logic                    drop_i,
  // Time side
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    execute_i,
  input  logic [KT_TOD_SEQ_W-1:0] execute_seq_i,
  input  logic                    copy_i,
  input  logic                    first_copy_i,
  input  logic [KT_TOD_SEQ_W-1:0] copy_seq_i,
  // Record
  output logic                    watch_live_o,
  output logic [KT_TOD_SEQ_W-1:0] watch_seq_o,
  output logic                    watch_pending_o,
  output logic                    watch_dropped_o,
  output logic                    watch_done_o,
  output logic                    watch_execute_o,
  output logic [             1:0] watch_executions_o,
  output logic                    first_live_o,
  output logic                    first_execute_o
);

  // ==========================================================================
  // Register side
  // ==========================================================================
  // Only the pending flag is reset. It ends with a drop, with BUSY falling,
  // or with a register reset.
  logic                    pick;
  logic                    live_q = 1'b0;
  logic                    dropped_q = 1'b0;
  logic [KT_TOD_SEQ_W-1:0] seq_q;
  logic [             1:0] base_q = '0;
  logic                    pending_q;
  logic [             1:0] executions_q = '0;

  assign pick = accept_i && pick_i;

  always_ff @(posedge pclk_i) begin
    if (pick) begin
      live_q    <= 1'b1;
      seq_q     <= accept_seq_i;
      base_q    <= executions_q;
      dropped_q <= 1'b0;
    end else begin
      if (accept_i) begin
        live_q <= 1'b0;
      end
      if (pending_q && drop_i) begin
        dropped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      pending_q <= 1'b0;
    end else if (pick) begin
      pending_q <= 1'b1;
    end else if (drop_i || !busy_i) begin
      pending_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Time side
  // ==========================================================================
  logic watch_execute;

  assign watch_execute = execute_i && live_q && (execute_seq_i == seq_q);

  always_ff @(posedge clk_i) begin
    if (watch_execute) begin
      executions_q <= executions_q + 2'd1;
    end
  end

  // The number of the first copy after a reset, until a later copy brings
  // another number
  logic                    first_live_q;
  logic [KT_TOD_SEQ_W-1:0] first_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_live_q <= 1'b0;
    end else if (first_copy_i) begin
      first_live_q <= 1'b1;
    end else if (copy_i && (copy_seq_i != first_seq_q)) begin
      first_live_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_copy_i) begin
      first_seq_q <= copy_seq_i;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign watch_live_o       = live_q;
  assign watch_seq_o        = seq_q;
  assign watch_pending_o    = pending_q;
  assign watch_dropped_o    = dropped_q;
  assign watch_done_o       = pending_q && !busy_i && !drop_i;
  assign watch_execute_o    = watch_execute;
  assign watch_executions_o = executions_q - base_q;
  assign first_live_o       = first_live_q;
  assign first_execute_o    = execute_i && first_live_q && (execute_seq_i == first_seq_q);

endmodule

// ============================================================================
// Properties
// ============================================================================
// The properties of formal/kt_tod_cmd_props.sv on the same record, counted
// for a testbench. Each check runs on every edge of its own clock.
module kt_tod_cmd_sva
  import kt_tod_pkg::*;
(
  input  logic                           pclk_i,
  input  logic                           prst_ni,
  input  logic                           pick_i,
  input  logic                           accept_i,
  input  logic        [KT_TOD_SEQ_W-1:0] accept_seq_i,
  input  logic                           busy_i,
  input  logic                           drop_i,
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           execute_i,
  input  logic        [KT_TOD_SEQ_W-1:0] execute_seq_i,
  input  logic                           copy_i,
  input  logic                           first_copy_i,
  input  logic        [KT_TOD_SEQ_W-1:0] copy_seq_i,
  output int unsigned                    failures_o,
  output int unsigned                    done_once_o,
  output int unsigned                    dropped_o
);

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
    .accept_i          (accept_i),
    .accept_seq_i      (accept_seq_i),
    .busy_i            (busy_i),
    .drop_i            (drop_i),
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .execute_i         (execute_i),
    .execute_seq_i     (execute_seq_i),
    .copy_i            (copy_i),
    .first_copy_i      (first_copy_i),
    .copy_seq_i        (copy_seq_i),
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

  int unsigned failures;
  int unsigned done_once;
  int unsigned dropped;

  initial begin
    failures  = 0;
    done_once = 0;
    dropped   = 0;
  end

  assign failures_o  = failures;
  assign done_once_o = done_once;
  assign dropped_o   = dropped;

  function automatic void fail(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // Outcomes of the watched command, so a testbench can see that it ended
  always @(posedge pclk_i) begin
    if (prst_ni && watch_done && (watch_executions == 2'd1)) done_once++;
    if (prst_ni && watch_pending && drop_i) dropped++;
  end

  // verilog_format: off
  NeverTwice: assert property (@(posedge clk_i)
    !watch_live || (watch_executions <= 2'd1))
  else fail("NeverTwice");

  NotAfterDrop: assert property (@(posedge clk_i)
    !(watch_execute && watch_dropped))
  else fail("NotAfterDrop");

  DoneExecutedOnce: assert property (@(posedge pclk_i) disable iff (!prst_ni)
    !watch_done || (watch_executions == 2'd1))
  else fail("DoneExecutedOnce");

  FirstCopyNotExecuted: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !first_execute)
  else fail("FirstCopyNotExecuted");
  // verilog_format: on

endmodule
