// ============================================================================
// tb_kt_cdc_mirror.sv : clock-crossing wrappers unit test
// ============================================================================
module tb_kt_cdc_mirror;

  // Clock periods and waits are drawn at run time and are never zero.
  /* verilator lint_off ZERODLY */

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned WIDTH           = 16;
  localparam int unsigned SYNC_WIDTH      = 4;
  localparam logic [SYNC_WIDTH-1:0] SYNC_RESET = 4'b1010;
  localparam int unsigned BUSY_TRIPS      = 100;
  localparam int unsigned RANDOM_PHASES   = 6;
  localparam int unsigned SYNC_CYCLES     = 3000;
  localparam int unsigned RESET_TRIALS    = 200;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam string       TB_NAME         = "tb_kt_cdc_mirror";
  // verilog_format: on

  // The late synchronizer model takes each change at one of two edges, so
  // the model below follows the outputs of the mirror's own synchronizers
  // and the level synchronizer is allowed either lag.
`ifdef TB_LATE_SYNC
  localparam bit LATE_SYNC = 1'b1;
`else
  localparam bit LATE_SYNC = 1'b0;
`endif

  // Destination edges after a source reset by which dst_valid_o is low; the
  // late model may add one at the synchronizer that carries the peer state
  localparam int unsigned VALID_FALL_EDGES = LATE_SYNC ? 4 : 3;

  // One phase: half periods of both clocks and the mean number of reset
  // pulses on each side in ten round trips
  typedef struct {
    int unsigned src_half;
    int unsigned dst_half;
    int unsigned reset_rate;
  } phase_t;

  // ==========================================================================
  // Reference clock, synchronizers under test
  // ==========================================================================
  // clk_i and rst_ni of the shared include drive the level and reset
  // synchronizers and count the watchdog.
  logic                  clk_i;
  logic                  rst_ni;
  logic [SYNC_WIDTH-1:0] level_d;
  logic [SYNC_WIDTH-1:0] level_q;
  logic                  async_rst_n;
  logic                  async_rst_sync_n;

  kt_cdc_sync #(
    .WIDTH      (SYNC_WIDTH),
    .RESET_VALUE(SYNC_RESET)
  ) u_level_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (level_d),
    .q_o   (level_q)
  );

  kt_cdc_reset_sync u_reset_sync (
    .clk_i (clk_i),
    .rst_ni(async_rst_n),
    .rst_no(async_rst_sync_n)
  );

  `include "tb_unit.svh"
  `include "tb_random.svh"

  // ==========================================================================
  // Mirror under test
  // ==========================================================================
  logic                    src_clk;
  logic                    src_rst_n;
  logic        [WIDTH-1:0] src_data;
  logic                    dst_clk;
  logic                    dst_rst_n;
  logic        [WIDTH-1:0] dst_data;
  logic                    dst_valid;
  logic                    dst_update;
  logic        [WIDTH-1:0] watch;
  int unsigned             sva_failures;

  kt_cdc_mirror #(
    .WIDTH(WIDTH)
  ) u_dut (
    .src_clk_i   (src_clk),
    .src_rst_ni  (src_rst_n),
    .src_data_i  (src_data),
    .dst_clk_i   (dst_clk),
    .dst_rst_ni  (dst_rst_n),
    .dst_data_o  (dst_data),
    .dst_valid_o (dst_valid),
    .dst_update_o(dst_update)
  );

  // The property harness counts synchronizer edges as the wrapper takes
  // them, so the late runs check the handshake below instead
  if (!LATE_SYNC) begin : g_sva
    kt_cdc_mirror_sva #(
      .WIDTH(WIDTH)
    ) u_sva (
      .src_clk_i       (src_clk),
      .src_rst_ni      (src_rst_n),
      .src_data_i      (src_data),
      .dst_clk_i       (dst_clk),
      .dst_rst_ni      (dst_rst_n),
      .dst_data_i      (dst_data),
      .dst_valid_i     (dst_valid),
      .dst_update_i    (dst_update),
      .src_local_rst_ni(u_dut.src_rst_n),
      .dst_local_rst_ni(u_dut.dst_rst_n),
      .load_i          (u_dut.load),
      .copy_i          (u_dut.copy),
      .req_i           (u_dut.req_q),
      .ack_i           (u_dut.ack_q),
      .bundle_i        (u_dut.bundle_q),
      .copy_data_i     (u_dut.data_q),
      .watch_i         (watch),
      .failures_o      (sva_failures)
    );
  end else begin : g_late_handshake
    // A new bundle is loaded only once the last one was taken
    always @(posedge src_clk) begin
      if (u_dut.src_rst_n && u_dut.load) begin
        check(u_dut.req_q == u_dut.ack_q, "bundle loaded before the last one was copied");
      end
    end
    assign sva_failures = 0;
  end

  // ==========================================================================
  // Mirror clocks
  // ==========================================================================
  // Half periods are read at every toggle, so a phase can change them while
  // both sides are held in reset. The first phase has equal clocks with
  // their edges together.
  int unsigned src_half = 50;
  int unsigned dst_half = 50;

  initial begin
    src_clk = 1'b0;
    forever #(src_half) src_clk = !src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    forever #(dst_half) dst_clk = !dst_clk;
  end

  // A copy is followed by the next within three periods of each clock.
  // Four of each are allowed, and six after a reset release, which adds the
  // two edges of the other side's reset synchronizer. A copy reaches the
  // outputs four destination periods after it is taken.
  // The late model adds one period of its clock at each synchronizer: the
  // request and acknowledge on a round trip, and the two reset synchronizers
  // on a release.
  function automatic longint round_trip();
    return (LATE_SYNC ? 64'd10 : 64'd8) * (longint'(src_half) + longint'(dst_half));
  endfunction

  function automatic longint land_time();
    return 64'd8 * longint'(dst_half);
  endfunction

  function automatic longint release_time();
    return (LATE_SYNC ? 64'd16 : 64'd12) * (longint'(src_half) + longint'(dst_half)) + land_time();
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // The model steps the same handshake and output stage on the same edges
  // from the ports alone. Simulation has no metastability, so the mirror
  // must match it cycle for cycle. With the late synchronizer model the
  // local resets, the peer state and the handshake's load and copy are
  // taken from the mirror, and the data path and output stage must still
  // match cycle for cycle.
  logic [      1:0] model_src_peer_q;
  logic [      1:0] model_dst_peer_q;
  logic             model_src_rst_n;
  logic             model_dst_rst_n;
  logic             model_req_q;
  logic [      1:0] model_ack_pipe_q;
  logic             model_load;
  logic [WIDTH-1:0] model_bundle_q;
  logic [      1:0] model_req_pipe_q;
  logic             model_ack_q;
  logic             model_copy;
  logic             model_update_q;
  logic [WIDTH-1:0] model_data_q;
  logic [      1:0] model_alive_q;
  logic             model_alive;
  logic [      2:0] model_commit_q;
  logic             model_commit;
  logic [WIDTH-1:0] model_hold_q;
  logic [WIDTH-1:0] model_out_data_q;
  logic             model_out_valid_q;
  logic             model_out_update_q;

  always_ff @(posedge src_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      model_src_peer_q <= '0;
    end else begin
      model_src_peer_q <= {model_src_peer_q[0], 1'b1};
    end
  end

  always_ff @(posedge dst_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      model_dst_peer_q <= '0;
    end else begin
      model_dst_peer_q <= {model_dst_peer_q[0], 1'b1};
    end
  end

  assign model_src_rst_n = LATE_SYNC ? u_dut.src_rst_n : (src_rst_n && model_src_peer_q[1]);
  assign model_dst_rst_n = LATE_SYNC ? u_dut.dst_rst_n : (dst_rst_n && model_dst_peer_q[1]);
  assign model_alive     = LATE_SYNC ? u_dut.u_peer_alive_sync.q_o : model_alive_q[1];
  assign model_load      = LATE_SYNC ? u_dut.load : (model_ack_pipe_q[1] == model_req_q);
  assign model_copy      = LATE_SYNC ? u_dut.copy : (model_req_pipe_q[1] != model_ack_q);
  assign model_commit    = model_commit_q[2] && model_alive;

  always_ff @(posedge src_clk or negedge model_src_rst_n) begin
    if (!model_src_rst_n) begin
      model_req_q      <= 1'b0;
      model_ack_pipe_q <= '0;
    end else begin
      model_ack_pipe_q <= {model_ack_pipe_q[0], model_ack_q};
      if (model_load) begin
        model_req_q    <= !model_req_q;
        model_bundle_q <= src_data;
      end
    end
  end

  always_ff @(posedge dst_clk or negedge model_dst_rst_n) begin
    if (!model_dst_rst_n) begin
      model_req_pipe_q <= '0;
      model_ack_q      <= 1'b0;
      model_update_q   <= 1'b0;
    end else begin
      model_req_pipe_q <= {model_req_pipe_q[0], model_req_q};
      model_update_q   <= model_copy;
      if (model_copy) begin
        model_ack_q  <= !model_ack_q;
        model_data_q <= model_bundle_q;
      end
    end
  end

  // Output stage, which only the destination reset clears
  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      model_alive_q      <= '0;
      model_commit_q     <= '0;
      model_out_valid_q  <= 1'b0;
      model_out_update_q <= 1'b0;
    end else begin
      model_alive_q      <= {model_alive_q[0], model_dst_peer_q[1]};
      model_commit_q     <= {model_commit_q[1:0], model_update_q};
      model_out_update_q <= model_commit;
      if (!model_alive) begin
        model_out_valid_q <= 1'b0;
      end else if (model_commit) begin
        model_out_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge dst_clk) begin
    if (model_update_q) begin
      model_hold_q <= model_data_q;
    end
    if (model_commit) begin
      model_out_data_q <= model_hold_q;
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  // Every value seen at a source edge since the last reset is kept, and each
  // load of the model is queued until the mirror shows its copy. A fast
  // sender can load two more values before the update is seen, so up to
  // three loads can be queued then. A source reset does not reach the
  // outputs at once, so the values and loads before it are kept apart as
  // stale for three destination edges, and an update in that time may take
  // the oldest stale load.
  bit                          seen_values    [logic [WIDTH-1:0]];
  bit                          stale_values   [logic [WIDTH-1:0]];
  logic            [WIDTH-1:0] model_loads    [$];
  logic            [WIDTH-1:0] stale_loads    [$];
  logic                        copy_seen;
  logic                        update_before;
  logic            [WIDTH-1:0] data_before;
  logic                        valid_before;
  logic                        stale;
  int unsigned                 src_reset_edges;
  longint                      deadline;
  longint unsigned             updates;
  longint unsigned             stale_updates;
  longint unsigned             watch_copies;
  longint unsigned             latency_checks;
  longint unsigned             busy_resets;

  // A destination reset starts over at once
  always @(negedge dst_rst_n) begin
    busy_resets += longint'(model_loads.size() != 0);
    seen_values.delete();
    stale_values.delete();
    model_loads.delete();
    stale_loads.delete();
    copy_seen = 1'b0;
    stale     = 1'b0;
    #1;
    check(!dst_valid, "dst_valid_o high just after a destination reset was asserted");
  end

  // A source reset makes the current values stale
  always @(negedge src_rst_n) begin
    busy_resets += longint'(model_loads.size() != 0);
    foreach (seen_values[value]) begin
      stale_values[value] = 1'b1;
    end
    foreach (model_loads[index]) begin
      stale_loads.push_back(model_loads[index]);
    end
    seen_values.delete();
    model_loads.delete();
    stale           = dst_rst_n;
    src_reset_edges = 0;
  end

  always @(posedge src_rst_n or posedge dst_rst_n) begin
    if (deadline < $time + release_time()) begin
      deadline = $time + release_time();
    end
  end

  always @(posedge src_clk) begin
    if (model_src_rst_n) begin
      seen_values[src_data] = 1'b1;
      if (model_load) begin
        model_loads.push_back(src_data);
      end
    end
  end

  // Outputs are read at the destination edge, with the values of the cycle
  // that ends there.
  always @(posedge dst_clk) begin
    check(dst_valid === model_out_valid_q, $sformatf(
          "dst_valid_o %b, model %b", dst_valid, model_out_valid_q));
    check(dst_update === model_out_update_q, $sformatf(
          "dst_update_o %b, model %b", dst_update, model_out_update_q));
    if (model_out_valid_q) begin
      check(dst_data === model_out_data_q, $sformatf(
            "dst_data_o %h, model %h", dst_data, model_out_data_q));
    end

    if (src_reset_edges <= VALID_FALL_EDGES) begin
      src_reset_edges++;
    end
    if (!dst_rst_n || (!src_rst_n && src_reset_edges > VALID_FALL_EDGES)) begin
      check(!dst_valid, "dst_valid_o high in reset");
    end

    if (dst_update) begin
      updates++;
      check(!update_before, "dst_update_o high in two cycles in a row");
      check(dst_valid, "dst_update_o without dst_valid_o");
      check(seen_values.exists(dst_data) || (stale && stale_values.exists(dst_data)), $sformatf(
            "copy %h was never on src_data_i since the last reset", dst_data));
      if (stale && stale_loads.size() != 0) begin
        logic [WIDTH-1:0] loaded;
        loaded = stale_loads.pop_front();
        stale_updates++;
        check(dst_data === loaded, $sformatf("copy %h, stale load %h", dst_data, loaded));
      end else if (model_loads.size() == 0 || model_loads.size() > 3) begin
        check(1'b0, $sformatf("update with %0d loads outstanding", model_loads.size()));
        model_loads.delete();
      end else begin
        logic [WIDTH-1:0] loaded;
        loaded = model_loads.pop_front();
        check(dst_data === loaded, $sformatf("copy %h, loaded %h", dst_data, loaded));
      end
      if (dst_data == watch) begin
        watch_copies++;
      end
      copy_seen = 1'b1;

      // A stale copy can land after a release, which sets the later bound
      if (deadline < $time + round_trip()) begin
        deadline = $time + round_trip();
      end
    end else begin
      check(dst_valid === copy_seen || (stale && !dst_valid), $sformatf(
            "dst_valid_o %b with %0s copy since reset", dst_valid, copy_seen ? "a" : "no"));
      if (valid_before && dst_valid) begin
        check(dst_data === data_before, "dst_data_o changed without dst_update_o");
      end
    end

    // A source reset clears dst_valid_o by its third destination edge, and
    // no stale copy can land after that
    if (stale && src_reset_edges > VALID_FALL_EDGES) begin
      check(!dst_valid, $sformatf("dst_valid_o high %0d destination edges after a source reset",
                                  VALID_FALL_EDGES + 1));
      stale     = 1'b0;
      copy_seen = 1'b0;
      stale_values.delete();
      stale_loads.delete();
    end

    // Copy latency while both sides run
    if (src_rst_n && dst_rst_n) begin
      latency_checks++;
      if ($time > deadline) begin
        check(1'b0, $sformatf("no copy by %0d, round trip %0d", deadline, round_trip()));
        deadline = $time + round_trip();
      end
    end

    update_before = dst_update;
    data_before   = dst_data;
    valid_before  = dst_valid;
  end

  // ==========================================================================
  // Mirror stimulus
  // ==========================================================================
  // Data and resets change just after a rising edge of their own clock, as a
  // flop of that domain would drive them.
  logic                        busy;
  longint unsigned             src_pulses;
  longint unsigned             dst_pulses;
  longint unsigned             short_pulses;
  int unsigned                 reset_rate;
  logic            [WIDTH-1:0] quiet_value;

  function automatic logic [WIDTH-1:0] random_data();
    if (random_below(8) == 0) begin
      return watch;
    end
    return WIDTH'(next_random());
  endfunction

  always @(posedge src_clk) begin
    src_data <= busy ? random_data() : quiet_value;
  end

  // Pulse length in cycles, a quarter of them one cycle long
  function automatic int unsigned pulse_cycles();
    if (random_below(4) == 0) begin
      return 1;
    end
    return 1 + random_below(4);
  endfunction

  // A pulse starts in a cycle with the chance that gives reset_rate pulses
  // in ten round trips
  function automatic logic start_pulse(input int unsigned half);
    return random_below(10 * int'(round_trip() / longint'(2 * half))) < reset_rate;
  endfunction

  task automatic src_resets();
    while (busy) begin
      @(posedge src_clk);
      if (busy && start_pulse(src_half)) begin
        int unsigned cycles;
        cycles = pulse_cycles();
        src_rst_n <= 1'b0;
        repeat (cycles) @(posedge src_clk);
        src_rst_n <= 1'b1;
        src_pulses++;
        short_pulses += longint'(cycles == 1);
      end
    end
  endtask

  task automatic dst_resets();
    while (busy) begin
      @(posedge dst_clk);
      if (busy && start_pulse(dst_half)) begin
        int unsigned cycles;
        cycles = pulse_cycles();
        dst_rst_n <= 1'b0;
        repeat (cycles) @(posedge dst_clk);
        dst_rst_n <= 1'b1;
        dst_pulses++;
        short_pulses += longint'(cycles == 1);
      end
    end
  endtask

  // Both sides are held in reset while the clocks change, then released in
  // a random order.
  task automatic start_phase(input phase_t phase);
    @(posedge src_clk);
    src_rst_n <= 1'b0;
    @(posedge dst_clk);
    dst_rst_n <= 1'b0;
    @(posedge dst_clk);
    src_half   = phase.src_half;
    dst_half   = phase.dst_half;
    watch      = WIDTH'(next_random());
    reset_rate = phase.reset_rate;
    repeat (2) @(posedge src_clk);
    repeat (2) @(posedge dst_clk);
    if (random_below(2) == 0) begin
      @(posedge src_clk);
      src_rst_n <= 1'b1;
      repeat (random_below(4)) @(posedge dst_clk);
      dst_rst_n <= 1'b1;
    end else begin
      @(posedge dst_clk);
      dst_rst_n <= 1'b1;
      repeat (random_below(4)) @(posedge src_clk);
      src_rst_n <= 1'b1;
    end
  endtask

  // Busy part with random data and resets, then a quiet part in which the
  // copy must reach the last source value within two round trips and the
  // four destination periods of the output stage.
  task automatic run_phase(input phase_t phase);
    logic [WIDTH-1:0] final_value;
    $display("%s: phase with half periods %0d and %0d, %0d resets in ten round trips", TB_NAME,
             phase.src_half, phase.dst_half, phase.reset_rate);
    start_phase(phase);
    busy = 1'b1;
    fork
      src_resets();
      dst_resets();
      #(BUSY_TRIPS * round_trip()) busy = 1'b0;
    join

    // Quiet part
    @(posedge src_clk);
    src_rst_n <= 1'b1;
    @(posedge dst_clk);
    dst_rst_n <= 1'b1;
    @(negedge src_clk);
    final_value = WIDTH'(next_random());
    quiet_value = final_value;
    @(posedge src_clk);
    #(2 * round_trip() + land_time());
    check(dst_valid, "no valid copy two round trips after the data settled");
    check(dst_data === final_value, $sformatf(
          "copy %h two round trips after src_data_i settled at %h", dst_data, final_value));
  endtask

  // ==========================================================================
  // Level synchronizer
  // ==========================================================================
  // Two stages: the output at an edge is the input two edges before, and the
  // reset value while rst_ni is low. A late synchronizer may show any bit of
  // the input three edges before instead.
  logic [SYNC_WIDTH-1:0] level_pipe[3];
  longint unsigned       level_late;
  longint unsigned       level_on_time;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_pipe[0] <= SYNC_RESET;
      level_pipe[1] <= SYNC_RESET;
      level_pipe[2] <= SYNC_RESET;
    end else begin
      level_pipe[0] <= level_d;
      level_pipe[1] <= level_pipe[0];
      level_pipe[2] <= level_pipe[1];
    end
  end

  function automatic logic level_ok(input logic [SYNC_WIDTH-1:0] q);
    for (int i = 0; i < SYNC_WIDTH; i++) begin
      if (q[i] !== level_pipe[1][i] && !(LATE_SYNC && q[i] === level_pipe[2][i])) begin
        return 1'b0;
      end
      if (level_pipe[1][i] !== level_pipe[2][i]) begin
        if (q[i] === level_pipe[1][i]) begin
          level_on_time++;
        end else begin
          level_late++;
        end
      end
    end
    return 1'b1;
  endfunction

  task automatic run_level_sync();
    rst_ni  = 1'b1;
    level_d = '0;
    #1;
    reset_for(2);
    for (int unsigned cycle = 0; cycle < SYNC_CYCLES; cycle++) begin
      @(negedge clk_i);
      check(level_ok(level_q), $sformatf(
            "level synchronizer %b, expected %b", level_q, level_pipe[1]));
      level_d = SYNC_WIDTH'(next_random());
      if (random_below(100) == 0) begin
        rst_ni = 1'b0;
        #1;
        check(level_q === SYNC_RESET, "level synchronizer not cleared at once");
        repeat (1 + random_below(3)) @(negedge clk_i);
        check(level_q === SYNC_RESET, "level synchronizer left its reset value in reset");
        rst_ni = 1'b1;
      end
    end
  endtask

  // ==========================================================================
  // Reset synchronizer
  // ==========================================================================
  // The reset is asserted and released away from the clock edges, sometimes
  // for less than one cycle. rst_no must fall at once and rise on the second
  // rising edge after the release.
  task automatic run_reset_sync();
    async_rst_n = 1'b1;
    #1;
    async_rst_n = 1'b0;
    #1;
    check(!async_rst_sync_n, "reset synchronizer not asserted at once");
    for (int unsigned trial = 0; trial < RESET_TRIALS; trial++) begin
      int unsigned hold;
      @(posedge clk_i);
      #(1 + random_below(2 * CLK_HALF - 1));
      async_rst_n = 1'b0;
      #1;
      check(!async_rst_sync_n, "reset synchronizer not asserted at once");
      hold = (random_below(4) == 0) ? 1 : 1 + random_below(6 * CLK_HALF);
      #(hold);
      check(!async_rst_sync_n, "reset synchronizer released while rst_ni is low");
      while (($time % 64'(CLK_HALF)) == 0) begin
        #1;
      end
      async_rst_n = 1'b1;
      @(posedge clk_i);
      #1;
      check(!async_rst_sync_n, "reset synchronizer released on the first edge");
      @(posedge clk_i);
      #1;
      if (LATE_SYNC && !async_rst_sync_n) begin
        @(posedge clk_i);
        #1;
      end
      check(async_rst_sync_n, "reset synchronizer not released on the second edge");
      repeat (random_below(4)) @(posedge clk_i);
      #1;
      check(async_rst_sync_n, "reset synchronizer asserted without a reset");
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  phase_t phases[$];

  initial begin
    longint unsigned seed;
    seed            = plusarg_seed();
    rand_state      = 64'h2545_F491_4F6C_DD1D ^ 64'(seed);
    busy            = 1'b0;
    updates         = 0;
    stale_updates   = 0;
    watch_copies    = 0;
    latency_checks  = 0;
    busy_resets     = 0;
    src_pulses      = 0;
    dst_pulses      = 0;
    short_pulses    = 0;
    copy_seen       = 1'b0;
    stale           = 1'b0;
    src_reset_edges = VALID_FALL_EDGES + 1;
    update_before   = 1'b0;
    valid_before    = 1'b0;
    deadline        = 0;
    watch           = '0;
    quiet_value     = '0;
    src_rst_n       = 1'b1;
    dst_rst_n       = 1'b1;
    #1;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;

    // Equal clocks with edges together, close ratios, the source far faster
    // and far slower, then random ratios
    // verilog_format: off
    phases.push_back('{src_half:  50, dst_half:  50, reset_rate: 0});
    phases.push_back('{src_half:  50, dst_half:  50, reset_rate: 4});
    phases.push_back('{src_half:  50, dst_half:  51, reset_rate: 1});
    phases.push_back('{src_half: 101, dst_half: 100, reset_rate: 2});
    phases.push_back('{src_half:   3, dst_half: 300, reset_rate: 1});
    phases.push_back('{src_half:   5, dst_half:  97, reset_rate: 5});
    phases.push_back('{src_half: 300, dst_half:   3, reset_rate: 1});
    phases.push_back('{src_half:  89, dst_half:   4, reset_rate: 5});
    phases.push_back('{src_half:  37, dst_half:  37, reset_rate: 2});
    // verilog_format: on
    for (int unsigned index = 0; index < RANDOM_PHASES; index++) begin
      phase_t phase;
      phase.src_half   = 2 + random_below(150);
      phase.dst_half   = 2 + random_below(150);
      phase.reset_rate = random_below(6);
      phases.push_back(phase);
    end

    fork
      run_level_sync();
      run_reset_sync();
      begin
        foreach (phases[index]) begin
          run_phase(phases[index]);
        end
      end
    join

    // The stimulus must have reached what the checks are about
    check(updates > 1000, $sformatf("only %0d copies", updates));
    check(watch_copies > 0, "the watched value was never copied");
    check(src_pulses > 10 && dst_pulses > 10, $sformatf(
          "only %0d source and %0d destination reset pulses", src_pulses, dst_pulses));
    check(short_pulses > 0, "no one-cycle reset pulse");
    check(busy_resets > 0, "no reset while a load was waiting for its copy");
    check(stale_updates > 0, "no copy landed between a source reset and the fall of dst_valid_o");
    check(latency_checks > 0, "the copy latency was never checked");
    check(sva_failures == 0, $sformatf("%0d property failures", sva_failures));
    check(level_on_time > 0 && (level_late > 0 || !LATE_SYNC), $sformatf(
          "level synchronizer changes: %0d after two edges, %0d after three", level_on_time,
          level_late));
    $display("%s: %0d copies (%0d after a source reset), %0d and %0d reset pulses (%0d one cycle long, %0d during a load)",
             TB_NAME, updates, stale_updates, src_pulses, dst_pulses, short_pulses, busy_resets);
    finish_test();
  end

  /* verilator lint_on ZERODLY */

endmodule
