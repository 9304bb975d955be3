// ============================================================================
// kt_delay_line.sv : fixed-depth egress beat delay
// ============================================================================
module kt_delay_line
  import kt_pkg::*;
#(
  parameter int unsigned DEPTH = KT_DELAY_STAGES
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  input  kt_beat_t beat_i,
  output kt_beat_t stage_o[1:DEPTH]
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Control bits, reset
  // ==========================================================================
  logic [DEPTH:1] valid_q;
  logic [DEPTH:1] sof_q;
  logic [DEPTH:1] last_q;
  logic [DEPTH:1] err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      sof_q   <= '0;
      last_q  <= '0;
      err_q   <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-1:1], beat_i.valid};
      sof_q   <= {sof_q[DEPTH-1:1], beat_i.sof};
      last_q  <= {last_q[DEPTH-1:1], beat_i.last};
      err_q   <= {err_q[DEPTH-1:1], beat_i.err};
    end
  end

  // ==========================================================================
  // Data and keep, qualified by valid
  // ==========================================================================
  logic [KT_DATA_W-1:0] data_q[1:DEPTH];
  logic [KT_KEEP_W-1:0] keep_q[1:DEPTH];

  always_ff @(posedge clk_i) begin
    data_q[1] <= beat_i.data;
    keep_q[1] <= beat_i.keep;
    for (int stage = 2; stage <= DEPTH; stage++) begin
      data_q[stage] <= data_q[stage-1];
      keep_q[stage] <= keep_q[stage-1];
    end
  end

  always_comb begin
    for (int stage = 1; stage <= DEPTH; stage++) begin
      stage_o[stage].valid = valid_q[stage];
      stage_o[stage].sof   = sof_q[stage];
      stage_o[stage].data  = data_q[stage];
      stage_o[stage].keep  = keep_q[stage];
      stage_o[stage].last  = last_q[stage];
      stage_o[stage].err   = err_q[stage];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (DEPTH < 2) begin : g_depth_check
    $error("kt_delay_line: DEPTH %0d is below 2", DEPTH);
  end

  `KT_ASSERT(BeatDelayedExactly, beat_i.valid |-> ##DEPTH(stage_o[DEPTH] == $past(beat_i, DEPTH)))
  `KT_ASSERT(NoBeatAdded, stage_o[DEPTH].valid |-> $past(beat_i.valid, DEPTH))
  `KT_ASSERT_KNOWN(ControlKnown, {valid_q, sof_q, last_q, err_q})
  `KT_ASSERT(OutputKnown, stage_o[DEPTH].valid |-> !$isunknown(stage_o[DEPTH]))

endmodule
