// ============================================================================
// kt_delay_line_sva.sv : delay line properties for simulation
// ============================================================================
module kt_delay_line_sva
  import kt_pkg::*;
#(
  parameter int unsigned DEPTH = KT_DELAY_STAGES
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  kt_beat_t                    beat_i,
  input  kt_beat_t                    stage_i   [1:DEPTH],
  input  logic        [KT_DATA_W-1:0] watch_i,
  output int unsigned                 failures_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1) + 2;

  localparam logic [COUNT_W-1:0] CAPACITY = COUNT_W'(DEPTH);

  // ==========================================================================
  // Failure count
  // ==========================================================================
  int unsigned failures;

  initial begin
    failures = 0;
  end

  assign failures_o = failures;

  function automatic void fail(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // ==========================================================================
  // Words in and out
  // ==========================================================================
  logic [COUNT_W-1:0] in_count_q;
  logic [COUNT_W-1:0] out_count_q;
  logic [COUNT_W-1:0] in_flight;
  logic [  DEPTH-1:0] stage_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      in_count_q  <= in_count_q + COUNT_W'(beat_i.valid);
      out_count_q <= out_count_q + COUNT_W'(stage_i[DEPTH].valid);
    end
  end

  assign in_flight = in_count_q - out_count_q;

  always_comb begin
    for (int unsigned j = 1; j <= DEPTH; j++) begin
      stage_valid[j-1] = stage_i[j].valid;
    end
  end

  // ==========================================================================
  // Watched value
  // ==========================================================================
  logic watch_in;
  logic watch_out;
  logic watch_seen_q;
  logic watch_left_q;

  assign watch_in  = beat_i.valid && (beat_i.data == watch_i);
  assign watch_out = stage_i[DEPTH].valid && (stage_i[DEPTH].data == watch_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_seen_q <= 1'b0;
      watch_left_q <= 1'b0;
    end else begin
      watch_seen_q <= watch_seen_q || watch_in;
      watch_left_q <= watch_left_q || watch_out;
    end
  end

  // The stimulus must keep the value constant and let it enter once
  // verilog_format: off
  WatchConstant: assume property (@(posedge clk_i) disable iff (!rst_ni)
    $stable(watch_i))
  else fail("WatchConstant");

  WatchOnce: assume property (@(posedge clk_i) disable iff (!rst_ni)
    watch_seen_q |-> !watch_in)
  else fail("WatchOnce");
  // verilog_format: on

  // ==========================================================================
  // Every stage
  // ==========================================================================
  // A word is in stage j exactly j cycles after it entered, with its fields
  // unchanged, and a stage holds a word only if one entered j cycles before.
  // The line has no cut input, so last and err are neither cleared nor set.
  // verilog_format: off
  for (genvar j = 1; j <= DEPTH; j++) begin : g_stage
    TrackedValid: assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i.valid |-> ##j stage_i[j].valid)
    else fail("TrackedValid");

    TrackedNotInvented: assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_i[j].valid |-> $past(beat_i.valid, j))
    else fail("TrackedNotInvented");

    TrackedWord: assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i.valid |-> ##j (stage_i[j].sof  == $past(beat_i.sof, j))
                        && (stage_i[j].data == $past(beat_i.data, j))
                        && (stage_i[j].keep == $past(beat_i.keep, j)))
    else fail("TrackedWord");

    TrackedLastKept: assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i.valid && beat_i.last |-> ##j stage_i[j].last)
    else fail("TrackedEndKept (last)");

    TrackedErrKept: assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i.valid && beat_i.err |-> ##j stage_i[j].err)
    else fail("TrackedEndKept (err)");

    TrackedLastNotSet: assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i.valid && !beat_i.last |-> ##j !stage_i[j].last)
    else fail("TrackedEndNotSet (last)");

    TrackedErrNotSet: assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i.valid && !beat_i.err |-> ##j !stage_i[j].err)
    else fail("TrackedEndNotSet (err)");
  end

  // ==========================================================================
  // Counts and the watched value
  // ==========================================================================
  InFlightCount: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_flight == COUNT_W'($countones(stage_valid)))
  else fail("InFlightCount");

  InFlightBound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_flight <= CAPACITY)
  else fail("InFlightBound");

  ValueOnce: assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_left_q |-> !watch_out)
  else fail("ValueOnce");

  ValueLatency: assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_in |-> ##DEPTH watch_out)
  else fail("ValueLatency");

  ValueNotEarly: assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_out |-> $past(watch_in, DEPTH))
  else fail("ValueLatency (not early)");
  // verilog_format: on

endmodule
