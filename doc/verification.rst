..
   ==========================================================================
   verification.rst : Kamet-TC verification methods and results
   ==========================================================================

######################
Kamet-TC verification
######################

1 Formal proofs
===============

The delay line and the egress admission unit are proved on their own with
SymbiYosys. Each unit has a proof harness in ``formal/`` that instantiates it,
drives its inputs freely and states the properties as clocked assertions of one
expression, which is the form that Yosys takes through its SystemVerilog reader.
The same properties are written again as concurrent SVA in a checker module
that the unit testbench runs in the simulator and in Verilator (section 1.4).
``make formal`` runs every job and fails on any property that is not proved,
on an undecided proof, on an unreached cover and on a job whose proof holds
fewer assertions or covers than its harness declares.

In both harnesses the first cycle is in reset, and reset may be asserted again
in any later cycle. The trackers in the harness are reset with the unit.

1.1 Delay line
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

1.2 Egress admission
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

1.3 Results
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

1.4 The same properties in simulation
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

1.5 Limits
----------

The proofs cover each unit alone at its shipped parameters, and the delay line
fed by the admission unit inside ``kt_tc_top`` is not proved as one. The units'
own assertion macros are not part of the proofs, because Yosys defines
``SYNTHESIS`` when it reads the design, which removes them. The watched-value
properties assume that the value enters at most once between resets, and the
tracked-beat properties need no such assumption.
