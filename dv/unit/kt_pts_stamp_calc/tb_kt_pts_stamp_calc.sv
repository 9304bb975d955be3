// ============================================================================
// tb_kt_pts_stamp_calc.sv : stamp arithmetic unit test
// ============================================================================
module tb_kt_pts_stamp_calc;
  import kt_pts_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned LATENCY         = 7;      // point_valid_i to stamp_valid_o
  localparam int unsigned CHANNELS        = 2;      // transmit, receive
  localparam int unsigned SLOTS           = 80;
  localparam int unsigned LOG_DEPTH       = 32;     // cycles of control and count kept
  localparam int unsigned SWEEP_PATTERNS  = 4;
  localparam int unsigned PHASE_CYCLES    = 6000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam longint      UI_NUMERATOR    = 32;     // UI in ns
  localparam longint      UI_DENOMINATOR  = 825;
  localparam string       TB_NAME         = "tb_kt_pts_stamp_calc";
  localparam int unsigned POINT_W         = $bits(kt_pts_point_t);
  // verilog_format: on

  // Group patterns of the directed sweep
  typedef enum int {
    PATTERN_NONE,
    PATTERN_BEFORE,
    PATTERN_POINT,
    PATTERN_AFTER
  } pattern_e;

  // Random traffic profile
  typedef struct {
    int unsigned point_percent;
    int unsigned ctrl_percent;
    int unsigned reset_per_mille;
  } profile_t;

  // Point as the testbench drew it
  typedef struct {
    longint        due;
    longint        block_edge;
    logic [63:0]   time_value;
    int            delay;
    logic          fec;
    int unsigned   slot;
    int unsigned   phase;
    kt_pts_flags_t flags;
  } expected_t;

  // ==========================================================================
  // Clock, reset and DUTs
  // ==========================================================================
  logic                              clk_i;
  logic                              rst_ni;
  logic                              point_valid;
  kt_pts_point_t                     point       [CHANNELS];
  logic                              ctrl;
  logic                              stamp_valid [CHANNELS];
  logic          [KT_PTS_TIME_W-1:0] stamp       [CHANNELS];
  kt_pts_flags_t                     flags       [CHANNELS];

  kt_pts_stamp_calc #(
    .RECEIVE(1'b0)
  ) u_transmit (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .point_valid_i(point_valid),
    .point_i      (point[0]),
    .ctrl_i       (ctrl),
    .stamp_valid_o(stamp_valid[0]),
    .stamp_o      (stamp[0]),
    .stamp_flags_o(flags[0])
  );

  kt_pts_stamp_calc #(
    .RECEIVE(1'b1)
  ) u_receive (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .point_valid_i(point_valid),
    .point_i      (point[1]),
    .ctrl_i       (ctrl),
    .stamp_valid_o(stamp_valid[1]),
    .stamp_o      (stamp[1]),
    .stamp_flags_o(flags[1])
  );

  `include "tb_unit.svh"
  `include "tb_random.svh"

  function automatic logic chance(input int unsigned percent);
    return random_below(100) < percent;
  endfunction

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================
  // UI in 2^-32 ns, rounded to nearest from 32/825 ns
  function automatic longint ui_constant();
    longint twice;
    twice = (UI_NUMERATOR <<< 33) / UI_DENOMINATOR;
    return (twice + 1) / 2;
  endfunction

  function automatic longint floor_divide(input longint numerator, input longint divisor);
    longint quotient;
    quotient = numerator / divisor;
    if ((numerator % divisor != 0) && ((numerator < 0) != (divisor < 0))) begin
      quotient = quotient - 1;
    end
    return quotient;
  endfunction

  // Offset of the point bit from the first bit of its slot, from its bit
  // position in the codeword
  function automatic longint reference_delta(input logic fec, input int unsigned slot,
                                             input logic lane4, input logic x);
    longint group_index;
    longint block;
    longint lane;
    lane = lane4 ? 4 : 0;
    if (!fec) begin
      return 2 + 8 * lane;
    end
    group_index = longint'(slot) / 4;
    block       = longint'(slot) % 4;
    return (257 * group_index + 1 + 64 * block + 8 * lane + 4 * longint'(x)) - 66 * longint'(slot);
  endfunction

  function automatic longint reference_count(input int channel, input longint delta,
                                             input int unsigned phase);
    return (channel == 1) ? (delta - longint'(phase)) : (longint'(phase) + delta);
  endfunction

  function automatic longint reference_ui_term(input longint count);
    return floor_divide(count * ui_constant() + 32768, 65536);
  endfunction

  function automatic longint delay_term(input int channel, input int delay);
    return (channel == 1) ? -longint'(delay) : longint'(delay);
  endfunction

  // ==========================================================================
  // Cycle log and group model
  // ==========================================================================
  // Each sampled cycle keeps its control bit and codeword count. Cycles taken
  // in reset, and every cycle before a reset, count as invalid slots.
  longint      edge_count;
  logic        ctrl_log      [LOG_DEPTH];
  int unsigned count_log     [LOG_DEPTH];
  int unsigned current_count;

  function automatic int unsigned log_index(input longint cycle);
    return int'(cycle % longint'(LOG_DEPTH));
  endfunction

  function automatic void clear_log();
    for (int n = 0; n < int'(LOG_DEPTH); n++) begin
      ctrl_log[n]  = 1'b0;
      count_log[n] = SLOTS;
    end
  endfunction

  // First control block of the point's group, 4 when there is none
  function automatic int first_control(input longint block_edge, input int unsigned slot);
    logic control[4];
    int   first;
    for (int b = 0; b < 4; b++) begin
      control[b] = 1'b0;
    end
    for (longint n = block_edge - 3; n <= block_edge + 3; n++) begin
      int unsigned count;
      count = count_log[log_index(n)];
      if ((count < SLOTS) && (count / 4 == slot / 4)) begin
        control[count%4] = control[count%4] || ctrl_log[log_index(n)];
      end
    end
    first = 4;
    for (int b = 3; b >= 0; b--) begin
      if (control[b]) begin
        first = b;
      end
    end
    return first;
  endfunction

  // ==========================================================================
  // Coverage of the stamps checked
  // ==========================================================================
  int unsigned seen_plain     [CHANNELS] [    2];
  int unsigned seen_x0        [CHANNELS] [SLOTS] [2];
  int unsigned seen_x1        [CHANNELS] [SLOTS] [2];
  int unsigned seen_before    [CHANNELS] [SLOTS] [2];
  int unsigned seen_point_ctrl[CHANNELS] [SLOTS] [2];
  int unsigned back_to_back   [CHANNELS];
  int unsigned wrapped        [CHANNELS];
  int unsigned lost_in_reset;
  int unsigned extreme_delays;
  int unsigned extreme_phases;
  logic        last_valid     [CHANNELS];

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  expected_t   expected       [CHANNELS] [    $];

  function automatic void check_stamp(input int channel, input expected_t entry);
    int                 first;
    logic               x;
    longint             delta;
    longint             count;
    longint             term;
    longint             ui_term;
    logic        [63:0] reference;
    logic        [63:0] measured_offset;
    longint             error_scaled;
    int unsigned        lane;

    first     = entry.fec ? first_control(entry.block_edge, entry.slot) : 4;
    x         = (first < 4) && (first > int'(entry.slot % 4));
    delta     = reference_delta(entry.fec, entry.slot, entry.flags.lane4, x);
    count     = reference_count(channel, delta, entry.phase);
    term      = delay_term(channel, entry.delay);
    ui_term   = reference_ui_term(count);
    reference = entry.time_value + 64'(term) + 64'(ui_term);

    check(stamp[channel] == reference, $sformatf(
          "channel %0d slot %0d lane4 %0b fec %0b x %0b phase %0d: stamp %h, expected %h",
          channel,
          entry.slot,
          entry.flags.lane4,
          entry.fec,
          x,
          entry.phase,
          stamp[channel],
          reference
          ));
    check(flags[channel] == entry.flags, $sformatf(
          "channel %0d: flags %b, expected %b", channel, flags[channel], entry.flags));

    // Within 0.51 LSB of count x 32/825 ns, scaled by 825 x 100 to stay exact
    measured_offset = stamp[channel] - entry.time_value - 64'(term);
    error_scaled = longint'(measured_offset) * UI_DENOMINATOR - count * (UI_NUMERATOR <<< 16);
    if (error_scaled < 0) begin
      error_scaled = -error_scaled;
    end
    check(error_scaled * 100 <= 51 * UI_DENOMINATOR, $sformatf(
          "channel %0d count %0d: UI term %0d is %0d/825 LSB from exact",
          channel,
          count,
          longint'(measured_offset),
          error_scaled
          ));

    // Coverage
    lane = int'(entry.flags.lane4);
    if (!entry.fec) begin
      seen_plain[channel][lane]++;
    end else if (x) begin
      seen_x1[channel][entry.slot][lane]++;
    end else begin
      seen_x0[channel][entry.slot][lane]++;
      if (first < int'(entry.slot % 4)) begin
        seen_before[channel][entry.slot][lane]++;
      end
      if (first == int'(entry.slot % 4)) begin
        seen_point_ctrl[channel][entry.slot][lane]++;
      end
    end
    if (((term + ui_term >= 0) && (reference < entry.time_value))
        || ((term + ui_term < 0) && (reference > entry.time_value))) begin
      wrapped[channel]++;
    end
  endfunction

  // Checks the outputs of the cycle that ends at this edge
  function automatic void monitor();
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      if (!rst_ni) begin
        check(!stamp_valid[channel], $sformatf("channel %0d: stamp valid in reset", channel));
      end else begin
        logic due;
        while ((expected[channel].size() != 0) && (expected[channel][0].due < edge_count)) begin
          check(1'b0, $sformatf(
                "channel %0d: stamp of the point at edge %0d missing",
                channel,
                expected[channel][0].block_edge + 1
                ));
          void'(expected[channel].pop_front());
        end
        due = (expected[channel].size() != 0) && (expected[channel][0].due == edge_count);
        if (stamp_valid[channel]) begin
          check(due, $sformatf(
                "channel %0d: stamp without a point %0d cycles before", channel, LATENCY));
          if (due) begin
            check_stamp(channel, expected[channel].pop_front());
          end
          if (last_valid[channel]) begin
            back_to_back[channel]++;
          end
        end else if (due) begin
          check(1'b0, $sformatf("channel %0d: no stamp %0d cycles after the point", channel, LATENCY
                ));
          void'(expected[channel].pop_front());
        end
      end
      last_valid[channel] = rst_ni && stamp_valid[channel];
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  logic point_pending;
  logic pending_fec;
  logic pending_lane4;

  function automatic logic [63:0] random_time();
    case (random_below(
      4
    ))
      0:       return 64'hFFFF_FFFF_FFFF_FFFF - 64'(random_below(1 << 22));
      1:       return 64'(random_below(1 << 22));
      default: return next_random();
    endcase
  endfunction

  function automatic int random_delay();
    case (random_below(
      16
    ))
      0: begin
        extreme_delays++;
        return int'(32'h8000_0000);
      end
      1: begin
        extreme_delays++;
        return int'(32'h7FFF_FFFF);
      end
      2:       return 0;
      3:       return -1;
      default: return int'(next_random());
    endcase
  endfunction

  function automatic int unsigned random_phase();
    case (random_below(
      10
    ))
      0: begin
        extreme_phases++;
        return 0;
      end
      1: begin
        extreme_phases++;
        return 127;
      end
      default: return random_below(128);
    endcase
  endfunction

  // Samples the edge, checks it and logs what the DUTs took
  task automatic tick();
    @(posedge clk_i);
    edge_count++;
    monitor();
    ctrl_log[log_index(edge_count)]  = rst_ni && ctrl;
    count_log[log_index(edge_count)] = current_count;
  endtask

  // Drives the next cycle: the record of a point block sampled at this edge,
  // and the next block with its control bit. FEC and lane belong to the next
  // block, in case it is a point block.
  task automatic drive(input logic next_ctrl, input logic next_is_point, input logic next_fec,
                       input logic next_lane4);
    kt_pts_point_t record;
    expected_t     entry;

    if (point_pending) begin
      entry.due         = edge_count + 1 + longint'(LATENCY);
      entry.block_edge  = edge_count;
      entry.time_value  = random_time();
      entry.delay       = random_delay();
      entry.fec         = pending_fec;
      entry.slot        = count_log[log_index(edge_count)];
      entry.phase       = random_phase();
      entry.flags       = kt_pts_flags_t'(4'(random_below(16)));
      entry.flags.lane4 = pending_lane4;

      record.time_value = entry.time_value;
      record.fec        = entry.fec;
      record.slot       = KT_PTS_SLOT_W'(entry.slot);
      record.phase      = KT_PTS_PHASE_W'(entry.phase);
      record.flags      = entry.flags;
      for (int channel = 0; channel < int'(CHANNELS); channel++) begin
        record.delay_term = KT_PTS_TERM_W'(delay_term(channel, entry.delay));
        point[channel] <= record;
        expected[channel].push_back(entry);
      end
      point_valid <= 1'b1;
    end else begin
      // Fields of an idle cycle are random so that nothing leaks from them
      record = kt_pts_point_t'(POINT_W'({next_random(), next_random()}));
      point[0]    <= record;
      point[1]    <= record;
      point_valid <= 1'b0;
    end

    ctrl <= next_ctrl;
    current_count = (current_count + 1) % SLOTS;
    point_pending = next_is_point;
    pending_fec   = next_fec;
    pending_lane4 = next_lane4;
  endtask

  // Reset in the middle of traffic. Every stamp still in flight is lost.
  task automatic channel_reset(input int unsigned cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      lost_in_reset += expected[channel].size();
      expected[channel].delete();
    end
    clear_log();
    point_pending = 1'b0;
    point_valid <= 1'b0;
    ctrl        <= 1'b0;
    repeat (cycles) begin
      tick();
      current_count = (current_count + 1) % SLOTS;
    end
    @(negedge clk_i);
    rst_ni = 1'b1;
    current_count = random_below(SLOTS);
  endtask

  // One group of four blocks from block 0 with the point at block m. The
  // pattern places control blocks before, at or after the point.
  task automatic sweep_group(input int unsigned m, input pattern_e pattern, input logic fec,
                             input logic lane4);
    logic group_ctrl[4];
    for (int b = 0; b < 4; b++) begin
      group_ctrl[b] = 1'b0;
    end
    case (pattern)
      PATTERN_BEFORE: begin
        for (int b = 0; b < int'(m); b++) begin
          group_ctrl[b] = chance(50);
        end
        if (m > 0) begin
          group_ctrl[random_below(m)] = 1'b1;
        end
      end
      PATTERN_POINT: begin
        group_ctrl[m] = 1'b1;
        for (int b = int'(m) + 1; b < 4; b++) begin
          group_ctrl[b] = chance(50);
        end
      end
      PATTERN_AFTER: begin
        for (int b = int'(m) + 1; b < 4; b++) begin
          group_ctrl[b] = chance(50);
        end
        if (m < 3) begin
          group_ctrl[int'(m)+1+int'(random_below(3-m))] = 1'b1;
        end
      end
      default: ;
    endcase
    for (int b = 0; b < 4; b++) begin
      drive(group_ctrl[b], b == int'(m), fec, lane4);
      tick();
    end
  endtask

  // Every group pattern, point block, lane and FEC mode over all 20 groups
  task automatic directed_sweep();
    while (current_count % 4 != 3) begin
      drive(1'b0, 1'b0, 1'b0, 1'b0);
      tick();
    end
    for (int fec = 0; fec < 2; fec++) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int pattern = 0; pattern < int'(SWEEP_PATTERNS); pattern++) begin
          for (int unsigned m = 0; m < 4; m++) begin
            repeat (SLOTS / 4) begin
              sweep_group(m, pattern_e'(pattern), fec[0], lane[0]);
            end
          end
        end
      end
    end
  endtask

  task automatic random_phase_run(input profile_t profile);
    for (int unsigned step = 0; step < PHASE_CYCLES; step++) begin
      drive(chance(profile.ctrl_percent), chance(profile.point_percent), chance(50), chance(50));
      tick();
      if (random_below(1000) < profile.reset_per_mille) begin
        channel_reset(1 + random_below(4));
      end
    end
  endtask

  task automatic drain();
    repeat (LATENCY + 4) begin
      drive(1'b0, 1'b0, 1'b0, 1'b0);
      tick();
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  profile_t profiles[4];

  function automatic int unsigned missing_bins(input int channel, input int kind);
    int unsigned missing;
    missing = 0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < 2; lane++) begin
        case (kind)
          0: missing += int'(seen_x0[channel][slot][lane] == 0);
          1: missing += int'((slot % 4 != 3) && (seen_x1[channel][slot][lane] == 0));
          2: missing += int'((slot % 4 != 0) && (seen_before[channel][slot][lane] == 0));
          default: missing += int'(seen_point_ctrl[channel][slot][lane] == 0);
        endcase
      end
    end
    return missing;
  endfunction

  initial begin
    rand_state     = 64'h2545_F491_4F6C_DD1D ^ 64'(plusarg_seed());
    edge_count     = 0;
    current_count  = 0;
    point_pending  = 1'b0;
    pending_fec    = 1'b0;
    pending_lane4  = 1'b0;
    point_valid    = 1'b0;
    ctrl           = 1'b0;
    point[0]       = '0;
    point[1]       = '0;
    lost_in_reset  = 0;
    extreme_delays = 0;
    extreme_phases = 0;
    clear_log();
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      last_valid[channel]   = 1'b0;
      back_to_back[channel] = 0;
      wrapped[channel]      = 0;
      seen_plain[channel]   = '{0, 0};
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        seen_x0[channel][slot]         = '{0, 0};
        seen_x1[channel][slot]         = '{0, 0};
        seen_before[channel][slot]     = '{0, 0};
        seen_point_ctrl[channel][slot] = '{0, 0};
      end
    end

    // Dense, sparse, control-heavy and reset-heavy traffic
    // verilog_format: off
    profiles[0] = '{point_percent: 100, ctrl_percent: 20, reset_per_mille:  0};
    profiles[1] = '{point_percent:  30, ctrl_percent: 10, reset_per_mille:  0};
    profiles[2] = '{point_percent:  60, ctrl_percent: 50, reset_per_mille:  0};
    profiles[3] = '{point_percent:  70, ctrl_percent: 25, reset_per_mille: 10};
    // verilog_format: on

    // Reset starts with a falling edge, so the simulator applies it at once
    rst_ni = 1'b1;
    #1;
    rst_ni = 1'b0;
    repeat (3) tick();
    @(negedge clk_i);
    rst_ni = 1'b1;

    directed_sweep();
    foreach (profiles[index]) begin
      random_phase_run(profiles[index]);
    end
    drain();

    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      check(expected[channel].size() == 0, $sformatf(
            "channel %0d: %0d stamps never left", channel, expected[channel].size()));
      check((seen_plain[channel][0] != 0) && (seen_plain[channel][1] != 0), $sformatf(
            "channel %0d: a lane without FEC never stamped", channel));
      check(missing_bins(channel, 0) == 0, $sformatf(
            "channel %0d: %0d slot and lane bins without x = 0", channel, missing_bins(channel, 0)
            ));
      check(missing_bins(channel, 1) == 0, $sformatf(
            "channel %0d: %0d slot and lane bins without x = 1", channel, missing_bins(channel, 1)
            ));
      check(missing_bins(channel, 2) == 0, $sformatf(
            "channel %0d: %0d bins without a control block before the point",
            channel,
            missing_bins(
              channel, 2
            )
            ));
      check(missing_bins(channel, 3) == 0, $sformatf(
            "channel %0d: %0d bins without a control point block", channel, missing_bins(channel, 3)
            ));
      check(back_to_back[channel] != 0, $sformatf(
            "channel %0d: no stamps in consecutive cycles", channel));
      check(wrapped[channel] != 0, $sformatf("channel %0d: no stamp wrapped past 2^64", channel));
    end
    check(lost_in_reset != 0, "no reset caught a stamp in flight");
    check(extreme_delays != 0, "no extreme delay drawn");
    check(extreme_phases != 0, "no extreme phase drawn");
    finish_test();
  end

endmodule
