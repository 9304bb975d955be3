// ============================================================================
// kt_pts_descrambler.sv : self-synchronizing 64b/66b payload descrambler
// ============================================================================
module kt_pts_descrambler
  import kt_pts_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         bypass_i,
  input  kt_pts_slot_t slot_i,
  output kt_pts_slot_t slot_o,
  output logic         fresh_o
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Polynomial x^58 + x^39 + 1
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned HISTORY_W = 58;
  localparam int unsigned TAP_NEAR  = 39;
  localparam int unsigned LINE_W    = HISTORY_W + KT_PTS_PAYLOAD_W;
  // verilog_format: on

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                        restart;
  logic [          LINE_W-1:0] line;
  logic [KT_PTS_PAYLOAD_W-1:0] clear;

  logic [       HISTORY_W-1:0] history_d;
  logic [       HISTORY_W-1:0] history_q;
  logic                        zeroed_d;
  logic                        zeroed_q;
  logic                        bypass_q;

  logic                        valid_q;
  logic [ KT_PTS_HEADER_W-1:0] header_q;
  logic                        mark_q;
  logic                        align_q;
  logic [KT_PTS_PAYLOAD_W-1:0] payload_d;
  logic [KT_PTS_PAYLOAD_W-1:0] payload_q;
  logic [  KT_PTS_PHASE_W-1:0] phase_q;
  logic                        fresh_d;
  logic                        fresh_q;

  // ==========================================================================
  // Restart
  // ==========================================================================
  // A restart zeroes the history at the end of its cycle. The slot of that
  // cycle is still descrambled against the history it found, and the first
  // valid slot of a later cycle sees zeros.
  assign restart = !slot_i.align || (bypass_i != bypass_q);

  // ==========================================================================
  // Parallel descrambler
  // ==========================================================================
  // line[k] is received bit s(k - 58), so bit j of this slot is line[j + 58]
  assign line    = {slot_i.payload, history_q};

  always_comb begin
    for (int j = 0; j < KT_PTS_PAYLOAD_W; j++) begin
      clear[j] = line[j+HISTORY_W] ^ line[j+HISTORY_W-TAP_NEAR] ^ line[j];
    end
  end

  // ==========================================================================
  // History
  // ==========================================================================
  always_comb begin
    history_d = history_q;
    zeroed_d  = zeroed_q;

    if (restart) begin
      history_d = '0;
      zeroed_d  = 1'b1;
    end else if (slot_i.valid) begin
      history_d = line[LINE_W-1-:HISTORY_W];
      zeroed_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
      zeroed_q  <= 1'b1;
      bypass_q  <= 1'b0;
    end else begin
      history_q <= history_d;
      zeroed_q  <= zeroed_d;
      bypass_q  <= bypass_i;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  assign payload_d = bypass_i ? slot_i.payload : clear;
  assign fresh_d   = slot_i.valid && zeroed_q && !bypass_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      header_q <= '0;
      mark_q   <= 1'b0;
      align_q  <= 1'b0;
      fresh_q  <= 1'b0;
    end else begin
      valid_q  <= slot_i.valid;
      header_q <= slot_i.header;
      mark_q   <= slot_i.mark;
      align_q  <= slot_i.align;
      fresh_q  <= fresh_d;
    end
  end

  // Payload and phase are qualified by valid and align
  always_ff @(posedge clk_i) begin
    payload_q <= payload_d;
    phase_q   <= slot_i.phase;
  end

  always_comb begin
    slot_o.valid   = valid_q;
    slot_o.header  = header_q;
    slot_o.payload = payload_q;
    slot_o.mark    = mark_q;
    slot_o.align   = align_q;
    slot_o.phase   = phase_q;
  end

  assign fresh_o = fresh_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off
  `KT_ASSERT(ControlDelayed,
             1'b1 |=> ({slot_o.valid, slot_o.header, slot_o.mark, slot_o.align, slot_o.phase} ==
                       $past({slot_i.valid, slot_i.header, slot_i.mark, slot_i.align,
                              slot_i.phase})))
  `KT_ASSERT(BypassKeepsPayload,
             (slot_i.valid && bypass_i) |=> (slot_o.payload == $past(slot_i.payload)))
  `KT_ASSERT(RestartClearsHistory, restart |=> (history_q == '0))
  `KT_ASSERT(HistoryHoldsWithoutSlot, (!slot_i.valid && !restart) |=> $stable(history_q))
  `KT_ASSERT(FreshOnlyOnSlot, fresh_o |-> (slot_o.valid && !$past(bypass_i)))
  `KT_ASSERT(FreshAgainstZeros,
             fresh_o |-> (slot_o.payload == $past(
                 slot_i.payload ^ (slot_i.payload << TAP_NEAR) ^ (slot_i.payload << HISTORY_W))))
  `KT_ASSERT_KNOWN(ControlKnown, {slot_o.valid, slot_o.mark, slot_o.align, fresh_o})
  `KT_ASSERT(SlotKnown, slot_o.valid |-> !$isunknown({slot_o.header, slot_o.payload}))

  `KT_COVER(FreshSlot, fresh_o)
  `KT_COVER(BypassRestart, slot_i.align && (bypass_i != bypass_q))

  // verilog_format: on

endmodule
