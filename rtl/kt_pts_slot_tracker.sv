// ============================================================================
// kt_pts_slot_tracker.sv : RS-FEC codeword slot count and mark lock
// ============================================================================
module kt_pts_slot_tracker
  import kt_pts_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             fec_i,
  input  kt_pts_slot_t                     slot_i,
  output logic         [KT_PTS_SLOT_W-1:0] count_o,
  output logic                             lock_o,
  output logic                             misplaced_o,
  output logic                             missing_o
);

  `include "kt_assert.svh"

  // verilog_format: off
  localparam logic [KT_PTS_SLOT_W-1:0] LAST_SLOT = KT_PTS_SLOT_W'(KT_PTS_SLOTS - 1);
  // verilog_format: on

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                     fec_q;
  logic                     mark;
  logic                     track;
  logic [KT_PTS_SLOT_W-1:0] count_next;
  logic                     slot_zero;

  logic [KT_PTS_SLOT_W-1:0] count_d;
  logic [KT_PTS_SLOT_W-1:0] count_q;
  logic                     synced_d;
  logic                     synced_q;
  logic                     lock_d;
  logic                     lock_q;
  logic                     misplaced_d;
  logic                     misplaced_q;
  logic                     missing_d;
  logic                     missing_q;

  logic                     unused_slot;

  assign unused_slot = ^{slot_i.valid, slot_i.header, slot_i.payload, slot_i.phase};

  // ==========================================================================
  // Slot count
  // ==========================================================================
  // Marks are ignored with RS-FEC off, and the count keeps running
  assign mark        = fec_i && slot_i.mark;
  assign count_next  = (count_q == LAST_SLOT) ? '0 : count_q + 1'b1;
  assign slot_zero   = (count_next == '0);
  assign count_d     = mark ? '0 : count_next;

  // ==========================================================================
  // Synchronization and lock
  // ==========================================================================
  assign track       = fec_i && slot_i.align && (fec_i == fec_q);

  always_comb begin
    synced_d    = synced_q;
    lock_d      = lock_q;
    misplaced_d = 1'b0;
    missing_d   = 1'b0;

    if (!track) begin
      synced_d = 1'b0;
      lock_d   = 1'b0;
    end else if (slot_i.mark) begin
      if (!synced_q) begin
        synced_d = 1'b1;
      end else if (slot_zero) begin
        lock_d = 1'b1;
      end else begin
        lock_d      = 1'b0;
        misplaced_d = 1'b1;
      end
    end else if (synced_q && slot_zero) begin
      lock_d    = 1'b0;
      missing_d = 1'b1;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  // The count resets to the last slot so that the cycle held in the tap
  // register at release is slot 0 and the first tap cycle after release is
  // slot 1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fec_q       <= 1'b0;
      count_q     <= LAST_SLOT;
      synced_q    <= 1'b0;
      lock_q      <= 1'b0;
      misplaced_q <= 1'b0;
      missing_q   <= 1'b0;
    end else begin
      fec_q       <= fec_i;
      count_q     <= count_d;
      synced_q    <= synced_d;
      lock_q      <= lock_d;
      misplaced_q <= misplaced_d;
      missing_q   <= missing_d;
    end
  end

  assign count_o     = count_q;
  assign lock_o      = lock_q;
  assign misplaced_o = misplaced_q;
  assign missing_o   = missing_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off
  `KT_ASSERT(CountInRange, count_q <= LAST_SLOT)
  `KT_ASSERT(MarkZeroesCount, mark |=> (count_o == '0))
  `KT_ASSERT(CountAdvances,
             !mark |=> (count_o == (($past(count_o) == LAST_SLOT) ? '0 : $past(count_o) + 1'b1)))
  `KT_ASSERT(LockNeedsSync, lock_q |-> synced_q)
  `KT_ASSERT(LockRisesOnMark, $rose(lock_o) |-> $past(mark && slot_i.align))
  `KT_ASSERT(LockedOnSlotZero, lock_o |-> (count_o == '0 || $past(lock_o)))
  `KT_ASSERT(QuietWithoutTracking, !track |=> !(synced_q || lock_o || misplaced_o || missing_o))
  `KT_ASSERT(OnePulse, !(misplaced_o && missing_o))
  `KT_ASSERT(PulseDropsLock, (misplaced_o || missing_o) |-> (!lock_o && count_o == '0))
  `KT_ASSERT_KNOWN(ControlKnown, {count_o, lock_o, misplaced_o, missing_o, synced_q, fec_q})

  `KT_COVER(Locked, $rose(lock_o))
  `KT_COVER(Misplaced, misplaced_o)
  `KT_COVER(Missing, missing_o)

  // verilog_format: on

endmodule
