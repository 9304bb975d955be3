// ============================================================================
// tb_kt_pts_channel.sv : channel frame start and stamp unit test
// ============================================================================
module tb_kt_pts_channel;
  import kt_pts_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned CHANNELS        = 2;      // transmit, receive
  localparam int unsigned N               = KT_PTS_LATENCY;
  localparam int unsigned PHASES          = 8;
  localparam int unsigned PHASE_CYCLES    = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam string       TB_NAME         = "tb_kt_pts_channel";
  // verilog_format: on

  typedef enum int {
    CLASS_C,
    CLASS_S,
    CLASS_T,
    CLASS_D,
    CLASS_E
  } class_e;

  typedef enum int {
    STATE_INIT,
    STATE_C,
    STATE_D,
    STATE_T,
    STATE_E
  } state_e;

  // Stamp as the testbench expects it
  typedef struct {
    longint unsigned due;
    logic            lane4;
    logic            unconfigured;
    logic            point_error;
  } expected_t;

  // Stimulus profile of one phase
  typedef struct {
    int unsigned start_percent;
    int unsigned gap_percent;
    int unsigned align_drop_per_mille;
    int unsigned reset_per_mille;
    logic        bypass;
    logic        configured;
  } profile_t;

  // ==========================================================================
  // Clock, reset and DUTs
  // ==========================================================================
  logic                                  clk_i;
  logic                                  rst_ni;
  logic            [  KT_PTS_TIME_W-1:0] time_value;
  kt_pts_slot_t                          tap          [CHANNELS];
  kt_pts_cfg_t                           cfg          [CHANNELS];
  logic                                  cfg_valid    [CHANNELS];
  logic                                  stamp_valid  [CHANNELS];
  logic            [  KT_PTS_TIME_W-1:0] stamp        [CHANNELS];
  kt_pts_flags_t                         stamp_flags  [CHANNELS];
  kt_pts_status_t                        status       [CHANNELS];
  int unsigned                           sva_failures [CHANNELS];

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    kt_pts_channel #(
      .RECEIVE(c == 1)
    ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .time_i       (time_value),
      .tap_i        (tap[c]),
      .cfg_i        (cfg[c]),
      .cfg_valid_i  (cfg_valid[c]),
      .cfg_update_i (1'b0),
      .stamp_valid_o(stamp_valid[c]),
      .stamp_o      (stamp[c]),
      .stamp_flags_o(stamp_flags[c]),
      .status_o     (status[c])
    );

    kt_pts_stamps_sva #(
      .RECEIVE(c == 1)
    ) u_sva (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tap_i        (tap[c]),
      .cfg_i        (cfg[c]),
      .cfg_valid_i  (cfg_valid[c]),
      .stamp_valid_i(stamp_valid[c]),
      .stamp_flags_i(stamp_flags[c]),
      .failures_o   (sva_failures[c])
    );
  end

  `include "tb_unit.svh"
  `include "tb_random.svh"

  function automatic logic chance(input int unsigned percent);
    return random_below(100) < percent;
  endfunction

  // ==========================================================================
  // Testbench model
  // ==========================================================================
  // Scrambler history (the last 58 line bits, oldest in bit 0), decoder
  // state, pending start and the stamps still due, per channel
  logic      [57:0] history         [CHANNELS];
  logic             bypass_before   [CHANNELS];
  state_e           state           [CHANNELS];
  logic             term_open       [CHANNELS];
  logic             pending         [CHANNELS];
  expected_t        pending_stamp   [CHANNELS];
  expected_t        due_queue       [CHANNELS][$];
  int unsigned      stamps_seen     [CHANNELS];
  int unsigned      repeats_seen;

  function automatic void model_reset();
    for (int c = 0; c < CHANNELS; c++) begin
      history[c]       = '0;
      bypass_before[c] = 1'b0;
      state[c]         = STATE_INIT;
      term_open[c]     = 1'b0;
      pending[c]       = 1'b0;
      due_queue[c].delete();
    end
  endfunction

  // Line bit i of the slot is s(i) = c(i) ^ s(i-39) ^ s(i-58)
  function automatic logic [63:0] scramble(input int c, input logic [63:0] clear);
    logic [121:0] line;
    line = {64'b0, history[c]};
    for (int i = 0; i < 64; i++) begin
      line[i+58] = clear[i] ^ line[i+19] ^ line[i];
    end
    return line[121:58];
  endfunction

  function automatic void draw_block(input profile_t profile, output class_e block,
                                     output logic [1:0] header, output logic [63:0] clear);
    logic [7:0] control_types[4] = '{8'h1E, 8'h2D, 8'h4B, 8'h55};
    logic [7:0] start_types[3] = '{8'h78, 8'h33, 8'h66};
    logic [7:0] term_types[8] = '{8'h87, 8'h99, 8'hAA, 8'hB4, 8'hCC, 8'hD2, 8'hE1, 8'hFF};
    int unsigned pick;
    clear  = next_random();
    header = 2'b10;
    pick   = random_below(100);
    if (pick < profile.start_percent) begin
      block      = CLASS_S;
      clear[7:0] = start_types[random_below(3)];
    end else if (pick < profile.start_percent + 40) begin
      block  = CLASS_D;
      header = 2'b01;
    end else if (pick < profile.start_percent + 60) begin
      block      = CLASS_C;
      clear[7:0] = control_types[random_below(4)];
    end else if (pick < profile.start_percent + 80) begin
      block      = CLASS_T;
      clear[7:0] = term_types[random_below(8)];
    end else if (chance(50)) begin
      block      = CLASS_E;
      clear[7:0] = 8'h00;
    end else begin
      block  = CLASS_E;
      header = chance(50) ? 2'b00 : 2'b11;
    end
  endfunction

  // Receive decoder state after a block, with a terminate in RX_D or RX_E
  // left open until the next decoded block
  function automatic logic passes_start(input int c, input class_e block);
    state_e now;
    logic   taken;
    now = state[c];
    if (term_open[c]) begin
      now = (block == CLASS_C || block == CLASS_S) ? STATE_T : STATE_E;
    end
    taken        = (block == CLASS_S) && (now inside {STATE_INIT, STATE_C, STATE_T});
    term_open[c] = 1'b0;
    case (now)
      STATE_INIT, STATE_C, STATE_T: begin
        state[c] = (block == CLASS_C) ? STATE_C : (block == CLASS_S) ? STATE_D : STATE_E;
      end
      STATE_D: begin
        if (block == CLASS_T) begin
          term_open[c] = 1'b1;
        end else begin
          state[c] = (block == CLASS_D) ? STATE_D : STATE_E;
        end
      end
      default: begin
        if (block == CLASS_T) begin
          term_open[c] = 1'b1;
        end else begin
          state[c] = (block == CLASS_C) ? STATE_C : (block == CLASS_D) ? STATE_D : STATE_E;
        end
      end
    endcase
    return taken;
  endfunction

  // One tap cycle of one channel: drive it and note the stamp it will cause
  function automatic void drive_slot(input int c, input profile_t profile, input logic align,
                                     input longint unsigned cycle, inout logic after_start);
    class_e      block;
    logic [ 1:0] header;
    logic [63:0] clear;
    logic [63:0] payload;
    logic        bypass;
    logic        valid;
    logic        start;

    valid  = !chance(profile.gap_percent);
    bypass = cfg_valid[c] && cfg[c].bypass;
    draw_block(profile, block, header, clear);
    payload = bypass ? clear : scramble(c, clear);

    tap[c].valid   = valid;
    tap[c].header  = header;
    tap[c].payload = payload;
    tap[c].mark    = 1'b0;
    tap[c].align   = align;
    tap[c].phase   = '0;

    if (valid && pending[c]) begin
      pending_stamp[c].due         = cycle + 64'(N);
      pending_stamp[c].point_error = header != 2'b01;
      due_queue[c].push_back(pending_stamp[c]);
      pending[c] = 1'b0;
    end

    start = 1'b0;
    if (valid && c == 0) begin
      start = block == CLASS_S;
    end else if (valid && align) begin
      if (after_start && block == CLASS_S) begin
        repeats_seen++;
      end
      start       = passes_start(c, block);
      after_start = block == CLASS_S;
    end

    if (start) begin
      pending[c]                    = 1'b1;
      pending_stamp[c].lane4        = clear[7:0] != 8'h78;
      pending_stamp[c].unconfigured = !cfg_valid[c];
    end

    // The restart zeroes the history after the slot of its own cycle
    if (valid) begin
      history[c] = 58'({payload, history[c]} >> 64);
    end
    if (!align || (bypass != bypass_before[c])) begin
      history[c] = '0;
    end
    if (!align && c == 1) begin
      state[c]     = STATE_INIT;
      term_open[c] = 1'b0;
      after_start  = 1'b0;
    end
    bypass_before[c] = bypass;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  // Called at the falling edge, where the outputs show the stamp sampled at
  // the next rising edge
  function automatic void check_stamps(input longint unsigned cycle);
    for (int c = 0; c < CHANNELS; c++) begin
      if (due_queue[c].size() != 0 && due_queue[c][0].due == cycle) begin
        expected_t expected;
        expected = due_queue[c].pop_front();
        check(stamp_valid[c] === 1'b1,
              $sformatf("channel %0d: no stamp in cycle %0d", c, cycle));
        check({stamp_flags[c].lane4, stamp_flags[c].unconfigured, stamp_flags[c].point_error}
                  === {expected.lane4, expected.unconfigured, expected.point_error},
              $sformatf("channel %0d: flags %b in cycle %0d", c, stamp_flags[c], cycle));
        stamps_seen[c]++;
      end else if (stamp_valid[c] !== 1'b0) begin
        check(1'b0, $sformatf("channel %0d: unexpected stamp in cycle %0d", c, cycle));
      end
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic run_phase(input profile_t profile, inout longint unsigned cycle);
    logic align[CHANNELS];
    logic after_start;
    after_start = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      align[c] = 1'b1;
    end

    for (int step = 0; step < PHASE_CYCLES; step++) begin
      @(negedge clk_i);
      check_stamps(cycle);

      // The new configuration goes with the first slot of the phase
      if (step == 0) begin
        for (int c = 0; c < CHANNELS; c++) begin
          cfg[c]        = '0;
          cfg[c].bypass = profile.bypass;
          cfg_valid[c]  = profile.configured;
        end
      end

      if (random_below(1000) < profile.reset_per_mille) begin
        rst_ni = 1'b0;
        model_reset();
        after_start = 1'b0;
      end else begin
        rst_ni = 1'b1;
      end

      for (int c = 0; c < CHANNELS; c++) begin
        if (random_below(1000) < profile.align_drop_per_mille) begin
          align[c] = !align[c];
        end else if (!align[c] && chance(30)) begin
          align[c] = 1'b1;
        end
        if (chance(1)) begin
          cfg_valid[c] = !cfg_valid[c];
        end
        if (rst_ni) begin
          drive_slot(c, profile, align[c], cycle, after_start);
        end else begin
          tap[c] = '0;
        end
      end

      time_value = time_value + 64'd167772;
      cycle++;
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    profile_t        profile;
    longint unsigned cycle;

    rand_state   = 64'h9E37_79B9_7F4A_7C15 ^ plusarg_seed();
    time_value   = '0;
    repeats_seen = 0;
    cycle        = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      tap[c]         = '0;
      cfg[c]         = '0;
      cfg_valid[c]   = 1'b0;
      stamps_seen[c] = 0;
    end
    model_reset();
    reset_for(4);

    for (int phase = 0; phase < PHASES; phase++) begin
      profile.start_percent        = (phase % 2 == 0) ? 15 : 45;
      profile.gap_percent          = (phase % 4 < 2) ? 0 : 20;
      profile.align_drop_per_mille = (phase < 4) ? 2 : 20;
      profile.reset_per_mille      = (phase >= 6) ? 5 : 0;
      profile.bypass               = phase % 3 == 1;
      profile.configured           = phase % 4 != 3;
      run_phase(profile, cycle);
    end

    // Drain what is still in flight
    repeat (N + 2) begin
      @(negedge clk_i);
      check_stamps(cycle);
      for (int c = 0; c < CHANNELS; c++) begin
        tap[c] = '0;
      end
      cycle++;
    end

    for (int c = 0; c < CHANNELS; c++) begin
      check(due_queue[c].size() == 0,
            $sformatf("channel %0d: %0d stamps never came", c, due_queue[c].size()));
      check(stamps_seen[c] > 100, $sformatf("channel %0d: only %0d stamps", c, stamps_seen[c]));
      check(sva_failures[c] == 0,
            $sformatf("channel %0d: %0d property failures", c, sva_failures[c]));
    end
    $display("%s: stamps %0d and %0d, %0d starts right after a start", TB_NAME, stamps_seen[0],
             stamps_seen[1], repeats_seen);
    check(repeats_seen > 10, $sformatf("only %0d starts right after a start", repeats_seen));
    finish_test();
  end

endmodule
