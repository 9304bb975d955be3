// ============================================================================
// kt_tod_pps_out.sv : 1PPS output from the time of day
// ============================================================================
module kt_tod_pps_out
  import kt_tod_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  // Only the output fields of the configuration and the seconds and
  // nanoseconds of the time are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input  kt_tod_cfg_t  cfg_i,
  input  kt_tod_time_t tod_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic         pps_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  // A lead of up to 2^30 - 1 ns can carry twice into the seconds
  // verilog_format: off
  localparam int unsigned SUM_W     = KT_TOD_NS_W + 2;
  localparam int unsigned NUM_CARRY = 3;
  // verilog_format: on

  typedef logic signed [SUM_W-1:0] sum_t;

  // ==========================================================================
  // Time of day plus lead
  // ==========================================================================
  // tod_i is the early time, so the pulse computed here from it and the
  // configuration in this cycle is the output of the next cycle, aligned with
  // tod_o.
  sum_t                    lead_sum       [NUM_CARRY];
  logic [   NUM_CARRY-1:0] lead_fits;
  logic [ KT_TOD_NS_W-1:0] lead_ns;
  logic [KT_TOD_SEC_W-1:0] lead_sec_option[NUM_CARRY];
  logic [KT_TOD_SEC_W-1:0] lead_sec;

  for (genvar j = 0; j < NUM_CARRY; j++) begin : g_carry
    localparam sum_t CARRY_OFFSET = sum_t'(j) * sum_t'(KT_TOD_NS_PER_SEC);

    assign lead_sum[j]        = sum_t'(tod_i.ns) + sum_t'(cfg_i.pps_out_lead) - CARRY_OFFSET;
    assign lead_fits[j]       = !lead_sum[j][SUM_W-1];
    assign lead_sec_option[j] = tod_i.sec + KT_TOD_SEC_W'(j);
  end

  always_comb begin
    lead_ns  = lead_sum[0][KT_TOD_NS_W-1:0];
    lead_sec = lead_sec_option[0];
    for (int j = 1; j < NUM_CARRY; j++) begin
      if (lead_fits[j]) begin
        lead_ns  = lead_sum[j][KT_TOD_NS_W-1:0];
        lead_sec = lead_sec_option[j];
      end
    end
  end

  // ==========================================================================
  // Enable at boundaries and pulse
  // ==========================================================================
  logic [KT_TOD_SEC_W-1:0] last_sec_q;
  logic                    boundary;
  logic                    enable_q;
  logic                    enable;
  logic                    pps_q;

  assign boundary = (lead_sec != last_sec_q);
  assign enable   = boundary ? cfg_i.pps_out_enable : enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_sec_q <= '0;
      enable_q   <= 1'b0;
      pps_q      <= 1'b0;
    end else begin
      last_sec_q <= lead_sec;
      enable_q   <= enable;
      pps_q      <= enable && (lead_ns < cfg_i.pps_out_width);
    end
  end

  assign pps_o = pps_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off
  `KT_ASSERT(LeadNsInRange, lead_ns < KT_TOD_NS_PER_SEC)
  `KT_ASSERT(EnableHeldBetweenBoundaries, !$past(boundary) |-> (enable_q == $past(enable_q)))
  `KT_ASSERT(PulseOnlyWhenEnabled, pps_o |-> enable_q)
  `KT_ASSERT_ALWAYS(LowInReset, !rst_ni |-> !pps_o)
  `KT_ASSERT_KNOWN(PpsKnown, pps_o)
  // verilog_format: on

  `KT_COVER(EnableAtBoundary, boundary && cfg_i.pps_out_enable && !enable_q)
  `KT_COVER(DisableAtBoundary, boundary && !cfg_i.pps_out_enable && enable_q)

endmodule
