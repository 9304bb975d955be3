..
   ==========================================================================
   design.rst : Kamet-TC microarchitecture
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
