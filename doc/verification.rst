..
   ==========================================================================
   verification.rst : Kamet verification methods and results
   ==========================================================================

######################
Kamet-TC verification
######################

1 Approach
==========

The block has one transaction-level reference model, a C program called over
DPI-C from the testbench, written from the specification by engineers who did
not read the RTL. It parses each frame itself, computes the residence with
exact 128-bit arithmetic beside the specified rounding, and recomputes the UDP
checksum from scratch over the pseudo-header. Expected values come only from
this model, from the testbench's own models of the ports and from tshark,
which decodes every egress capture as an independent check of the
correctionField and the UDP checksum.

The model has a self-test of its own in ``dv/model``, which ``make test`` runs
first (run ``model``). It checks the model against hand-worked cases of the
time-bus wrap, rounding, saturation, checksum rules, runts, field offsets,
parsing and modes, and checks random frames against a checksum written
separately from the model's and against the incremental rule.

The top-level testbench drives the four stream ports, the time bus and the APB
port. Its MAC receiver, store-and-forward fabric, MAC transmitter and APB
models check every beat at the ports, including the latency of every beat, the
pacing rule, the ready rule, the sideband and the counters. Every test runs in
the simulator and in Verilator from a random register state on a fixed seed,
with every assertion of the RTL enabled, and stops on a cycle watchdog. The
multiplier, the correction adder with its residue check and the parser have
unit testbenches, and so do the other units where a unit test was the simplest
way to reach a corner.

The top-level tests and their stimulus helpers are methods of classes declared
in ``tb_top``. Verilator compiles each method as a function of its own, so the
top-level model is built with Verilator's default C++ optimization. The fault
monitor, which forces register bits, stays a process of the module.

2 Simulation tests
==================

The top-level tests are listed below with what each one checks. ``make test``
runs them with the seeds of ``dv/tb/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Test
     - Checks
     - Specification
   * - ``e2e_smoke``
     - PTP and other frames from the stimulus captures, MAC to fabric to MAC,
       bit-exact against the model
     - 4, 5, 6
   * - ``line_rate``
     - Back-to-back minimum-size frames mixed with event messages, admission
       in the first cycle the pacing rule allows
     - 6.1
   * - ``latency_encaps``
     - All nine encapsulations, event, general and other frames in every
       mode, latency of every beat on both paths
     - 5.1, 6.2
   * - ``residence_rr``
     - 5,000 random residences up to 1 ms and rate ratios over the full
       signed range, error against the exact value
     - 6.3
   * - ``p2p``
     - Link delay up to 100 us as a register pair, asymmetry of either sign,
       Sync only, CPU class of Pdelay messages
     - 5.2, 6.3, 7.2
   * - ``corners``
     - Straddling correctionField, runts, negative and largest incoming
       corrections, saturation, 58-byte Sync, bad and zero checksums, the
       time bus wrap, residence out of range, rate-ratio write in a burst,
       fabric gaps and errors
     - 6.3 to 6.8
   * - ``ready_drops``
     - Random MAC ready drops and the ready rule
     - 6.1
   * - ``apb_regs``
     - Reset values, writes, strobes, errors and counter read-back
     - 7, 8
   * - ``reset_mid``, ``reset_traffic``
     - Reset asserted at random beats under traffic on both paths, first
       beats and an APB access in the first cycle after reset, nothing
       leaking across the reset
     - 2
   * - ``random_mix``
     - Random traffic of every kind with random configuration
     - all
   * - ``gap_every_beat``
     - A fabric gap after every beat position of a double-tagged IPv6 Sync
       and an untagged L2 Sync
     - 6.7
   * - ``stray_beats``
     - Beats outside a frame on both inputs, dropped and counted
     - 5.3, 6.1
   * - ``counters_all``
     - Every counter by its real cause, clear, and a clear swept around an
       event
     - 8, 9
   * - ``config_burst``
     - Mode, rate ratio, latency, link delay and asymmetry changed inside a
       burst, including a write in the cycle of an admission
     - 7.3, 9
   * - ``fault_results``, ``fault_rr0``
     - Single-bit upsets of the residence, product, scaled term, delta and
       sum registers between their write and last read and after it, with
       random and zero rate ratios, and every bit of the upper residence
       difference and the low carry for each value of the carry (section
       5.2). Every counter of each frame is checked against the counter rule
     - 6.6, 10
   * - ``fault_range``
     - Residences out of range in both directions with a non-zero rate ratio,
       and upsets of the range bits
     - 6.5, 6.6
   * - ``fault_missrate``
     - At least 14,000 upsets of each multiplier operand register with the
       rate ratio and ingress time drawn afresh for every frame, measured
       escape rate against 1/651
     - 10
   * - ``fault_back_to_back``
     - Pairs of corrected frames at overheads of 0 to 7, the second admitted
       in the cycle after the first one's last beat, with one upset of the
       held delta of either frame (section 5.1). The upset frame is stomped
       and counted once in ``RES_ERR_DELTA``, and in ``RES_ERR_CORRECTION``
       exactly when the counter rule names it. The other frame is bit-exact,
       and every counter of the pair is checked to one value. Streams at an
       overhead of 0 with no gap between frames and upsets in half of them
     - 6.1, 6.6, 10
   * - ``pace_back_to_back``
     - 5,600 frames at overheads of 0 to 16 bytes with ready high, dropped at
       random or driven by a wire model (section 2.1). Minimum-size and
       shorter frames, event messages of every encapsulation ending with
       their correctionField or inside it, stomp requests, residences out of
       range, rate ratio and latency rewritten under traffic
     - 6.1, 6.2, 6.5, 9

2.1 Back-to-back admission
--------------------------

From a credit of 0, a frame of 57 bytes or more leaves a credit of at most
``PACE_OVERHEAD`` after its last beat. Its full beats charge what a cycle
drains, and its padding is smaller than the bytes missing from its last beat.
An overhead of 7 or less therefore lets the next frame in straight after the
last beat. At an overhead of 0 the credit stays at 0, so frames of 57 bytes or
more follow each other without a gap for as long as ready is high.

``pace_back_to_back`` runs eight phases of 700 frames. The MAC transmitter
checks the ready rule of the pacing credit in every cycle, the latency of
every beat, every frame against the model, and that no frame starts more than
11 cycles after ready fell. The specification gives the pacing rule for every
overhead and does not state separately what happens below the wire's own
overhead of 24 bytes. The block then admits faster than the wire, and only the
MAC's ready holds it back, which the wire model does. It sends 8 bytes a
cycle, adds the padding and 24 bytes to each frame, and holds ready low while
96 bytes or more wait. The results with seed 21 are listed below. Admissions
without a gap are those in the cycle after the last beat of the frame ahead,
and the wire rate counts every frame as its padded length plus 24 bytes.

.. list-table:: pace_back_to_back phases, seed 21
   :header-rows: 1
   :widths: 12 40 24 24

   * - Overhead
     - Ready
     - Admissions without a gap, of 699
     - Wire bytes per cycle
   * - 0
     - High
     - 615
     - 9.79
   * - 0
     - Dropped at random
     - 468
     - 8.60
   * - 0
     - Wire model, backlog up to 219 bytes
     - 491
     - 7.95
   * - 1
     - High
     - 594
     - 10.22
   * - 4
     - Dropped at random
     - 430
     - 8.46
   * - 7
     - Dropped at random
     - 300
     - 8.37
   * - 7
     - Wire model, backlog up to 194 bytes
     - 319
     - 7.96
   * - 16
     - Dropped at random
     - 0
     - 7.71

All 5,600 frames matched the model, every one of the 58,978 beats left 10
cycles after it was taken, and no counter differed from the expected value.
At most three frames were between admission and their last beat on the MAC
port. That is the most the pacing rule allows, because a frame stays for its
beats plus 10 cycles, and the next admission comes at least 7 cycles later and
no earlier than the cycle after its last beat. The same test passed with 24
further seeds in the simulator and 8 in Verilator.

3 Formal proofs
===============

The delay line and the egress admission unit are proved on their own with
SymbiYosys. Each unit has a proof harness in ``formal/`` that instantiates it,
drives its inputs freely and states the properties as clocked assertions of one
expression, which is the form that Yosys takes through its SystemVerilog reader.
The same properties are written again as concurrent SVA in a checker module
that the unit testbench runs in the simulator and in Verilator (section 3.4).
``make formal`` runs every job and fails on any property that is not proved,
on an undecided proof, on an unreached cover and on a job whose proof holds
fewer assertions or covers than its harness declares.

In both harnesses the first cycle is in reset, and reset may be asserted again
in any later cycle. The trackers in the harness are reset with the unit.

3.1 Delay line
--------------

The harness drives ``kt_delay_line`` at its shipped depth of 8 stages with an
arbitrary beat in every cycle. A free pick input chooses one beat, valid or
not, and the harness follows it through the stages. A symbolic 64-bit data
value, held constant, may enter at most once between resets, and the harness
counts the words that enter and leave. The properties are listed below.

.. list-table:: Delay line properties
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - ``TrackedValid``
     - Stage j holds the picked beat exactly j cycles after it entered (j = 1
       to 8), and is valid exactly when the beat was valid, so no word is
       dropped and none is invented.
   * - ``TrackedWord``
     - ``sof``, ``data`` and ``keep`` of a valid picked beat are unchanged in
       every stage.
   * - ``TrackedEndKept``
     - ``last`` and ``err`` of a valid picked beat are never cleared.
   * - ``TrackedEndNotSet``
     - ``last`` and ``err`` are never set on the way. The cut is applied to
       stage 0 by the admission unit, and the delay line has no input for it.
   * - ``InFlightCount``
     - Words in minus words out equals the number of valid stages.
   * - ``InFlightBound``
     - Words in flight never exceed 8.
   * - ``ValueOnce``
     - The watched value leaves at most once.
   * - ``ValueLatency``
     - The watched value leaves exactly 8 cycles after it entered and in no
       other cycle.

Three harness lemmas (``TrackedAgeRange``, ``WatchAgeRange`` and
``WatchLeftAfterEntry``) are proved with them. They restrict only the states of
the trackers and let the induction close.

3.2 Egress admission
--------------------

The harness drives ``kt_egress_admit`` with every input free in every cycle.
No AXI4-Stream hold rule is assumed, so the properties hold for any fabric. The
harness follows fabric frames at the port. A frame is open from the transfer
of its first beat until its ``tlast`` beat is transferred, including the rest
of a cut frame, and it is admitted when its first beat carries ``sof``. The
pacing credit is read from the register ``credit_q`` inside the unit.

.. list-table:: Admission properties
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - ``ReadyInAdmittedFrame``
     - ``fab_rx_tready_o`` is high in every cycle of an open admitted frame.
   * - ``ReadyWhileDropping``
     - ``fab_rx_tready_o`` is high in every cycle of an open dropped frame.
   * - ``CreditBound``
     - The credit never exceeds 314 bytes, which is a credit of at most 7 when
       the frame ends, plus the largest end charge of 60 + 255 bytes, less the
       8 bytes drained. A cover shows that 314 is reached, and it fits the
       10-bit credit register.

3.3 Results
-----------

The table below gives the result of each task, run with ``-j 2`` on the
8-core build machine while other jobs were running.

.. list-table:: Proof results
   :header-rows: 1
   :widths: 22 26 16 22 14

   * - Job and task
     - Engine
     - Depth
     - Result
     - Wall time
   * - Delay line, prove
     - smtbmc with Yices, k-induction
     - 12
     - Unbounded proof
     - 9 s
   * - Delay line, cover
     - smtbmc with Yices
     - 20
     - 3 of 3 covers reached at step 10
     - 1 s
   * - Admission, prove
     - abc pdr
     - Unbounded
     - Unbounded proof
     - Below 1 s
   * - Admission, cover
     - smtbmc with Yices
     - 24
     - 4 of 4 covers reached, the credit bound at step 11
     - Below 1 s

Each proof was also run against planted one-line faults in copies of the
units. All 8 faults in the delay line (a skipped stage, a cleared or a set
``last`` or ``err``, stale ``keep``, a changed ``sof``, a duplicated word) and
all 6 in the admission unit (tready without the credit rule, tready low while
dropping or after a cut, a frame closed early, a full pad charge, admission at
a credit of 8) failed the proof.

3.4 The same properties in simulation
-------------------------------------

``kt_delay_line_sva`` and ``kt_egress_admit_sva`` state the properties as
concurrent SVA, with sequences in place of the proof trackers. They are
instantiated by the unit testbenches ``tb_kt_delay_line`` and
``tb_kt_egress_admit``, which drive random traffic from a fixed seed and also
check the units against their own models. The delay line testbench runs six
traffic profiles with resets inside them. The admission testbench runs five
profiles of frame lengths, MAC pauses, gaps that cut frames, stray beats and
overheads up to 255 bytes, and compares the credit and ``fab_rx_tready_o`` with
the pacing rule of the Kamet-TC interface specification, section 6.1, in every
cycle. The results with seed 1 are listed below. The simulator and Verilator
draw the same stimulus, so their counts agree.

.. list-table:: Unit testbench results, seed 1
   :header-rows: 1
   :widths: 30 30 40

   * - Testbench
     - Checks passed
     - Coverage of the property cases
   * - ``tb_kt_delay_line``
     - 33,222, none failed
     - The line full, the watched value through it after every reset
   * - ``tb_kt_egress_admit``
     - 108,137, none failed
     - 2,849 frames admitted, 109 cut, 151 dropped, credit up to 314

The same planted faults fail both testbenches through the SVA checkers.

3.5 Limits
----------

The proofs cover each unit alone at its shipped parameters, and the delay line
fed by the admission unit inside ``kt_tc_top`` is not proved as one. The units'
own assertion macros are not part of the proofs, because Yosys defines
``SYNTHESIS`` when it reads the design, which removes them. The watched-value
properties assume that the value enters at most once between resets, and the
tracked-beat properties need no such assumption.

4 Mutants
=========

Thirty one-line faults were drawn with ``shuf`` across the units by
``dv/mutants/draw.py``, fifteen in control logic and fifteen in the datapath.
They are deliberate test bugs, each applied to a copy of the tree and run
against the test named in its row of ``dv/mutants/mutants.csv``. ``make
mutants`` elaborates every copy first, so a mutant that does not build is never
counted as killed. A kill is a failure of the test's own checks, of an RTL
assertion or of the cycle watchdog.

Row m14 left the table when its line, the lane editor's high-stage mismatch
clause, was removed, and row m31 was drawn in its place. ``make mutants`` kills
all 30 rows, and none is waived. Five rows survived their first run. Rows m03,
m07 and m15 were killed by new checks in the admission unit testbench, row m10
by moving it to ``corners-6`` and row m31 by moving it to the lane editor unit
testbench. The rows and their tests are described in
``dv/mutants/README.rst``.

Row m31 turns off the lane editor's per-cycle clause that fails an edited frame
while the delta holding register shows a residue mismatch for it. Its own test
is the lane editor unit testbench. Run in the simulator with the seeds of the
test list, it survives ``e2e_smoke``, ``fault_results``, ``fault_rr0``,
``fault_range``, ``random_mix``, ``corners``, ``line_rate`` and
``pace_back_to_back``, because a mismatch in the holding register stays until
the frame's last beat unless the next frame's delta replaces it first (section
5.1). ``fault_back_to_back`` with seed 20 was run once on a scratch copy of the
tree with the row's line changed by hand. It failed by its own checks, with 479
of 78,465 checks failed in the simulator and the same in Verilator. Of the 210
upsets of the first frame's delta in the pairs, 6 were stomped, none of the 30
in the cycle in which the second delta loads. Upsets of the second frame's
delta were all stomped. The row and its test in the table are unchanged.

5 Upset injection
=================

The fault tests invert one bit of a register named in section 10 of the
specification for one cycle, from the testbench. The flipped value stays in
the register until its next write, as an upset of a flop would. Each upset
falls between the register's write for a corrected frame and its last read,
and the test checks that the frame is stomped and counted at a check point,
and that no frame without an upset is stomped or counted.

The miss rate on the multiplier inputs is measured by ``fault_missrate``. It
injects 16,000 upsets into each operand register, with the rate ratio and the
ingress time drawn afresh for every frame, and checks that every escape is a
case where the other operand is 0 modulo 651 and that the escape rate lies
within a factor of two of 1/651. The simulator and Verilator draw the same
stimulus for a seed and report the same escape counts.

Each frame with an upset is judged by the counter rule of the Kamet-TC
interface specification, section 6.6. From the frame, the rate ratio, the
register, the bit and the cycle of the upset, the testbench derives the
residue counters that must move, whether the frame is edited, stomped or
counted in ``RANGE_ERR``, and the sum that the adder forms, which decides
``SATURATED``. Every counter is checked to that one value, frame by frame for
frames sent alone and through the scoreboard for streams. A frame that the
rule leaves uncounted must leave bit-exact to the model, except after an
operand upset that escapes because the other operand is 0 modulo 651. Some
upsets fall after the last read, where the rule counts nothing: those of the
held delta, the upper difference and the low carry in the four cycles after
their window, of the product in admission + 7 and of residence bits 36 to 39
after the decision cycle.

The first cycle of each upset window is measured as well. At the start of
each fault test a calibration run sends frames of every encapsulation and
records the first cycle after admission in which each register holds the
value that the model predicts for the frame. The latest of these cycles opens
the window, so a register written in two halves is upset only once both
halves hold the frame's value, and the test fails if it differs from the
cycle that the rule gives. The low half of the sum is written one cycle
earlier, so its bits are also upset in that cycle. The upper difference and
the low carry hold the same value for most frames, so the calibration cannot
see when they are written. Their window is the decision cycle of the rule,
and an upset ahead of the write would be lost and fail the test.

``fault_results``, ``fault_rr0`` and ``fault_range`` were also run once with
seeds 101 to 108 in the simulator, and ``fault_results`` with seeds 101 to
104 in Verilator, outside the test list. Every run passed.

5.1 Frames admitted back to back
--------------------------------

The delta of a frame is written into the holding register at the end of
admission + 7 and is checked until the cycle before its last beat leaves. A
frame admitted in the cycle after the last beat of the one ahead writes its own
delta one cycle before that last check, so the specification ends the delta
check of the first frame one cycle earlier in that case (section 6.6 of the
interface specification). ``fault_back_to_back`` ends the upset window of the
first frame at the cycle in which the second delta loads and judges every
upset by the counter rule. Frames of a pair are sent from an idle port at an
overhead drawn from 0 to 7, and the test checks that the second is admitted
straight after the first one's last beat. The results with seed 20 are listed
below. They are the same in the simulator and in Verilator.

.. list-table:: fault_back_to_back upsets, seed 20
   :header-rows: 1
   :widths: 40 12 12 18 18

   * - Upset of the held delta
     - Upsets
     - Stomped
     - Counted in ``RES_ERR_DELTA``
     - Counted in ``RES_ERR_CORRECTION``
   * - First frame, random cycle of its window
     - 150
     - 150
     - 150
     - 36
   * - First frame, admission + 8
     - 30
     - 30
     - 30
     - 30
   * - First frame, cycle in which the second delta loads
     - 30
     - 30
     - 30
     - 0
   * - Second frame, its admission + 8
     - 30
     - 30
     - 30
     - 30
   * - Streams at an overhead of 0, random cycle of the window
     - 293
     - 293
     - 293
     - not tallied, each checked by the scoreboard

Every count in the table is the one that the counter rule names for the
upset. The 66 upsets of the first frame counted in ``RES_ERR_CORRECTION`` fell
at admission + 8 to + 12, before the adder had read the half of the delta
that holds the upset bit. The sum is written from admission + 10 for untagged
L2 frames to + 14 for IPv6 frames with two tags, so 137 of the 210 upsets fell
after the first frame's sum was formed, where only the delta check counts
them. The residence, product, scaled term and sum windows of the first frame
end before the second frame writes those registers, so back-to-back admission
shortens no other window. The test also passed once with seeds 101 to 108 in
the simulator and 101 to 104 in Verilator.

5.2 Upper residence difference and low carry
--------------------------------------------

The range decision and the residence check read the upper difference
(``high_diff_q``, 25 bits) and the low carry (``low_carry_q``, 2 bits) in the
decision cycle only, admission + 2. ``fault_results`` sends corrected frames
alone in both modes and flips every bit of each register in that cycle, with
the low carry at each of its three values. A carry of -1 or +1 needs the low
40 bits of the departure and the ingress time on either side of a multiple of
2\ :sup:`40`, so the time bus is loaded next to one before each frame. For a
carry of +1 the ingress time lies up to 2\ :sup:`31` after the departure and
a latency of 0xFFFF_FFFF makes up the difference. Every bit of the upper
difference is flipped twice and every bit of the low carry ten times for each
carry and mode, half in the decision cycle and half in one of the four cycles
after it. The test checks that each frame has the carry it was built for.

An upset of the low carry can leave it at -2, which the arithmetic never
writes and which the assertion ``LowCarryAboveMinusTwo`` of ``kt_residence``
refuses in the decision cycle. The fault monitor turns that one assertion off
from the falling edge of the upset to the next falling edge, for upsets that
leave -2 only, and it stays on in every other cycle and test. Left on, it
fired 20 times in a run of ``fault_results``, once for each such upset.

The results with seed 16 are listed below. They are the same in the simulator
and in Verilator. No upset escaped.

.. list-table:: Upsets of the upper difference and the low carry, seed 16
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Upset
     - Upsets
     - Stomped, ``RES_ERR_RESIDENCE``
     - Also ``RES_ERR_PRODUCT``, ``_DELTA``, ``_CORRECTION``
     - Frame moved out of range
   * - ``high_diff_q`` bits 0 to 23, admission + 2
     - 144
     - 144
     - 0
     - 144
   * - ``high_diff_q`` bit 24, admission + 2
     - 6
     - 6
     - 6
     - 0
   * - ``low_carry_q`` bits 0 and 1, admission + 2
     - 60
     - 60
     - 0
     - 60
   * - Either register, admission + 3 to + 6
     - 210
     - 0
     - 0
     - 0

Each of the 75 cases of bit and carry of the upper difference and the 6 of
the low carry was reached. A flip of bits 0 to 23 of the upper difference or
of the low carry changes the residence by a power of two from 2\ :sup:`40` to
2\ :sup:`63`, leaves bits 0 to 23 of the upper part non-zero and so moves the
frame out of range. Those frames left unchanged, stomped and counted in
``RANGE_ERR``. A flip of bit 24, the sign, changes the residence by
2\ :sup:`64` and leaves the frame in range with a different wrap of the time
bus, so its prediction is wrong by 2\ :sup:`64`. It was edited, stomped and
counted at all four check points, because no rate ratio drawn met either
condition of note 1 of section 6.6 of the interface specification. Upsets after the decision cycle changed nothing.

6 Coverage
==========

``make coverage`` builds the top-level testbench and every unit testbench in
Verilator with line and user coverage, runs every test of the test list, and
folds the points of all passing runs onto the RTL sources with
``dv/scripts/coverage.py``. In Verilator 5.052 a line point is a statement
block and a branch point is one arm of an if or case, and ``assign`` statements
carry no point. Expression, toggle and state coverage are not measured. The
target is 90 % of line points and of branch points, and every ``KT_COVER``
point of the RTL must be hit. The waivers, each with its reason, are in
``dv/coverage_waivers.txt``: the testbench-only tracker code of the assertions,
and case items that end in ``return`` inside a function, which Verilator never
counts.

The last run gave 187 of 188 line points (99.5 %), 252 of 252 branch points
and all 37 cover points. The missed line point is the empty default item of
the parser's header walk, which no frame can reach.

7 Reset from an unknown state
=============================

The reset testbench ``tb_reset_x`` in ``dv/gate`` drives ``kt_tc_top`` alone.
Every input is held at a known idle value (valid, select and enable low,
``mac_tx_ready_i`` high), and every register starts at X, because the
simulator is run without a random start state. ``rst_ni`` is asserted at time
0, held for 6 rising edges and released from the clock. The setup phase of a
read of ``ID`` falls in the first cycle after reset, and the outputs are
watched for 16 more cycles after the access. Each output is sampled in the
middle of every cycle. The first sample comes before any rising edge, so the
first cycle of reset is checked on the asynchronous clear alone.

The checks are listed below with the section of the interface specification
that sets each value.

.. list-table:: Reset checks
   :header-rows: 1
   :widths: 26 56 18

   * - Cycles
     - Check
     - Specification
   * - Every cycle
     - ``fab_tx_tvalid_o``, ``fab_tx_tlast_o``, ``fab_rx_tready_o``,
       ``mac_tx_tvalid_o``, ``mac_tx_tlast_o``, ``mac_tx_stomp_o``,
       ``apb_pready_o`` and ``apb_pslverr_o`` are 0 or 1
     - 2
   * - In reset
     - ``fab_rx_tready_o``, ``fab_tx_tvalid_o``, ``mac_tx_tvalid_o`` and
       ``apb_pready_o`` are low
     - 2
   * - After reset
     - Both ``tvalid`` and ``tlast`` outputs, ``mac_tx_stomp_o`` and
       ``apb_pslverr_o`` are low
     - 2, 7.1
   * - First cycle after reset
     - ``fab_rx_tready_o`` is low, and high in every later cycle
     - 6.1
   * - Access phase of the read and later
     - ``apb_pready_o`` is high
     - 7.1
   * - Access phase of the read
     - ``apb_prdata_o`` is 0x4B54_0100
     - 7.2

``make test`` runs the testbench on the RTL (run ``reset-x``) and ``make
gatesim`` on the synthesized netlist (run ``gate-reset-x``). Each run made 361
checks and none failed.

The test was made to fail once, on a scratch copy of the synthesized netlist in
which the asynchronous clear of the flop that drives ``mac_tx_stomp_o``
(``u_editor.stomp_q``) was tied to its inactive level. That run failed one
check (``mac_tx_stomp_o`` unknown at the first sample, half a cycle after
``rst_ni`` fell) and passed 360. The flop loads a
known value at the first rising edge, so only the sample before that edge sees
the fault. A scratch copy of the testbench that never asserts ``rst_ni``
reported all eight outputs unknown on the RTL, which shows that the RTL run
does start from X.

Only the eight control outputs and the read data of the access are checked. A
probe on a scratch copy of the testbench found ``fab_tx_tdata_o`` unknown in
every cycle, and ``mac_tx_tdata_o`` and ``mac_tx_tkeep_o`` unknown from the
second cycle after reset, each with its ``tvalid`` low. The outputs are sampled
once a cycle, so an X that comes and goes between two samples is not seen, and
a register without reset that reaches no output within 18 cycles of reset is
not seen by this test.

8 Gate-level simulation
=======================

``make gatesim`` runs synthesis (``make synth``) and then simulates the netlist
on the ASAP7 RVT cell models of the flow's platform, with the models' specify
blocks off. Every cell switches in zero time, no timing check runs, and every
register starts at X. The models are the typical-corner files, which have the
same logic functions as the slow-corner libraries that synthesis maps to. A
missing netlist or cell model fails the target.

The top-level testbench is built from ``dv/gate/tb_top.f``, which reads the
package ``rtl/kt_pkg.sv``, the testbench and the C model, never the RTL
modules, with ``KT_GATE_LEVEL`` defined. The define leaves out the upset tests
and their lint waivers, the only parts of the testbench that name signals
inside the block. Every other test of ``dv/tb/tests.txt`` runs with its seed
and is checked by the same port models, scoreboard and C model as on the RTL,
and the pcap check decodes the gate-level captures with tshark. The reset test
of section 7 runs on the netlist as well. CI runs ``make gatesim``.

The results of one run are listed below. Every test made as many checks as on
the RTL and ended in the same cycle. The times are those of each test run
alone on the 8-core build machine with the compiled image already in the
simulator's cache, beside the same test on the RTL.

.. list-table:: Gate-level results
   :header-rows: 1
   :widths: 28 22 16 16 18

   * - Run
     - Checks passed
     - Netlist
     - RTL
     - Cycles
   * - ``e2e_smoke``
     - 31,305
     - 1.8 s
     - 1.5 s
     - 6,879
   * - ``line_rate``
     - 62,009
     - 2.8 s
     - 2.3 s
     - 15,121
   * - ``latency_encaps``
     - 67,386
     - 2.1 s
     - 2.4 s
     - 13,676
   * - ``residence_rr``
     - 292,973
     - 4.6 s
     - 2.9 s
     - 80,256
   * - ``p2p``
     - 7,248
     - 1.8 s
     - 1.0 s
     - 1,572
   * - ``corners``
     - 18,486
     - 2.0 s
     - 1.5 s
     - 7,286
   * - ``ready_drops``
     - 27,967
     - 1.9 s
     - 1.4 s
     - 8,450
   * - ``apb_regs``
     - 16,652
     - 1.8 s
     - 1.2 s
     - 4,351
   * - ``reset_mid``
     - 21,783
     - 1.8 s
     - 1.3 s
     - 5,109
   * - ``random_mix``
     - 38,755
     - 1.8 s
     - 1.9 s
     - 9,232
   * - ``gap_every_beat``
     - 13,500
     - 1.9 s
     - 1.6 s
     - 7,464
   * - ``stray_beats``
     - 5,828
     - 1.6 s
     - 1.3 s
     - 1,897
   * - ``counters_all``
     - 14,806
     - 2.1 s
     - 1.2 s
     - 8,144
   * - ``reset_traffic``
     - 85,701
     - 2.9 s
     - 2.6 s
     - 22,219
   * - ``config_burst``
     - 27,647
     - 1.5 s
     - 1.4 s
     - 4,973
   * - ``tb_reset_x``
     - 361
     - 0.1 s
     - 0.2 s
     - 24

``pace_back_to_back``, which was added after the table was measured, made
256,015 checks on the netlist as on the RTL in a later ``make gatesim``, and
the pcap check then decoded 15,601 gate-level frames. In the run of the
table the pcap check decoded 10,162 gate-level frames and none failed. A whole ``make
gatesim`` took 33 s on the 8-core build machine with an empty cache (25 s with
the compiled images cached), synthesis included, so CI runs it.

Six tests (``random_mix``, ``reset_traffic``, ``reset_mid``, ``corners``,
``config_burst`` and ``ready_drops``) were also run once on the netlist with
seeds 101 to 105, outside ``make gatesim``, and all 30 runs passed.

To show that the netlist is what runs, ``e2e_smoke`` was run once on a scratch
copy of the netlist in which the inverter that drives ``mac_tx_tdata_o[17]``
was replaced by a buffer. The scoreboard failed 792 checks.

The runs check the logic of the netlist before placement and not its timing.
No SDF is read, the routed netlist is not simulated, and the upset tests do
not run on the netlist, because they force registers by their RTL names. Verilator is not used for gate-level
runs.

9 Top-level port assertions
===========================

``kt_tc_top`` checks its own ports with concurrent assertions written from the
Kamet-TC interface specification, sections 2, 3.1, 3.3, 6.2 and 7.1. Rules on
the MAC receive, fabric receive and APB request inputs check the environment,
which is the testbench in the top-level tests. The other rules check the block.
They are compiled out with ``SYNTHESIS`` like the assertions of the units,
together with the one register they need, which follows whether a frame toward
the fabric is open.

Every rule except the four reset rules is disabled while ``rst_ni`` is low. The
reset rules use ``KT_ASSERT_ALWAYS``, which has no ``disable iff``, because the
specification states what the outputs do during reset. In the table, a good
``tkeep`` is non-zero and holds a run of set bits that starts at lane 0.

9.1 Assertions
--------------

The assertions are listed below, in the order of the ports.

.. list-table:: Port assertions of kt_tc_top
   :header-rows: 1
   :widths: 26 12 62

   * - Assertion
     - Checks
     - Rule
   * - ``MacRxKeepContiguous``
     - environment
     - A valid MAC receive beat has a good ``tkeep``.
   * - ``MacRxKeepFull``
     - environment
     - A valid MAC receive beat other than the last has every ``tkeep`` bit
       set.
   * - ``FabTxKeepContiguous``
     - block
     - A valid beat toward the fabric has a good ``tkeep``.
   * - ``FabTxKeepFull``
     - block
     - A valid beat toward the fabric other than the last has every ``tkeep``
       bit set.
   * - ``FabTxSofOnFirst``
     - block
     - ``sof`` is set on the first beat of every frame toward the fabric and on
       no other beat. A first beat is the first valid beat after reset or after
       a ``tlast`` beat.
   * - ``FabTxFirstFieldsClear``
     - block
     - ``ts``, ``link_delay`` and ``asym`` are zero on every valid beat that is
       not a first beat.
   * - ``FabTxLastFieldsClear``
     - block
     - ``cls`` is data (0) and ``err`` is 0 on every valid beat that is not a
       last beat.
   * - ``FabRxKeepContiguous``
     - environment
     - A valid fabric beat has a good ``tkeep``.
   * - ``FabRxKeepFull``
     - environment
     - A valid fabric beat other than the last has every ``tkeep`` bit set.
   * - ``FabRxValidHeld``
     - environment
     - A fabric beat that is not taken is still valid in the next cycle.
   * - ``FabRxBeatHeld``
     - environment
     - A fabric beat that is not taken keeps its ``tdata``, ``tkeep`` and
       ``tlast`` in the next cycle.
   * - ``FabRxUserHeld``
     - environment
     - A fabric beat that is not taken keeps its ``tuser`` in the next cycle.
   * - ``MacTxKeepContiguous``
     - block
     - A valid MAC transmit beat has a good ``tkeep``.
   * - ``MacTxKeepFull``
     - block
     - A valid MAC transmit beat other than the last has every ``tkeep`` bit
       set.
   * - ``MacTxNoGap``
     - block
     - A MAC transmit beat other than the last is followed by a valid beat in
       the next cycle, unless reset is asserted in between.
   * - ``MacTxStompOnLast``
     - block
     - ``mac_tx_stomp_o`` is set on a valid beat only if it is the last.
   * - ``ApbEnableInTransfer``
     - environment
     - ``apb_penable_i`` is high only while ``apb_psel_i`` is high.
   * - ``ApbAccessFollows``
     - environment
     - A setup phase, or an access phase with ``apb_pready_o`` low, is followed
       by an access phase.
   * - ``ApbRequestHeld``
     - environment
     - Address, direction and protection are held from the setup phase to the
       end of the access, and so are the data and strobes of a write.
   * - ``ApbEnableDrops``
     - environment
     - ``apb_penable_i`` is low in the cycle after an access completes.
   * - ``ApbReadyAfterReset``
     - block
     - ``apb_pready_o`` is high from the first clock edge after reset ends.
   * - ``ApbErrorInAccess``
     - block
     - ``apb_pslverr_o`` is high only in an access phase.
   * - ``ApbReadDataKnown``
     - block
     - ``apb_prdata_o`` has no unknown bit when a read completes.
   * - ``FabReadyLowInReset``
     - block
     - ``fab_rx_tready_o`` is low in every cycle with ``rst_ni`` low.
   * - ``FabValidLowInReset``
     - block
     - ``fab_tx_tvalid_o`` is low in every cycle with ``rst_ni`` low.
   * - ``MacValidLowInReset``
     - block
     - ``mac_tx_tvalid_o`` is low in every cycle with ``rst_ni`` low.
   * - ``ApbReadyLowInReset``
     - block
     - ``apb_pready_o`` is low in every cycle with ``rst_ni`` low.

The specification keeps ``apb_pready_o`` high in every cycle after reset, not
only in access phases, so ``ApbReadyAfterReset`` checks that. Only
``apb_pslverr_o`` is confined to the access phase.

9.2 Results
-----------

``make test`` with these assertions passed all 47 runs (9 unit testbenches, 19
top-level tests in the simulator, 18 in Verilator and the pcap check), and no
port assertion fired. They found no bug in the block and no breach of an input
rule by the testbench.

9.3 Firing runs
---------------

Each assertion was shown to fire by a deliberate test bug. The tree was copied
to a folder under ``build/fire/``, one fault that breaks the assertion's rule
was planted in the copy's RTL or testbench, and one top-level test was run on
the copy in the simulator. These runs were made once by hand and are not part
of CI or of any make target. One run took the commands below, with the names
taken from a row of the table.

.. code-block:: sh

   mkdir -p build/fire/NAME
   git ls-files -z | xargs -0 cp --parents -t build/fire/NAME
   sed -i -e 'FAULT' build/fire/NAME/FILE
   make -C build/fire/NAME test RUNS=sim-TEST
   grep -c 'NAME failed' build/fire/NAME/build/logs/sim-TEST.log

The runs are listed below. Every run failed. The result gives how often the
assertion fired and any other assertion that fired with it.

.. list-table:: Deliberate test bugs on copies, run once
   :header-rows: 1
   :widths: 22 42 14 22

   * - Assertion
     - Fault planted on the copy
     - Test
     - Result
   * - ``MacRxKeepContiguous``
     - Testbench MAC receiver sets lanes 1 and up of a partial last beat
       instead of lanes 0 and up
     - ``e2e_smoke-1``
     - 217 times, with the parser's ``a_last_keep_contiguous`` and
       ``FabTxKeepContiguous``
   * - ``MacRxKeepFull``
     - Testbench MAC receiver clears lane 7 of every beat but the last
     - ``e2e_smoke-1``
     - 5,033 times, with ``a_full_keep_inside`` and ``FabTxKeepFull``
   * - ``FabTxKeepContiguous``
     - ``fab_tx_tkeep_o`` rotated by one lane in ``kt_ingress_tagger``
     - ``e2e_smoke-1``
     - 213 times
   * - ``FabTxKeepFull``
     - Lane 7 of ``fab_tx_tkeep_o`` cleared on every beat but the last
     - ``e2e_smoke-1``
     - 5,033 times
   * - ``FabTxSofOnFirst``
     - ``sof`` toward the fabric also set on every last beat in
       ``kt_ingress_tagger``
     - ``e2e_smoke-1``
     - 250 times, with ``a_out_sof_opens``
   * - ``FabTxFirstFieldsClear``
     - Timestamp toward the fabric sent on every beat in
       ``kt_ingress_tagger``
     - ``e2e_smoke-1``
     - 5,033 times, with ``a_out_first_fields``
   * - ``FabTxLastFieldsClear``
     - FCS error bit taken from every MAC beat, not only the last, in
       ``kt_ingress_tagger``
     - ``e2e_smoke-1``
     - 2,488 times, with ``a_out_last_fields``
   * - ``FabRxKeepContiguous``
     - Testbench fabric sets lanes 1 and up of a partial last beat
     - ``e2e_smoke-1``
     - 235 times, with ``a_last_keep_contiguous`` and
       ``MacTxKeepContiguous``
   * - ``FabRxKeepFull``
     - Testbench fabric clears lane 7 of every beat but the last
     - ``e2e_smoke-1``
     - 5,245 times, with ``a_full_keep_inside`` and ``MacTxKeepFull``
   * - ``FabRxValidHeld``
     - Testbench fabric drops ``tvalid`` while its beat waits for
       ``fab_rx_tready_o``
     - ``line_rate-2``
     - 380 times, with ``TvalidHeld``
   * - ``FabRxBeatHeld``
     - Testbench fabric inverts ``tdata`` while its beat waits
     - ``line_rate-2``
     - 3,272 times, with ``BeatHeld``
   * - ``FabRxUserHeld``
     - Testbench fabric inverts ``tuser.ts`` while its beat waits
     - ``line_rate-2``
     - 3,272 times, with ``SidebandHeld``
   * - ``MacTxKeepContiguous``
     - ``mac_tx_tkeep_o`` rotated by one lane in ``kt_lane_editor``
     - ``e2e_smoke-1``
     - 213 times, with ``SameLength``
   * - ``MacTxKeepFull``
     - Lane 7 of ``mac_tx_tkeep_o`` cleared on every beat but the last
     - ``e2e_smoke-1``
     - 5,033 times, with ``SameLength``
   * - ``MacTxNoGap``
     - ``mac_tx_tvalid_o`` low on a beat other than the last whose data bit 0
       is set
     - ``e2e_smoke-1``
     - 1,202 times, with ``NoGapInFrame`` and ``SameValid``
   * - ``MacTxStompOnLast``
     - Stomp registered on every beat of a stomped frame, not only the last
     - ``corners-6``
     - 54 times, with ``StompOnLastOnly``
   * - ``ApbEnableInTransfer``
     - Testbench APB interface starts with ``penable`` high, so it stays high
       with ``psel`` low until the first access
     - ``e2e_smoke-1``
     - Once
   * - ``ApbAccessFollows``
     - Testbench APB driver gives every access two setup cycles
     - ``apb_regs-8``
     - 424 times, with ``a_apb_access_follows``, and with
       ``ApbErrorInAccess`` because the block then shows ``pslverr`` in the
       second setup cycle
   * - ``ApbRequestHeld``
     - Testbench APB driver inverts ``pprot`` in the access phase
     - ``apb_regs-8``
     - 423 times
   * - ``ApbEnableDrops``
     - Testbench APB driver holds ``psel`` and ``penable`` one cycle after
       the access completes
     - ``apb_regs-8``
     - 423 times, with ``a_apb_setup_first``
   * - ``ApbReadyAfterReset``
     - ``apb_pready_o`` low in the cycle after every completed access
     - ``apb_regs-8``
     - 423 times, with ``a_apb_ready_after_reset``
   * - ``ApbErrorInAccess``
     - ``apb_pslverr_o`` driven from the setup-phase decode instead of its
       register
     - ``apb_regs-8``
     - 66 times, with ``a_apb_quiet_outside_access``
   * - ``ApbReadDataKnown``
     - Read data register loaded with unknown bits on every read
     - ``apb_regs-8``
     - 259 times, with ``a_prdata_known``
   * - ``FabReadyLowInReset``
     - Registered MAC ready in ``kt_egress_admit`` reset to 1
     - ``reset_mid-9``
     - 21 times, with ``NoReadyInReset``
   * - ``FabValidLowInReset``
     - Output valid register of ``kt_ingress_tagger`` reset to 1
     - ``reset_mid-9``
     - 21 times
   * - ``MacValidLowInReset``
     - Output valid register of ``kt_lane_editor`` reset to 1
     - ``reset_mid-9``
     - 9 times, in every cycle of the first two resets, after which the test
       stopped on its watchdog
   * - ``ApbReadyLowInReset``
     - Ready register of ``kt_apb_regs`` reset to 1
     - ``reset_mid-9``
     - 21 times

Five of the faults (``MacTxNoGap``, ``FabRxBeatHeld``, ``ApbEnableDrops``,
``FabTxSofOnFirst`` and ``MacValidLowInReset``) were also run once on copies in
Verilator. Verilator stops the run at the first failed assertion, which was the
unit's own in four of them, so each binary was run again with
``+verilator+error+limit+20``. The top-level assertion then fired in all five.

9.4 Limits
----------

* ``ApbReadDataKnown`` can fire only in the simulator, because Verilator gives
  every unknown bit a value.
* The reset rules are sampled at clock edges, as the MAC and the fabric sample
  the outputs. The path from ``rst_ni`` through the asynchronous clear of the
  flops to the outputs is not timed by synthesis.
* Several rules repeat assertions of the units at the port. They are
  ``TvalidHeld``, ``BeatHeld``, ``SidebandHeld`` and ``NoReadyInReset`` of
  ``kt_egress_admit``, ``a_out_sof_opens``, ``a_out_first_fields`` and
  ``a_out_last_fields`` of ``kt_ingress_tagger``, ``NoGapInFrame`` and
  ``StompOnLastOnly`` of ``kt_lane_editor``, and ``a_apb_access_follows``,
  ``a_apb_addr_stable``, ``a_apb_wdata_stable`` and ``a_apb_ready_after_reset``
  of ``kt_apb_regs``. In Verilator the unit's assertion usually fails first.
* The assertions check where sideband fields are placed, not their values. The
  timestamp, link delay, asymmetry, class and ``err`` values are checked by the
  testbench only.
* The input rules are disabled during reset, and the specification sets no rule
  for a fabric beat that waits across a reset. The APB rule that read strobes
  are zero is asserted in ``kt_apb_regs`` only.
* The port assertions add no cover point.

10 Runs for release 1.0
=======================

The runs below were made on the released RTL. The RTL did not change after
the layout run, and the later commits changed only the testbench and the
documents.

.. list-table:: Release runs
   :header-rows: 1
   :widths: 22 50 28

   * - Target
     - Content
     - Result
   * - ``make ci``
     - Lint, elaboration, formal proofs, the 30 mutants, coverage, the
       gate-level runs and every unit and top-level test in both simulators,
       from a clean clone through ``.ci/run`` with an empty ``HOME``
     - passed
   * - ``make pnr``
     - Synthesis, place and route at both corners, the report check of
       ``syn/pnr_check.py``
     - passed, figures in the README
   * - ``make equiv``
     - Routed netlist and synthesis netlist against the RTL
     - both proved equal

The following were not run for the release:

* Gate-level simulation with cell and wire delays (no SDF is read), and any
  simulation of the routed netlist.
* The upset tests on a netlist, because they force registers by their RTL
  names.
* Gate-level runs in Verilator.
* A DRC or LVS of the GDS beyond the router's own check, and timing on a
  parasitic extraction per corner.
* Formal proofs of units other than the delay line and the admission unit.
* Regressions over further seeds, apart from the one-off runs named in
  sections 2.1, 5 and 8.

After the release, the counter rule of the residue checks was written into
the specification, the fault tests were changed to check every counter to
that rule, and the upper residence difference and the low carry became
injection points. The RTL did not change, so the release and its ``ID`` stay
at 1.0. ``make ci``, with ``make gatesim``, was run on the tree that also
holds the PCS timestamp unit, from a clean clone through ``.ci/run``, and
passed. The upset tests do not run on the netlist.

Later commits changed the flow under the layout: the reset ports passed to
synthesis, the reset hook, and the report check, which now also reads the
clock period and the port delays of the final SDC. ``make pnr`` and ``make
equiv`` were therefore run again on the tree of commit 39f379d, whose RTL,
constraints and flow are those of all three released blocks. The layout
passed, with the figures the README already gave and the added SDC check, and
both netlists were proved equal.

#####################################
PCS timestamp unit verification
#####################################

11 Approach
===========

The PCS timestamp unit has its own reference model in ``dv/pts/model``, a C
program called over DPI-C and written from the specification by engineers
who did not read the RTL. It is a bit-level serial timeline of the line. It
encodes frames into 64b/66b blocks with starts in both lanes, scrambles them,
transcodes each group of four blocks into 257 bits, frames them with the
parity bits into 5,280-bit codewords and places the codeword marker slots.
The offset of any lane's first bit from its slot is read from where the
model's own transcoder put it, so it checks the offset formula of the
specification instead of repeating it. The model also holds a channel
predictor (its own descrambler with the restart rule, slot tracker, start and
point logic and receive decoder) and the exact stamp arithmetic. The line
time of a point bit is computed as an exact rational number from the time of
the clock edge that sampled the point block, the delay, the phase and, on
receive, the line's offset in ppm. The model's self-test (run ``pts-model`` of
``make test``) checks the descrambler against its scrambler, the transcoded
offset of every lane of every slot against the formula, the codeword layout,
the predictor on hand-made receive sequences and the arithmetic against its
bound.

The top-level testbench in ``dv/pts/tb`` drives both taps, both time buses
and the APB port, with the three clocks exact to the femtosecond. The receive
clock runs at up to ±100 ppm and its time bus follows it, truncated to the
LSB. The testbench keeps a second model of each channel in SystemVerilog,
including a receive decoder written from the specification's table, and
compares it with the C predictor every cycle. Every stamp is checked for its
latency of exactly 10 cycles, its order and its flags. An unflagged stamp must
equal the specification's formula on the sampled time bus exactly, lie
within 1 LSB of the same formula with the exact UI, and lie within the
specification's budget of the model's exact line time. On receive the stamp
count must equal the count of frame starts the testbench's decoder passes to
the MAC. While a configuration copy is in flight, the testbench runs one copy
of its channel model per possible landing cycle, so a stamp must match one
configuration whole and the old and the new never alternate. Counters, status
levels and the last stamp are read back through the APB port.

Every test runs in the simulator and in Verilator from a random register
state on a fixed seed, with every assertion of the RTL on, and stops on a
watchdog. The stamp arithmetic, the channel and the mirror also have unit
testbenches, whose expected values come from models of their own.

12 Tests
========

The top-level tests are listed below. ``make test`` runs them with the seeds
of ``dv/pts/tb/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 18 58 12 12

   * - Test
     - Checks
     - Specification
     - Review
   * - ``accuracy_tx``, ``accuracy_rx``
     - Starts in every slot and both lanes, x of 0 and 1, RS-FEC on and
       off, scrambled and clear, random delays and phases, receive at 0,
       +100 and -100 ppm
     - 18
     - PR-5
   * - ``line_rate``
     - Back-to-back minimum frames, start blocks in consecutive slots, the
       receive stamp count against the testbench's decoder
     - 15, 18.6
     - PR-1
   * - ``config_change``
     - Delay and mode writes in mid-traffic, one configuration per stamp
     - 18.3, 20.2, 21
     -
   * - ``marks``
     - A stray mark, a realignment to a new codeword phase, missing marks,
       marker slots between a start and its point block, lock windows and
       the mark counters, stray marks inside the group of an exact stamp
       with x checked against the fixed group and against the C model
     - 17, 18.1, 18.5
     - PR-2
   * - ``align_episodes``
     - Alignment low and hi_ber episodes, descrambler restarts, back-to-back
       starts on receive, a start followed by a control block, invalid sync
       headers, the ``ALIGN`` and ``LOCK`` levels
     - 15, 16, 18.5
     - PR-1
   * - ``fec_change``
     - An RS-FEC mode change in both directions with stamps in flight
     - 17, 21
     -
   * - ``clocks``
     - pclk from 2 to 20 ns, a stopped channel clock with the stall level,
       its event and reads that complete
     - 19.2, 20.4
     -
   * - ``resets``
     - Each reset alone in mid-traffic, a receive reset under minimum frames
       with a 20 ns pclk and a 250 ns delay, a register reset while the
       channels run, random reset pulses on every domain, an access and a
       start block in the first cycle after each reset
     - 12, 18.4, 19.1
     - PR-3, PR-4
   * - ``registers``
     - Map, reset values, strobes, errors, counter clear, events and
       interrupt, stall timeout, the stamp holding rule
     - 20
     -
   * - ``status_copies``
     - Reads around the landing of a status copy, a channel reset inside
       the access phase of a read, both channel clocks stopped for 300,000
       ``pclk_i`` cycles so that the stall count saturates
     - 19.2, 20.1, 20.4, 21
     -

13 Results
==========

The figures below come from one ``make test`` run on this tree (16 runs in
each simulator). The formula error is the distance of an unflagged stamp from
the formula with the exact UI, and the line error its distance from the
model's exact line time.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Target
     - Result
   * - Stamp against the formula with the exact UI, every unflagged stamp
       (``make test``, every test)
     - within 1 LSB
     - at most 0.4994 LSB (45,640 stamps in the simulator, 46,131 in
       Verilator), and equal to the specification's rounded formula on
       every one
   * - Transmit stamp against the model's exact line time
       (``make test``)
     - within the budget of specification section 18.7
     - at most 1.367 LSB (21 fs), at least 0.14 LSB inside the budget
   * - Receive stamp against the exact line time at 0 and ±100 ppm,
       delays up to 300 ns (``make test``)
     - below 1 ns, within the budget
     - at most 1,655 LSB (25.3 ps)
   * - Receive stamp against the exact line time, random delays over the
       full signed range (``make test``)
     - within the budget
     - at most 206,349 LSB (3.15 ns, almost all of it 100 ppm of a delay of
       up to 32 us), at least 0.02 LSB inside the budget
   * - Latency from the point block at the tap to the stamp (``make test``,
       every stamp)
     - one value, at most 16 cycles
     - 10 cycles on every stamp
   * - Stamps lost, repeated or out of order (``make test``, every test)
     - none, receive count equal to the decoder's
     - none. 52,319 stamps in the simulator and 52,912 in Verilator, each
       paired with its start, apart from 137 and 119 lost in flight to a
       channel reset as specified
   * - Stamps in ``config_change`` and ``resets`` matching one configuration
       whole (``make test``)
     - every stamp
     - every stamp

Stamps whose tap cycles a test overrode by hand (forced marks, headers or
alignment), or whose RS-FEC mode differed from the line's during a mode
change, are checked against the formula but not against the line, about
4,000 in each simulator. The receive figures with delays over 300 ns show the
ppm part of the budget, which the specification bounds.

14 Unit testbenches and proofs
==============================

The unit testbenches and formal proofs of the block are listed below. Each
unit testbench computes its expected values with a model of its own.

.. list-table::
   :header-rows: 1
   :widths: 26 52 22

   * - Run
     - Checks
     - Result
   * - ``unit-kt_pts_stamp_calc``
     - Every slot, both lanes, x of 0 and 1, RS-FEC on and off, both
       directions, phases 0 to 127, full-range delays, time near the 64-bit
       wrap, stamps in consecutive cycles, reset in mid-stream, latency 7
       from the point record
     - 132,373 checks, none failed
   * - ``unit-kt_pts_channel``
     - Both channels on random scrambled or clear blocks with gaps,
       alignment drops, configuration-valid changes and resets, every stamp's
       cycle and flags against the testbench's own channel model
     - 19,745 checks, none failed
   * - ``unit-kt_cdc_mirror``
     - Random clock ratios, random reset pulses at both ends while busy,
       every output copy against the value the sender loaded, latency,
       settling, the synchronizers
     - 341,087 checks, none failed
   * - ``unit-kt_cdc_mirror-late``
     - The same test with a synchronizer model
       (``dv/models/kt_cdc_sync_late.sv``) that takes each change one edge
       late at random, the round-trip bounds widened by one period for each
       synchronizer
     - 429,437 checks, none failed
   * - ``sim-pts-late-resets-41``, ``-42``
     - The ``resets`` test with the late synchronizer model, a register
       reset taking a channel's copy away by the fifth edge
     - 8,830 and 7,796 checks, none failed
   * - ``formal-kt_cdc_mirror``
     - Independent clocks and resets: a valid output equals a value the
       sender loaded after the last reset, outputs change only with an
       update, valid falls within three edges of a sender reset, every copy
       lands whole
     - 11 assertions proved unbounded (abc pdr), 8 covers reached
   * - ``formal-kt_pts_stamps``
     - Both channels, any tap traffic and configuration: one stamp for
       every start, none without one, exactly 10 cycles after the point
       block, in order, at most one stamp for two starts in consecutive
       valid slots on receive
     - 17 assertions proved unbounded (k-induction, depth 12), 5 covers
       reached

The properties of both proofs are also written as concurrent assertions and
run in the unit testbenches of the mirror and the channel.

15 Mutants
==========

The block has its own table of 30 deliberate test bugs,
``dv/mutants/pts_mutants.csv``, drawn by ``draw.py --block pts`` across its
units and run by ``make mutants`` beside the Kamet-TC table. Each row is
applied to a copy of the tree and run against the test it names. In the last
run 29 were killed and one is waived. Row m09 inverts the condition that
loads the mirror's hold register. That register guards a copy against a tear
by a metastable reset, which no zero-delay run can produce, and without such
a tear the copy register changes only at a copy edge and copies are at least
three edges apart, so the fault's hold register holds the same copy at the
commit. Row m09 was also run by hand against ``unit-kt_cdc_mirror-late`` with
seeds 1 to 3 and ``sim-pts-late-resets-41`` and ``-42``, and passed them with
unchanged check counts, because a synchronizer that resolves late moves copy
edges but tears no copy. Its waiver stands. Two rows first survived and gained checks: m17 (a descrambler restart
forgotten across cycles without a valid slot) is killed by ``align_episodes``
since it puts such cycles between the restart and a start, and m26 (``ALIGN``
stuck at 1) by ``resets`` and by the ``ALIGN`` reads of ``align_episodes``.

16 Coverage
===========

``make coverage`` measures the block on its own file list with its own waiver
file, ``dv/pts/coverage_waivers.txt``, from the top-level tests and the unit
testbenches of the mirror, the stamp arithmetic and the channel. In the last
run it reached 145 of 145 line points and 144 of 144 branch points, and every
one of the 20 cover points of the RTL. The package, the reset synchronizer and the top level hold no statement that
Verilator counts.

17 Reset from an unknown state
==============================

The testbench ``tb_pts_reset_x`` in ``dv/gate`` holds six copies of
``kt_pts_top``, one for each order in which the three resets can be released.
Every register starts at X, because the simulator runs without a random start
state. The taps are idle and the time buses count. The transmit clock runs at
2.56 ns, the receive clock 100 ppm slower and ``pclk_i`` at 3.1 ns. Each clock
starts high, so the first sample of each domain sees the asynchronous clear
alone. All three resets are asserted at time 0. The first is released from its
own clock after 6 rising edges, and each of the others 4 of its own edges after
the one before. The setup phase of a read of ``ID`` falls in the first cycle
after ``prst_ni`` rises, and ``STATUS`` is read 64 ``pclk_i`` cycles later.
The checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cycles
     - Check
     - Specification
   * - Every transmit or receive cycle
     - That channel's stamp valid is 0, in reset and after it
     - 12.1, 15
   * - Every ``pclk_i`` cycle
     - ``apb_pslverr_o`` and ``irq_o`` are 0
     - 12.2, 20.1, 20.4
   * - In reset and the first cycle after it
     - ``apb_pready_o`` is 0, and 1 in every later cycle
     - 12.2, 20.1
   * - Access phase of the first read
     - ``apb_prdata_o`` is the ``ID`` value
     - 20.2
   * - Access phase of the ``STATUS`` read
     - 0x0000_2222 (``MIRROR_VALID`` and ``CONFIGURED`` of both channels)
     - 19.1, 20.4

``make test`` runs it on the RTL (run ``pts-reset-x``) and ``make gatesim`` on
the netlist (run ``gate-pts-reset-x``), 2,922 checks each. On a scratch copy of
the netlist with the clear of the flop behind ``tx_stamp_valid_o`` tied to its
inactive level, the run failed 6 checks, the first sample of each copy. A
scratch copy of the testbench that never asserts the resets failed 690 checks
on the RTL, which shows that the run starts from X. Stamp and flag outputs are
not checked, because they have no meaning while their valid is low.

18 Gate-level simulation
========================

``make gatesim`` also runs ``make synth-pts`` and simulates that netlist as in
section 8. The testbench is built from ``dv/gate/pts_tb_top.f``, which reads
the package, the testbench and the C model but no RTL module. No part of the
testbench names a signal inside the block, so every test of
``dv/pts/tb/tests.txt`` runs on the netlist with its seed, and the runs are
judged as in ``make test``. The 18 runs made 162,747 checks over 53,843 stamps
before ``status_copies`` was added, the same counts as on the RTL, with
identical logs. To show that the netlist is what runs, ``resets`` with seed 41
was run once on a scratch copy in which the inverter that drives
``tx_stamp_o[5]`` was replaced by a buffer, and 1,217 checks failed. The runs
check logic, not timing.

19 Layout and equivalence
=========================

``make pnr-pts`` synthesizes the block and takes it through the stock flow on
the router at the ASAP7 slow (WC) and fast (BC) corners, from
``syn/pts_config.mk`` and the synthesis SDC ``syn/kt_pts.sdc``. Each reset is
timed as Kamet-TC's (section 10 and ``doc/design.rst`` section 4). The 20
synchronizers that take one domain's reset into another domain are named in
the SDC, with removal not checked and the path bounded to one period. The
figures are in the README. ``make equiv-pts`` proves the routed and the
synthesized netlists equal to the RTL. With three clocks the checker gives no
answer unless its guard against glitches on clocks and clears is off, so the
job runs without it and the crossings are bounded by the SDC instead. A planted
inverter on ``tx_stamp_o[5]`` in a copy of the routed netlist gave
not-equivalent (exit 1).

The README's figures come from ``make pnr-pts`` and ``make equiv-pts`` run on
the tree of commit 39f379d, which holds the released RTL with the final flow
and report check. Both passed. The figures it replaced came from a tree that
was not recorded: synthesis now gives 20,728 cells where they gave 20,592, and
the worst slack of each kind in the README moved by up to 42 ps.

20 Limits
=========

The following were not run or are not covered:

* Gate-level runs with delays, of the routed netlist, or in Verilator, and
  the late synchronizer runs on the netlist.
* A copy torn by a metastable reset. Late resolution is modelled by
  ``dv/models/kt_cdc_sync_late.sv``, but that model cannot tear a copy, so
  the mirror's output stage is argued in ``doc/design.rst`` and waived as
  mutant m09.
* Receive line errors with delays of several microseconds exceed 1 ns, as the
  specification's budget allows. Realistic delays were checked separately.
* Stamps of a tap overridden by hand are checked against the formula only.
* A status copy landing at the edge that ends a read's setup phase cannot be
  told from one landing an edge earlier at the ports, so ``status_copies``
  accepts either copy at that one edge.
* Regressions over further seeds were run once by the engineers who wrote the
  tests, not as part of ``make test``.

###################################
Time-of-day counter verification
###################################

21 Approach
===========

The time-of-day counter has its own reference model in ``dv/tod/model``, a C
program called over DPI-C and written from the specification by engineers who
did not read the RTL. It holds the specification's exact integer arithmetic:
both times in 2\ :sup:`-48` ns with the wraps, the increment, step, load,
slew and cancel, the servo with its clamp, step decision, gain terms,
rounding, saturation, clamps, lock count, states, holdover and its fixed
result cycles, the 1PPS input's compensation, overtaking steps, decisions and
missing pulses, the 1PPS output rule and the snapshot command, which copies
the values that its execution cycle holds. Its self-test (run ``tod-model`` of
``make test``) checks it against a second implementation with another
representation and against worked cases of the specification. The same run
then simulates the servo loop on the model for the loop figures below.

The top-level testbench in ``dv/tod/tb`` drives both clocks with programmable
periods and random ratios, both resets at any time, the APB port and a 1PPS
reference with a frequency offset, a sub-cycle phase, glitches, gaps and
extra pulses. A configuration copy, a command or a 1PPS edge lands in a cycle
that the testbench cannot see, so its checker keeps one copy of the model for
every cycle in which the change could have landed within the bounds of
section 30.1, drops a copy whose outputs disagree with the ports, and merges
copies that reach the same state. ``tod_o``, ``time_o`` and ``pps_o`` are
compared with the model in every cycle, and ``time_o`` is also checked on its
own to move by the period in use or by one more. The time pair, the capture
and the servo values are read through snapshot commands, each word against
the snapshot of every copy of the model, which also tells apart the copies
that executed the command in different cycles. The configuration registers,
counters, status levels and ``CMD_STATUS`` are read back through the APB
port, and every command is checked to execute exactly once, in order, or to
be reported dropped.

The testbench also models the register file's side of the crossing. Every
copy of the model keeps the status it sends back (the configured flag, the
configuration and command numbers, the time-set flag, the servo state and
the counters) with the ``clk_i`` edge that wrote each value, and a copy that
merges into another keeps its history too. For every access the testbench
takes the status copies that the register file may hold at the edge that
ends the setup phase. A value written at a ``clk_i`` edge may be held from
the fifth ``pclk_i`` edge after it, and it, or a later value, must be held
once twelve ``pclk_i`` edges have passed after the eighth ``clk_i`` edge
after it. Copies land in order, and a reset invalidates the copy as section
30.1 gives. From these copies, ``IN_RESET`` and the register file's own state
(``SEQ``, the configuration number, ``APPLY``, the reload, ``SNAPSHOT_VALID``
and ``DROPPED``) the testbench predicts ``PSLVERR`` of every command write,
every configuration write and every snapshot read, every bit of ``STATUS``
but ``STALLED``, ``CMD_STATUS`` and the six time-domain counters. An access
that no copy explains is an error, and each one drops the copies, histories
and copies of the model that do not explain it, so later accesses are judged
on what is left. The reload after a register reset ends one cycle after the
registers take the configuration in use, at the end of the landing cycle of
the second status copy after the release, or at the end of an earlier cycle
with ``IN_RESET`` high. Its earliest end follows from the landing bounds (the
sender loads its next copy no sooner than the first ``clk_i`` edge after a
landing) and its latest from the bound of section 31.7. Until the end the
configuration registers are checked to read 0 and configuration and command
writes to be refused, and after it the registers to hold the configuration
in use, or the reset configuration. The freedom that these checks leave is
listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Freedom left
   * - Status copy held at an access
     - Any value written between the two bounds above that is not older than
       the oldest an earlier access allowed. A copy's numbers are taken as
       written at its landing edge or at the edge after, and the first copy
       after either reset is given four more edges of each clock. After
       ``rst_ni`` falls, the copy held may be any value that the register file
       may have held then, until it is invalid from the third or fourth
       ``pclk_i`` edge. Only a later copy, which raises ``MIRROR_VALID``,
       frees ``BUSY`` and ``CFG_BUSY``
   * - ``IN_RESET``
     - Either level at a ``pclk_i`` edge in the same femtosecond as a change
       of ``rst_ni``
   * - Reload
     - Its end at any edge from the earliest to the latest. Where a
       time-domain reset comes in that window, the registers may hold the
       configuration in use or the reset configuration until a read of them
       tells which
   * - ``DROPPED``, ``CMD_DROPPED`` and ``SNAPSHOT_VALID`` after a
       time-domain reset
     - Where the command's number may or may not have returned when
       ``rst_ni`` fell, both, until a read tells
   * - Snapshot words
     - The execution cycle of the snapshot command, within the landing window
       of its configuration copy, one copy of the model for each
   * - ``EXECUTED`` while the time domain has no configuration copy
     - Not checked, because the specification gives no value for it

An event scoreboard checks ``irq_o`` in every ``pclk_i`` cycle and every read
of ``INT_STATUS``, on every source, by the rules of section 31.4 with the
write of 1, a set that meets it and ``INT_ENABLE``. The counter and ``STATE``
events come from status copies whose landing cycles the ports do not show, so
the scoreboard keeps every reading of the register file that the landing
bounds of section 30.1 allow: the time-domain status change that its copy
carries, the bits, the ``irq_o`` flop and how ``STALLED`` may have risen. One
copy carries every counter and the state, so the events of one change are
judged together. Readings that ``irq_o`` or a read contradicts are dropped,
and a cycle that none explains is an error. The status history comes from
the model's log of counters, servo state and count of clears, taken once
every landing hypothesis agrees on it, so ``pclk_i`` cycles are judged some
cycles late. What sets each bit, and the freedom that the check leaves, are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 38 46

   * - Bits
     - Set in the check
     - Freedom left
   * - Counters, ``STATE``
     - At the landing of a status copy whose change from the copy before
       raises the event
     - The landing cycle within the bounds of section 30.1, and, where a
       configuration landing leaves the cycle of a status change open, any
       cycle from the earliest to the latest that the hypotheses give
   * - ``DROPPED``
     - At the first cycle with ``IN_RESET`` high while a command is pending
     - Where the command's round trip may have ended within the bounds of
       section 30.1, the event may be set or not. The cycle in which a
       hypothesis executed the command is not used
   * - ``CMD_ERROR``
     - At the end of the access phase of a command or configuration write
       that got ``PSLVERR``
     - None
   * - ``STALL``
     - In the cycle in which ``STALLED`` rises
     - ``STALLED`` is taken as low where the bounds require a landing within
       the last ``STALL_TIMEOUT`` cycles, as high where no copy can have
       landed in them, and as free otherwise. A rise may come in any free
       cycle that does not follow a high one and must come on entry to a high
       stretch. These rises are not tied to the copies that carry events

Every test runs in the simulator and in Verilator from a random register
state on a fixed seed, with every assertion of the RTL on, and stops on a
watchdog. The counter, the servo, the 1PPS input, the register file and the
command path also have unit testbenches, whose expected values come from
references written in the testbench from the specification.

22 Tests
========

The top-level tests are listed below. ``make test`` runs them with the seeds
of ``dv/tod/tb/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 16 60 12 12

   * - Test
     - Checks
     - Specification
     - Review
   * - ``counter``
     - Nominal and random periods up to 1 ms, adjustments, slews, steps and
       loads, a step or load command meeting a servo step, loads during a
       slew, steps and loads in a 1PPS output pulse, second carries and a
       wrap of the 48-bit seconds, changes with ``APPLY`` clear and set
     - 25, 26, 29, 30.1
     -
   * - ``tr2``
     - Steps, loads and slews in mid-run with ``time_o`` checked in every
       cycle
     - 25.2
     - TR-2, TR-3
   * - ``pps_out``
     - Every ``pps_o`` rise and width, lead, width and enable changes at
       boundaries, across steps and loads
     - 29
     -
   * - ``pps_in``
     - Captures against their sampling edge and the true edge plus the
       compensation, glitches shorter than the filter, ``pps_i`` high when a
       reset ends, pulses inside the holdoff, pulses outside the window while
       locked, missing pulses, a step that overtakes a capture
     - 28
     - TR-6, TR-7
   * - ``servo_arith``
     - Every sample's adjustment, integrator, step and state against the
       model, in software mode at 2.56 ns and in 1PPS mode at compressed
       periods, frequency and integrator saturation, steps in each step
       mode, holdover entry and exit, holdover with the reference moved
       beyond the window
     - 27
     - TR-8
   * - ``servo_loop``
     - The loop at a 1 ms period with a 1PPS reference of random offset and
       sub-cycle phase, lock and true phase error after lock
     - 27, 28
     -
   * - ``holdover``
     - Drift during 20 s of holdover against the residual frequency error
       times the duration plus one period
     - 27.4
     -
   * - ``servo_meet``, ``servo_meet_off``
     - A sample command held in the busy time and taken at its end, missing
       pulses in a decision cycle and in the busy time, mode changes between
       1PPS and software mode and to off landing in the busy time, 1PPS edges
       every other cycle at filter widths 0 and 1 with several in flight
     - 26.5, 27.6, 28.1, 28.5, 28.7
     -
   * - ``servo_wait``
     - A sample command that waits for the busy time of a 1PPS sample while
       the mode changes, from 1PPS to software, software to 1PPS, software
       to off and off to software. Every configuration copy of a try moves
       ``PERIOD_NS``, so ``time_o`` shows its landing, and a try counts only
       where every hypothesis left had the command arrive in the first mode
       and execute in the second
     - 26.5, 27.6
     -
   * - ``events``
     - Every source of ``INT_STATUS`` with its enable alone, ``CMD_ERROR``
       from a refused command write and from a refused configuration write,
       a drop whose write of 1 ends in the cycle that takes it, ``STALL``
       with ``clk_i`` stopped, then all sources together with writes of 1,
       enable changes and counter clears at random
     - 31.4, 31.5
     -
   * - ``commands``
     - Commands that meet, writes while busy, a time-domain reset with a
       command in flight and writes during and just after it, a register
       reset alone with a non-nominal period and the servo in holdover, whose
       reload gives back the configuration in use that then goes on when
       ``APPLY`` is set
     - 23, 26, 31.3, 31.7
     - TR-4, TR-5
   * - ``clocks_resets``
     - A stopped ``clk_i`` with ``STALLED`` and reads that complete, random
       clock ratios, each reset alone in mid-operation, random reset pulses
       while the mirrors are busy, configuration writes with and without
       waiting for ``CFG_BUSY``, an APB access and a 1PPS edge in the first
       cycle after each reset
     - 23, 30
     -
   * - ``crossings``
     - Snapshot reads before any snapshot, while a step and while a snapshot
       command is busy, and after a snapshot dropped by a time-domain reset,
       the removed page at 0x204 to 0x258 and 0x2B0 to 0x2B8, refusal windows
       of configuration writes after a write with ``APPLY`` set, ``APPLY``
       cleared during a transfer, ``APPLY`` set while the time domain is in
       reset, the reload after a register reset with a write and reads during
       it, a time-domain reset during the reload, the reload waiting on a
       stopped ``clk_i``, register resets in the middle of a configuration
       transfer, and both levels of ``CFG_BUSY`` and ``SNAPSHOT_VALID``
     - 23, 26.6, 30.2, 31.6, 31.7, 32
     -

23 Results
==========

The figures below come from one ``make test`` run on this tree (19 runs in
each simulator) and from the model's loop runs in ``tod-model``. The rows on
``PSLVERR``, the status reads and the refusal windows come from the 25 runs
of each simulator on the rebuilt crossings.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Target
     - Result
   * - ``tod_o``, ``time_o`` and ``pps_o`` against the model
       (``make test``, every test)
     - equal in every cycle
     - no mismatching cycle
   * - ``time_o`` step (``make test``, every test)
     - the period in use, or one more
     - every cycle
   * - Servo loop on the model at 390.625 MHz, 200 random runs and 5
       corners of ±100 ppm and ±0.5 s, 300 samples (``make test``,
       ``tod-model``)
     - lock within 64 samples, true phase error after lock within 4 ns,
       frequency error over 16 samples within 1 ppb
     - lock by sample 34, at most 3.124 ns, at most 0.186 ppb
   * - Holdover on the model at 390.625 MHz, 100 s (``make test``,
       ``tod-model``)
     - drift within the held frequency error times the duration plus one
       period
     - at most 0.988 of the bound, held error at most 0.45 ppb
   * - Servo loop on the model at a 1 ms period (``make test``,
       ``tod-model``)
     - lock within 64 samples, phase within two periods
     - lock by sample 25, at most 1.33 ms
   * - Servo loop in RTL at a 1 ms period (``make test``, ``servo_loop``, 4
       runs)
     - lock within 64 samples, phase within two periods
     - lock by sample 21, at most 1.19 periods
   * - Holdover in RTL at a 1 ms period (``make test``, ``holdover``, 20 s)
     - drift within the residual error times the duration plus one period
     - within the bound in both runs
   * - 1PPS capture against the true edge plus the compensation
       (``make test``, ``pps_in``)
     - within one period
     - at most 0.67 period, every capture taken at the first clock edge
       after the rise as the rule gives
   * - ``PSLVERR`` of command writes, configuration writes and snapshot reads
       (runs ``sim-tod-*`` and ``verilator-tod-*`` of ``make test``, every
       test)
     - as sections 26.1, 30.2 and 31.6 give, within the landing bounds
     - every one in the 25 runs of each simulator: 1,165 and 1,283 command
       writes (32 and 20 with both outcomes within the bounds), 2,166 and
       2,288 configuration writes (75 and 62 refused, 51 and 41 with both
       outcomes), 3,020 and 3,845 snapshot reads (14 refused in each)
   * - ``STATUS``, ``CMD_STATUS``, the time-domain counters and the
       configuration registers (same runs)
     - each read explained by a status copy within the landing bounds, and
       the configuration registers 0 until the reload ends
     - every read, 5,551 and 6,935 of them ``STATUS``
   * - Configuration writes refused after one taken with ``APPLY`` set
       (``make test``, ``crossings``)
     - refused until the status copy returns the configuration number
     - 2 to 7 refused writes in a row, each predicted

The loop at 390.625 MHz uses ``KP`` 63,050 with shift -13, ``KI`` 36,029 with
shift -14, a step threshold of 1 ms with step mode 1, lock and unlock
thresholds of 4 ns and 16 ns, ``LOCK_COUNT`` 8, a frequency limit of 500 ppm
of the period, ``PPS_FILTER`` 4, ``PPS_COMP`` of six periods and a window of
1 us, as the model's loop program prints them. The sub-cycle phase of the
edges comes from a random clock phase per run and the drift of the offset,
and it was one tuning round: seeds 11 to 13 with 1,000 runs each also met
every target. The holdover figure on the model uses a
``PPS_TIMEOUT`` of 1.1 s. With the reset value of 1.5 s, 7 of 205 runs went up
to 1.04 of the bound, because the proportional term of the last sample acts
for the whole timeout before holdover sets the adjustment to the integrator.

The results of the two tests of the waiting sample command and of the events
are listed below, from one run of each in the simulator and in Verilator
(make targets ``sim-tod-`` and ``verilator-tod-`` with the test id).

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Run
     - Simulator
     - Verilator
   * - ``servo_wait-1``
     - 12 tries, 3 decided in each direction, 32,043 checks, none failed
     - 12 tries, 3 decided in each direction, 27,205 checks, none failed
   * - ``servo_wait-2``
     - 12 tries, 3 decided in each direction, 30,297 checks, none failed
     - 13 tries, 3 decided in each direction, 33,307 checks, none failed
   * - ``events-1``
     - 4,638 ``irq_o`` cycles (3,239 high) and 18 reads, 31,471 checks,
       none failed
     - 3,624 ``irq_o`` cycles (2,308 high) and 20 reads, 44,885 checks,
       none failed
   * - ``events-2``
     - 8,146 ``irq_o`` cycles (5,810 high) and 20 reads, 25,850 checks,
       none failed
     - 5,000 ``irq_o`` cycles (2,534 high) and 22 reads, 29,914 checks,
       none failed

In every ``events`` run each of the ten bits was read set, raised ``irq_o``
with its enable alone, and the drop met its write of 1 in one cycle. A
scratch copy of the model that decides a waiting sample command by the mode
in use when it arrived, run against the same RTL and testbench, failed the
first try of every direction on ``tod_o``: the RTL applied the waiting
command's servo step where the copy gave the command no effect (1PPS to
software, off to software), and the reverse in the other two directions.

24 Unit testbenches and proofs
==============================

The unit testbenches and formal proofs of the block are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 52 22

   * - Run
     - Checks
     - Result
   * - ``unit-kt_tod_counter``
     - Both times every cycle against a cycle reference of sections 25, 26
       and 29, random periods up to 1 ms, steps, loads, slews with clamps,
       meetings with servo steps, waiting samples, second carries, wraps of
       the 48-bit seconds, resets
     - 2,606,647 checks, none failed
   * - ``unit-kt_tod_servo``
     - Section 27 bit for bit: clamp, step decision in every mode, shifts
       -32 and +31, saturation at ±(2\ :sup:`63` - 1), rounding halves,
       clamps and their count, lock count and every transition, holdover,
       mode and limit changes, events in the busy time
     - 2,244,257 checks, none failed
   * - ``unit-kt_tod_pps_in``
     - Filter, arming, glitches, capture cycle, compensation borrow and
       carry, overtaking steps, loads, holdoff, window, missing pulses,
       edges in flight
     - 1,921,048 checks, none failed
   * - ``unit-kt_tod_regs``
     - Map, strobes, reserved bits, reset values, the command handshake and
       its refusals, drops, coherent reads, events, the stall count past
       2\ :sup:`17` cycles
     - about 900,000 checks, none failed
   * - ``unit-kt_tod_cmd_path``
     - The real register file, both mirrors, the counter and the snapshot
       register at random clock ratios with resets of either side as short
       as one cycle, with the properties of ``formal/kt_tod_cmd_sva.sv``,
       configuration writes, reloads and snapshot reads, and the reload and
       busy bounds of the specification timed
     - none lost or repeated, every bundled value held while read, every
       reload and end of ``BUSY`` within its bound (seed 6: 2,973 commands
       accepted, 2,568 done, 234 dropped, 2,032 configurations sent, 266
       reloads, 454 snapshots)
   * - ``formal-kt_tod_accum``
     - The segmented accumulators equal one wide sum with the wrap, for any
       period, adjustment, slew, step and load
     - 12 assertions proved unbounded (k-induction, depth 5), 7 covers
       reached
   * - ``formal-kt_tod_cmd``
     - Through the real register file, both mirrors, the counter and the
       snapshot register, across independent resets of both domains: no
       command executes twice or after its drop, a command reported done
       executed exactly once, the first copy after a reset executes nothing,
       the configuration in use changes only by the taking rule and its
       number returns, the configuration registers and operands hold at the
       read what they held when their number was sent, the reload shows the
       configuration in use, and the snapshot is never written while
       readable
     - 12 assertions proved to a depth of 60 steps with both clocks at one
       rate (bounded), 13 covers reached, about 350 s

The first command completes at step 49 and the first snapshot read at step
50, so the 60 steps hold both. Past step 60 each step costs about 40 s. An
unbounded run (abc pdr, 30 minutes, outside make) proved five of the twelve
properties unbounded and gave no answer on the other seven. The proof
compares only the words that its APB master writes (``CTRL``,
``PPS_HOLDOFF`` and ``CMD_ARG0``) and has no counter clear traffic. Other
clock ratios are run in simulation by ``unit-kt_tod_cmd_path``. The
command proof and the accumulator proof read a few internal registers of the
counter by name.

25 Mutants
==========

The block has its own table of deliberate test bugs,
``dv/mutants/tod_mutants.csv``, drawn by ``draw.py --block tod`` across its
units (the shared crossing wrappers are left out, because the PCS timestamp
unit's table draws from them) and run by ``make mutants`` beside the other two
tables. The first 30 rows were drawn from one tree, 15 control and 15 data.
Row m30 left the table because the project's Verilator build rejects its
mutated line, and m31 was drawn with ``--add data 1`` to replace it. In the
last run 28 rows were killed by the tests they were drawn with, the unit
testbenches of the counter, the servo, the 1PPS input and the register file
and ``tod:pps_out-1``, and two are waived as equivalent. Row m13 writes all
ones to the stall count only when it is already all ones, which eqy showed
equivalent on a scratch copy. Row m04 changes the reset value of a counter
that is read only after the edge that also loads it. A sequential proof of
m04 ran 20 minutes without a result, so its waiver rests on the written
argument. The block's rows took 31 s at three jobs.

26 Coverage
===========

``make coverage`` measures the block on its own file list with its own waiver
file, ``dv/tod/coverage_waivers.txt``, from the 19 top-level runs and the unit
testbenches of the counter, the servo, the 1PPS input, the register file and
the command path. In the last run it reached 270 of 270 line points, 296 of
296 branch points and all 29 cover points of the RTL, with 9 points waived.
Eight of them are arms that end in ``return`` or in a function's clamp,
which this Verilator never counts, and each was shown to run in a copy with
the returns rewritten as assignments. The ninth is the empty default of the
register write function, which the address decode never reaches. Measured
before the ``servo_meet`` tests were added, the top-level runs alone missed
13 of the cover points and 6 branches, which only the unit testbenches reached
(meetings inside the servo's busy time, a missing pulse in it, 1PPS edges every
other cycle). ``servo_meet`` and ``servo_meet_off`` were written for those
cases, and the top-level runs alone were not measured again. The block's coverage took about
200 s of the ``make coverage`` run at three jobs.

27 Reset from an unknown state
==============================

The testbench ``tb_tod_reset_x`` in ``dv/gate`` holds two copies of
``kt_tod_top``, one for each order in which ``rst_ni`` and ``prst_ni`` can be
released. Every register starts at X, because the simulator runs without a
random start state. ``pps_i`` is held low and no register is written.
``clk_i`` runs at 2.56 ns and ``pclk_i`` at 3.1 ns, and each starts high, so
the first sample of each domain sees the asynchronous clear alone. Both
resets are asserted at time 0. The first is released from its own clock after
6 rising edges, and the second 4 of its own edges after the first. The setup
phase of a read of ``ID`` falls in the first cycle after ``prst_ni`` rises,
and ``STATUS`` is read 64 ``pclk_i`` cycles after the second release. The
checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cycles
     - Check
     - Specification
   * - Every ``clk_i`` cycle
     - ``pps_o`` is 0, in reset and after it
     - 23.1, 29
   * - Every ``clk_i`` cycle
     - ``tod_o`` and ``time_o`` are 0 in reset and have no unknown bit after
       it
     - 23.1, 25.3
   * - Every ``pclk_i`` cycle
     - ``apb_pslverr_o`` and ``irq_o`` are 0
     - 23.2, 31.1, 31.4
   * - In reset and the first cycle after it
     - ``apb_pready_o`` is 0, and 1 in every later cycle
     - 23.2, 31.1
   * - Access phase of the first read
     - ``apb_prdata_o`` is the ``ID`` value
     - 31.2
   * - Access phase of the ``STATUS`` read
     - 0x0000_000A (``MIRROR_VALID`` and ``CONFIGURED``)
     - 30.1, 31.4

Each copy also checks that both domains were sampled in reset and that the
releases came in the planned order. ``make test`` runs the testbench on the
RTL (run ``tod-reset-x``) and ``make gatesim`` on the netlist (run
``gate-tod-reset-x``), 928 checks each. On scratch copies of the netlist, the
run failed 16 checks with the clear of the flop behind ``apb_pready_o`` tied
to its inactive level, and 2 checks, the first sample of each copy, with the
clear of the flop behind ``pps_o`` tied off. A scratch copy of the testbench
that never asserts the resets failed 588 checks on the RTL, which shows that
the run starts from X.

28 Gate-level simulation
========================

``make gatesim`` also runs ``make synth-tod`` and simulates that netlist as in
section 8. The testbench is built from ``dv/gate/tod_tb_top.f``, which reads
the package, the testbench and the C model but no RTL module. No part of the
testbench names a signal inside the block. ``KT_GATE_LEVEL`` is defined as
for the other blocks, although nothing in this testbench depends on it. Two
tests run with seeds 1 and 2: ``commands``, which writes step, load, slew,
cancel and sample commands, reads the command status and the interrupt
status, and resets the time domain with a command in flight, and ``pps_in``,
which drives 1PPS edges with glitches, holdoffs, missing pulses and a locked
window and reads the counters. The runs are judged as in ``make test`` and
use the same checker and model.

On the block before the mirrors were narrowed, the four runs made 148,094
checks, the same counts as on the RTL, and none failed. Every other test of
the list also passed on that netlist once, outside ``make gatesim``, in 22 s
for the 19 runs at 8 jobs. The list is cut to four runs to keep ``make ci``
short. The runs check logic, not timing.

29 Layout and equivalence
=========================

``make pnr-tod`` synthesizes the block and takes it through the stock flow on
the router at the ASAP7 slow (WC) and fast (BC) corners, from
``syn/tod_config.mk`` and the synthesis SDC ``syn/kt_tod.sdc``. Both resets
are timed as Kamet-TC's (design document, section 4). The SDC bounds every
path between the clocks to one period of data path without a hold check, and
names the four groups of bundled data (configuration, command operands,
configuration in use for the reload, snapshot) and the five synchronizers that
take the other domain's reset, each with its reason. A name that matches nothing fails
synthesis. ``syn/pnr_check.py`` reads the flow's final SDC and netlist as
well, and fails the run unless each clock has its period of 2.56 ns and every
other port has separate minimum and maximum delays. The figures are in the
README. They come from ``make pnr-tod`` and ``make equiv-tod`` run on the tree
of commit 39f379d, which holds the released RTL (``ID`` 0x544F_0100). Both
passed, and the layout figures are the ones the README gave before. The flow
took 197 s on the 8-core build machine, beside the layouts of the other two
blocks.

Once, by hand, the routed design was also read into the static timing
analyzer to check the constraints. Its constraint check found no
unconstrained endpoint, and every port but ``apb_paddr_i[1:0]`` and
``apb_pprot_i``, which drive no logic, had a timed maximum and minimum path.
1,068 endpoints were timed from ``pclk_i`` to ``clk_i`` (worst slack
+474.7 ps, a configuration bit to the frequency limit) and 1,161 from
``clk_i`` to ``pclk_i`` (+1,072 ps), with no hold check between the clocks. The named groups held 664, 112, 601 and 32 endpoints. Many
endpoints' worst path starts at a reset port and runs through the clear of a
reset synchronizer, which the layout times from the clock tree stage on.

``make equiv-tod`` proves the routed and the synthesized netlists equal to the
RTL. With the checker's guard against glitches on clocks and clears the job
ended without an answer, so it runs without the guard and the crossings are
bounded by the SDC instead. A copy of the routed netlist with the output
buffer of ``pps_o`` replaced by an inverter gave not-equivalent (exit 1).

30 Limits
=========

The following were not run or are not covered:

* Gate-level runs with delays or of the routed netlist. The top-level runs
  on the netlist last passed on the block before the mirrors were narrowed.
* The timing analyzer's constraint check and the count of crossing paths in
  section 29 were run by hand and are not part of ``make pnr-tod``.
* The command proof is bounded, to 60 steps with both clocks at one rate, and
  models no metastability. The sampling of the bundled values at a moment
  when their source could change is not modelled by the proof or by RTL
  simulation, so their protection rests on the handshake properties above.
  Other ratios are run in simulation only.
* The holdover figures measure the drift against the frequency error of the
  held adjustment, which the model's own integrator gives, so they check the
  time from the last pulse to holdover and that the held rate stays put. At
  the 1 ms period of the RTL tests the held error is as large as the
  reference offset (16 to 205 ppm), because each sample is quantized to a
  whole period, so the small-residual case is measured on the model only.
* The testbench keeps the number of landing hypotheses bounded by its
  stimulus: slews and adjustments below about 2\ :sup:`30` per cycle are not
  used, and hypotheses that differ only in the 32 hidden fraction bits are
  ended by register reads or, failing that, by a load command.
* ``STALLED`` is compared only in the tests that stop ``clk_i``, and
  ``EXECUTED`` only while the time domain holds a configuration copy. The
  bound of section 26.1 on ``BUSY`` after a time-domain reset is not checked
  on its own, only through the landing bounds of the copies that free it.
* Copies of the model that merge keep one status history for each order of
  values. Where merged histories changed a value in different cycles, the
  kept one lets the change come anywhere between, so an access may also be
  explained by a value that one history ended before the other began it.
* The meetings of a command with a servo step and of a step with a capture
  are reached by aiming commands at cycles from the measured landing latency,
  and the tests assert that each happened at least once.
* The unit testbenches' references were written by the designers of the
  units from the specification, so they share their reading of it. The
  top-level tests and the model were written by engineers who did not read
  the RTL.
* No run of the block uses the late synchronizer model.
* Where landing hypotheses reach one status by different orders of changes
  and then merge, the event scoreboard takes every change of every such
  history as optional over that stretch and requires only the status they
  met in, so there it accepts copies that mix the histories. Hypotheses that
  keep different histories for 50,000 ``clk_i`` cycles stop the check with an
  error. Two counter clears written within one round trip may act once or
  twice and leave the count of clears open for good, so ``events`` spaces its
  clears. ``DROPPED`` is judged from the bounds of the command's round trip
  alone, and ``STALL`` apart from the copies that carry events (section 21).
* In ``servo_wait`` only the 1PPS to software tries would be decided by the
  landing bounds alone. The other three directions need two mode changes in
  one busy time, with a status round trip between them for ``CFG_BUSY``, so
  they are decided by the copies that ``time_o`` pins and reach the busy time
  only when the block's round trip is well inside its bounds. The test counts
  only tries that every hypothesis decided.
* A 1PPS sample decided in the very cycle in which a waiting sample command
  executes, with a change to 1PPS mode in use from that cycle, is not settled
  by section 26.5. The model takes the 1PPS sample and lets the command wait
  again, and no test reaches the case.
