// ============================================================================
// tb_kt_delay_line.sv : delay line unit test
// ============================================================================
module tb_kt_delay_line;
  import kt_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned DEPTH           = KT_DELAY_STAGES;
  localparam int unsigned PHASES          = 6;
  localparam int unsigned PHASE_CYCLES    = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam string       TB_NAME         = "tb_kt_delay_line";
  // verilog_format: on

  typedef struct {
    longint unsigned cycle;
    kt_beat_t        beat;
  } entry_t;

  // Stimulus profile of one phase
  typedef struct {
    int unsigned valid_percent;
    int unsigned reset_per_mille;
    int unsigned flag_percent;
  } profile_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                        clk_i;
  logic                        rst_ni;
  kt_beat_t                    beat_i;
  kt_beat_t                    stage_o      [1:DEPTH];
  logic        [KT_DATA_W-1:0] watch;
  int unsigned                 sva_failures;

  kt_delay_line #(
    .DEPTH(DEPTH)
  ) u_dut (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .beat_i (beat_i),
    .stage_o(stage_o)
  );

  kt_delay_line_sva #(
    .DEPTH(DEPTH)
  ) u_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .beat_i    (beat_i),
    .stage_i   (stage_o),
    .watch_i   (watch),
    .failures_o(sva_failures)
  );

  `include "tb_unit.svh"

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // xorshift64, so every simulator draws the same stimulus from a seed
  logic [63:0] rng_state;

  function automatic logic [63:0] draw64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned draw_below(input int unsigned limit);
    return int'(draw64() % 64'(limit));
  endfunction

  function automatic logic chance(input int unsigned percent);
    return draw_below(100) < percent;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  // Every word that enters is queued with its cycle. The word in the last
  // stage must be the oldest one queued, and must have entered exactly DEPTH
  // cycles before.
  entry_t          expected      [$];
  longint unsigned cycle;
  int unsigned     watch_entered;
  int unsigned     watch_left;
  int unsigned     full_cycles;

  function automatic int unsigned valid_stages();
    int unsigned count;
    count = 0;
    for (int unsigned j = 1; j <= DEPTH; j++) begin
      count += int'(stage_o[j].valid);
    end
    return count;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected.delete();
    end else begin
      if (valid_stages() == DEPTH) begin
        full_cycles++;
      end

      if (stage_o[DEPTH].valid) begin
        if (expected.size() == 0) begin
          check(1'b0, "word left that never entered");
        end else begin
          entry_t head;
          head = expected.pop_front();
          check(cycle - head.cycle == longint'(DEPTH), $sformatf(
                "latency %0d, expected %0d", cycle - head.cycle, DEPTH));
          check(stage_o[DEPTH] == head.beat, $sformatf(
                "word %p left as %p", head.beat, stage_o[DEPTH]));
          if (stage_o[DEPTH].data == watch) begin
            watch_left++;
          end
        end
      end

      if ((expected.size() != 0) && (cycle - expected[0].cycle > longint'(DEPTH))) begin
        check(1'b0, "word dropped");
        void'(expected.pop_front());
      end

      if (beat_i.valid) begin
        expected.push_back('{cycle: cycle, beat: beat_i});
        if (beat_i.data == watch) begin
          watch_entered++;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Any beat pattern is legal here, so control bits are drawn independently
  // of frame structure. Data never equals the watched value, except for one
  // word placed at a random cycle after each reset.
  function automatic kt_beat_t random_beat(input profile_t profile);
    kt_beat_t beat;
    beat.valid = chance(profile.valid_percent);
    beat.sof   = chance(profile.flag_percent);
    beat.data  = draw64();
    beat.keep  = 8'(draw64());
    beat.last  = chance(profile.flag_percent);
    beat.err   = chance(profile.flag_percent);
    while (beat.data == watch) begin
      beat.data = draw64();
    end
    return beat;
  endfunction

  // Reset is released on a falling edge. A release right after a rising edge
  // would be seen by some simulators in that edge's assertion evaluation,
  // while the sampled values still belong to the reset cycle.
  task automatic apply_reset(input int unsigned cycles);
    rst_ni <= 1'b0;
    beat_i <= '0;
    repeat (cycles) @(posedge clk_i);
    watch <= draw64();
    @(posedge clk_i);
    @(negedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
  endtask

  task automatic run_phase(input profile_t profile);
    int unsigned watch_cycle;
    watch_cycle = draw_below(PHASE_CYCLES / 2);
    for (int unsigned step = 0; step < PHASE_CYCLES; step++) begin
      kt_beat_t beat;
      beat = random_beat(profile);
      if (step == watch_cycle) begin
        beat.valid = 1'b1;
        beat.data  = watch;
      end
      beat_i <= beat;
      @(posedge clk_i);
      if ((step > watch_cycle + DEPTH) && (draw_below(1000) < profile.reset_per_mille)) begin
        apply_reset(1 + draw_below(3));
        watch_cycle = step + 1 + draw_below(PHASE_CYCLES / 4);
      end
    end
    beat_i <= '0;
    repeat (DEPTH + 2) @(posedge clk_i);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  profile_t profiles[PHASES];

  initial begin
    longint unsigned seed;
    seed          = plusarg_seed();
    rng_state     = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    cycle         = 0;
    watch_entered = 0;
    watch_left    = 0;
    full_cycles   = 0;
    watch         = draw64();
    beat_i        = '0;
    rst_ni        = 1'b0;

    // Dense, sparse, saturated, flag-heavy and reset-heavy traffic
    // verilog_format: off
    profiles[0] = '{valid_percent:  50, reset_per_mille:  0, flag_percent: 20};
    profiles[1] = '{valid_percent:  10, reset_per_mille:  0, flag_percent: 20};
    profiles[2] = '{valid_percent: 100, reset_per_mille:  0, flag_percent: 20};
    profiles[3] = '{valid_percent:  90, reset_per_mille:  0, flag_percent: 80};
    profiles[4] = '{valid_percent:  70, reset_per_mille:  8, flag_percent: 30};
    profiles[5] = '{valid_percent:  95, reset_per_mille: 20, flag_percent: 50};
    // verilog_format: on

    apply_reset(3);
    foreach (profiles[index]) begin
      run_phase(profiles[index]);
      apply_reset(2);
    end

    // The stimulus must have filled the line and moved the watched value
    check(full_cycles > 0, "the line was never full");
    check(watch_entered > 0, "the watched value never entered");
    check(watch_left == watch_entered, $sformatf(
          "watched value entered %0d times, left %0d", watch_entered, watch_left));
    check(sva_failures == 0, $sformatf("%0d property failures", sva_failures));
    finish_test();
  end

endmodule
