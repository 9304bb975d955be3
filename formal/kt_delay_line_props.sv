// ============================================================================
// kt_delay_line_props.sv : delay line proof harness
// ============================================================================
module kt_delay_line_props
  import kt_pkg::*;
#(
  parameter int unsigned DEPTH = KT_DELAY_STAGES
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input kt_beat_t                 beat_i,
  input logic                     pick_i,
  input logic     [KT_DATA_W-1:0] watch_i
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned AGE_W   = $clog2(DEPTH + 2);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1) + 2;

  localparam logic [  AGE_W-1:0] LAST_AGE = AGE_W'(DEPTH);
  localparam logic [  AGE_W-1:0] AGE_CAP  = AGE_W'(DEPTH + 1);
  localparam logic [COUNT_W-1:0] CAPACITY = COUNT_W'(DEPTH);
  // verilog_format: on

  // ==========================================================================
  // Delay line
  // ==========================================================================
  kt_beat_t stage[1:DEPTH];

  kt_delay_line #(
    .DEPTH(DEPTH)
  ) u_dut (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .beat_i (beat_i),
    .stage_o(stage)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The first cycle is in reset. The initial value exists for the solver
  // only, and later resets may come at any time.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // verilog_format: off
  ResetFirst: assume property (@(posedge clk_i) !first_q || !rst_ni);
  // verilog_format: on

  // The watched value is one symbolic constant, and it enters at most once
  // between resets.
  logic [KT_DATA_W-1:0] watch_q;
  logic                 watch_in;
  logic                 watch_out;
  logic                 watch_seen_q;
  logic                 watch_left_q;
  logic [    AGE_W-1:0] watch_age_q;
  logic                 watch_seen_d;
  logic                 watch_left_d;
  logic [    AGE_W-1:0] watch_age_d;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  assign watch_in  = beat_i.valid && (beat_i.data == watch_i);
  assign watch_out = stage[DEPTH].valid && (stage[DEPTH].data == watch_i);

  // verilog_format: off
  WatchConstant: assume property (@(posedge clk_i) first_q || (watch_i == watch_q));
  WatchOnce:     assume property (@(posedge clk_i) !watch_seen_q || !watch_in);
  // verilog_format: on

  // ==========================================================================
  // Tracked beat
  // ==========================================================================
  // A free pick follows one beat, valid or not, from its entry until it
  // leaves stage DEPTH. The next beat can be picked as it leaves.
  logic                 tracking_q;
  logic     [AGE_W-1:0] age_q;
  kt_beat_t             tracked_q;
  logic                 tracking_d;
  logic     [AGE_W-1:0] age_d;
  kt_beat_t             tracked_d;
  logic                 start;
  kt_beat_t             at_age;

  assign start = pick_i && (!tracking_q || (age_q == LAST_AGE));

  always_comb begin
    tracking_d = tracking_q;
    age_d      = age_q;
    tracked_d  = tracked_q;

    if (start) begin
      tracking_d = 1'b1;
      age_d      = AGE_W'(1);
      tracked_d  = beat_i;
    end else if (tracking_q && (age_q == LAST_AGE)) begin
      tracking_d = 1'b0;
    end else if (tracking_q) begin
      age_d = age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      age_q      <= '0;
      tracked_q  <= '0;
    end else begin
      tracking_q <= tracking_d;
      age_q      <= age_d;
      tracked_q  <= tracked_d;
    end
  end

  always_comb begin
    at_age = '0;
    for (int unsigned j = 1; j <= DEPTH; j++) begin
      if (age_q == AGE_W'(j)) begin
        at_age = stage[j];
      end
    end
  end

  // ==========================================================================
  // Words in and out
  // ==========================================================================
  // Both counters wrap, and only their difference is compared.
  logic [COUNT_W-1:0] in_count_q;
  logic [COUNT_W-1:0] out_count_q;
  logic [COUNT_W-1:0] in_flight;
  logic [COUNT_W-1:0] valid_stages;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      in_count_q  <= in_count_q + COUNT_W'(beat_i.valid);
      out_count_q <= out_count_q + COUNT_W'(stage[DEPTH].valid);
    end
  end

  assign in_flight = in_count_q - out_count_q;

  always_comb begin
    valid_stages = '0;
    for (int unsigned j = 1; j <= DEPTH; j++) begin
      valid_stages = valid_stages + COUNT_W'(stage[j].valid);
    end
  end

  // ==========================================================================
  // Watched value
  // ==========================================================================
  always_comb begin
    watch_seen_d = watch_seen_q || watch_in;
    watch_left_d = watch_left_q || watch_out;
    watch_age_d  = watch_age_q;

    if (watch_in) begin
      watch_age_d = AGE_W'(1);
    end else if (watch_seen_q && (watch_age_q != AGE_CAP)) begin
      watch_age_d = watch_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_seen_q <= 1'b0;
      watch_left_q <= 1'b0;
      watch_age_q  <= '0;
    end else begin
      watch_seen_q <= watch_seen_d;
      watch_left_q <= watch_left_d;
      watch_age_q  <= watch_age_d;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Tracked beat: in stage j exactly j cycles after entry, never dropped or
  // invented, with its fields unchanged. The line has no cut input, so last
  // and err are neither cleared nor set on the way.
  // verilog_format: off
  TrackedValid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tracking_q || (at_age.valid == tracked_q.valid));

  TrackedWord: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tracking_q || !tracked_q.valid
    || ((at_age.sof == tracked_q.sof) && (at_age.data == tracked_q.data)
        && (at_age.keep == tracked_q.keep)));

  TrackedEndKept: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tracking_q || !tracked_q.valid
    || ((at_age.last || !tracked_q.last) && (at_age.err || !tracked_q.err)));

  TrackedEndNotSet: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tracking_q || !tracked_q.valid
    || ((tracked_q.last || !at_age.last) && (tracked_q.err || !at_age.err)));

  // Words in minus words out
  InFlightCount: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_flight == valid_stages);

  InFlightBound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_flight <= CAPACITY);

  // The watched value leaves once, exactly DEPTH cycles after it entered
  ValueOnce: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !watch_left_q || !watch_out);

  ValueLatency: assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_out == (watch_seen_q && (watch_age_q == LAST_AGE)));
  // verilog_format: on

  // ==========================================================================
  // Harness lemmas
  // ==========================================================================
  // These hold by construction of the trackers. Induction needs them because
  // it starts from any state, including impossible tracker states.
  // verilog_format: off
  TrackedAgeRange: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tracking_q || ((age_q != '0) && (age_q <= LAST_AGE)));

  WatchAgeRange: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (watch_seen_q == (watch_age_q != '0)) && (watch_age_q <= AGE_CAP));

  WatchLeftAfterEntry: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !watch_left_q || (watch_age_q == AGE_CAP));
  // verilog_format: on

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // verilog_format: off
  CoverTrackedLast: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tracking_q && (age_q == LAST_AGE) && tracked_q.valid && tracked_q.last && tracked_q.err);

  CoverFull: cover property (@(posedge clk_i) disable iff (!rst_ni)
    in_flight == CAPACITY);

  CoverValueLeaves: cover property (@(posedge clk_i) disable iff (!rst_ni)
    watch_out);
  // verilog_format: on

endmodule
