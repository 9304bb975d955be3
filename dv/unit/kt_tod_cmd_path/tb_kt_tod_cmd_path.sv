// ============================================================================
// tb_kt_tod_cmd_path.sv : command path across both resets, unit test
// ============================================================================
module tb_kt_tod_cmd_path;
  import kt_tod_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned PHASES          = 24;
  localparam int unsigned PHASE_CYCLES    = 6000;
  localparam int unsigned WATCHDOG_CYCLES = PHASES * PHASE_CYCLES + 20_000;
  localparam string       TB_NAME         = "tb_kt_tod_cmd_path";
  // Inputs change this long after an edge of their clock. The time clock's
  // edges fall on odd times and pclk_i's on even ones, so no input of one
  // clock changes on an edge of the other, where the reset synchronizers'
  // own checks would race.
  localparam int unsigned OUT_DELAY       = 2;
  // verilog_format: on

  // Stimulus of one phase, in events per thousand cycles of its clock
  typedef struct {
    int unsigned pclk_half;
    int unsigned write_per_mille;
    int unsigned busy_per_mille;
    int unsigned time_reset_per_mille;
    int unsigned reg_reset_per_mille;
    int unsigned reset_cycles_max;
  } profile_t;

  // ==========================================================================
  // Clocks, resets and path
  // ==========================================================================
  // clk_i is the time clock from the shared include, with a half period of
  // 5. pclk_i runs at an even half period chosen per phase, from 2 to 20.
  logic        clk_i;
  logic        rst_ni;
  logic        pclk_i;
  logic        prst_ni;
  logic        write;
  kt_tod_cmd_e code;
  logic        pick;
  logic        servo_busy;
  profile_t    profile;

  `include "tb_unit.svh"

  logic                           accept;
  logic                           refused;
  logic        [KT_TOD_SEQ_W-1:0] accept_seq;
  logic                           busy;
  logic                           drop;
  logic                           execute;
  logic        [KT_TOD_SEQ_W-1:0] execute_seq;
  logic                           copy;
  logic                           first_copy;
  logic        [KT_TOD_SEQ_W-1:0] copy_seq;
  int unsigned                    sva_failures;
  int unsigned                    sva_done_once;
  int unsigned                    sva_dropped;

  kt_tod_cmd_path u_path (
    .pclk_i       (pclk_i),
    .prst_ni      (prst_ni),
    .write_i      (write),
    .code_i       (code),
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .servo_busy_i (servo_busy),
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

  kt_tod_cmd_sva u_sva (
    .pclk_i       (pclk_i),
    .prst_ni      (prst_ni),
    .pick_i       (pick),
    .accept_i     (accept),
    .accept_seq_i (accept_seq),
    .busy_i       (busy),
    .drop_i       (drop),
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .execute_i    (execute),
    .execute_seq_i(execute_seq),
    .copy_i       (copy),
    .first_copy_i (first_copy),
    .copy_seq_i   (copy_seq),
    .failures_o   (sva_failures),
    .done_once_o  (sva_done_once),
    .dropped_o    (sva_dropped)
  );

  int unsigned pclk_half = 8;

  initial begin
    pclk_i = 1'b0;
    forever begin
      repeat (pclk_half) #1;
      pclk_i = !pclk_i;
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  // At most one command is in flight. It is executed at most once, and ends
  // done after exactly one execution, dropped, or cut by a register reset.
  // The counter may still run a cut command that it has taken, once. The
  // watched record of the properties follows one command at a time, this
  // follows all of them.
  bit                             open;
  bit                             ended;
  logic        [KT_TOD_SEQ_W-1:0] open_seq;
  int unsigned                    open_executions;
  bit                             cut;
  logic        [KT_TOD_SEQ_W-1:0] cut_seq;
  int unsigned                    accepted;
  int unsigned                    done;
  int unsigned                    executed;
  int unsigned                    dropped;
  int unsigned                    refusals;
  int unsigned                    first_copies;

  always @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      if (open && !ended) begin
        cut     = (open_executions == 0);
        cut_seq = open_seq;
      end
      open = 1'b0;
    end else begin
      if (drop) begin
        check(open && !ended, "a drop without a command in flight");
        ended = 1'b1;
        dropped++;
      end else if (open && !ended && !busy) begin
        check(open_executions == 1, $sformatf(
              "command %0d done after %0d executions", open_seq, open_executions));
        ended = 1'b1;
        done++;
      end
      if (accept) begin
        check(!open || ended, "a command is accepted while one is in flight");
        open            = 1'b1;
        ended           = 1'b0;
        open_seq        = accept_seq;
        open_executions = 0;
        cut             = 1'b0;
        accepted++;
      end
      if (refused) refusals++;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (first_copy) first_copies++;
      if (execute) begin
        executed++;
        if (open && !ended && (execute_seq == open_seq)) begin
          open_executions++;
          check(open_executions == 1, $sformatf("command %0d executed twice", execute_seq));
        end else if (cut && (execute_seq == cut_seq)) begin
          cut = 1'b0;
        end else begin
          check(1'b0, $sformatf("command %0d executed while not in flight", execute_seq));
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // A command write is a setup phase of one pclk_i cycle. Reset changes come
  // from flops of their own clock, a time-domain reset may last a single
  // cycle of a clock much faster than pclk_i.
  always @(posedge pclk_i) begin
    #(OUT_DELAY);
    write = ($urandom_range(999) < profile.write_per_mille);
    code  = kt_tod_cmd_e'($urandom_range(7));
    pick  = ($urandom_range(3) == 0);
  end

  always @(posedge clk_i) begin
    #(OUT_DELAY);
    servo_busy = ($urandom_range(999) < profile.busy_per_mille);
  end

  initial begin
    forever begin
      @(posedge clk_i);
      if ($urandom_range(999) < profile.time_reset_per_mille) begin
        #(OUT_DELAY);
        rst_ni = 1'b0;
        repeat ($urandom_range(1, profile.reset_cycles_max)) @(posedge clk_i);
        #(OUT_DELAY);
        rst_ni = 1'b1;
      end
    end
  end

  initial begin
    forever begin
      @(posedge pclk_i);
      if ($urandom_range(999) < profile.reg_reset_per_mille) begin
        #(OUT_DELAY);
        prst_ni = 1'b0;
        repeat ($urandom_range(1, profile.reset_cycles_max)) @(posedge pclk_i);
        #(OUT_DELAY);
        prst_ni = 1'b1;
      end
    end
  end

  function automatic profile_t random_profile();
    profile_t p;
    p.pclk_half            = 2 * $urandom_range(1, 10);
    p.write_per_mille      = $urandom_range(50, 600);
    p.busy_per_mille       = $urandom_range(0, 900);
    p.time_reset_per_mille = $urandom_range(0, 8);
    p.reg_reset_per_mille  = $urandom_range(0, 4);
    p.reset_cycles_max     = $urandom_range(1, 12);
    return p;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    longint unsigned seed;
    seed = plusarg_seed();
    process::self().srandom(32'(seed));
    profile = '{
        pclk_half: 8,
        write_per_mille: 300,
        busy_per_mille: 200,
        time_reset_per_mille: 2,
        reg_reset_per_mille: 1,
        reset_cycles_max: 4
    };
    write = 1'b0;
    code = KT_TOD_CMD_NONE;
    pick = 1'b0;
    servo_busy = 1'b0;
    open = 1'b0;
    ended = 1'b0;
    cut = 1'b0;
    accepted = 0;
    done = 0;
    executed = 0;
    dropped = 0;
    refusals = 0;
    first_copies = 0;
    prst_ni = 1'b0;
    rst_ni = 1'b0;
    repeat (4) @(posedge clk_i);
    #(OUT_DELAY);
    rst_ni = 1'b1;
    @(posedge pclk_i);
    #(OUT_DELAY);
    prst_ni = 1'b1;

    for (int phase = 0; phase < PHASES; phase++) begin
      if (phase > 0) profile = random_profile();
      pclk_half = profile.pclk_half;
      repeat (PHASE_CYCLES) @(posedge clk_i);
    end

    check(sva_failures == 0, $sformatf("%0d property failures", sva_failures));
    check(done > 500, $sformatf("only %0d commands done", done));
    check(dropped > 20, $sformatf("only %0d commands dropped", dropped));
    check(sva_done_once > 100 && sva_dropped > 5, $sformatf(
          "the watched record saw %0d done, %0d dropped", sva_done_once, sva_dropped));
    $display("%s: %0d accepted, %0d done, %0d executed, %0d dropped, %0d refused, %0d first copies",
             TB_NAME, accepted, done, executed, dropped, refusals, first_copies);
    finish_test();
  end

endmodule
