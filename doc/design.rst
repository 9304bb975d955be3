..
   ==========================================================================
   design.rst : Kamet microarchitecture
   ==========================================================================

###########################
Kamet-TC microarchitecture
###########################

1 Structure
===========

The block has an ingress path, an egress path and a register file on one
clock. The units are listed below, with the instance names used in
``kt_tc_top``.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Instance
     - Module
     - Job
   * - ``u_ingress``
     - ``kt_ingress_tagger``
     - Input register, parser (``u_parser``), sideband attach, output
       register
   * - ``u_admit``
     - ``kt_egress_admit``
     - Ready register, pacing credit, admission, cut on a fabric gap, frame
       context, input register of the egress path
   * - ``u_residence``
     - ``kt_residence``
     - Residence, range check, rate-ratio scaling through ``u_mul``
       (``kt_mul_signed``), delta variants, delta holding register, the
       residence, product and delta residue checks
   * - ``u_egr_parser``
     - ``kt_hdr_parser``
     - Verdict and field offsets of the frame in the egress input register
   * - ``u_delay``
     - ``kt_delay_line``
     - Eight beat stages between the input and output registers
   * - ``u_adder``
     - ``kt_corr_adder``
     - Old correctionField extraction, 65-bit add in two 32-bit stages,
       correction residue check
   * - ``u_csum``
     - ``kt_csum_repair``
     - Incremental UDP checksum update in two stages
   * - ``u_editor``
     - ``kt_lane_editor``
     - Edit plans, byte replacement, stomp, output register
   * - ``u_regs``
     - ``kt_apb_regs``
     - APB4 registers and counters

``kt_residue_check`` is the comparator leaf used at every check point. There
are no RAMs, clock gates or synchronizers. The delay line holds nine beats in
flops.

2 Egress schedule
=================

Cycle ``a`` is the admission of a frame, and beat ``k`` is taken from the
fabric in cycle ``a+k``. Beat ``k`` is in the input register in ``a+k+1``, in
delay stage ``j`` in ``a+k+1+j``, is edited from stage 8 in ``a+k+9`` and is on
the MAC port in ``a+k+10``. The residence path is the same for every frame, as
listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - ``a+1``
     - Low 40 bits of the residence, upper difference, residues of departure,
       ingress time, link delay and asymmetry
   * - ``a+2``
     - Range check, residence residue check, multiplier operand registers
   * - ``a+3`` to ``a+5``
     - Multiplier stages
   * - ``a+6``
     - Product residue check, rounded scaled term
   * - ``a+7``
     - Delta variants into the holding register
   * - ``a+8`` on
     - Delta held, checked in every cycle

The correction path depends on the correction beat ``c``. The messageType is
in beat ``c-2``, so the verdict arrives in ``a+c``. The old correctionField and
checksum are registered in ``a+c+1``, when beat ``c`` is in the input register. The
adder runs in ``s`` and ``s+1`` with ``s = a + max(c+2, 8)``, the checksum
repair in ``s+2`` and ``s+3``. The editor fills the checksum in ``a+c+7`` and
the correction in ``a+c+8`` and ``a+c+9``. The two extreme layouts are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Untagged L2 (c = 3)
     - Double-tagged IPv6 (c = 10)
   * - Old correction registered
     - 4
     - 11
   * - Adder stages
     - 8, 9
     - 12, 13
   * - Checksum repair
     - none
     - 14, 15
   * - Editor fills checksum
     - none
     - 17
   * - Editor fills correction
     - 11, 12
     - 18, 19

Each deadline holds with one cycle of slack. The holding register is written
again at the next admission plus 7. A corrected frame has at least ``c+1``
beats, so the next admission is no earlier than ``a+c+1`` and the adder has
read the register before it changes.

3 Residue checking
==================

Every residue is computed once where its value enters the egress path and is
carried with the frame. Departure, ingress time, link delay and asymmetry get
theirs in ``a+1``, latency and rate ratio get theirs when they are written to
the register file, and the old correctionField gets its residue in the cycle
it is registered. Each check compares the residue recomputed from a result
register with a prediction made only from carried residues. The multiplier
operand registers feed no residue branch.

The residence check compares the exact integer ``departure - ingress +
latency``, formed as the registered upper difference plus the low carry times
2\ :sup:`40` plus the 40-bit residence register, with the carried prediction.
The range decision and the multiplier operand read only those registers, so an
upset that moves the range decision is counted at this check. The prediction
passed on to the product and delta checks adds the residue of ``k * 2^64``,
where ``k`` is the wrap of the modular residence, so a frame in flight across a
wrap of the time bus is not flagged. The scaled term is predicted from the product
prediction and the residue of the discarded low bits ``D``, because
``2^41 * scaled = P + 2^40 - D``. The product, delta and correction checks apply
only to a residence in range, so a long stay in the fabric never counts as an
upset.

4 Reset timing
==============

``rst_ni`` drives the asynchronous clear of every reset flop through one net.
Synthesis and the layout stages up to placement see that net without a buffer
tree, so the constraints time ``rst_ni`` to data pins only and cut its
recovery and removal arcs with a false path. The flow builds the reset buffer
tree when it resizes the placed netlist (``repair_design`` in the placement
stage). The table below gives the reset timing in each stage of the layout
run of ``make pnr``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stage
     - Reset timing
   * - Floorplan, placement
     - Data pins only, recovery and removal cut
   * - Clock tree synthesis
     - Before the clock tree is built, ``syn/pnr_reset.tcl`` removes the cut
       and turns on the clear-to-output arcs. The repair after the clock tree
       works on recovery, removal and the paths from ``rst_ni`` through a
       clear to the outputs. The stage writes its SDC without the cut.
   * - Global route, final report
     - The SDC of the clock tree stage is read, and the same hook turns the
       clear-to-output arcs on again, because that setting is not kept in an
       SDC.

The final report gives the worst recovery, removal and clear-to-output slack
and the number of timed paths of each. ``syn/pnr_check.py`` fails the run if
any of the three has no timed path, which catches a cut that was carried past
the clock tree stage.

##########################################
PCS timestamp unit microarchitecture
##########################################

5 Structure
===========

The PCS timestamp unit has two channels of the same module, one per
direction, and a register file, each on its own clock. The units are listed
below, with the instance names used in ``kt_pts_top``.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Instance
     - Module
     - Job
   * - ``u_tx``, ``u_rx``
     - ``kt_pts_channel``
     - Tap and time registers, configuration in use, counters, counter
       clear, last stamp and status of one direction (``RECEIVE``
       parameter)
   * - ``u_*.u_descrambler``
     - ``kt_pts_descrambler``
     - 64-bit parallel descrambler over a 58-bit history, restart and fresh
       bit
   * - ``u_*.u_tracker``
     - ``kt_pts_slot_tracker``
     - Codeword count, synchronization and lock, misplaced and missing marks
   * - ``u_*.u_start``
     - ``kt_pts_start_detect``
     - Block class, receive decoder state, start and point blocks, point
       record with flags
   * - ``u_*.u_stamp``
     - ``kt_pts_stamp_calc``
     - Look-ahead for x, UI count, multiply, rounding, delay and time adds
   * - ``u_regs``
     - ``kt_pts_regs``
     - APB4 slave, configuration, status copies, stall counters, sticky
       events and interrupt, stamp holding registers
   * - ``u_tx_cfg_mirror``, ``u_rx_cfg_mirror``, ``u_tx_status_mirror``,
       ``u_rx_status_mirror``
     - ``kt_cdc_mirror``
     - Configuration toward each channel and status back, as state mirrors
   * - ``u_tx_reset_level``, ``u_rx_reset_level``
     - ``kt_cdc_sync``
     - Channel reset levels for ``STATUS``

There are no RAMs and no clock gates. Every signal that crosses between
clocks goes through ``kt_cdc_sync`` or ``kt_cdc_mirror``.

6 Channel pipeline
==================

Cycle 0 is the cycle in which the point block is on the tap inputs. The
pipeline has no stall, so a stamp can leave in every cycle. Its stages are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Cycle
     - Register
     - Content
   * - 1
     - tap, time
     - Tap slot and ``time_i`` of cycle 0
   * - 2
     - descrambled slot, count
     - Descrambled payload, fresh bit, codeword count, lock and mark events
   * - 3
     - point record
     - Start decision (receive decoder), pending start, point record with
       time, delay term, FEC mode, slot, phase and flags
   * - 4, 5
     - look-ahead
     - The point record waits for the sync headers of the rest of its group,
       which reach stage 2 in cycles 3 to 5. The headers of the blocks before
       the point in its group are kept from earlier cycles
   * - 6
     - UI count
     - delta (with x) plus or minus the phase, 10 bits signed
   * - 7
     - product
     - UI count times the 28-bit UI constant, a multiply by a constant
   * - 8
     - offset, time neighbours
     - Product bits 37:16 plus the delay term, with product bit 15 as the
       carry-in, which rounds once. Beside it, time bits 63:32 minus 2 to
       plus 2
   * - 9
     - low sum, high candidates
     - Time bits 31:0 plus the offset, with its carry. The offset's bits
       33:32 (-2 to +1) select the high half for a carry of 0 and of 1 from
       the neighbours
   * - 10
     - stamp
     - The carry selects the high half, and the register drives the stamp
       outputs

The longest stage holds one 34-bit add. The high half of the time moves by
at most two, so its neighbours are formed a stage early and the last two
stages only select, which keeps the time add off the offset's sign fan-out. The start decision on receive needs
the class of the slot after a terminate block, so the decoder runs one valid
slot behind the tap and decides the transition of the previous block when the
next one arrives. A start's own decision only needs the state after the block
before it, so the start is known in the cycle it reaches stage 2.

Each start captures the configuration in use (FEC mode, delay term and the
configured bit) into its pending record, so a configuration copy that lands
while the stamp is in flight cannot reach it. The delay term is formed once,
as +TX_DELAY or -RX_DELAY in 33 bits, when the channel registers the
configuration in use.

7 Clock crossing
================

``kt_cdc_mirror`` carries a bundle of state one way. The sender loads the
bundle and flips its request when its synchronized acknowledge equals the
request, and the receiver copies the bundle and flips its acknowledge when its
synchronized request differs. The bundle and the copy are not reset. Each end
combines its own reset with the other domain's reset, brought in by
``kt_cdc_reset_sync`` (asserted at once, released after two edges of the
local clock), so either reset clears both ends and they restart from equal
toggles.

The peer reset clears the receiver's flops at any point of a destination
period, so none of them drives an output. An output stage that only the
destination reset clears sits between the receiver and the ports. It takes
the copy into a hold register one edge after the copy, when the copy register
can no longer change, and commits it to ``dst_data_o``, ``dst_valid_o`` and
``dst_update_o`` three edges later. The peer reset also reaches this stage
through a ``kt_cdc_sync``, and a commit is dropped while the synchronized peer
reset is low, which also clears ``dst_valid_o``. A source reset that tears the
copy or hold register near an edge has therefore reached the commit before
the torn value could be taken, even if the first synchronizer flop resolves
late. Reading the copy register at the commit, or committing one edge
sooner, would leave this to a race between two reset paths.

The stage adds four destination cycles between the copy and the outputs. A
destination reset clears ``dst_valid_o`` at once, and a source reset clears it
at the third destination edge after it asserts, or the fourth when the
synchronizer resolves late. Until then the outputs keep their last copy and
may still take a copy that was taken before the reset.

The configuration mirror of a channel is sent from ``pclk_i`` and its status
mirror from the channel clock. The status bundle carries the six counters,
the last stamp and its flags, lock, alignment, the configured bit and the
count of counter clears, 271 bits in all. The output stages of the four mirrors
add about 1,300 flops (``make synth-pts``), most of them the hold and output
registers of the two status mirrors, which is the price of outputs that never
change off the local clock.

The channel reset level in ``STATUS`` comes from a ``kt_cdc_reset_sync`` of
the channel reset on ``pclk_i``, so it is right in the first cycle after a
register reset.

8 Reset behaviour
=================

A channel reset clears the pipeline, the counters, the last stamp, the
receive decoder, the descrambler history and the slot tracker, and through
the mirrors it clears both the configuration copy in the channel and the
status copy in the register file. A register reset clears the registers and,
through the mirrors, the same two copies, while the channel's pipeline and
counters keep running. The channel clears its counters at the first
configuration copy after either reset, which it recognizes as an update while
its registered copy-valid bit is still low, and at any copy whose clear
number differs from the one it last took. It counts the clears it performs
and returns the count with its status, so the register file can tell a clear
from a change of a counter and raises no event for it.

9 Reset timing
==============

Each of ``tx_rst_ni``, ``rx_rst_ni`` and ``prst_ni`` drives the asynchronous
clears of its own domain through one net, and it is timed like Kamet-TC's reset
(section 4). Recovery and removal are cut until the clock tree stage, where
``syn/pnr_reset.tcl`` takes the cut back for the ports that ``RESET_PORTS``
names in ``syn/pts_config.mk``.

Each reset also clears the reset synchronizers that carry it into the other
domains. These are the peer synchronizers at both ends of the four mirrors
and the two channel reset levels on ``pclk_i``, 20 flops in all. Their
release is asynchronous to the local clock by design, so the SDC checks no
removal at them and bounds the path to one period, as for the data
crossings. The mirror flops that these synchronizers clear are timed from the
synchronizer as ordinary paths of the local clock. The reset figures of
``make pnr-pts`` are listed below, the worst of both corners.

.. list-table::
   :header-rows: 1
   :widths: 16 30 24 30

   * - Reset
     - Recovery (endpoints)
     - Removal (endpoints)
     - Clear to output (paths)
   * - ``tx_rst_ni``
     - +2,125.5 ps (420, 6 on ``pclk_i``)
     - +82.2 ps (414)
     - +790.5 ps (1)
   * - ``rx_rst_ni``
     - +2,080.8 ps (427, 6 on ``pclk_i``)
     - +74.0 ps (421)
     - +827.5 ps (1)
   * - ``prst_ni``
     - +1,951.0 ps (309, 8 on the channel clocks)
     - +64.2 ps (301)
     - +796.0 ps (35)

The transmit and receive resets each reach one output, the stamp valid,
because the stamp data flops have no reset.

##############################
Time-of-day counter design
##############################

10 Structure
============

The time-of-day counter (``kt_tod_top``) holds the units listed below. The top
level only wires them and carries the port assertions. There is no RAM and no
clock gate. Every control signal that crosses between ``clk_i`` and
``pclk_i`` passes a shared crossing wrapper, and four wide values cross as
bundled data beside them (section 14).

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Module
     - Clock
     - Function
   * - ``kt_tod_counter``
     - ``clk_i``
     - Configuration in use, command execution with the sequence rule, the
       slew, steps and loads, and the two accumulators
   * - ``kt_tod_accum``
     - ``clk_i``
     - Segmented accumulators of the time of day and the time bus, with the
       carry-select nanosecond wrap and the output realignment
   * - ``kt_tod_servo``
     - ``clk_i``
     - Sample clamp, step decision, PI filter on one shared multiplier, lock
       and holdover states, adjustment in use
   * - ``kt_tod_pps_in``
     - ``clk_i``
     - Synchronizer, filter and arming, capture, compensation, overtaking
       steps, decisions and missing pulses
   * - ``kt_tod_pps_out``
     - ``clk_i``
     - Time plus lead, boundaries, enable and the pulse
   * - ``kt_tod_snapshot``
     - ``clk_i``
     - Snapshot register of the time pair, capture and servo values
   * - ``kt_tod_regs``, ``kt_tod_regs_cmd``
     - ``pclk_i``
     - APB4 registers, configuration transfer and reload, snapshot reads,
       events, stall count, and the command handshake with its drop and
       refusal rules
   * - ``kt_cdc_mirror`` (two), ``kt_cdc_reset_sync``
     - both
     - Configuration and command mirror, status mirror, the time-domain reset
       level on ``pclk_i``

11 Time counter
===============

Both times are accumulated in units of 2\ :sup:`-48` ns, and neither sum can
be closed in one 2.56 ns cycle at the slow corner, so each is cut into
segments of at most 32 bits whose carries are registered. The increment of
cycle ``m`` enters the lowest segments in cycle ``m+1``, the middle ones in
``m+2`` and the top ones in ``m+3``, and the lower segments are delayed so
that all bits of one cycle leave together. The time of day is split at
fraction bit 32, at the nanoseconds and at the seconds, and the time bus at
bits 32 and 64.

The nanosecond segment adds the carry of the fraction, the nanoseconds of the
period, the adjustment and the slew, and the nanosecond part of a step. A step
is first split into its fraction bits and a nanosecond part brought into
``[0, 10^9)`` with one second borrowed, so the nanosecond sum lies between one
second below zero and two seconds above. Four candidates, the sum less zero to
three seconds, are formed beside each other, and the last one that is not
negative is taken. The seconds add the number of wraps in the same cycle. A
load replaces the segments as they come to it, with the carries cleared.

The increment itself is registered, because it changes only when the
configuration, the servo's adjustment or the slew changes. A command is taken
in the cycle after its number lands, together with a configuration that the
same copy brings, so a slew's clamp uses the period that comes with it. A
servo step that meets a step or load command waits one cycle in a holding
register. The events that the servo and the 1PPS input see are delayed to the
cycle in which the change first shows on the early time, which is four
cycles after the command.

12 Servo
========

The servo runs one sample at a time on a fixed schedule of 16 busy cycles.
The sample is clamped and negated in the first two cycles, the step decision,
the lock count and the next state are formed in the third and fourth, and the
step leaves in the fourth, so the counter executes it in ``s+4``. One 48 x 16
multiplier serves both gains: the sample is split into three 16-bit limbs, the
integral term is formed first and the proportional term after it. The shift
rounds half up by adding the bit below the cut before an arithmetic right
shift, and a left shift saturates by comparing the bits that would leave. The
integrator and the adjustment are summed and clamped in their own cycles, and
every result is committed together in ``s+17``. Events and missing pulses that
arrive in the busy time are collected and applied after the commit, then the
mode change is judged from its two ends. Only the clamp to a new limit acts in
every cycle, so the adjustment never leaves the limit in use.

13 1PPS paths
=============

``pps_i`` passes a synchronizer whose flops start high, so a level already
high at the end of a reset is not taken as an edge. The filter counts the
synchronized high run, and the capture takes the early time of day in the
cycle the count reaches the filter width. Each captured edge is held in one
of three slots with its capture cycle, its time bus value and the running sum
of the steps at capture. At the decision the step sum is read again, so the
steps between capture and decision are added as one difference, and a load in
that window marks the slot discarded. The compensation and the holdoff
difference are formed while the edge waits, and the slot is read a cycle
before the final sum so that the sum starts from a flop. The missing-pulse
test compares the time bus with its reference as one three-term sum.

The output adds the lead to the early time of day, which can carry twice into
the seconds, compares the seconds with those of the cycle before to find a
boundary, takes the enable there, and registers the pulse, so ``pps_o`` leaves
a flop aligned with ``tod_o``.

14 Registers and crossings
==========================

The register file keeps the configuration registers, the command registers
and the counters on ``pclk_i``. Only numbers, levels and counters pass the two
``kt_cdc_mirror`` instances: the apply bit, the configuration, command and
clear numbers and the command code go to the time domain (about 30 bits), and
the configured level, the two returned numbers, the time-set flag, the servo
state, the six counters and the clear count come back (about 220 bits). The
mirror keeps four copies of every bit it carries, so nothing wide rides it.

The wide values are read across without a copy at the receiving end. The
counter loads its configuration in use straight from the configuration
registers in the cycle after a copy with a new configuration number lands,
and its command register from the register file's operand copy when the
command's number lands. The register file reloads its configuration
registers from the configuration in use after a register reset, and serves
the snapshot registers from ``kt_tod_snapshot``. Each source holds its value
while the reader may sample it, by the handshake and not by timing. The
configuration registers are locked from the write that changes their number
until a status copy returns that number, and they are refused with the same
conditions as a command, so the time domain never reads them mid-write. The
operand copy changes only with an accepted command, which needs the last one
returned. The configuration in use changes only on a copy with the apply bit,
and the apply bit stays clear until the reload has finished. The snapshot
changes only when a snapshot command executes, and the register file reads it
only while its snapshot-valid flop is set, which an accepted snapshot command
clears and its returned number sets. The read and its error are both decided
from flops of ``pclk_i``, so a reset of the time domain cannot split them. The configuration registers, the operand copy and
the snapshot have no reset, because a reset of their domain would change them
under a read of the other domain, and each is read only after the handshake
has written it. The configuration in use is reset by ``rst_ni``, and the
reload guards against that reset as described below. The
SDC bounds every crossing path to one period of data path.

The reload waits for the second status copy after the register reset,
because the first can have been sampled before the last configuration copy
sent before the reset had landed. A time-domain reset that asserts around the
read can tear it, so a reset level seen in the cycle after the read puts the
reset configuration in place, which is then the one in use, and the registers
stay hidden and locked through that cycle. A read never
waits on ``clk_i``: a read or write that the handshake cannot serve is
refused with ``PSLVERR`` and a level in ``STATUS`` says why.

The command handshake sits in its own module. It refuses a write while the
command is busy, judges the operands in the setup phase, and marks a pending
command dropped when the time-domain reset level is seen. It treats the status
copy as stale from a time-domain reset until a copy raises the copy-valid
level again. A copy taken before the reset can still land until the mirror's
output stage sees the peer reset, after a short reset even once the reset
level has cleared, and it would show the time domain ready with the old
numbers. Every time-domain reset makes the copy invalid, so a copy that raises
the valid level is always new. After a register reset the command is also busy
until the reload has ended, because the first status copies after that reset
can carry the configured level and the executed number of the time domain
from before it saw the reset, and a command accepted on them would take a
number that the first configuration copy then marks executed without running
it. The configuration lock uses the same readiness of the status copy.

The mirrors are the shared ``kt_cdc_mirror``, so both ends are reset by either
domain and the receiver's copy is valid only after its first copy. The time
domain tells the first copy after any reset from the copy-valid level and takes
its command, configuration and clear numbers without acting on them, apart
from putting the configuration in use when that copy has the apply bit.

The servo keeps its own copy of the nine fields that a sample uses, taken in
every idle cycle, because a configuration copy can land inside its busy time
and the sample must finish under the configuration of its sample cycle.

15 Resets
=========

``rst_ni`` clears the accumulators, the configuration in use (to the reset
configuration), the slew, the servo, both 1PPS units and the counters, and
through the mirrors it clears both copies. The snapshot keeps its value.
``prst_ni`` clears the registers other than the configuration registers and
the operand copy and, through the mirrors, both copies, while the time domain
keeps running with its configuration in use, because the copies that follow
carry the apply bit clear. The time-domain reset level reaches the register file through a
reset synchronizer of ``rst_ni`` itself, so it is right in the first cycle
after a register reset.
