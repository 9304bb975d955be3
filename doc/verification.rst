..
   ==========================================================================
   verification.rst : Kamet-TC verification methods and results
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
       sum registers between their write and last read, with random and zero
       rate ratios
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
       and counted once in ``RES_ERR_DELTA``, the other is bit-exact, and
       every counter of the pair is checked. Streams at an overhead of 0 with
       no gap between frames and upsets in half of them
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

Thirty one-line faults were drawn once with ``shuf`` across the units, fifteen
in control logic and fifteen in the datapath, by ``dv/mutants/draw.py``. They
are deliberate test bugs, each applied to a copy of the tree and run against
the test named in its row of ``dv/mutants/mutants.csv``. ``make mutants``
elaborates every copy first, so a mutant that does not build is never counted
as killed. A kill is a failure of the test's own checks, of an RTL assertion
or of the cycle watchdog. All 30 rows are killed and none is waived. The
first run left four survivors, and the tests that now kill them are described
in ``dv/mutants/README.rst``.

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

5.1 Frames admitted back to back
--------------------------------

The delta of a frame is written into the holding register at the end of
admission + 7 and is checked until the cycle before its last beat leaves. A
frame admitted in the cycle after the last beat of the one ahead writes its own
delta one cycle before that last check, so the first frame's delta is read for
the last time one cycle earlier than with a gap. The specification does not describe this case apart
from the general rule that an upset between a register's write and its last
read is detected. ``fault_back_to_back`` therefore ends the upset window of
the first frame at the cycle in which the second delta loads. Frames of a pair
are sent from an idle port at an overhead drawn from 0 to 7, and the test
checks that the second is admitted straight after the first one's last beat.
The results with seed 20 are listed below. They are the same in the simulator
and in Verilator.

.. list-table:: fault_back_to_back upsets, seed 20
   :header-rows: 1
   :widths: 52 16 16 16

   * - Upset of the held delta
     - Upsets
     - Stomped
     - Counted in ``RES_ERR_DELTA``
   * - First frame, random cycle of its window
     - 150
     - 150
     - 150
   * - First frame, admission + 8
     - 30
     - 30
     - 30
   * - First frame, cycle in which the second delta loads
     - 30
     - 30
     - 30
   * - Second frame, its admission + 8
     - 30
     - 30
     - 30
   * - Streams at an overhead of 0, random cycle of the window
     - 293
     - 293
     - 293

In the pairs, ``RES_ERR_CORRECTION`` also counted 66 of the upsets of the
first frame, all at admission + 8 to + 12, before the adder had taken the
delta, and none later. The sum is written from admission + 10 for untagged L2
frames to + 14 for IPv6 frames with two tags, so 137 of the 210 upsets fell
after the first frame's sum was formed, where only the delta check can see
them. The residence, product, scaled term and sum windows of the first frame
end before the second frame writes those registers, so back-to-back admission
shortens no other window. The test passed with 24 further seeds in the
simulator and 8 in Verilator.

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
