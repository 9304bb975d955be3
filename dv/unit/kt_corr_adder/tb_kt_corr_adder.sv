// ============================================================================
// tb_kt_corr_adder.sv : correction adder and correction check unit test
// ============================================================================
module tb_kt_corr_adder;
  import kt_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned RANDOM_CASES = 6000;
  localparam int unsigned FLIPS_PER_BIT = 12;
  localparam int unsigned UPSET_CASES = 1500;
  localparam int unsigned MAX_GAP = 4;
  localparam int unsigned MAX_WINDOW = 8;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam string TB_NAME = "tb_kt_corr_adder";

  localparam logic [KT_CORR_W-1:0] CORR_MIN = {1'b1, {(KT_CORR_W - 1) {1'b0}}};
  localparam logic [KT_CORR_W-1:0] ONE_NS = 64'd1 << 16;

  // Where an upset is injected, if anywhere
  typedef enum int unsigned {
    UPSET_NONE,
    UPSET_SUM,        // sum register, while the check runs
    UPSET_SUM_LOW,    // low half of the sum, between the two stages
    UPSET_CARRY,      // carry between the two stages
    UPSET_OLD,        // old value, between capture and start
    UPSET_PREDICTION  // wrong delta residue from the holding register
  } upset_e;

  typedef struct {
    logic [KT_CORR_W-1:0] old;
    logic [KT_CORR_W-1:0] delta_e2e;
    logic [KT_CORR_W-1:0] delta_sync;
    logic                 sync;
    logic [2:0]           lane;
  } case_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                    clk_i;
  logic                    rst_ni;
  logic                    capture_i;
  logic    [          2:0] lane_i;
  logic    [KT_DATA_W-1:0] head_data_i;
  logic    [KT_DATA_W-1:0] tail_data_i;
  logic                    start_i;
  logic                    sync_i;
  logic    [KT_CORR_W-1:0] delta_e2e_i;
  kt_res_t                 delta_e2e_res_i;
  logic    [KT_CORR_W-1:0] delta_sync_i;
  kt_res_t                 delta_sync_res_i;
  logic                    check_i;
  logic    [KT_CORR_W-1:0] old_o;
  logic                    ready_o;
  logic    [KT_CORR_W-1:0] new_o;
  logic                    overflow_o;
  logic                    mismatch_o;

  kt_corr_adder u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .capture_i       (capture_i),
    .lane_i          (lane_i),
    .head_data_i     (head_data_i),
    .tail_data_i     (tail_data_i),
    .start_i         (start_i),
    .sync_i          (sync_i),
    .delta_e2e_i     (delta_e2e_i),
    .delta_e2e_res_i (delta_e2e_res_i),
    .delta_sync_i    (delta_sync_i),
    .delta_sync_res_i(delta_sync_res_i),
    .check_i         (check_i),
    .old_o           (old_o),
    .ready_o         (ready_o),
    .new_o           (new_o),
    .overflow_o      (overflow_o),
    .mismatch_o      (mismatch_o)
  );

  `include "tb_unit.svh"

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  `include "tb_random.svh"

  // Full range, small magnitudes of either sign, or close to either limit
  function automatic logic [KT_CORR_W-1:0] random_value();
    case (random_below(
        6
    ))
      0: return $signed(next_random()) >>> random_below(KT_CORR_W);
      1: return KT_CORR_MAX - 64'(random_below(1000));
      2: return CORR_MIN + 64'(random_below(1000));
      3: return 64'($signed(64'(random_below(2_000_000)) - 64'd1_000_000)) * ONE_NS;
      default: return next_random();
    endcase
  endfunction

  function automatic case_t random_case();
    case_t item;
    item.old        = random_value();
    item.delta_e2e  = random_value();
    item.delta_sync = random_value();
    item.sync       = 1'(random_below(2));
    item.lane       = 3'(1 + random_below(7));
    return item;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  `include "tb_residue.svh"

  function automatic wide_t widen(input logic [KT_CORR_W-1:0] value);
    return wide_t'($signed(value));
  endfunction

  // Wrong by one in one modulus
  function automatic kt_res_t skew_res(input kt_res_t value, input int unsigned which);
    kt_res_t result;
    result = value;
    case (which % 3)
      0:       result.r3 = 2'(model_mod(wide_t'(value.r3) + 1, 3));
      1:       result.r7 = 3'(model_mod(wide_t'(value.r7) + 1, 7));
      default: result.r31 = 5'(model_mod(wide_t'(value.r31) + 1, 31));
    endcase
    return result;
  endfunction

  // New correctionField and whether the sum left the 64-bit range
  function automatic void model_sum(input case_t item, output logic [KT_CORR_W-1:0] new_value,
                                    output logic overflow);
    wide_t sum;
    if (item.old == KT_CORR_MAX) begin
      new_value = KT_CORR_MAX;
      overflow  = 1'b0;
    end else begin
      sum       = widen(item.old) + widen(item.sync ? item.delta_sync : item.delta_e2e);
      overflow  = (sum > widen(KT_CORR_MAX)) || (sum < widen(CORR_MIN));
      new_value = overflow ? KT_CORR_MAX : sum[KT_CORR_W-1:0];
    end
  endfunction

  // ==========================================================================
  // Upsets
  // ==========================================================================
  // A flip is a force held for an instant, so the register keeps the wrong
  // value until its next load, as after a particle strike.
  logic [ KT_SUM_W-1:0] sum_flipped;
  logic                 carry_flipped;
  logic [KT_CORR_W-1:0] old_flipped;

  task automatic flip_sum(input int unsigned bit_index);
    sum_flipped = u_dut.sum_q ^ (KT_SUM_W'(1) << bit_index);
    force u_dut.sum_q = sum_flipped;
    #1 release u_dut.sum_q;
  endtask

  task automatic flip_carry();
    carry_flipped = !u_dut.carry_q;
    force u_dut.carry_q = carry_flipped;
    #1 release u_dut.carry_q;
  endtask

  task automatic flip_old(input int unsigned bit_index);
    old_flipped = u_dut.old_q ^ (KT_CORR_W'(1) << bit_index);
    force u_dut.old_q = old_flipped;
    #1 release u_dut.old_q;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Beats c-1 and c with the old value in big-endian order from the lane,
  // and the delta variant, which is taken with the capture
  task automatic drive_capture(input case_t item);
    logic [2*KT_DATA_W-1:0] window;
    window = {next_random(), next_random()};
    for (int i = 0; i < KT_CORR_W / 8; i++) begin
      window[8*(int'(item.lane)+i)+:8] = item.old[KT_CORR_W-8-8*i+:8];
    end
    capture_i   = 1'b1;
    lane_i      = item.lane;
    sync_i      = item.sync;
    head_data_i = window[KT_DATA_W-1:0];
    tail_data_i = window[2*KT_DATA_W-1:KT_DATA_W];
  endtask

  task automatic drive_idle();
    capture_i   = 1'b0;
    start_i     = 1'b0;
    check_i     = 1'b0;
    lane_i      = 3'(next_random());
    sync_i      = 1'(next_random());
    head_data_i = next_random();
    tail_data_i = next_random();
  endtask

  // One correction from capture to the end of its check window. A capture
  // for another frame may fall inside the window, as in the path, and must
  // leave the sum and its prediction alone.
  task automatic run_case(input case_t item, input upset_e upset, input int unsigned flip_bit);
    logic        [KT_CORR_W-1:0] expected;
    logic                        overflow;
    int unsigned                 window_len;
    int unsigned                 flip_cycle;
    int unsigned                 capture_cycle;
    bit                          detected;
    bit                          must_detect;
    bit                          harmless;
    bit                          value_known;

    model_sum(item, expected, overflow);
    window_len = 1 + random_below(MAX_WINDOW);
    flip_cycle = random_below(window_len);
    capture_cycle = random_below(2 * MAX_WINDOW);

    // An incoming maximum is kept whatever the delta and the carry, so a
    // wrong delta residue or a flipped carry changes nothing then
    harmless = (item.old == KT_CORR_MAX) && ((upset == UPSET_PREDICTION) || (upset == UPSET_CARRY));
    must_detect = !harmless && (upset != UPSET_NONE) && (upset != UPSET_SUM);
    value_known = harmless || (upset == UPSET_NONE) || (upset == UPSET_PREDICTION)
        || (upset == UPSET_SUM);

    @(negedge clk_i);
    drive_capture(item);
    @(negedge clk_i);
    drive_idle();
    #1;
    check(old_o == item.old, $sformatf(
          "lane %0d: old %h extracted as %h", item.lane, item.old, old_o));
    if (upset == UPSET_OLD) begin
      flip_old(flip_bit);
    end
    repeat (random_below(
        MAX_GAP
    )) begin
      @(negedge clk_i);
      drive_idle();
    end

    // Stage 1, with the delta held from here on
    @(negedge clk_i);
    drive_idle();
    start_i          = 1'b1;
    delta_e2e_i      = item.delta_e2e;
    delta_sync_i     = item.delta_sync;
    delta_e2e_res_i  = model_res(widen(item.delta_e2e));
    delta_sync_res_i = model_res(widen(item.delta_sync));
    if (upset == UPSET_PREDICTION) begin
      if (item.sync) begin
        delta_sync_res_i = skew_res(delta_sync_res_i, flip_bit);
      end else begin
        delta_e2e_res_i = skew_res(delta_e2e_res_i, flip_bit);
      end
    end

    // Stage 2
    @(negedge clk_i);
    drive_idle();
    #1;
    check(!ready_o, "sum ready during the high stage");
    if (upset == UPSET_SUM_LOW) begin
      flip_sum(flip_bit % (KT_SUM_W / 2));
    end else if (upset == UPSET_CARRY) begin
      flip_carry();
    end

    // Check window
    detected = 1'b0;
    for (int unsigned step = 0; step < window_len; step++) begin
      @(negedge clk_i);
      drive_idle();
      check_i = 1'b1;
      if (step == capture_cycle) begin
        drive_capture(random_case());
      end
      if ((upset == UPSET_SUM) && (step == flip_cycle)) begin
        flip_sum(flip_bit);
      end
      #1;
      check(ready_o, "sum not ready in the check window");
      if ((upset == UPSET_NONE) || harmless) begin
        check(!mismatch_o, $sformatf(
              "old %h delta %h: mismatch on a good sum",
              item.old,
              item.sync ? item.delta_sync : item.delta_e2e
              ));
      end
      if (value_known && !((upset == UPSET_SUM) && (step >= flip_cycle))) begin
        check(new_o == expected, $sformatf(
              "old %h e2e %h sync %h sel %0d: new %h, expected %h",
              item.old,
              item.delta_e2e,
              item.delta_sync,
              item.sync,
              new_o,
              expected
              ));
        check(overflow_o == overflow, $sformatf(
              "old %h: overflow %0d, expected %0d", item.old, overflow_o, overflow));
      end
      if (must_detect) begin
        check(mismatch_o, $sformatf(
              "upset %s bit %0d not flagged in step %0d", upset.name(), flip_bit, step));
      end
      if (upset == UPSET_SUM) begin
        check(mismatch_o == (step >= flip_cycle), $sformatf(
              "sum bit %0d flipped in step %0d: mismatch %0d in step %0d",
              flip_bit,
              flip_cycle,
              mismatch_o,
              step
              ));
      end
      detected |= mismatch_o;
    end

    @(negedge clk_i);
    drive_idle();
    #1;
    check(!mismatch_o, "mismatch with the check off");
    if (must_detect || (upset == UPSET_SUM)) begin
      check(detected, $sformatf("upset %s bit %0d never flagged", upset.name(), flip_bit));
    end
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  function automatic case_t make_case(input logic [KT_CORR_W-1:0] old,
                                      input logic [KT_CORR_W-1:0] delta, input logic sync,
                                      input logic [2:0] lane);
    case_t item;
    item.old        = old;
    item.sync       = sync;
    item.lane       = lane;
    item.delta_e2e  = sync ? next_random() : delta;
    item.delta_sync = sync ? delta : next_random();
    return item;
  endfunction

  // Pairs of old value and delta
  logic [KT_CORR_W-1:0] corner_old[] = '{
      KT_CORR_MAX,
      KT_CORR_MAX,
      KT_CORR_MAX,
      KT_CORR_MAX,
      CORR_MIN,
      CORR_MIN,
      CORR_MIN,
      '1,
      '1,
      '1,
      '1,
      '0,
      '0,
      '0,
      '0,
      -64'sd1000 * ONE_NS,
      -64'sd5000 * ONE_NS,
      64'd1000 * ONE_NS,
      64'h4000_0000_0000_0000,
      KT_CORR_MAX - 1,
      64'hBFFF_FFFF_FFFF_FFFF,
      64'h0000_0000_FFFF_FFFF,
      64'hFFFF_FFFF_0000_0000
  };
  logic [KT_CORR_W-1:0] corner_delta[] = '{
      64'd5,
      -64'sd5,
      '0,
      KT_CORR_MAX,
      '0,
      '1,
      64'd1,
      64'd1,
      '1,
      CORR_MIN,
      KT_CORR_MAX,
      KT_CORR_MAX,
      CORR_MIN,
      '0,
      '1,
      64'd2000 * ONE_NS,
      -64'sd3000 * ONE_NS,
      -64'sd2000 * ONE_NS,
      64'h4000_0000_0000_0000,
      64'd2,
      64'hC000_0000_0000_0000,
      64'd1,
      64'h0000_0000_FFFF_FFFF
  };

  initial begin
    longint unsigned seed;
    int unsigned     corner_cases;
    seed = plusarg_seed();
    $display("tb_kt_corr_adder: seed %0d", seed);
    rand_state       = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    sync_i           = 1'b0;
    delta_e2e_i      = '0;
    delta_sync_i     = '0;
    delta_e2e_res_i  = '0;
    delta_sync_res_i = '0;
    drive_idle();
    reset_for(3);
    #1;
    check(!ready_o && !mismatch_o, "sum ready or mismatch after reset");

    // Signed corners, both variants, the two real lanes
    corner_cases = 0;
    foreach (corner_old[i]) begin
      for (int sync = 0; sync < 2; sync++) begin
        for (int lane = 2; lane <= 6; lane += 4) begin
          run_case(make_case(corner_old[i], corner_delta[i], 1'(sync), 3'(lane)), UPSET_NONE, 0);
          corner_cases++;
        end
      end
    end

    // Random values on every lane
    repeat (RANDOM_CASES) begin
      run_case(random_case(), UPSET_NONE, 0);
    end

    // Every bit of the sum flipped while it is checked
    for (int unsigned bit_index = 0; bit_index < KT_SUM_W; bit_index++) begin
      repeat (FLIPS_PER_BIT) begin
        run_case(random_case(), UPSET_SUM, bit_index);
      end
    end

    // Upsets before the sum is complete, and wrong predictions
    repeat (UPSET_CASES) begin
      case (random_below(
          4
      ))
        0:       run_case(random_case(), UPSET_SUM_LOW, random_below(KT_SUM_W));
        1:       run_case(random_case(), UPSET_CARRY, 0);
        2:       run_case(random_case(), UPSET_OLD, random_below(KT_CORR_W));
        default: run_case(random_case(), UPSET_PREDICTION, random_below(3));
      endcase
    end

    // Reset in the middle of an add
    @(negedge clk_i);
    drive_capture(random_case());
    @(negedge clk_i);
    drive_idle();
    start_i = 1'b1;
    @(negedge clk_i);
    drive_idle();
    reset_for(1);
    #1;
    check(!ready_o, "sum ready after a reset in the middle of an add");
    run_case(random_case(), UPSET_NONE, 0);

    check(corner_cases == 4 * corner_old.size(), "corner list not run in full");
    finish_test();
  end

endmodule
