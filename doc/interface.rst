..
   ==========================================================================
   interface.rst : Kamet port, register and behaviour specification
   ==========================================================================

#################################
Kamet-TC interface specification
#################################

Sections 1 to 10 specify the transparent clock (``kt_tc_top``), sections 11
to 21 the PCS timestamp unit (``kt_pts_top``), sections 22 to 33 the
time-of-day counter (``kt_tod_top``) and sections 34 to 46 the fronthaul
egress port (``kt_fep_top``), whose RTL is not yet written. Each block is used
alone.

1 Function
==========

Kamet-TC is a one-step PTP transparent clock for one 25GbE port. It has two
independent paths on one clock. The ingress path takes frames from the MAC
receiver, stamps each with its start-of-frame timestamp and forwards it to the
switch fabric three cycles later. The egress path takes frames from the fabric,
adds the residence time to the correctionField of PTP event messages, repairs
the UDP checksum and presents every beat to the MAC transmitter exactly ten
cycles after it was taken from the fabric. The arithmetic of the egress path is
guarded by residue checks modulo 3, 7 and 31. A frame whose check fails is
stomped and counted.

Times are unsigned or signed binary numbers in units of 2\ :sup:`-16` ns
(scaled nanoseconds) unless a unit is given.

2 Clock and reset
=================

All ports are synchronous to ``clk_i`` (390.625 MHz, 2.56 ns). ``rst_ni`` is an
active-low reset that clears every register asynchronously. The integrator must
both assert and release ``rst_ni`` from a flop clocked by ``clk_i``, because the
MAC and the fabric may stay out of reset while the block is reset, and their
flops sample the block's outputs in the cycle the reset is asserted.

While ``rst_ni`` is low:

* ``fab_rx_tready_o``, ``fab_tx_tvalid_o``, ``mac_tx_tvalid_o`` and
  ``apb_pready_o`` are low, so no port accepts or presents a transfer.
* Beats presented by the MAC receiver are lost.
* Every register returns to its reset value and every counter to zero.

A reset in the middle of a frame cuts both output streams. The frame toward the
fabric never gets its ``tlast``. The frame toward the MAC loses ``tvalid`` in
the middle, which the MAC must treat as an underrun and end with an error.
After reset, each input drops beats that arrive outside a frame without the
first-beat marker, up to and including the next ``tlast``, and counts them
(section 5.3 and 6.1). The first cycle after ``rst_ni`` rises may carry a first
beat on either input and the setup phase of an APB access.

3 Ports
=======

The ports are listed below. Widths are in bits.

.. list-table::
   :header-rows: 1
   :widths: 24 6 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 390.625 MHz
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low (section 2)
   * - ``time_i``
     - in
     - 64
     - Local free-running time, unsigned, 2\ :sup:`-16` ns, wraps at 2\ :sup:`64`
   * - ``mac_rx_tvalid_i``
     - in
     - 1
     - MAC receive beat valid (no ``tready``)
   * - ``mac_rx_tdata_i``
     - in
     - 64
     - MAC receive data
   * - ``mac_rx_tkeep_i``
     - in
     - 8
     - MAC receive byte enables
   * - ``mac_rx_tlast_i``
     - in
     - 1
     - MAC receive last beat
   * - ``mac_rx_tuser_i``
     - in
     - 66
     - MAC receive sideband, ``kt_rx_user_t`` (table 3.2)
   * - ``fab_tx_tvalid_o``
     - out
     - 1
     - Beat toward the fabric valid (no ``tready``)
   * - ``fab_tx_tdata_o``
     - out
     - 64
     - Data toward the fabric
   * - ``fab_tx_tkeep_o``
     - out
     - 8
     - Byte enables toward the fabric
   * - ``fab_tx_tlast_o``
     - out
     - 1
     - Last beat toward the fabric
   * - ``fab_tx_tuser_o``
     - out
     - 140
     - Sideband toward the fabric, ``kt_fab_user_t`` (table 3.3)
   * - ``fab_rx_tvalid_i``
     - in
     - 1
     - Beat from the fabric valid
   * - ``fab_rx_tready_o``
     - out
     - 1
     - Beat from the fabric accepted
   * - ``fab_rx_tdata_i``
     - in
     - 64
     - Data from the fabric
   * - ``fab_rx_tkeep_i``
     - in
     - 8
     - Byte enables from the fabric
   * - ``fab_rx_tlast_i``
     - in
     - 1
     - Last beat from the fabric
   * - ``fab_rx_tuser_i``
     - in
     - 140
     - Sideband from the fabric, ``kt_fab_user_t`` (table 3.3)
   * - ``mac_tx_tvalid_o``
     - out
     - 1
     - MAC transmit beat valid (no ``tready``)
   * - ``mac_tx_tdata_o``
     - out
     - 64
     - MAC transmit data
   * - ``mac_tx_tkeep_o``
     - out
     - 8
     - MAC transmit byte enables
   * - ``mac_tx_tlast_o``
     - out
     - 1
     - MAC transmit last beat
   * - ``mac_tx_stomp_o``
     - out
     - 1
     - On the last beat, the MAC must send the frame with a bad FCS
   * - ``mac_tx_ready_i``
     - in
     - 1
     - MAC admission permit, a level (section 6.1)
   * - ``apb_psel_i``
     - in
     - 1
     - APB4 select
   * - ``apb_penable_i``
     - in
     - 1
     - APB4 enable
   * - ``apb_pwrite_i``
     - in
     - 1
     - APB4 write
   * - ``apb_paddr_i``
     - in
     - 12
     - APB4 byte address, bits 1:0 are ignored
   * - ``apb_pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``apb_pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``apb_pprot_i``
     - in
     - 3
     - APB4 protection, accepted and ignored
   * - ``apb_prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``apb_pready_o``
     - out
     - 1
     - APB4 ready, low in reset and high from the first clock edge after
       reset ends (section 7.1)
   * - ``apb_pslverr_o``
     - out
     - 1
     - APB4 error (section 7.1)

3.1 Streams
-----------

Byte 0 of a frame is carried in ``tdata[7:0]`` of its first beat and byte ``i``
in lane ``i mod 8`` of beat ``i / 8``. Every beat but the last has all ``tkeep``
bits set. The last beat keeps a contiguous run of lanes starting at lane 0. No
port carries the FCS. The MAC receiver strips and checks it, and the MAC
transmitter appends it and pads a frame shorter than 60 bytes. The fabric is
store-and-forward and delivers what the ingress path sent, with the same
sideband layout. A frame may have any length of one byte or more.

3.2 MAC receive sideband
------------------------

``kt_rx_user_t`` is a packed structure. Its fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``sof``
     - 65
     - First beat of a frame
   * - ``ts``
     - 64:1
     - SOF timestamp, unsigned, valid on the first beat
   * - ``fcs_err``
     - 0
     - FCS check failed, valid on the last beat

3.3 Fabric sideband
-------------------

``kt_fab_user_t`` is a packed structure used in both directions. Its fields are
listed below. The ingress path drives every field that is not valid on a beat
to zero. The egress path ignores them.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``sof``
     - 139
     - First beat of a frame
   * - ``ts``
     - 138:75
     - Ingress timestamp, first beat
   * - ``link_delay``
     - 74:35
     - Link delay of the ingress port, unsigned, first beat
   * - ``asym``
     - 34:3
     - Delay asymmetry of the ingress port, signed, first beat
   * - ``cls``
     - 2:1
     - Class (``kt_class_e``), last beat: 0 data, 1 PTP event, 2 PTP
       general, 3 PTP to the CPU port
   * - ``err``
     - 0
     - Error, last beat: FCS error toward the fabric, stomp request from
       the fabric

4 Frame recognition
===================

Both paths use the same parser. A frame is PTP when all the following hold,
with offsets in bytes from the start of the frame:

* The EtherType at bytes 12 to 13 is preceded by zero, one or two VLAN tags of
  four bytes each, with TPID 0x8100 or 0x88A8 in any order. A third TPID makes
  the frame not PTP. Let ``v`` be the number of tags and ``h = 14 + 4v``.
* The EtherType is 0x88F7 (the PTP header starts at ``p = h``), or 0x0800 with
  an IPv4 header at ``h``, or 0x86DD with an IPv6 header at ``h``.
* IPv4: byte ``h`` is 0x45, the MF flag and the fragment offset are zero
  (bytes ``h+6`` to ``h+7`` masked with 0x3FFF), and the protocol (byte
  ``h+9``) is 17. The UDP header is at ``u = h + 20``.
* IPv6: the high nibble of byte ``h`` is 6 and the next header (byte ``h+6``)
  is 17. The UDP header is at ``u = h + 40``.
* UDP: the destination port (bytes ``u+2`` to ``u+3``) is 319 or 320. The PTP
  header is at ``p = u + 8`` and the UDP checksum at ``u+6`` to ``u+7``.
* The low nibble of byte ``p+1`` (versionPTP) is 2, and the frame is long
  enough to carry byte ``p+1``.

The messageType is the low nibble of byte ``p``. The correctionField is the
64-bit signed big-endian value at ``p+8`` to ``p+15``. Nothing else is checked
(no IP header checksum, length field or address). The recognized layouts give
the offsets listed below, where the correction beat is the beat that holds the
last correctionField byte.

.. list-table::
   :header-rows: 1
   :widths: 16 10 22 26 26

   * - Encapsulation
     - Tags
     - UDP checksum bytes
     - correctionField bytes
     - Correction beat ``c``
   * - L2
     - 0, 1, 2
     - none
     - 22-29, 26-33, 30-37
     - 3, 4, 4
   * - IPv4
     - 0, 1, 2
     - 40-41, 44-45, 48-49
     - 50-57, 54-61, 58-65
     - 7, 7, 8
   * - IPv6
     - 0, 1, 2
     - 60-61, 64-65, 68-69
     - 70-77, 74-81, 78-85
     - 9, 10, 10

The messageType is classified as follows: 0 to 3 are event messages (Sync,
Delay_Req, Pdelay_Req, Pdelay_Resp), 8 to 0xD are general messages, and any
other value is treated as data.

5 Ingress path
==============

5.1 Forwarding
--------------

Every beat that the ingress path forwards appears on the fabric port exactly
three cycles after it was presented by the MAC receiver, with the same data,
``tkeep`` and ``tlast``. The ingress path has no backpressure. A cycle without
``mac_rx_tvalid_i`` inside a frame is passed on as a cycle without
``fab_tx_tvalid_o``.

The configuration (mode, link delay, asymmetry) is sampled in the cycle the
first beat is presented and is used for the whole frame.

5.2 Sideband
------------

The first beat carries ``sof`` = 1, the MAC's ``ts``, and in peer-to-peer mode
the programmed link delay and asymmetry (zero in other modes). The last beat
carries the class and ``err`` = the MAC's ``fcs_err``. A one-beat frame carries
both sets of fields. The class is listed below, by mode.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Frame
     - Bypass and end-to-end
     - Peer-to-peer
   * - Not PTP, or ended before its messageType
     - data
     - data
   * - Sync, Delay_Req
     - PTP event
     - PTP event
   * - Pdelay_Req, Pdelay_Resp
     - PTP event
     - CPU
   * - Pdelay_Resp_Follow_Up
     - PTP general
     - CPU
   * - Other general messages (8, 9, 0xB to 0xD)
     - PTP general
     - PTP general
   * - messageType 4 to 7, 0xE, 0xF
     - data
     - data

5.3 Beats outside a frame
-------------------------

A frame begins with a valid beat whose ``sof`` is set, presented while no frame
is open. The ``sof`` bit of a beat inside an open frame is ignored. A valid beat
presented while no frame is open and without ``sof`` is dropped, and so is
every following beat up to and including the next one with ``tlast``. Each
dropped beat increments ``ING_DROP_BEATS``.

6 Egress path
=============

6.1 Admission and pacing
------------------------

The block registers ``mac_tx_ready_i`` in every cycle. A frame is admitted in
the cycle its first beat is transferred from the fabric, and that cycle's
``time_i`` is the frame's departure time. Between frames ``fab_rx_tready_o`` is
high exactly when the registered ready is high and the pacing credit is below
8. Inside an admitted frame, and while a frame is being dropped,
``fab_rx_tready_o`` is high in every cycle. The registered ready is low after
reset, so a first beat presented by the fabric in the first cycle after reset
is taken no earlier than the second.

The pacing credit ``C`` counts bytes and is zero after reset. In every cycle
``C`` becomes ``max(0, C - 8 + charge)``, where ``charge`` is the sum of:

* the number of bytes (set ``tkeep`` bits) of a beat of an admitted frame
  transferred in that cycle, and
* at the end of an admitted frame (its ``tlast`` beat, or the cycle of a cut,
  section 6.7), ``max(0, 60 - length) + PACE_OVERHEAD``, with
  ``PACE_OVERHEAD`` as it is in that cycle, where ``length`` is the number of
  bytes sent to the MAC.

With the reset overhead of 24 bytes this paces frames at exactly the 25GbE wire
rate, so the MAC needs ready only to pause (for example for PFC). Back-to-back
60-byte frames are admitted alternately 10 and 11 cycles apart. Pacing adds no
gap beyond this rule.

A valid beat transferred between frames with ``sof`` clear is dropped with
every beat up to and including its ``tlast`` beat, and each dropped beat
increments ``EGR_DROP_BEATS``. Dropped beats are not charged. The ``sof`` bit
of a beat inside an admitted frame is ignored.

A MAC that lowers ``mac_tx_ready_i`` must still take, whole, every frame whose
first beat reaches it up to 11 cycles later.

6.2 Latency
-----------

Every beat of an admitted frame appears on the MAC transmit port exactly 10
cycles after it was transferred from the fabric, whatever the frame. Inside a
frame ``mac_tx_tvalid_o`` is never low, except by reset. The data and ``tkeep``
of every beat equal those transferred from the fabric, except in the bytes
that section 6.5 changes. ``mac_tx_stomp_o`` is valid on the last beat only and
is zero on every other beat.

The programmed egress latency (``LATENCY``) is one value for every frame.
With RS-FEC on the line, the instant at which the first bit after a frame's
SFD crosses the MDI also depends on where the frame's start falls in its
RS-FEC codeword, by up to 139 UI (5.4 ns) from one frame to the next. A
one-step correction formed from a programmed latency misses this per-frame
term. The PCS timestamp unit (section 11) measures it for every frame.

6.3 Residence
-------------

The residence of a frame is::

   res = (departure - ts + LATENCY) mod 2^64

where ``ts`` is the fabric sideband timestamp of its first beat and
``LATENCY`` is the register value sampled at admission. The subtraction is
modular, so a frame in flight while ``time_i`` wraps gets its true residence.
The residence is in range when ``res < 2^36`` (about 1.05 ms). A negative
difference gives a value of 2\ :sup:`63` or more and is out of range.

The scaled residence uses the rate-ratio offset ``rr`` (RATE_RATIO, a signed
32-bit number in units of 2\ :sup:`-41`, sampled at admission)::

   P      = res * rr                      (exact, signed)
   scaled = res + floor((P + 2^40) / 2^41)

so the correction term is rounded to the nearest LSB, ties toward plus
infinity. The error of ``scaled`` against the exact value ``res * (1 + rr /
2^41)`` is at most half an LSB.

The delta added to the correctionField is listed below, by mode and message.
``link_delay`` and ``asym`` are the fabric sideband fields of the first beat,
and the delta is a 64-bit signed value.

.. list-table::
   :header-rows: 1
   :widths: 36 20 22 22

   * - Message
     - Bypass
     - End-to-end
     - Peer-to-peer
   * - Sync
     - unchanged
     - ``scaled``
     - ``scaled + link_delay + asym``
   * - Delay_Req, Pdelay_Req, Pdelay_Resp
     - unchanged
     - ``scaled``
     - unchanged
   * - Any other, or not PTP
     - unchanged
     - unchanged
     - unchanged

The reserved mode value 3 behaves as bypass. A frame in one of the non-bypass
cells of this table is a corrected frame.

6.4 New correctionField
-----------------------

The new value is computed from the old one as a 65-bit signed sum::

   sum = old + delta
   new = 0x7FFF_FFFF_FFFF_FFFF   if old = 0x7FFF_FFFF_FFFF_FFFF
   new = 0x7FFF_FFFF_FFFF_FFFF   if sum < -2^63 or sum >= 2^63   (saturation)
   new = sum                     otherwise

A saturation increments ``SATURATED``. An old value of 0x7FFF_FFFF_FFFF_FFFF
means that the value is too big to represent, so it is kept and not counted.

6.5 Editing
-----------

A corrected frame is edited when its whole correctionField arrives, that is
when the frame does not end before byte ``p+15``. An edited frame leaves with
the new correctionField in bytes ``p+8`` to ``p+15`` and, for IPv4 and IPv6,
with the UDP checksum updated as below, and increments ``CORRECTED``. Every
other byte is unchanged, and the frame length never changes.

A corrected frame that ends earlier is a runt. It leaves unchanged and
increments ``RUNT``. A corrected frame whose residence is out of range is not
edited. It leaves unchanged and stomped, and increments ``RANGE_ERR``. A runt
whose residence is out of range counts as both and is stomped.

The UDP checksum ``HC`` is updated incrementally in one's-complement
arithmetic over the four 16-bit words ``m0..m3`` of the old and ``m0'..m3'`` of
the new correctionField::

   HC' = ~(~HC + ~m0 + ~m1 + ~m2 + ~m3 + m0' + m1' + m2' + m3')

An IPv4 checksum of 0x0000 (no checksum) stays 0x0000. Any other result of
0x0000 is sent as 0xFFFF, for IPv4 and IPv6 alike. A frame whose checksum was
wrong on arrival therefore leaves wrong by the same one's-complement amount.
The checksum bytes are the only other bytes that change.

6.6 Residue checks
------------------

The residence, the product ``P``, the delta and the 65-bit sum are each checked
modulo 3, 7 and 31 against a prediction carried from the operands. The check
points are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Check point
     - Applies to
     - Counter
   * - Residence
     - every admitted frame
     - ``RES_ERR_RESIDENCE``
   * - Product
     - every admitted frame whose residence is in range
     - ``RES_ERR_PRODUCT``
   * - Delta
     - every admitted frame whose residence is in range
     - ``RES_ERR_DELTA``
   * - Correction
     - every edited frame
     - ``RES_ERR_CORRECTION``

Each counter increments at most once per frame. A mismatch at any check point
stomps the frame if it is edited. It never changes a frame that is not edited.
Without an upset, no check fails, and a frame whose residence is out of range
is never counted at the product, delta or correction check point.

The check points that count a single-bit upset of a register of section 10
follow from the cycles in which the register is written and read. Cycles are
counted from the admission cycle ``a`` of the frame. ``n`` is the number of
beats of the frame, ``c`` its correction beat (section 4) and ``s`` the larger
of ``c + 2`` and 8. The residence is checked and the range decided in
``a + 2``. The delta is held from ``a + 8``, and the adder reads bits 31:0 of
the delta of the frame's mode (``delta_sync`` in peer-to-peer mode,
``delta_e2e`` otherwise) in ``a + s`` and bits 63:32 in ``a + s + 1``. The
delta check runs from ``a + 8`` up to its last cycle ``e``, which is
``a + n + 8``, the cycle before the last beat appears on the MAC transmit
port. When the next frame is admitted in ``a + n``, straight after the last
beat, its delta replaces this one at the end of ``a + n + 7``, and ``e`` is
``a + n + 7``.

The counters of an upset of an edited frame are listed below, with the
registers named as in section 10 without their instance path. An upset in
any other cycle before the register is written for the next frame is counted
nowhere, and the frame leaves as it would without the upset.

.. list-table::
   :header-rows: 1
   :widths: 30 12 22 36

   * - Register
     - Bits
     - Upset in
     - Counted in
   * - ``residence_q``
     - 0 to 35
     - ``a + 2``
     - ``RES_ERR_RESIDENCE``, and the checks of note 1
   * - ``residence_q``
     - 0 to 35
     - ``a + 3`` to ``a + 7``
     - ``RES_ERR_DELTA``, ``RES_ERR_CORRECTION``
   * - ``residence_q``
     - 36 to 39
     - ``a + 2``
     - ``RES_ERR_RESIDENCE`` (frame out of range)
   * - ``high_diff_q``
     - 24
     - ``a + 2``
     - ``RES_ERR_RESIDENCE``, and the checks of note 1
   * - ``high_diff_q``
     - 0 to 23
     - ``a + 2``
     - ``RES_ERR_RESIDENCE`` (frame out of range)
   * - ``low_carry_q``
     - 0, 1
     - ``a + 2``
     - ``RES_ERR_RESIDENCE`` (frame out of range)
   * - ``op_res_q``, ``op_rr_q``
     - all
     - ``a + 3``
     - ``RES_ERR_PRODUCT``, ``RES_ERR_DELTA``, ``RES_ERR_CORRECTION``, none
       when the other operand is 0 modulo 651
   * - ``product_q``
     - all
     - ``a + 6``
     - ``RES_ERR_PRODUCT``, ``RES_ERR_DELTA``, ``RES_ERR_CORRECTION``
   * - ``scaled_q``
     - all
     - ``a + 7``
     - ``RES_ERR_DELTA``, ``RES_ERR_CORRECTION``
   * - Delta of the frame's mode
     - 0 to 31
     - ``a + 8`` to ``a + s``
     - ``RES_ERR_DELTA``, ``RES_ERR_CORRECTION``
   * - Delta of the frame's mode
     - 0 to 31
     - ``a + s + 1`` to ``e``
     - ``RES_ERR_DELTA``
   * - Delta of the frame's mode
     - 32 to 63
     - ``a + 8`` to ``a + s + 1``
     - ``RES_ERR_DELTA``, ``RES_ERR_CORRECTION``
   * - Delta of the frame's mode
     - 32 to 63
     - ``a + s + 2`` to ``e``
     - ``RES_ERR_DELTA``
   * - The other delta
     - all
     - ``a + 8`` to ``e``
     - ``RES_ERR_DELTA``
   * - ``sum_q``
     - 0 to 31
     - ``a + s + 1`` to ``a + c + 9``
     - ``RES_ERR_CORRECTION``
   * - ``sum_q``
     - 32 to 64
     - ``a + s + 2`` to ``a + c + 9``
     - ``RES_ERR_CORRECTION``

Note 1: an upset in ``a + 2`` that leaves the frame in range moves the
residence seen by the multiplier or by its prediction by a power of two, or
by 2\ :sup:`64` for bit 24 of ``high_diff_q``, which changes the wrap of the
time bus. It is counted in ``RES_ERR_PRODUCT`` unless ``RATE_RATIO`` (signed,
sampled at admission) is 0 modulo 651, and in ``RES_ERR_DELTA`` and
``RES_ERR_CORRECTION`` unless ``RATE_RATIO + 2^41`` is 0 modulo 651.

The residence check covers the whole residence, so it also guards the range
decision. An upset in ``a + 2`` of bits 36 to 39 of ``residence_q``, of bits 0
to 23 of ``high_diff_q`` or of ``low_carry_q`` moves a frame in range out of
range, and an upset of residence bits 36 to 39 can move a frame into range.
Either way the upset is counted in ``RES_ERR_RESIDENCE``. A frame that then
looks out of range is not edited and, if it is a corrected frame, is stomped
and counted in ``RANGE_ERR``, and the product, delta and correction checks do
not count it. A frame that then looks in range is edited, stomped, counted in
``CORRECTED`` and not in ``RANGE_ERR``, and counted at the other check points
as in note 1.

A frame that is not edited is counted by the same rule, except that the
correction check never counts it. A frame whose old correctionField is
0x7FFF_FFFF_FFFF_FFFF keeps it, so only an upset of ``sum_q`` is counted in
``RES_ERR_CORRECTION`` for it. ``SATURATED`` counts the sum as it stands in
``a + s + 2``, so an upset that changes the sum up to that cycle can add or
remove a saturation count.

6.7 Fabric errors
-----------------

The fabric never lowers ``fab_rx_tvalid_i`` inside a frame in normal
operation, and the block must not pass such a gap to the MAC. In a cycle in
which an admitted frame is open and ``fab_rx_tvalid_i`` is low, the frame is
cut: the last beat already taken becomes the frame's last beat toward the MAC,
with ``tlast`` and ``mac_tx_stomp_o`` set and its ``tkeep`` unchanged. The rest
of the fabric frame is taken and dropped up to and including its ``tlast`` beat,
and ``FAB_GAP`` increments once. These beats are not counted in
``EGR_DROP_BEATS``. A cut frame is never counted as a runt. A
cut frame whose whole correctionField arrived before the cut is edited and
counted in ``CORRECTED``, and is stomped like every cut frame.

The last beat of an admitted frame with ``tuser.err`` set stomps the frame and
increments ``FAB_ERR``. The ``err`` bit of every dropped beat is ignored.

6.8 Stomped frames
------------------

A frame is stomped (``mac_tx_stomp_o`` on its last beat) when any of the
following holds: it was cut, its last beat had ``err`` set, it is a corrected
frame with its residence out of range, or it is edited and a residue check
failed. The bytes of a stomped frame outside the correctionField and the
UDP checksum are unchanged. Those two fields carry their old value, their new
value or, after an upset, a wrong value.

7 Registers
===========

7.1 Access
----------

The APB4 port has no wait states. ``apb_pready_o`` is low during reset and high
from the first clock edge after reset ends, so an access whose setup phase is
in the first cycle after reset completes normally. A write takes effect at the
clock edge that ends its access phase. Read data is valid in the access phase.

``apb_pslverr_o`` is set in the access phase of a read or write of an address
that is not in the map (read data 0), and of a write to a read-only register
(the write has no effect). ``apb_pstrb_i`` selects the bytes written to a
writable register. A byte whose strobe is low keeps its value. Reserved bits
read as zero and ignore writes. ``apb_pprot_i`` is ignored.

7.2 Map
-------

The registers are listed below. Offsets are byte addresses.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4B54_0100
     - [31:16] block identifier 0x4B54, [15:8] major version 1,
       [7:0] minor version 0
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [1:0] mode: 0 bypass, 1 end-to-end, 2 peer-to-peer, 3 reserved
       (behaves as bypass)
   * - 0x008
     - ``LATENCY``
     - RW
     - 0
     - [31:0] egress latency added to every residence, unsigned
   * - 0x00C
     - ``LINK_DELAY_LO``
     - RW
     - 0
     - [31:0] link delay bits 31:0, staged (see below)
   * - 0x010
     - ``LINK_DELAY_HI``
     - RW
     - 0
     - [7:0] link delay bits 39:32
   * - 0x014
     - ``ASYMMETRY``
     - RW
     - 0
     - [31:0] delay asymmetry, signed
   * - 0x018
     - ``RATE_RATIO``
     - RW
     - 0
     - [31:0] rate-ratio offset, signed, 2\ :sup:`-41`
   * - 0x01C
     - ``PACE_OVERHEAD``
     - RW
     - 24
     - [7:0] bytes charged per frame beyond its padded length
   * - 0x020
     - ``COUNTER_CTRL``
     - W
     - 0
     - [0] write 1 to clear every counter; reads as 0
   * - 0x040 to 0x080
     - counters
     - RO
     - 0
     - Section 8

The link delay is 40 bits wide and is taken as a pair. A write of
``LINK_DELAY_LO`` only stages the low word. A write of ``LINK_DELAY_HI`` makes
the link delay ``{written bits 7:0, staged low word}`` in one step.
``LINK_DELAY_LO`` reads back the staged word and ``LINK_DELAY_HI`` the live
bits 39:32. A write of ``LINK_DELAY_HI`` with ``apb_pstrb_i[0]`` low still
loads the staged low word and keeps bits 39:32. A write of ``COUNTER_CTRL``
clears the counters only when ``apb_pstrb_i[0]`` is set and never signals an
error.

7.3 When configuration takes effect
-----------------------------------

Each path samples the configuration that edits a frame at the start of the
frame and uses it for the whole frame, so a write never changes the bytes of a
frame in flight. The egress path samples mode, latency and rate ratio in the
cycle of admission. The ingress path samples mode, link delay and asymmetry in
the cycle the first beat is presented. A write whose access phase ends in the
same cycle as an admission or a first beat is not seen by that frame and is
seen by the next one. ``PACE_OVERHEAD`` is the exception: the egress path takes
it at the frame's end (section 6.1), so a write during a frame changes the
charge at its end.

8 Counters
==========

Counters are 32 bits wide, read-only, and saturate at 0xFFFF_FFFF. A write of
1 to ``COUNTER_CTRL`` bit 0 clears them all. The counters are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - Offset
     - Name
     - Increments once for every
   * - 0x040
     - ``ING_FRAMES_IN``
     - first beat of a frame accepted from the MAC receiver
   * - 0x044
     - ``ING_FRAMES_OUT``
     - last beat sent toward the fabric
   * - 0x048
     - ``ING_FCS_ERR``
     - last beat sent toward the fabric with ``err`` set
   * - 0x04C
     - ``ING_DROP_BEATS``
     - beat dropped on the MAC receive input (section 5.3)
   * - 0x050
     - ``EGR_FRAMES_IN``
     - admitted frame
   * - 0x054
     - ``EGR_FRAMES_OUT``
     - last beat sent to the MAC
   * - 0x058
     - ``EGR_DROP_BEATS``
     - beat dropped on the fabric input between frames (section 6.1)
   * - 0x05C
     - ``CORRECTED``
     - edited frame
   * - 0x060
     - ``SATURATED``
     - edited frame whose sum saturated
   * - 0x064
     - ``RES_ERR_RESIDENCE``
     - frame with a residence check mismatch
   * - 0x068
     - ``RES_ERR_PRODUCT``
     - frame with a product check mismatch
   * - 0x06C
     - ``RES_ERR_DELTA``
     - frame with a delta check mismatch
   * - 0x070
     - ``RES_ERR_CORRECTION``
     - frame with a correction check mismatch
   * - 0x074
     - ``RANGE_ERR``
     - corrected frame with its residence out of range
   * - 0x078
     - ``RUNT``
     - corrected frame that ended before the end of its correctionField
   * - 0x07C
     - ``FAB_GAP``
     - cut frame (section 6.7)
   * - 0x080
     - ``FAB_ERR``
     - last beat of an admitted frame with ``err`` set

An event is counted a few cycles after it is visible at the ports. The
counters are exact once both paths have been idle for 16 cycles.

9 Requests that meet
====================

The outcome of requests that meet on one register or resource is listed below.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Requests in the same cycle
     - Outcome
   * - Write of a configuration register and an egress admission
     - The admitted frame uses the old value, except ``PACE_OVERHEAD``, which
       is charged as it is at the frame's end
   * - Write of a configuration register and an ingress first beat
     - The frame uses the old value
   * - Counter clear and an event of that counter
     - The counter is 0 afterwards
   * - Read of a counter whose access phase ends in the cycle of an event
     - The read returns the value before the event. An event in the setup
       cycle of the read is seen
   * - Write of ``LINK_DELAY_LO`` then ``LINK_DELAY_HI`` in consecutive accesses
     - The pair takes effect at the end of the ``LINK_DELAY_HI`` access
   * - ``mac_tx_ready_i`` falls in the cycle of an admission
     - The frame was admitted on the previous cycle's ready and is sent whole
   * - Fabric gap in the cycle after a frame's first beat
     - The frame is a stomped one-beat frame

10 Upset injection points
=========================

The RTL has no injection port. A testbench injects an upset by inverting one
bit of a named register for one cycle. The registers are listed below, by
instance path below ``kt_tc_top``.

.. list-table::
   :header-rows: 1
   :widths: 44 10 46

   * - Register
     - Bits
     - Content
   * - ``u_residence.residence_q``
     - 40
     - Residence, low bits
   * - ``u_residence.u_mul.op_res_q``
     - 36
     - Multiplier operand, residence
   * - ``u_residence.u_mul.op_rr_q``
     - 32
     - Multiplier operand, rate ratio
   * - ``u_residence.u_mul.product_q``
     - 68
     - Product ``P``
   * - ``u_residence.scaled_q``
     - 28
     - Rounded scaled term ``floor((P + 2^40) / 2^41)``
   * - ``u_residence.hold_q``
     - 155
     - Delta holding register, ``kt_hold_t``, of which the fields
       ``delta_e2e`` and ``delta_sync`` are injection points
   * - ``u_adder.sum_q``
     - 65
     - Sum of the old correctionField and the delta
   * - ``u_residence.high_diff_q``
     - 25
     - Departure minus ingress time above bit 40, signed
   * - ``u_residence.low_carry_q``
     - 2
     - Signed carry into bit 40 of the low residence sum (-1, 0 or +1)

An upset of any bit of the residence, upper difference, low carry, product,
scaled term, delta or sum register between its write and its last read is
detected. Section 6.6 gives these cycles and the counters. An upset of a
multiplier operand register escapes when the other operand is 0 modulo 651,
so about one upset in 651 escapes with random operands.

##########################################
PCS timestamp unit interface specification
##########################################

The sections below specify the PCS timestamp unit (``kt_pts_top``). It is a
block of its own and shares no port, register or clock with Kamet-TC.

11 Function
===========

The PCS timestamp unit sits inside a 25GBASE-R PHY and watches the 66-bit
block stream of each direction at a tap where every clock cycle is one 66-bit
slot of the line. It gives every frame start a timestamp of the instant at
which the first bit after the SFD (the point bit) crosses the MDI. Each stamp
is the time bus value of the cycle in which the block holding the point bit is
at the tap, plus a programmed delay, plus the exact offset in unit intervals
that the 64b/66b framing, the alignment phase and, with RS-FEC, the block's
place in its codeword put between the tap and the point bit.

Each direction has its own channel, clock, time bus and stamp output. The
transmit channel stamps every start block. The receive channel follows the
receive state of the PCS decoder (section 15.3) and stamps exactly the start
blocks that the decoder passes to the MAC as a frame start, so the MAC can
pair stamps with frames by order. Stamps leave in the order of their start
blocks, a fixed number of cycles after the block holding the point bit, with
no backpressure.

One unit interval (UI) is 32/825 ns, which is 2,542.0024 in units of
2\ :sup:`-16` ns. A slot is 66 UI (2.56 ns). Times are in units of
2\ :sup:`-16` ns unless a unit is given.

12 Clocks and resets
====================

The block has three clock domains, listed below. Each has its own active-low
asynchronous reset, which the integrator must assert and release from a flop
clocked by that domain's clock.

.. list-table::
   :header-rows: 1
   :widths: 14 14 30 42

   * - Clock
     - Reset
     - Frequency
     - Ports
   * - ``tx_clk_i``
     - ``tx_rst_ni``
     - 390.625 MHz
     - transmit tap, time bus and stamps
   * - ``rx_clk_i``
     - ``rx_rst_ni``
     - 390.625 MHz ±100 ppm, recovered
     - receive tap, time bus and stamps
   * - ``pclk_i``
     - ``prst_ni``
     - up to 390.625 MHz, any ratio to the others
     - APB4 and ``irq_o``

The clocks are asynchronous to each other. Configuration and status cross
between the register domain and each channel through state mirrors (section
19), so a channel register is read without waiting on a channel clock and a
stopped channel clock never stalls the APB port.

12.1 Transmit or receive reset
------------------------------

While ``tx_rst_ni`` (or ``rx_rst_ni``) is low, that channel's stamp valid
output is low and its tap inputs are ignored. The reset clears the channel's
pipeline, so a stamp whose point block was taken before the reset is lost.
The MAC's stamp pairing must therefore be reset with the channel. The reset
also clears the channel's counters, last stamp, receive decoder state,
descrambler state and slot lock, and it clears the channel's configuration
copy. The registers keep their values.

After the reset is released the channel reloads its configuration from the
register file within the bound of section 19.1. Until then it still
stamps every frame start, using the reset configuration of section 18.3, and
flags each stamp as unconfigured. The counters restart from zero at that first
configuration copy, so the stamps that leave before it are not counted. A start block may arrive in the first cycle
after release. While a channel is in reset, the register file shows
``IN_RESET`` for it and reads its counters and ``STAMP_LO`` as 0. The other
channel is not affected.

12.2 Register reset
-------------------

While ``prst_ni`` is low, ``apb_pready_o`` and ``irq_o`` are low. Every
register returns to its reset value. The channels keep running, but both lose
their configuration copy at the third or fourth edge of their clock after
``prst_ni`` falls (section 19.1), so their stamps are flagged unconfigured
from then until the reset configuration reaches them. A start block before
that edge still uses the last configuration. At that copy each channel clears its
counters (section 18.4). The setup phase of an APB access may fall in the
first cycle after ``prst_ni`` rises.

13 Ports
========

The ports are listed below. The receive ports have the same widths and
meaning as the transmit ports, with the prefix ``rx_`` and the clock
``rx_clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``tx_clk_i``, ``rx_clk_i``, ``pclk_i``
     - in
     - 1
     - Clocks (section 12)
   * - ``tx_rst_ni``, ``rx_rst_ni``, ``prst_ni``
     - in
     - 1
     - Active-low asynchronous resets (section 12)
   * - ``tx_time_i``
     - in
     - 64
     - Time bus of the channel's domain, unsigned
   * - ``tx_tap_valid_i``
     - in
     - 1
     - The cycle carries a slot
   * - ``tx_tap_header_i``
     - in
     - 2
     - Sync header value: 2'b01 data block, 2'b10 control block, 2'b00 and
       2'b11 invalid
   * - ``tx_tap_payload_i``
     - in
     - 64
     - Block payload, bit 0 first on the line, lane k in bits 8k+7:8k,
       scrambled or clear (section 16)
   * - ``tx_tap_mark_i``
     - in
     - 1
     - Slot 0 of an RS-FEC codeword (section 17)
   * - ``tx_tap_align_i``
     - in
     - 1
     - Alignment valid (section 14)
   * - ``tx_tap_phase_i``
     - in
     - 7
     - Alignment phase in UI, unsigned, static while alignment valid is high
   * - ``tx_stamp_valid_o``
     - out
     - 1
     - Stamp valid, one cycle per stamp
   * - ``tx_stamp_o``
     - out
     - 64
     - Stamp, unsigned, modulo 2\ :sup:`64`
   * - ``tx_stamp_flags_o``
     - out
     - 4
     - Stamp flags (section 18.5)
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``apb_pwdata_i``, ``apb_prdata_o``
     - in, out
     - 32
     - APB4 data
   * - ``apb_pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``apb_pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - 1
     - APB4 ready and error (section 20.1)
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active high, on ``pclk_i`` (section 20.4)

Stamp outputs hold no meaning while their valid is low.

14 Tap
======

The tap is placed where one cycle is one 66-bit slot of the line. On transmit
that is the block stream entering the 256b/257b transcoder, or the gearbox
when RS-FEC is off. On receive it is the block stream leaving the reverse
transcoder, or the block lock when RS-FEC is off.

With RS-FEC on, a codeword takes 80 cycles. The PCS marks slot 0 of every
codeword with ``tap_mark_i``. The four slots that the codeword marker takes in
every 1024th codeword are cycles with ``tap_valid_i`` low, and they keep their
slot numbers. With RS-FEC off every cycle carries a valid slot while the link
is up, but the block accepts cycles with ``tap_valid_i`` low in either mode.

``tap_align_i`` is alignment valid. On transmit it is the gearbox alignment.
On receive it is block lock (or RS-FEC lock) without hi_ber, which is the
condition under which the PCS decoder may leave its initial state.
``tap_phase_i`` is the offset in UI from the reference instant of the cycle to
the nominal first bit of the slot (section 18.1). It is the gearbox phase on
transmit and the block-lock slip or codeword phase on receive, and it must be
static while alignment valid is high.

15 Frame starts
===============

15.1 Start blocks
-----------------

A start block is a valid slot with sync header 2'b10 whose block type field
(descrambled payload bits 7:0) is 0x78, 0x33 or 0x66. Type 0x78 carries the
start in lane 0 and types 0x33 and 0x66 carry it in lane 4. The point lane L
is 0 or 4 accordingly.

The point block of a start is the next cycle with ``tap_valid_i`` high after
the start block, whatever alignment valid is then. Cycles with valid low in
between (codeword marker slots) are skipped. The point bit lies in lane L of
the point block. A point block whose sync header is not 2'b01 gives a point
error (section 18.5). A point block can itself be a start block, whose own
point block follows it.

15.2 Transmit
-------------

Every start block on the transmit tap is a frame start and gets a stamp,
whatever alignment valid is.

15.3 Receive
------------

The receive channel runs the receive state machine of the 64b/66b decoder
(IEEE 802.3 Clause 49, receive state diagram) on the valid slots of its tap
and stamps a start block only when the decoder passes it to the MAC as a
frame start, that is when the start block takes the decoder into RX_D. Each
valid slot is first given a block class from its sync header and descrambled
block type alone, as listed below. The control characters inside a block are
not checked, which is the block's only departure from the Clause 49 block
classes.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Sync header
     - Block type
     - Class
   * - 2'b01
     - any
     - D (data)
   * - 2'b10
     - 0x1E, 0x2D, 0x4B, 0x55
     - C (control)
   * - 2'b10
     - 0x33, 0x66, 0x78
     - S (start)
   * - 2'b10
     - 0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF
     - T (terminate)
   * - 2'b10
     - any other
     - E (error)
   * - 2'b00, 2'b11
     - any
     - E (error)

The decoder has the states RX_INIT, RX_C, RX_D, RX_T and RX_E. A channel
reset, and any cycle with alignment valid low, puts it in RX_INIT, and a
valid slot taken while alignment valid is low is not decoded. Every other
valid slot moves the decoder as listed below, where "next" is the class of the
next valid slot with alignment valid high. Cycles with ``tap_valid_i`` low do
not move it.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - State
     - Class
     - Next state
   * - RX_INIT, RX_C, RX_T
     - C
     - RX_C
   * - RX_INIT, RX_C, RX_T
     - S
     - RX_D (frame start passed to the MAC)
   * - RX_INIT, RX_C, RX_T
     - D, T, E
     - RX_E
   * - RX_D
     - D
     - RX_D
   * - RX_D, RX_E
     - T, next C or S
     - RX_T
   * - RX_D
     - any other
     - RX_E
   * - RX_E
     - C
     - RX_C
   * - RX_E
     - D
     - RX_D
   * - RX_E
     - any other
     - RX_E

A start block in RX_D or RX_E is not passed to the MAC and gets no stamp, so
of two start blocks in consecutive valid slots only the first is stamped. A
start block is never stamped while alignment valid is low. A start that was
passed is stamped even if alignment valid falls before its point block.

16 Descrambler
==============

Each channel descrambles the payload with the self-synchronizing polynomial
x\ :sup:`58` + x\ :sup:`39` + 1 in line order, so descrambled bit i is
s(i) xor s(i-39) xor s(i-58), where s is the sequence of received payload
bits of valid slots. The sync headers are not scrambled. The descrambler
advances by 64 bits on every valid slot and holds on other cycles. With the
``BYPASS`` bit set, the payload is taken as it is.

The descrambler restarts when the channel leaves reset, in every cycle with
alignment valid low, and in the first cycle in which a changed ``BYPASS`` is
in use. A restart sets its 58 bits of history to zero at the end of its
cycle. A valid slot in the restart cycle itself is descrambled against the
history it found and does not enter the new history, so the first valid slot
in a later cycle is descrambled against zeros and only the slots after it
are exact. The class of that first slot is taken
from its descrambled type as it is. A stamp whose start block is that first
slot is flagged unlocked when ``BYPASS`` is clear.

With ``BYPASS`` clear, a start block is therefore recognized only if it is
not the first valid slot after a restart. While alignment valid stays low,
every valid slot after the first one of the stretch is such a slot. A start
block there is read from a payload that is not exact, so it is missed unless
that payload happens to carry a start type, in which case its stamp is
flagged unlocked. This holds on transmit too, where section 15.2 otherwise
stamps every start block.

17 Slot tracking
================

With RS-FEC on, each channel numbers the cycles of its tap within the
codeword. The count advances by one every cycle, valid or not, from 0 to 79
and back to 0. The count of a cycle is the previous count plus one (modulo
80), except that a cycle with ``tap_mark_i`` high always has count 0.

The tracker is synchronized once a mark has set the count, and locked once a
mark arrives in a cycle whose count, before the mark, would have been 0. Lock
therefore needs two marks 80 cycles apart. The rules are listed below. They
apply only with RS-FEC on and alignment valid high. A cycle with alignment
valid low, a channel reset and a change of ``FEC`` in the channel's
configuration in use clear both synchronization and lock, and a mark in the cycle in which ``FEC``
changes does not synchronize. With RS-FEC off the tracker stays
unsynchronized and ignores marks, and the count runs on without being set by
them.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - Mark while unsynchronized
     - Synchronized, count 0, not locked, nothing counted
   * - Mark where the count would have been 0
     - Locked
   * - Mark where the count would not have been 0
     - Misplaced mark counted, lock lost, count 0, stays synchronized
   * - No mark in a cycle whose count is 0, while synchronized
     - Missing mark counted, lock lost, count 0, stays synchronized

The slot number of a point block is the count of its cycle. Its group is
g = floor(s / 4) (0 to 19) and its block within the group is m = s mod 4.

18 Stamps
=========

18.1 Point offset
-----------------

The offset delta, in UI, from the nominal first bit of the point block's slot
to the point bit is given below. With RS-FEC off it is 2 + 8L, two sync bits
and then the lanes before the point lane. With RS-FEC on, the point bit lies
at bit 257g + 1 + 64m + 8L + 4x of the codeword and the slot's nominal first
bit is bit 66s, so

    delta = 1 + 8L + 4x - 7g - 2m, from -138 to +37.

The term x is 1 when the point block's group holds a control block and the
first one comes after block m, and 0 otherwise. For this rule a slot of the
group counts as a control block when it is valid and its sync header is not
2'b01. The group's slots are the m cycles before the point block's cycle and
the 3 - m cycles after it, so a mark that moves the count within those cycles
does not change the group of that point block. The slots after the point
block arrive up to three cycles after it.

The UI count of a stamp is

* transmit: count = tx_phase + delta
* receive: count = delta - rx_phase

where the phase is ``tap_phase_i`` in the cycle of the point block. The count
lies between -265 and +164.

18.2 Stamp value
----------------

The stamp is

* transmit: stamp = t + TX_DELAY + U(count)
* receive: stamp = t - RX_DELAY + U(count)

taken modulo 2\ :sup:`64`, where t is ``time_i`` in the cycle in which the
point block is on the tap inputs, the delays are the signed registers of
section 20, and U(count) = floor((count × 166,592,671 + 2\ :sup:`15`) /
2\ :sup:`16`). The constant is the UI in 2\ :sup:`-32` ns, rounded to nearest,
so U is the UI term rounded once to 2\ :sup:`-16` ns, with halves rounded up.
Every stamp equals this value exactly. It lies within 0.51 LSB of the same
formula with the exact UI of 32/825 ns.

The transmit delay is the time from the tap's reference instant to the MDI
for the nominal first bit of a slot, and the receive delay is the time from
the MDI to the tap's reference instant. Both are calibrated by the
integrator.

18.3 Configuration of a stamp
-----------------------------

Each stamp uses one channel configuration (``FEC``, ``BYPASS`` and the delay),
the one in use in the channel when its start block was at the tap. The
configuration in use is the channel's latest configuration copy, or, while the
channel has no valid copy, the reset configuration (RS-FEC off, descrambler
on, delay 0). ``FEC`` of the stamp's configuration selects the delta formula
and the lock rule. The slot tracker and the descrambler use the configuration
in use cycle by cycle.

18.4 Counters
-------------

Each channel counts the events listed below. Counters are 32 bits wide and
saturate at 0xFFFF_FFFF.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Counter
     - Increments once for every
   * - ``STARTS``
     - stamp, counted in the cycle it leaves, as are the next two
   * - ``UNLOCKED``
     - stamp flagged unlocked
   * - ``POINT_ERR``
     - stamp flagged point error
   * - ``MISPLACED``
     - misplaced mark (section 17)
   * - ``MISSING``
     - missing mark (section 17)
   * - ``BAD_HEADER``
     - valid slot with sync header 2'b00 or 2'b11 taken while alignment
       valid is high

``MISPLACED``, ``MISSING`` and ``BAD_HEADER`` are counted within three cycles
after the cycle in which the slot is at the tap.

A channel clears its counters when it receives a new counter clear number
(section 20.3), and at its first configuration copy after either reset. It
counts the clears it performs, modulo 256, and returns that count with its
status.

18.5 Flags
----------

Every frame start gets a stamp, and a stamp that may be wrong is sent with a
flag rather than dropped. The flags are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Name
     - Set when
   * - 0
     - ``LANE4``
     - the start is in lane 4 (types 0x33 and 0x66), clear for lane 0
   * - 1
     - ``UNLOCKED``
     - the stamp's ``FEC`` is on and the slot tracker is not locked after the
       point block's cycle, its mark included, or alignment valid is low in
       the start block's or the point block's cycle, or the start block is the
       first valid slot after a descrambler restart with ``BYPASS`` clear
   * - 2
     - ``UNCONFIGURED``
     - the channel had no valid configuration copy when the start block was
       at the tap
   * - 3
     - ``POINT_ERR``
     - the point block's sync header is not 2'b01

A stamp with none of ``UNLOCKED``, ``UNCONFIGURED`` and ``POINT_ERR`` set is
exact to section 18.2.

18.6 Latency and order
----------------------

The stamp valid output is high for one cycle exactly N = 10 cycles after the
cycle in which the point block is on the tap inputs: a point block sampled at
one rising edge gives a stamp that is sampled at the tenth rising edge after
it. N is the same for both channels, both FEC modes and every flag. A stamp
can follow the one before it in the next cycle, and stamps leave in the order
of their start blocks.

18.7 Accuracy
-------------

Against the true instant at which the point bit crosses the MDI, a stamp that
has no flag set is off by the sum of the parts below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Part
     - Bound
   * - Arithmetic (section 18.2)
     - 0.51 LSB
   * - Time bus truncated to the LSB
     - what the time bus loses, at most 1 LSB for a bus that truncates the
       true time
   * - Nominal UI and delay on a line that is p ppm off
     - p × 10\ :sup:`-6` × (\|count\| × 2,542.0024 + \|delay\|) LSB, at most
       52 LSB for the UI term at 100 ppm

On transmit the line runs on the transmit clock, so p is 0. On receive the
sum stays below 1 ns as long as \|RX_DELAY\| is below 9 us at 100 ppm, and
a tap-to-MDI delay is a few hundred nanoseconds in practice. A larger delay
is accepted and computed exactly, but the p ppm part of it alone then exceeds
1 ns.

19 Clock crossing
=================

19.1 State mirrors
------------------

Each channel gets its configuration through one mirror and returns its status
through another. A mirror's sender copies the current value into a bundle
register, raises a request and loads the next value once the receiver has
taken the bundle, so the receiver's copy is never older than one round trip.
A round trip takes at most three cycles of each clock, two of them in
the synchronizers. The receiver passes a copy on four cycles after it takes
it, once it is sure that no reset of the sender has cut it. A value therefore
lands in the receiver's copy at most 8 cycles of the sending clock and 12
cycles of the receiving clock after it was written. A configuration write
reaches the channel within 8 ``pclk_i`` and 12 channel clock cycles, and a
channel's status reaches the register file within 8 channel clock and 12
``pclk_i`` cycles. Every mirrored field is a state (configuration,
counter value, status level, counter clear number), so a copy that repeats or
skips a value loses nothing.

Either domain's reset resets both ends of a mirror, and the receiver's copy
is invalid from the reset until its first new copy. A reset of the receiver's
own domain makes the copy invalid at once. A reset of the sender's domain
makes it invalid at the third or fourth edge of the receiver's clock after the
reset asserts, and until then the receiver keeps its last copy, so nothing in
the receiver's domain sees a copy change except at its own clock edge. These
bounds count two edges for each synchronizer, and a synchronizer that
resolves late adds one edge of its clock to each. The status mirror's copy
validity is shown as ``MIRROR_VALID``, and the configuration mirror's as the
channel's ``CONFIGURED`` status level.

19.2 Mirror stall
-----------------

The register file counts ``pclk_i`` cycles since the last status copy of each
channel, or since ``prst_ni`` rose. The count is 0 in the ``pclk_i`` cycle in
which ``prst_ni`` rises. ``STALLED`` is high while the count is
greater than ``STALL_TIMEOUT``. The count saturates at 131,071, above every
``STALL_TIMEOUT``, so ``STALLED`` stays high however long the copies stop. A
channel whose clock has stopped or that is held in reset is therefore shown
stalled, while the APB port goes on reading its last copy.

20 Registers
============

20.1 Access
-----------

The APB4 port has no wait states. ``apb_pready_o`` is low during reset and
high from the first clock edge after ``prst_ni`` rises. A write takes effect at
the clock edge that ends its access phase. Read data is taken at the edge
that ends the setup phase and is valid in the access phase. ``apb_paddr_i[1:0]`` is ignored.

``apb_pslverr_o`` is set in the access phase of an access to an address that
is not in the map (read data 0, write ignored) and of a write to a read-only
register (no effect). ``apb_pstrb_i`` selects the bytes written to a writable
register, including the write-1 registers. Reserved bits read as zero and
ignore writes. ``apb_pprot_i`` is ignored.

20.2 Map
--------

The registers are listed below. Offsets are byte addresses.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5054_0100
     - [31:16] block identifier 0x5054, [15:8] major version 1,
       [7:0] minor version 0
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] transmit ``FEC``, [1] transmit ``BYPASS``, [8] receive ``FEC``,
       [9] receive ``BYPASS``
   * - 0x008
     - ``TX_DELAY``
     - RW
     - 0
     - [31:0] transmit delay, signed
   * - 0x00C
     - ``RX_DELAY``
     - RW
     - 0
     - [31:0] receive delay, signed
   * - 0x010
     - ``STALL_TIMEOUT``
     - RW
     - 256
     - [15:0] mirror stall timeout in ``pclk_i`` cycles
   * - 0x014
     - ``COUNTER_CLEAR``
     - W
     - 0
     - [0] clear the transmit counters, [1] clear the receive counters,
       write 1, reads 0
   * - 0x018
     - ``INT_ENABLE``
     - RW
     - 0
     - Interrupt enables, bits as ``INT_STATUS``
   * - 0x01C
     - ``INT_STATUS``
     - RW1C
     - 0
     - Sticky events, transmit in [6:0] and receive in [14:8]: bits 0 to 5
       the counters in the order of section 18.4, bit 6 the mirror stall
   * - 0x020
     - ``STATUS``
     - RO
     - levels
     - Status levels, transmit in [5:0] and receive in [13:8], section 20.4
   * - 0x040 to 0x054
     - transmit counters
     - RO
     - 0
     - ``STARTS``, ``UNLOCKED``, ``POINT_ERR``, ``MISPLACED``, ``MISSING``,
       ``BAD_HEADER`` at 0x040, 0x044, 0x048, 0x04C, 0x050, 0x054
   * - 0x060
     - ``TX_STAMP_LO``
     - RO
     - 0
     - Last transmit stamp bits 31:0, holds the rest (section 20.5)
   * - 0x064
     - ``TX_STAMP_HI``
     - RO
     - 0
     - Held last transmit stamp bits 63:32
   * - 0x068
     - ``TX_STAMP_FLAGS``
     - RO
     - 0
     - [3:0] held flags of the last transmit stamp
   * - 0x080 to 0x094
     - receive counters
     - RO
     - 0
     - As the transmit counters, at 0x080 to 0x094
   * - 0x0A0 to 0x0A8
     - ``RX_STAMP_LO``, ``RX_STAMP_HI``, ``RX_STAMP_FLAGS``
     - RO
     - 0
     - As the transmit stamp registers

A configuration write reaches the channel within the bound of section 19.1
and applies from the next start block at the tap after the copy lands
(section 18.3).

20.3 Counter clear
------------------

A write of 1 to ``COUNTER_CLEAR`` bit 0 (bit 1) adds one, modulo 256, to the
transmit (receive) counter clear number, which travels in the channel's
configuration. The channel clears its counters when the number it receives
differs from the one it last took (section 18.4). The counter registers show
the cleared values from the next status copy after that, within the two
crossing bounds of section 19.1 (configuration, then status) after the
write.

20.4 Status and interrupt
-------------------------

The status levels of each channel are listed below. ``LOCK`` in a copy is one
tap cycle older than ``ALIGN``.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Name
     - High while
   * - 0
     - ``IN_RESET``
     - the channel's reset is low, seen through a reset synchronizer on
       ``pclk_i`` (set at once, cleared two ``pclk_i`` edges after the
       channel's reset rises), whatever ``prst_ni`` does
   * - 1
     - ``MIRROR_VALID``
     - the register file holds a valid status copy of the channel
   * - 2
     - ``STALLED``
     - the status mirror is stalled (section 19.2)
   * - 3
     - ``LOCK``
     - the slot tracker is locked, as of the last status copy
   * - 4
     - ``ALIGN``
     - alignment valid is high, as of the last status copy
   * - 5
     - ``CONFIGURED``
     - the channel holds a valid configuration copy, as of the last status
       copy

``LOCK``, ``ALIGN`` and ``CONFIGURED`` read 0, as do the channel's counters
and ``STAMP_LO``, while ``MIRROR_VALID`` is low. ``STAMP_HI`` and
``STAMP_FLAGS`` always return the holding register (section 20.5).

A counter bit of ``INT_STATUS`` is set by a status copy that follows a valid
copy when the counter's value differs from that of the copy before and both
copies carry the same count of clears (section 18.4), or when the count of
clears differs and the new value is not zero. A clear, including the one
after a register reset, therefore raises no event by itself. A counter bit is
set at the edge after the one at which its status copy lands.
The stall bit is set at the ``pclk_i`` edge after the one at which ``STALLED``
rises. A write of 1 clears a bit, and a
set in the same cycle wins. ``irq_o`` is high when any bit is set in both
``INT_STATUS`` and ``INT_ENABLE``. It comes from a flop, one ``pclk_i``
cycle after the registers.

20.5 Last stamp
---------------

Each channel keeps its last stamp and flags, which return to 0 with the
channel's reset. A read of ``STAMP_LO`` returns bits 31:0 of the last stamp in
the current status copy and loads bits 63:32 and the flags of the same copy
into a holding register, which ``STAMP_HI`` and ``STAMP_FLAGS`` return. A
``STAMP_LO`` read while ``MIRROR_VALID`` is low returns 0 and loads 0. The two
words of one stamp are therefore read by ``STAMP_LO`` and then
``STAMP_HI``, even if a new stamp lands in between. The holding register
returns to 0 with ``prst_ni`` and keeps its value across a channel reset.

21 Requests that meet
=====================

The outcome of requests that meet on one register or resource is listed below.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Requests
     - Outcome
   * - Configuration write while a stamp is in flight
     - The stamp keeps the configuration of its start block. Stamps of
       start blocks after the copy lands use the new one, and no stamp mixes
       the two
   * - Configuration copy landing in the cycle of a start block
     - Either configuration may be used, the order is free, and the stamp
       uses one of them whole
   * - Counter clear reaching the channel in the cycle of an event
     - The counter is 0 afterwards and the event is lost
   * - Read of ``STAMP_LO`` while a new stamp lands
     - The read returns the older or the newer stamp, the order is free, and
       the following ``STAMP_HI`` returns the high word of the same stamp
   * - Status copy landing in the access phase of a read
     - The read returns the copy before the landing
   * - Write while the channel is in reset
     - The register takes the write, and the channel gets it within the
       bound of section 19.1 after its reset ends
   * - Access while ``prst_ni`` is low
     - Not accepted, ``apb_pready_o`` is low
   * - Event bit set and write of 1 to it in the same cycle
     - The bit is set afterwards
   * - Two ``COUNTER_CLEAR`` writes within one round trip
     - One or two clears, at least one, at the channel
   * - ``FEC`` change with stamps in flight
     - Each stamp keeps the ``FEC`` of its start block's configuration. The
       change clears the slot lock, so stamps with RS-FEC on are flagged
       unlocked until two marks 80 cycles apart have been seen

###########################################
Time-of-day counter interface specification
###########################################

The sections below specify the time-of-day counter (``kt_tod_top``). It is a
block of its own and shares no port, register or clock with the other blocks.

22 Function
===========

The time-of-day counter keeps two times in one clock domain. The time of day
is the PTP time, in seconds, nanoseconds below 10\ :sup:`9` and a fraction,
and a phase and frequency servo steers it from the phase of a 1PPS input or
from phase samples that software measures with PTP. The time bus is a free
running 64-bit count of scaled nanoseconds (ns x 2\ :sup:`16`) that Kamet-TC
and the PCS timestamp unit take as their time input. It advances by the
programmed period alone and is never stepped, slewed, loaded or steered, so a
residence or a stamp difference measured on it is never cut by a servo action.
Software relates the two through a pair of values read from one cycle
(section 31.6). The block drives a 1PPS output from the time of day.

Inside the block both times are held in units of 2\ :sup:`-48` ns, 32 bits
below the least significant bit of the ports. Times are in units of
2\ :sup:`-16` ns unless a unit is given.

23 Clocks and resets
====================

The block has two clock domains, listed below. Each has its own active-low
asynchronous reset, which the integrator must assert and release from a flop
clocked by that domain's clock.

.. list-table::
   :header-rows: 1
   :widths: 12 12 36 40

   * - Clock
     - Reset
     - Frequency
     - Ports
   * - ``clk_i``
     - ``rst_ni``
     - 390.625 MHz nominal, any reference whose period is programmed
     - ``pps_i``, ``tod_o``, ``time_o``, ``pps_o``
   * - ``pclk_i``
     - ``prst_ni``
     - up to 390.625 MHz, any ratio to ``clk_i``
     - APB4 and ``irq_o``

``pps_i`` is asynchronous to both clocks. Numbers and narrow status cross
between the domains through two state mirrors, and the configuration, the
command operands and the snapshot of the times cross as bundled data that
their source holds stable until a number returns (section 30). No APB access
waits on ``clk_i``, so a stopped ``clk_i`` never stalls the APB port.

Cycle 0 of the time domain is the ``clk_i`` period that begins at the first
rising edge at which ``rst_ni`` is high. Cycle numbers below count from there.

23.1 Time-domain reset
----------------------

While ``rst_ni`` is low, ``tod_o`` and ``time_o`` are 0, ``pps_o`` is low and
``pps_i`` is ignored. The reset restarts both times at zero and clears the
servo, the 1PPS units, the counters of section 31.5, the last capture and the
time-set flag, so the time of day reads as not set until the first load or
step. It puts the reset configuration in use, which is the reset value of
every configuration register in section 31.2 (nominal period, servo off,
1PPS output off). The registers keep their values.

The register file shows ``IN_RESET`` from the moment ``rst_ni`` falls until two
``pclk_i`` edges after it rises. A command in flight is dropped (section
26.1), and command writes get an error until the first status copy after the
reset shows the time domain configured. After the reset the time domain puts
the registers' configuration in use with its first configuration copy if that
copy has ``APPLY`` set, and otherwise with the first transfer of section 30.2.
The snapshot (section 31.6) is kept.

23.2 Register reset
-------------------

While ``prst_ni`` is low, ``apb_pready_o`` and ``irq_o`` are low. Every
register but the configuration registers returns to its reset value,
``APPLY`` included. The configuration registers are reloaded from the
configuration in use after the reset (section 31.7). The time domain loses
its configuration copy (section 30) but keeps the configuration in use, its
two times, their rate, the servo state and the counters, because the copies
that reach it after the reset carry ``APPLY`` clear. Once the reload is done,
software sets ``APPLY`` again and the time domain goes on with the same
configuration. The first configuration copy after the reset takes the
command, configuration and counter clear numbers without acting on them
(sections 26.1, 30.2 and 31.5). The snapshot is no longer readable until the
next snapshot command (section 31.6). A command or counter clear whose copy is
still on its way when ``prst_ni`` falls may act or be lost, and neither is
reported (section 32). The setup phase of an APB access may fall in the first
cycle after ``prst_ni`` rises.

24 Ports
========

The ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``, ``pclk_i``
     - in
     - 1
     - Clocks (section 23)
   * - ``rst_ni``, ``prst_ni``
     - in
     - 1
     - Active-low asynchronous resets (section 23)
   * - ``pps_i``
     - in
     - 1
     - 1PPS input, asynchronous, rising edge on the second (section 28)
   * - ``tod_o``
     - out
     - 94
     - Time of day: [93:46] seconds, [45:16] nanoseconds, [15:0] fraction of a
       nanosecond in 2\ :sup:`-16` ns
   * - ``time_o``
     - out
     - 64
     - Time bus in 2\ :sup:`-16` ns, unsigned, modulo 2\ :sup:`64`
   * - ``pps_o``
     - out
     - 1
     - 1PPS output (section 29)
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``apb_pwdata_i``, ``apb_prdata_o``
     - in, out
     - 32
     - APB4 data
   * - ``apb_pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``apb_pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - 1
     - APB4 ready and error (section 31.1)
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active high, on ``pclk_i`` (section 31.4)

``tod_o``, ``time_o`` and ``pps_o`` come from flops.

25 Time counter
===============

25.1 Formats
------------

The time bus ``B`` is a 96-bit unsigned count of 2\ :sup:`-48` ns, modulo
2\ :sup:`96`. ``time_o`` shows its upper 64 bits.

The time of day ``T`` has a 48-bit seconds field, a 30-bit nanoseconds field
below 10\ :sup:`9` and a 48-bit fraction in 2\ :sup:`-48` ns. ``tod_o`` shows
the seconds, the nanoseconds and the upper 16 bits of the fraction. The
seconds wrap at 2\ :sup:`48`. Adding a nonnegative amount carries from the
fraction into the nanoseconds and from the nanoseconds into the seconds when
they reach 10\ :sup:`9`.

The period ``P`` is the programmed length of one ``clk_i`` cycle, a 20-bit
count of nanoseconds and a 48-bit fraction, so periods up to about 1 ms can be
programmed. Its reset value is 2.56 ns rounded to the nearest
2\ :sup:`-48` ns, 720,575,940,379,279 (nanoseconds 2, fraction
157,625,986,957,967).

25.2 Advance
------------

In every cycle ``m`` the time bus and the time of day advance as follows::

   B(m+1) = B(m) + P(m)                       modulo 2^96
   T(m+1) = T(m) + P(m) + A(m) + S(m)

``P(m)`` is the period in use in cycle ``m``, ``A(m)`` the frequency adjustment
in use (section 27.5) and ``S(m)`` the slew delta while a slew runs and 0
otherwise (section 26.4), all in 2\ :sup:`-48` ns and the last two signed.
Both times are 0 in cycle 0. The time bus only ever takes the first rule: no
command, no servo action and no adjustment reaches it.

The frequency limit in use is ``L(m) = min(FREQ_LIMIT, floor(P(m) / 4))``.
The adjustment always lies within ``[-L, L]``, and a slew delta is clamped to
the same quarter of the period when the slew starts, so the increment of the
time of day stays above half the period and the time of day never runs
backwards except by a step or a load. The adjustment follows a new limit one
cycle late (section 27.5), so in the first cycle after a cut of the period the
increment can be smaller, and after a cut to below a quarter of the
adjustment, negative. A slew delta is not clamped again when the period
changes during the slew, so its remaining cycles can also have a small or
negative increment. A negative increment is applied with the borrow rule of a
step (section 26.2). Software lowers the limit, stops the servo or cancels the
slew before it cuts the period by that much. Because the increment is less than
2\ :sup:`21` ns, the nanoseconds wrap at most once per cycle.

25.3 Output latency
-------------------

``tod_o`` and ``time_o`` in cycle ``n`` show ``T(n-4)`` and ``B(n-4)`` for
``n`` of 4 or more, and 0 before, so both show the two times of one cycle.
``time_o`` therefore changes first in cycle 5, to the upper 64 bits of
``P(0)``, and from then on moves in every cycle by the upper 64 bits of the
period in use or by one more, as the carry from the hidden 32 bits gives.

26 Commands
===========

26.1 Handshake
--------------

Software issues a command by writing its operands to ``CMD_ARG0`` to
``CMD_ARG3`` and its code to ``CMD`` (section 31.3). The write adds one, modulo
256, to the command number ``SEQ``. The number and the code ride the
configuration mirror to the time domain, which takes the operands from the
register file's copy of them when the number lands (section 30.1). The time domain executes a command
when a valid configuration copy brings a number that differs from the number
it last executed, and returns the executed number ``EXECUTED`` with its status.
The first valid copy after any reset of either domain sets the executed number
to the copy's number without executing, so a reset can neither replay nor
split a command.

The command is busy from the write until a status copy returns its number.
``BUSY`` is high while any of the following holds: a command is pending, the
time domain is in reset (``IN_RESET``), the reload of section 31.7 has not
ended, the register file has no valid status copy, the status copy shows the time domain not configured, or the status
copy's ``EXECUTED`` differs from ``SEQ``, or no status copy has raised
``MIRROR_VALID`` since ``IN_RESET`` was last high. A time-domain reset always
makes the status copy invalid, but a copy taken before the reset can still
land up to that point, after a short reset even once ``IN_RESET`` has cleared,
so only a copy that raises ``MIRROR_VALID`` is known to be new. A command
write while ``BUSY`` is high gets ``PSLVERR``, changes nothing and is counted
in ``CMD_ERRORS``.
``BUSY``, the code and the operands are judged at the edge that ends the setup
phase of the write.

A command is pending from its write until the ``pclk_i`` edge after the one at
which a valid status copy returns ``EXECUTED`` equal to ``SEQ`` with the time
domain configured, so one ``CMD_STATUS`` read can show ``EXECUTED`` equal to
``SEQ`` with ``BUSY`` high. If ``IN_RESET``
is high while a command is pending, the command is dropped: it stops being
pending, ``DROPPED`` is set until the next accepted command write, the
``DROPPED`` event is raised and ``CMD_DROPPED`` counts it. A dropped command
is never executed afterwards, because the first copy after the reset takes its
number without executing it. A command that the time domain executed just
before its reset is also reported dropped, and the reset has undone its
effect, apart from a snapshot, which the reset keeps but which stays
unreadable (section 31.6). When a status copy that returns the number and a
high ``IN_RESET`` meet in one cycle, the command is dropped.

With ``clk_i`` running, ``BUSY`` and the transfer condition of ``CFG_BUSY``
(section 30.2) fall within 24 ``clk_i`` cycles and 32 ``pclk_i`` cycles, added
together, after ``rst_ni`` rises, unless a command or transfer is pending for
another reason.

26.2 Step
---------

A step adds a signed offset ``o`` in 2\ :sup:`-16` ns, with ``|o|`` below one
second, to the time of day. A step executed in cycle ``m`` gives::

   T(m+1) = (T(m) + P(m) + A(m) + S(m)) + o x 2^32

where the nanoseconds and fraction are taken as one number ``x`` in
2\ :sup:`-48` ns, 10\ :sup:`9` x 2\ :sup:`48` is added to ``x`` and one is
taken from the seconds if ``x`` is negative, and 10\ :sup:`9` x 2\ :sup:`48` is
taken from ``x`` and one added to the seconds if ``x`` reaches it. The seconds
wrap modulo 2\ :sup:`48`. A step from the servo (section 27.2) follows the same
rule. A step, from software or the servo, sets the time-set flag.

When a step command and a servo step meet in one cycle, the command's step is
applied in that cycle and the servo's in the next, so both act.

26.3 Load
---------

A load executed in cycle ``m`` sets ``T(m+1)`` to the loaded seconds,
nanoseconds and 16-bit fraction, with the 32 hidden fraction bits zero. It
cancels a running slew and sets the time-set flag. A servo step that meets a
load in the same cycle is applied in the next cycle, to the loaded time.

26.4 Slew and cancel
--------------------

A slew with delta ``D`` (signed, 2\ :sup:`-48` ns) and count ``N`` executed in
cycle ``m`` adds ``D'`` to the increments of cycles ``m`` to ``m+N-1``, where
``D'`` is ``D`` clamped to ``[-floor(P(m)/4), floor(P(m)/4)]`` and to the
signed 64-bit range. A slew with ``N`` = 0 stops a running slew and adds
nothing. A slew replaces a running slew, whose remaining cycles are dropped. A
cancel stops a running slew from its execution cycle on. A step does not
affect a running slew, and a load cancels it.

26.5 Sample
-----------

A sample command gives the servo the phase sample ``e`` in software mode
(section 27.1). In the other modes it is executed and has no effect. A sample
command that the time domain takes while the servo is busy, or in the cycle of
another sample, waits in any mode and is executed in the first cycle after the
busy time (section 27.6). The servo then acts on it by the mode that the servo
has in that cycle, after the mode change at the end of the busy time has been
applied, which is the mode in use in the last cycle of the busy time. A change
to 1PPS mode or to off made while the command waits therefore makes it have no
effect, and a change to software mode makes it a sample. The mode in use when
the command arrived plays no part.

26.6 Snapshot
-------------

A snapshot command copies, in its execution cycle ``m``, the values below
into the snapshot, which software reads through the registers of section
31.6:

* ``tod_o`` and ``time_o`` as they are in cycle ``m``, which are ``T(m-4)``
  and ``B(m-4)`` (section 25.3),
* the last accepted 1PPS capture (section 28.5), the last sample
  (``SAMPLE``), the adjustment in use ``A(m)`` and the integrator, each as it
  is in cycle ``m``.

A snapshot command never waits for the servo. It has no operands.

27 Servo
========

27.1 Samples
------------

A sample ``e`` is the signed phase error of the local time of day against the
reference in 2\ :sup:`-16` ns, positive when the local time is ahead. In
1PPS mode (``SERVO_MODE`` = 1) each accepted 1PPS edge gives a sample (section
28.5), and sample commands have no effect. In software mode
(``SERVO_MODE`` = 2) the samples come from sample commands, and 1PPS edges are
still captured and counted but give no sample. With the servo off
(``SERVO_MODE`` = 0 or 3) no sample is taken and the adjustment in use is the
manual ``FREQ_ADJ`` (section 27.5).

Each sample is used in the configuration in use in its sample cycle. It is
first clamped to ``[-E, E]`` with ``E`` = 10\ :sup:`9` x 2\ :sup:`16` - 1
(65,535,999,999,999), just below one second, so that a step by ``-e`` is
always a legal step. The clamped value is kept as the last sample
(``SAMPLE``). Below, ``e`` is the clamped value.

27.2 Step decision
------------------

The servo steps when ``|e| > STEP_THRESHOLD`` and the step mode allows it. In
step mode 0 it may always step, in mode 1 only while its state before the
sample is not locked, and in modes 2 and 3 never. A step applies ``-e`` to the
time of day (section 26.2), leaves the integrator and the adjustment as they
are, counts the step in ``SERVO_STEPS``, clears the lock count and sets the
state to acquiring. A sample that does not step runs the filter below, even
when ``|e|`` is above the threshold.

27.3 Filter
-----------

Each gain ``K`` is an unsigned 16-bit mantissa ``M`` with a signed 6-bit shift
``s`` (-32 to +31). With ``x = -e``, which fits in 47 bits and a sign, a gain
term is::

   p = x * M                                 exact, 64-bit signed
   scale(K, x) = sat64(p * 2^s)              for s >= 0
   scale(K, x) = floor((p + 2^(-s-1)) / 2^(-s))   for s < 0

``sat64`` saturates to ``[-(2^63 - 1), 2^63 - 1]``, and the right shift rounds
half up, toward plus infinity. The integrator ``I`` and the adjustment ``A``
are then::

   I' = clamp(I + scale(KI, x), -L, L)
   A' = clamp(I' + scale(KP, x), -L, L)

The sums are exact before the clamp. A sample whose ``I'`` or ``A'`` was
clamped counts once in ``FREQ_CLAMPS``. Because the integrator is clamped at
the same limit, it never winds up beyond the adjustment's range. Gains cover
sample intervals from 10\ :sup:`3` to 10\ :sup:`9` cycles. For example, a
proportional factor ``g`` at an interval of ``N`` cycles takes
``M x 2^s`` near ``g x 2^32 / N``, which is about 7.7 for ``g`` = 0.7 at one
second and 390.625 MHz.

27.4 States
-----------

The servo has the states listed below. ``SERVO_STATE`` shows the code.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Code
     - State
     - Held while
   * - 0
     - off
     - the servo mode in use is off
   * - 1
     - acquiring
     - the servo has been switched on or has stepped, and no sample has
       run the filter since
   * - 2
     - tracking
     - samples run the filter, and the lock rule is not met
   * - 3
     - locked
     - the lock rule has been met, and no unlock has followed
   * - 4
     - holdover
     - a 1PPS pulse went missing in 1PPS mode, and no sample has arrived since

The lock count counts consecutive samples with ``|e| < LOCK_THRESHOLD``, up to
255. A sample at or above the threshold, a step of the servo, a step or load
command and the entry into holdover clear it. A sample that runs the filter
then sets the state as follows. In the locked state it stays locked unless
``|e| > UNLOCK_THRESHOLD``, which makes it tracking. In any other state it
becomes locked when the lock count reaches ``LOCK_COUNT`` (a ``LOCK_COUNT`` of
0 acts as 1) and tracking otherwise. A step or load command makes a locked
servo tracking and leaves the other states as they are.

In 1PPS mode a missing pulse (section 28.7) puts a servo that is not off into
holdover: the adjustment is set to the integrator and stays there, and the
lock count is cleared. Further missing pulses change nothing. The next accepted
pulse gives a sample, which is taken as in any state that is not locked, so it
may step, and which ends holdover.

27.5 Adjustment in use and mode changes
---------------------------------------

With the servo off, the adjustment in use is ``clamp(FREQ_ADJ, -L, L)``, so a
manual adjustment needs ``FREQ_LIMIT`` too. Otherwise it is the servo's
adjustment ``A``. The adjustment in use follows a new configuration one cycle
after that configuration is in use, so ``A(m)`` is formed from the
configuration in use in cycle ``m-1``, while ``P(m)`` is that of cycle ``m``. A change of the servo mode in use has the effect below, in
the cycle after the new configuration is in use, or, while the servo is busy
with a sample, at the end of the busy time (section 27.6). Until then the
adjustment in use stays the servo's, also for a change to off.

* To off: state off, integrator 0, adjustment the manual one.
* From off to 1PPS or software mode: state acquiring, lock count 0, the
  integrator set to the clamped manual adjustment and the adjustment equal to
  it, so the rate does not jump.
* Between 1PPS and software mode: state acquiring and lock count 0, with the
  integrator and adjustment kept.

When the limit in use ``L`` changes, the integrator and the adjustment are
clamped to the new limit in the cycle after the new configuration is in use.
This clamp is not counted.

27.6 Busy time
--------------

The servo takes a sample in cycle ``s`` and is busy in cycles ``s+1`` to
``s+16``. The sample is computed from the servo's state, lock count,
integrator and adjustment as they are before any change of cycle ``s``, and
from the configuration in use in cycle ``s`` (gains, thresholds,
``LOCK_COUNT``, step mode and ``L(s)``). Its results act in fixed cycles:

* A step is executed in cycle ``s+4``, or in ``s+5`` when a step or load
  command executes in ``s+4`` (section 26.2).
* The state, lock count, integrator, adjustment, last sample and both servo
  counters take their new values together in cycle ``s+17``, so ``A(s+17)`` is
  the new adjustment.

In cycles ``s+1`` to ``s+16`` the state, lock count and mode hold, and the
integrator and adjustment hold except for the clamp to a new limit of section
27.5. Step or load events and missing pulses of cycles ``s`` to ``s+16`` act
in cycle ``s+17``, after the sample's own change. Then a mode change is
judged from the mode in use before the sample to the mode in use in cycle
``s+16``, with the ``FREQ_ADJ`` and ``L`` of that cycle, and last the integrator
and adjustment are clamped to ``L(s+16)`` without being counted. A missing
pulse of the busy time counts only if 1PPS mode was in use in its cycle, so a
servo can end a busy time in holdover with software mode in use, where it
stays until its next sample.

Outside the busy time, changes that meet in one cycle are taken in this order:
a sample, which starts the busy time so that the other changes of its cycle
wait as above, a step or load event, a missing pulse (which needs 1PPS mode in
use and a state that is not off in its cycle), a mode change and the clamp to
a new limit. Without a sample they act in the next cycle. A missing pulse counted in cycle ``n`` therefore gives
``A(n+1)`` equal to the integrator.

No sample can normally arrive while the servo is busy: 1PPS samples are at
least 32 cycles apart (section 28.6), and a sample command that is taken while
the servo is busy waits (section 26.5). The one exception is a 1PPS sample
that follows a software sample within the busy time after a change to 1PPS
mode. The servo ignores such a sample, which changes nothing in the servo and
is still counted as accepted by the 1PPS input.

28 1PPS input
=============

28.1 Filter and arming
----------------------

``pps_i`` passes a two-flop synchronizer. Its output is filtered: a filtered
edge is taken when the synchronized level has been high for ``F`` consecutive
cycles, where ``F`` is ``PPS_FILTER`` (0 acts as 1). A high run that ends
before it reaches ``F`` cycles is a glitch and counts in ``PPS_GLITCHED``.

The detector is armed once it has seen the synchronized level low, and takes
at most one filtered edge per high run. It starts disarmed at the end of a
time-domain reset and the synchronizer starts high, so a ``pps_i`` that is
already high when the reset ends gives no edge and no glitch until it has been
low.

28.2 Capture
------------

Let ``k`` be the first rising edge of ``clk_i`` at which the synchronizer's
first flop takes ``pps_i`` high. The filtered edge of that run, if the run
lasts, is captured in cycle ``c = k + F + 2``, and the raw capture is
``tod_o`` in cycle ``c``. Because ``pps_i`` is asynchronous, ``k`` is the edge
after the rise of ``pps_i`` or the one after that.

28.3 Compensation and phase error
---------------------------------

The compensated capture is the raw capture minus ``PPS_COMP`` (signed 46 bits
in 2\ :sup:`-16` ns, so below 0.54 s in magnitude), with a borrow or carry of
one second as for a step. The lock thresholds and the compensation are wide
enough for a period of 1 ms, where a capture is quantized to 1 ms and
``(F + 2)`` periods take several milliseconds.
Software sets ``PPS_COMP`` to ``(F + 2)`` periods plus the delay of the pad,
the cable and the synchronizer's first flop, so that the compensated capture
lies within one period of the time of day at the true edge. The phase error
is the compensated capture's distance to the nearest second boundary. With
``x`` the compensated nanoseconds and fraction in 2\ :sup:`-16` ns, ``e = x``
if ``x`` is below 5 x 10\ :sup:`8` x 2\ :sup:`16` and ``e = x - 10^9 x 2^16``
otherwise, so ``e`` lies in ``[-0.5 s, +0.5 s)``.

28.4 Overtaking steps and loads
-------------------------------

A step that first shows in ``tod_o`` in one of the cycles ``c+1`` to ``c+6`` is
added to the compensated capture, with the same borrow and carry rule, before
the phase error is taken, because the capture would otherwise be measured
against a time that no longer holds. A load that first shows in those cycles
discards the capture, which then counts as rejected. The edge is decided in
cycle ``d = c + 7``, and the servo takes the sample of an accepted edge in
that cycle. A step executed in cycles ``c+2`` to ``c+6`` first shows in
``tod_o`` after ``c+6``, so it is not added to a capture that the servo then
takes after the step. Software avoids stepping in the half second around a
pulse. The compensation, holdoff and window are those in use in cycle ``c``.
The filter width is used as it is in use in each cycle, and the timeout as it
is in use in the cycle it is tested. With a small filter width several edges
can be captured before the first is decided. Each is kept, and they are
decided in order, each against the last edge accepted before it.

28.5 Acceptance
---------------

An edge is rejected and counted in ``PPS_REJECTED`` when any of the following
holds; otherwise it is accepted and counted in ``PPS_ACCEPTED``:

* Holdoff: it is captured less than 32 cycles after the capture of the last
  accepted edge, or the time bus has advanced by less than ``PPS_HOLDOFF`` ns
  between the two captures, that is
  ``(time_o(c) - time_o(c_last)) mod 2^64 < PPS_HOLDOFF x 2^16``.
* Window: the servo is locked in cycle ``d`` and ``|e| > PPS_WINDOW x 2^16``.
  No window applies in any other state, holdover included.
* Load: a load discarded it (section 28.4).

There is no last accepted edge after a time-domain reset, so the first edge
is not held off. An accepted edge restarts the holdoff and the missing-pulse timer, updates the
last capture (``CAPTURE``, the compensated capture after any overtaking step)
and, in 1PPS mode, gives the servo the sample ``e``. A rejected edge changes
none of these.

28.6 Edge spacing
-----------------

The 32-cycle part of the holdoff makes accepted edges at least 32 cycles
apart whatever ``PPS_HOLDOFF`` is, so 1PPS samples never reach a busy servo.
The reset value of ``PPS_HOLDOFF`` is half a second.

28.7 Missing pulses
-------------------

The missing-pulse timer measures the time bus from a reference, which is
``time_o`` in the capture cycle of the last accepted edge, set in its decision
cycle, or ``time_o`` in the cycle of the last missing pulse, or 0 after a
time-domain reset. In the first cycle ``n`` in which
``(time_o(n) - reference) mod 2^64 > PPS_TIMEOUT x 2^16``, a missing pulse is
counted in ``PPS_MISSING`` and ``time_o(n)`` becomes the reference, so a silent
input counts one missing pulse per timeout. A missing pulse counted between an
edge's capture and its decision stands. Missing pulses are counted in every
servo mode, and they put the servo into holdover only in 1PPS mode.

29 1PPS output
==============

With ``u(n)`` the time of day of ``tod_o`` in cycle ``n`` plus ``PPS_OUT_LEAD``
nanoseconds (carrying into the seconds), a boundary is a cycle ``n`` in which
the seconds of ``u(n)`` differ from those of ``u(n-1)``. The output rule is::

   pps_o(n) = enable(n) and nanoseconds(u(n)) < PPS_OUT_WIDTH

``PPS_OUT_LEAD``, ``PPS_OUT_WIDTH`` and the enable are those in use in cycle
``n-1``, and the boundary compares the seconds of ``u(n)`` with those of
``u(n-1)`` as formed in cycle ``n-1``, with the lead of cycle ``n-2``. ``enable(n)`` takes the ``PPS_OUT_EN`` in use at a boundary and holds
its value between boundaries. It is 0 after a time-domain reset, in which
``tod_o`` and therefore ``u`` start at 0. Enabling or disabling the output
therefore never cuts a pulse. A width of 10\ :sup:`9` ns or more keeps the
output high while it is enabled.

``pps_o`` is aligned with ``tod_o``, so its rising edge is late by less than
one period against the boundary of the time of day, minus the lead. A step or
a load can shorten, lengthen, skip or add a pulse, exactly as the rule gives
for the new ``tod_o``. For example, a step back by 0.1 s just after a pulse
has started lengthens it by 0.1 s, and a step forward across a boundary starts
a pulse in the cycle the step shows.

30 Clock crossing
=================

30.1 Mirrors and bundled data
-----------------------------

The register file sends the ``APPLY`` bit, the configuration number, the
command number with its code and the counter clear number through one state
mirror, and the time domain returns its status levels, its numbers and the
counters through another. A mirror's sender copies the current value into a
bundle register, raises a request and loads the next value once the receiver
has taken the bundle. A value lands in the receiver's copy at most 8 cycles
of the sending clock and 12 cycles of the receiving clock after it was
written, the two durations added together, so a register write reaches the
time domain within 8 ``pclk_i`` and 12 ``clk_i`` cycles, and a status value
reaches the register file within 8 ``clk_i`` and 12 ``pclk_i`` cycles. Every mirrored field is a state (a level,
a number or a counter), so a copy that repeats or skips a value loses
nothing.

Either reset resets both ends of a mirror, and the receiver's copy is invalid
from the reset until its first new copy. A reset of the receiver's own domain
makes the copy invalid at once. A reset of the sender's domain makes it
invalid at the third or fourth edge of the receiver's clock after the reset
asserts, and until then the receiver keeps its last copy.

A value lands in the receiver no sooner than the fifth edge of the receiving
clock after the edge that wrote it, since the request passes two synchronizer
flops and the copy passes the output stage.

The wide values are not copied by the mirrors. The other domain reads them
straight from the registers of their source, and only while a number that
has passed the mirrors shows that the source holds them stable. These are:

* the configuration registers, which the time domain reads when a
  configuration copy puts them in use (section 30.2),
* the register file's copy of the command operands, which the time domain
  reads when the copy that brings the command's number lands (section 26.1),
* the configuration in use, which the register file reads for the reload
  after a register reset (section 31.7),
* the snapshot, which the register file reads for an APB read (section 31.6).

The source of each holds it from before the number is sent until the number
returns, and none of them is changed by a reset of the reading domain. The
time domain reports itself configured while it holds a valid configuration
copy.

30.2 Configuration transfer
---------------------------

The register file keeps an 8-bit configuration number. An accepted write to a
configuration register (``CTRL``, the registers from ``PERIOD_FRAC_LO`` to
``PPS_OUT_WIDTH`` and the three high words from ``LOCK_THRESHOLD_HI`` to
``PPS_COMP_HI``) after which ``APPLY`` is set adds one to it, modulo 256. A
write that sets ``APPLY`` therefore sends the whole configuration, and so does
every configuration write while ``APPLY`` stays set.

The time domain puts the configuration registers in use in the cycle after a
valid configuration copy lands, when the copy has ``APPLY`` set and either its
configuration number differs from the last number the time domain took or it
is the first valid copy after a reset of either domain. Every valid copy sets
the last number taken to its own, and the status returns it. A copy with
``APPLY`` clear leaves the configuration in use as it is. Commands and the
counter clear number are taken from every valid copy, whatever ``APPLY`` is.
When one copy brings both a new configuration and a new command, the
configuration is in use before the command executes.

A command that a copy brings executes in the cycle after the copy lands,
which is the first cycle in which that copy's configuration is in use, apart
from a sample command that waits for the servo (section 26.5).

A transfer is on its way while ``APPLY`` is set and any of the following
holds: the time domain is in reset (``IN_RESET``), the register file has no
valid status copy, the status copy shows the time domain not configured, the
status copy's configuration number differs from the register file's, or no
status copy has raised ``MIRROR_VALID`` since ``IN_RESET`` was last high
(section 26.1). ``CFG_BUSY`` is high
while a transfer is on its way or the reload of section 31.7 is pending. A
write to a configuration register while ``CFG_BUSY`` is high gets
``PSLVERR``, changes nothing, counts in ``CMD_ERRORS`` and raises the
``CMD_ERROR`` event. ``CFG_BUSY`` is judged at the edge that ends the setup
phase of the write. ``CTRL`` is a configuration register, so ``APPLY`` cannot
be cleared while a transfer is on its way.

Software that changes several fields clears ``APPLY``, writes them and sets
``APPLY`` again, and waits for ``CFG_BUSY`` to fall before its next
configuration write. With ``APPLY`` clear and no reload pending, configuration
writes are always taken.

30.3 Mirror stall
-----------------

The register file counts ``pclk_i`` cycles since the last status copy or since
``prst_ni`` rose. The count is 0 in the cycle in which a status copy lands and
in the ``pclk_i`` cycle in which ``prst_ni`` rises, and grows by one in every
cycle after that. ``STALLED`` is high while the count is greater than
``STALL_TIMEOUT``. A stopped ``clk_i`` or a time domain held in reset
therefore shows as stalled, while the APB port goes on reading the last copy.

31 Registers
============

31.1 Access
-----------

The APB4 port has no wait states. ``apb_pready_o`` is low during reset and
high from the first clock edge after ``prst_ni`` rises. A write takes effect at
the clock edge that ends its access phase. Read data is taken at the edge
that ends the setup phase and is valid in the access phase.
``apb_paddr_i[1:0]`` is ignored.

``apb_pslverr_o`` is set in the access phase of an access to an address that
is not in the map (read data 0, write ignored), of a write to a read-only
register (no effect), of a command write that is refused (section 31.3), of a
configuration write that is refused (section 30.2) and of a snapshot read
that is refused (section 31.6). A read of a configuration register during the
reload returns 0 without ``PSLVERR`` (section 31.7).
``apb_pstrb_i`` selects the bytes written to a read-write register. A write to
``CMD``, ``COUNTER_CLEAR`` or ``INT_STATUS`` acts on the whole word whatever
the strobes. Reserved bits read as zero and ignore writes. ``apb_pprot_i`` is
ignored.

31.2 Map
--------

The registers are listed below. Offsets are byte addresses, and the values of
configuration registers are those of the configuration sent to the time
domain, which puts them in use only with ``APPLY`` set (section 30.2). The
reset values of the configuration registers are those of the reset
configuration, which the registers take after a register reset only when
the time domain has it in use (section 31.7).

.. list-table::
   :header-rows: 1
   :widths: 10 20 7 13 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x544F_0100
     - [31:16] block identifier 0x544F, [15:8] major version 1, [7:0] minor
       version 0
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ``APPLY``, [5:4] ``SERVO_MODE`` (0 off, 1 1PPS, 2 software, 3 off),
       [9:8] ``STEP_MODE`` (0 always, 1 while unlocked, 2 and 3 never),
       [12] ``PPS_OUT_EN``
   * - 0x008
     - ``PERIOD_FRAC_LO``
     - RW
     - 0x28F5_C28F
     - [31:0] period fraction bits 31:0
   * - 0x00C
     - ``PERIOD_FRAC_HI``
     - RW
     - 0x0000_8F5C
     - [15:0] period fraction bits 47:32
   * - 0x010
     - ``PERIOD_NS``
     - RW
     - 2
     - [19:0] period nanoseconds
   * - 0x014, 0x018
     - ``FREQ_ADJ_LO``, ``FREQ_ADJ_HI``
     - RW
     - 0
     - Manual frequency adjustment, signed 64 bits in 2\ :sup:`-48` ns per
       cycle, low and high word
   * - 0x01C, 0x020
     - ``FREQ_LIMIT_LO``, ``FREQ_LIMIT_HI``
     - RW
     - 0
     - Frequency limit, unsigned 63 bits in 2\ :sup:`-48` ns per cycle, low
       word and [30:0] of the high word
   * - 0x024
     - ``KP``
     - RW
     - 0
     - Proportional gain: [15:0] mantissa, [21:16] shift, signed
   * - 0x028
     - ``KI``
     - RW
     - 0
     - Integral gain, as ``KP``
   * - 0x02C, 0x030
     - ``STEP_THRESHOLD_LO``, ``_HI``
     - RW
     - 0
     - Step threshold, unsigned 47 bits in 2\ :sup:`-16` ns, low word and
       [14:0] of the high word
   * - 0x034
     - ``LOCK_THRESHOLD``
     - RW
     - 0
     - Lock threshold bits 31:0, unsigned 47 bits in 2\ :sup:`-16` ns, the
       high bits in ``LOCK_THRESHOLD_HI``
   * - 0x038
     - ``UNLOCK_THRESHOLD``
     - RW
     - 0
     - Unlock threshold bits 31:0, as ``LOCK_THRESHOLD``, the high bits in
       ``UNLOCK_THRESHOLD_HI``
   * - 0x03C
     - ``LOCK_COUNT``
     - RW
     - 0
     - [7:0] samples below the lock threshold needed to lock
   * - 0x040
     - ``PPS_FILTER``
     - RW
     - 4
     - [7:0] filter width ``F`` in cycles
   * - 0x044
     - ``PPS_COMP``
     - RW
     - 0
     - Capture compensation bits 31:0, signed 46 bits in 2\ :sup:`-16` ns,
       the high bits in ``PPS_COMP_HI``
   * - 0x048
     - ``PPS_WINDOW``
     - RW
     - 0
     - [29:0] window while locked, ns
   * - 0x04C
     - ``PPS_HOLDOFF``
     - RW
     - 500,000,000
     - [31:0] holdoff after an accepted edge, ns of the time bus
   * - 0x050
     - ``PPS_TIMEOUT``
     - RW
     - 1,500,000,000
     - [31:0] missing-pulse timeout, ns of the time bus
   * - 0x054
     - ``PPS_OUT_LEAD``
     - RW
     - 0
     - [29:0] output lead, ns
   * - 0x058
     - ``PPS_OUT_WIDTH``
     - RW
     - 100,000,000
     - [29:0] output pulse width, ns
   * - 0x05C
     - ``STALL_TIMEOUT``
     - RW
     - 256
     - [15:0] mirror stall timeout in ``pclk_i`` cycles
   * - 0x060 to 0x06C
     - ``CMD_ARG0`` to ``CMD_ARG3``
     - RW
     - 0
     - Command operands (section 31.3)
   * - 0x070
     - ``CMD``
     - W
     - 0
     - [2:0] command code (section 31.3), reads 0
   * - 0x074
     - ``CMD_STATUS``
     - RO
     - 0x0001_0000. ``BUSY`` clears once the reload has ended and a status
       copy shows the time domain configured (section 26.1)
     - [7:0] ``SEQ``, [15:8] ``EXECUTED`` of the status copy, [16] ``BUSY``,
       [17] ``DROPPED``
   * - 0x080
     - ``STATUS``
     - RO
     - levels
     - Status levels (section 31.4)
   * - 0x084
     - ``INT_ENABLE``
     - RW
     - 0
     - [9:0] interrupt enables, bits as ``INT_STATUS``
   * - 0x088
     - ``INT_STATUS``
     - RW1C
     - 0
     - [9:0] sticky events (section 31.4)
   * - 0x08C
     - ``COUNTER_CLEAR``
     - W
     - 0
     - [0] clear the time-domain counters, [1] clear the command counters,
       write 1, reads 0
   * - 0x090 to 0x0A4
     - ``PPS_ACCEPTED``, ``PPS_REJECTED``, ``PPS_GLITCHED``, ``PPS_MISSING``,
       ``SERVO_STEPS``, ``FREQ_CLAMPS``
     - RO
     - 0
     - Time-domain counters at 0x090, 0x094, 0x098, 0x09C, 0x0A0, 0x0A4
   * - 0x0A8, 0x0AC
     - ``CMD_DROPPED``, ``CMD_ERRORS``
     - RO
     - 0
     - Command counters
   * - 0x0B0
     - ``LOCK_THRESHOLD_HI``
     - RW
     - 0
     - [14:0] lock threshold bits 46:32
   * - 0x0B4
     - ``UNLOCK_THRESHOLD_HI``
     - RW
     - 0
     - [14:0] unlock threshold bits 46:32
   * - 0x0B8
     - ``PPS_COMP_HI``
     - RW
     - 0
     - [13:0] compensation bits 45:32, bit 13 the sign
   * - 0x0C0 to 0x0D4
     - ``TOD_FRAC``, ``TOD_NS``, ``TOD_SEC_LO``, ``TOD_SEC_HI``, ``TIME_LO``,
       ``TIME_HI``
     - RO
     - 0
     - Snapshot of ``tod_o`` and ``time_o`` of one cycle (section 31.6)
   * - 0x0E0 to 0x0EC
     - ``CAPTURE_FRAC``, ``CAPTURE_NS``, ``CAPTURE_SEC_LO``,
       ``CAPTURE_SEC_HI``
     - RO
     - 0
     - Snapshot of the last accepted 1PPS capture, compensated (section 28.5)
   * - 0x0F0, 0x0F4
     - ``SAMPLE_LO``, ``SAMPLE_HI``
     - RO
     - 0
     - Snapshot of the last servo sample, signed 48 bits, the high word
       sign-extended
   * - 0x0F8, 0x0FC
     - ``ADJ_LO``, ``ADJ_HI``
     - RO
     - 0
     - Snapshot of the adjustment in use, signed 64 bits
   * - 0x100, 0x104
     - ``INTEG_LO``, ``INTEG_HI``
     - RO
     - 0
     - Snapshot of the servo integrator, signed 64 bits

In the time formats of the table, a ``_FRAC`` register holds the 16-bit
fraction in [15:0], a ``_NS`` register the nanoseconds in [29:0], a
``_SEC_LO`` register seconds bits 31:0 and a ``_SEC_HI`` register seconds bits
47:32 in [15:0].

31.3 Command registers
----------------------

The operands of each command are listed below. A command write is accepted
only if ``BUSY`` is low (section 26.1), the code is 1 to 6 and the operands
are in range. Otherwise it gets ``PSLVERR``, counts in ``CMD_ERRORS``, raises
the ``CMD_ERROR`` event and changes nothing else. An accepted write takes a
copy of ``CMD_ARG0`` to ``CMD_ARG3`` with the code, so the operand registers can
be rewritten at once.

.. list-table::
   :header-rows: 1
   :widths: 8 12 80

   * - Code
     - Command
     - Operands
   * - 1
     - step
     - offset ``o``, signed 48 bits, ``{CMD_ARG1[15:0], CMD_ARG0}``, with
       ``|o|`` at most 65,535,999,999,999
   * - 2
     - load
     - fraction ``CMD_ARG0[15:0]``, nanoseconds ``CMD_ARG1[29:0]`` below
       10\ :sup:`9`, seconds ``{CMD_ARG3[15:0], CMD_ARG2}``
   * - 3
     - slew
     - delta ``D``, signed 64 bits, ``{CMD_ARG1, CMD_ARG0}``, and count ``N``
       in ``CMD_ARG2``
   * - 4
     - cancel slew
     - none
   * - 5
     - sample
     - phase sample ``e``, signed 48 bits, ``{CMD_ARG1[15:0], CMD_ARG0}``
   * - 6
     - snapshot
     - none (section 26.6)

Operand bits that the table does not name are ignored.

31.4 Status and interrupt
-------------------------

The status levels are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Name
     - High while
   * - 0
     - ``IN_RESET``
     - ``rst_ni`` is low, seen through a reset synchronizer on ``pclk_i``
       (set at once, cleared two ``pclk_i`` edges after ``rst_ni`` rises),
       whatever ``prst_ni`` does
   * - 1
     - ``MIRROR_VALID``
     - the register file holds a valid status copy
   * - 2
     - ``STALLED``
     - the status mirror is stalled (section 30.3)
   * - 3
     - ``CONFIGURED``
     - the time domain holds a valid configuration copy, as of the status copy
   * - 4
     - ``TIME_SET``
     - the time of day has been loaded or stepped since the time-domain
       reset, as of the status copy
   * - 5
     - ``BUSY``
     - a command write would be refused as busy (section 26.1)
   * - 6
     - ``DROPPED``
     - the last command was dropped by a time-domain reset
   * - 7
     - ``CFG_BUSY``
     - a configuration write would be refused (section 30.2)
   * - 10:8
     - ``SERVO_STATE``
     - servo state code of section 27.4, as of the status copy
   * - 11
     - ``SNAPSHOT_VALID``
     - the snapshot holds the values of a completed snapshot command
       (section 31.6)

The levels taken from the status copy, ``EXECUTED`` and the time-domain
counters read 0 while ``MIRROR_VALID`` is low.

The bits of ``INT_STATUS`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Name
     - Set when
   * - 0 to 5
     - counter events
     - the counter at 0x090 + 4 x bit changes, by the rule below
   * - 6
     - ``STATE``
     - a status copy that follows a valid copy brings another servo state
   * - 7
     - ``DROPPED``
     - a command is dropped
   * - 8
     - ``CMD_ERROR``
     - a command write or a configuration write is refused
   * - 9
     - ``STALL``
     - ``STALLED`` rises

A counter bit is set by a status copy that follows a valid copy when the
counter's value differs from that of the copy before and both copies carry the
same count of clears, or when the count of clears differs and the new value is
not zero. A clear therefore raises no event by itself. A write of 1 clears a
bit, and a set in the same cycle wins. ``irq_o`` is high when any bit is set in
both ``INT_STATUS`` and ``INT_ENABLE``. It comes from a flop, one ``pclk_i``
cycle after the registers.

Each bit is set at the ``pclk_i`` edge that takes its cause, as listed below.
The landing edge of a status copy is free within the bounds of section 30.1,
and so is the edge of an event that the copy raises. A servo state that
changes and changes back between two copies raises no ``STATE`` event.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bit
     - Edge that sets it
   * - 0 to 6
     - The edge at which the status copy lands
   * - ``DROPPED``
     - The first edge at which ``IN_RESET`` is high while the command is
       pending (section 26.1)
   * - ``CMD_ERROR``
     - The edge that ends the access phase of the refused write
   * - ``STALL``
     - The edge after the one at which the stall count becomes greater than
       ``STALL_TIMEOUT`` (section 30.3)

31.5 Counters
-------------

Counters are 32 bits wide and saturate at 0xFFFF_FFFF. The time-domain
counters count the events of sections 27 and 28. A write of 1 to
``COUNTER_CLEAR`` bit 0 adds one, modulo 256, to the counter clear number,
which travels in the configuration mirror. The time domain clears its counters
when a valid copy brings a number that differs from the one it last took, and
counts the clears it performs, modulo 256, for the event rule. The first valid
copy after any reset takes the number without clearing. A time-domain reset
clears the counters. An event in the cycle of a clear is lost.

``CMD_DROPPED`` and ``CMD_ERRORS`` are counted in the register file.
``CMD_ERRORS`` counts refused command writes and refused configuration
writes. A write of
1 to ``COUNTER_CLEAR`` bit 1 clears them at once, and a register reset clears
them. A drop or a refused write in the cycle of that clear is not counted,
while its level and event are still set.

31.6 Snapshot
-------------

The registers from ``TOD_FRAC`` to ``INTEG_HI`` return the snapshot taken by
the last snapshot command (section 26.6). Every word of every group comes
from the same cycle, so software relates the time of day and the time bus
through the pair. A read of one of them returns the snapshot while
``SNAPSHOT_VALID`` is high. Otherwise it gets ``PSLVERR`` and reads 0, because
the time domain may be writing the snapshot. ``SNAPSHOT_VALID`` is judged at
the edge that ends the setup phase of the read.

``SNAPSHOT_VALID`` is cleared by a register reset and by an accepted snapshot
command, and it is set when a snapshot command stops being pending because a
status copy returned its number (section 26.1). A dropped snapshot command
leaves it clear. A time-domain reset keeps the snapshot, and other commands
leave it as it is.

Software takes a snapshot by writing ``CMD`` with code 6, waits for ``BUSY``
to fall, checks that ``DROPPED`` is clear and then reads the groups it needs.

31.7 Configuration reload
-------------------------

After ``prst_ni`` rises the configuration registers are reloaded from the
configuration in use, so that they show what the time domain has in use and
software only sets ``APPLY`` to go on with it. ``CTRL`` is reloaded with
``APPLY`` clear. Until the reload has ended, the configuration registers read
0, a write to one is refused (``CFG_BUSY``, section 30.2) and a command write
is refused (``BUSY``, section 26.1). The status copies before the end can have
been sampled before the time domain saw the register reset, so they do not
free a command or a transfer. The reload ends in one of two ways:

* The registers take the configuration in use at the end of the cycle in
  which the second status copy after ``prst_ni`` rose lands, and the reload
  ends at the end of the next cycle. If ``IN_RESET`` is high in that next
  cycle, the registers take the reset configuration at its end, because a
  time-domain reset may have changed the configuration in use while it was
  read.
* If ``IN_RESET`` is high in a cycle before that, the registers take the
  reset configuration, which the time domain has in use after its reset, and
  the reload ends at the end of that cycle.

With ``clk_i`` running, the reload ends within 12 ``clk_i`` cycles and 16
``pclk_i`` cycles, added together, after ``prst_ni`` rises. While it waits on
a stopped ``clk_i``, ``CFG_BUSY`` stays high and ``STALLED`` shows the stopped
clock.

32 Requests that meet
=====================

The outcome of requests that meet on one register or resource is listed below.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Requests
     - Outcome
   * - Step command and servo step in one cycle
     - The command's step in that cycle, the servo's in the next, both act
   * - Load and servo step in one cycle
     - The load in that cycle, the servo's step in the next, on the loaded
       time
   * - Load during a slew
     - The slew is cancelled
   * - Slew during a slew
     - The new slew replaces the old one
   * - Step during a slew
     - Both act, the slew runs on
   * - Step or load after a 1PPS capture, before its sample
     - A step is added to the capture, a load discards it (section 28.4)
   * - Step or load across a 1PPS output pulse
     - The pulse follows the output rule on the new ``tod_o`` (section 29)
   * - New configuration and new command in one copy
     - The configuration is in use first
   * - Sample command while the servo is busy
     - The command waits until the busy time ends
   * - Mode change while a sample command waits
     - The command acts by the servo's mode after the busy time's mode
       change (section 26.5)
   * - Step or load command and a sample in the busy time
     - The command acts on the state after the sample's change
   * - 1PPS edge within 32 cycles or the holdoff of an accepted edge
     - Rejected
   * - Missing pulse between an edge's capture and its decision
     - Both count, the missing pulse first
   * - Mode change while a sample is in the busy time
     - The sample completes under its configuration, then the mode changes
       (section 27.6)
   * - 1PPS sample while a software sample is in the busy time
     - Ignored by the servo, counted as accepted
   * - Command write while ``BUSY``
     - ``PSLVERR``, refused
   * - Configuration write while ``CFG_BUSY``
     - ``PSLVERR``, refused (section 30.2)
   * - Snapshot read with ``SNAPSHOT_VALID`` low, a snapshot command busy
       included
     - ``PSLVERR``, reads 0 (section 31.6)
   * - Command write or counter clear written before ``prst_ni`` falls, with
       its copy still on its way
     - The command or clear may act in the time domain until the fourth
       ``clk_i`` edge after ``prst_ni`` falls, or may be lost. Neither outcome
       is reported, because the register reset clears ``SEQ`` and the
       counters of the register file
   * - Status copy returning a pending command's number and ``IN_RESET`` high
       in one cycle
     - The command is dropped (section 26.1)
   * - Command write and ``rst_ni`` falling
     - Refused if ``IN_RESET`` is high at the edge that ends the setup phase.
       Otherwise accepted, then dropped
   * - Configuration write with ``APPLY`` clear
     - Stored, not in use until ``APPLY`` is set
   * - Counter clear reaching the time domain in the cycle of an event
     - The counter is 0 afterwards and the event is lost
   * - Status copy landing in the access phase of a read
     - The read returns the copy before the landing
   * - Write while the time domain is in reset
     - A configuration register takes the write while ``APPLY`` is clear, and
       the time domain gets it with the transfer that sets ``APPLY``. With
       ``APPLY`` set the write is refused. A command write is refused
   * - Register reset while a configuration transfer is on its way
     - The time domain puts the configuration in use whole or not at all,
       since the configuration registers are not reset. The reload then
       returns what is in use
   * - Time-domain reset while the reload reads the configuration in use
     - The registers take the reset configuration (section 31.7)
   * - Access while ``prst_ni`` is low
     - Not accepted, ``apb_pready_o`` is low
   * - Event bit set and write of 1 to it in the same cycle
     - The bit is set afterwards
   * - Two ``COUNTER_CLEAR`` writes within one round trip
     - One or two clears, at least one, in the time domain

33 Limits
=========

Both 1PPS paths resolve time to one ``clk_i`` period, because the block has no
fine delay or phase measurement. The block gives its time in its own clock
domain only. A consumer in another clock, such as the receive channel of the
PCS timestamp unit on a recovered clock, needs its own time bus, and moving
time across clocks to below a nanosecond needs a phase detector finer than a
synchronizer, which the block does not have. The block has no event capture
beyond the 1PPS input.

#############################################
Fronthaul egress port interface specification
#############################################

The sections below specify the fronthaul egress port (``kt_fep_top``). It is a
block of its own and shares no port, register or clock with the other blocks.

34 Function
===========

The fronthaul egress port is the transmit side of one 25GbE port of the
fronthaul switch. It takes frames from the switch fabric into eight
traffic-class queues in a 64 KB packet buffer and sends them to the PCS on a
64-bit XGMII. Each class has a transmission gate that a time-aware schedule
opens and closes from the time of day, as the gate control list of IEEE
802.1Q (clause 8.6.8 and 8.6.9) describes. Among the classes whose gate is
open and whose next frame fits before the gate closes, the block sends by
strict priority.

Each class is express or preemptable. With frame preemption active (the frame
preemption of IEEE 802.1Q and the MAC Merge sublayer of IEEE 802.3 Clause 99),
an express frame interrupts a preemptable frame, which is then sent as
mPackets and resumed. The block holds the transmit functions of the express
and preemptable MACs (preamble, SFD or SMD, padding and FCS) and of the
reconciliation sublayer (lane alignment, idles and the deficit idle count).

The block is store and forward. A frame is offered for transmission only after
its last beat has arrived without error. The fabric is not backpressured, so a
frame that cannot be stored is dropped and counted, and one xoff bit per class
lets the fabric hold back before that happens.

Classes are numbered 0 to 7, and a higher number has higher priority. Lengths
are in bytes and exclude the FCS unless stated. Schedule times are unsigned
nanoseconds of the time of day.

35 Clock and reset
==================

All ports, the APB port included, are synchronous to ``clk_i`` (390.625 MHz,
2.56 ns). One cycle carries 8 bytes on the XGMII, so one byte takes 0.32 ns on
the wire. ``rst_ni`` is an active-low reset that clears every register
asynchronously. The integrator must assert and release it from a flop clocked
by ``clk_i``, because the fabric and the PCS stay out of reset while the block
is reset.

Cycle 0 is the ``clk_i`` period that begins at the first rising edge at which
``rst_ni`` is high. A transfer or APB access "in cycle m" completes at the
rising edge that ends cycle ``m``. A write whose access phase is in cycle ``m``
is seen by the rest of the block from cycle ``m+1``.

While ``rst_ni`` is low:

* ``fab_tready_o``, ``apb_pready_o`` and ``irq_o`` are low, so no port accepts
  a transfer.
* ``xoff_o`` is all ones.
* ``xgmii_txd_o`` and ``xgmii_txc_o`` carry Idle in all lanes.
* ``mm_verify_rx_i`` and ``mm_respond_rx_i`` are ignored.
* The registers return to their reset values and the counters to zero. The
  queues are empty, the shaper is disabled with no oper list and no pending
  change, the verify status is initial, the deficit idle count and the frame
  count are 0, and no preempted frame waits.

The packet buffer, the descriptor memory and the two gate control lists with
their open-time tables are RAMs, and reset does not clear them. The block
uses no RAM word that has not been written since reset. Each list RAM keeps a
written bit for each word of the admin list window, which reset clears, and the
preparation pass refuses a list that holds an unwritten word (section 39.4).
The window itself returns unknown data for such a word (section 43.3).

A reset in the middle of a transmission cuts it. The last XGMII word before
the reset is followed by idles with no Terminate, so the PCS ends the frame
with an error. The beat that the fabric presents while the reset asserts is not
taken. The rest of a fabric frame cut by the reset arrives without ``sof`` and
is dropped (section 38.1).

``fab_tready_o`` and ``apb_pready_o`` are high from cycle 0, so a first beat in
cycle 0 is taken and an APB access whose setup phase is in cycle 0 completes
normally. ``xoff_o`` follows the rule of section 38.5 from cycle 1.

36 Ports
========

The ports are listed below. Widths are in bits.

.. list-table::
   :header-rows: 1
   :widths: 24 6 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 390.625 MHz
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low (section 35)
   * - ``fab_tvalid_i``
     - in
     - 1
     - Fabric beat valid
   * - ``fab_tready_o``
     - out
     - 1
     - Fabric beat accepted, high in each cycle out of reset
   * - ``fab_tdata_i``
     - in
     - 64
     - Fabric data
   * - ``fab_tkeep_i``
     - in
     - 8
     - Fabric byte enables
   * - ``fab_tlast_i``
     - in
     - 1
     - Last beat of a frame
   * - ``fab_tuser_i``
     - in
     - 5
     - Fabric sideband, ``kt_fep_user_t`` (section 36.2)
   * - ``xoff_o``
     - out
     - 8
     - Flow control, bit ``k`` for class ``k`` (section 38.5)
   * - ``tod_i``
     - in
     - 94
     - Time of day (section 36.3)
   * - ``xgmii_txd_o``
     - out
     - 64
     - XGMII transmit data, lane ``l`` in bits ``8l+7:8l`` (section 37)
   * - ``xgmii_txc_o``
     - out
     - 8
     - XGMII transmit control, bit ``l`` for lane ``l``
   * - ``mm_verify_rx_i``
     - in
     - 1
     - One-cycle pulse, a verify mPacket was received (section 36.4)
   * - ``mm_respond_rx_i``
     - in
     - 1
     - One-cycle pulse, a respond mPacket was received
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 12
     - APB4 byte address, bits 1:0 are ignored
   * - ``apb_pwdata_i``, ``apb_prdata_o``
     - in, out
     - 32
     - APB4 data
   * - ``apb_pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``apb_pprot_i``
     - in
     - 3
     - APB4 protection, accepted and ignored
   * - ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - 1
     - APB4 ready and error (section 43.1)
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active high (section 43.5)

``fab_tready_o``, ``xoff_o``, ``xgmii_txd_o``, ``xgmii_txc_o`` and ``irq_o``
come from flops.

36.1 Fabric stream
------------------

Byte 0 of a frame is carried in ``tdata[7:0]`` of its first beat and byte
``i`` in lane ``i mod 8`` of beat ``i / 8``. Every beat but the last must have
all ``tkeep`` bits set, and the last beat a contiguous run of lanes starting
at lane 0. Whatever the pattern, the block takes a beat other than the last
as 8 bytes, and the last beat as its first ``n`` lanes, where ``n`` is the number
of its set ``tkeep`` bits. A last beat with no ``tkeep`` bit set adds no byte
and takes no word. ``fab_tvalid_i`` may be low inside a frame. Frames carry no
FCS.

36.2 Fabric sideband
--------------------

``kt_fep_user_t`` is a packed structure. Its fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``sof``
     - 4
     - First beat of a frame
   * - ``cls``
     - 3:1
     - Traffic class, valid on the first beat
   * - ``err``
     - 0
     - Error, valid on the last beat. The frame is dropped (section 38.4)

36.3 Time of day
----------------

``tod_i`` is in the format of the time-of-day counter's ``tod_o`` (section
24): [93:46] seconds, [45:16] nanoseconds below 10\ :sup:`9` and [15:0] a
fraction of a nanosecond, which the block ignores. It is in the ``clk_i``
domain and comes from the time-of-day counter or a testbench model. Any value
is accepted, and steps of the time are handled by section 39.7.

36.4 Link partner pulses
------------------------

The receive side's MAC Merge sublayer, which is outside the block, raises
``mm_verify_rx_i`` for one cycle for each verify mPacket and
``mm_respond_rx_i`` for one cycle for each respond mPacket it receives. A pulse
in cycle ``m`` acts in cycle ``m+2`` (section 42). An input held high counts as
one pulse in each cycle.

37 Line encoding
================

37.1 Lanes and characters
-------------------------

Lane 0 of ``xgmii_txd_o`` is first on the wire. Lane ``l`` of cycle ``m`` has
the wire position ``p = 8m + l``, and positions below are wire positions. The
characters used are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 14 10 56

   * - Character
     - Value
     - ``txc``
     - Use
   * - Idle
     - 0x07
     - 1
     - Lanes outside a transmission
   * - Start
     - 0xFB
     - 1
     - First byte of a transmission, only in lane 0 or lane 4
   * - Terminate
     - 0xFD
     - 1
     - The position after the last FCS or mCRC byte
   * - Data
     - any
     - 0
     - Preamble, SFD or SMD, fragment count, frame bytes, FCS and mCRC

The block sends no Error character and no sequence ordered set. The lanes
after a Terminate in its word and lanes 0 to 3 before a Start in lane 4 carry
Idle.

37.2 Transmissions
------------------

A transmission is an express frame, an mPacket of a preemptable frame, or a
verify or respond mPacket. It starts with an 8-byte header at a position that
is a multiple of 4, whose first byte is Start. Data bytes follow, then a
4-byte check (FCS or mCRC) and then Terminate. The kinds of transmission are
listed below, where ``f`` is the frame count and ``c`` the fragment count
(section 41.2).

.. list-table::
   :header-rows: 1
   :widths: 26 34 22 18

   * - Transmission
     - Header bytes 0 to 7
     - Data
     - Check
   * - Express frame, and every frame while preemption is not active
     - Start, six 0x55, SMD-E
     - frame bytes, padded
     - FCS
   * - First mPacket of a preemptable frame
     - Start, six 0x55, SMD-S\ ``f``
     - from frame byte 0
     - mCRC if preempted, otherwise FCS
   * - Continuation mPacket
     - Start, five 0x55, SMD-C\ ``f``, fragment count ``c``
     - from where the previous mPacket stopped
     - mCRC if preempted again, otherwise FCS
   * - Verify mPacket
     - Start, six 0x55, SMD-V
     - 60 bytes of 0x00
     - mCRC
   * - Respond mPacket
     - Start, six 0x55, SMD-R
     - 60 bytes of 0x00
     - mCRC

A continuation's preamble is one byte shorter, so all headers are 8 bytes.

37.3 SMD values
---------------

The delimiter values are those of IEEE 802.3 Clause 99 (Table 99-1) and are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Code
     - Value
   * - SMD-E
     - 0xD5 (the normal SFD)
   * - SMD-V, SMD-R
     - 0x07, 0x19
   * - SMD-S0, SMD-S1, SMD-S2, SMD-S3
     - 0xE6, 0x4C, 0x7F, 0xB3
   * - SMD-C0, SMD-C1, SMD-C2, SMD-C3
     - 0x61, 0x52, 0x9E, 0x2A
   * - Fragment count 0, 1, 2, 3
     - 0xE6, 0x4C, 0x7F, 0xB3

37.4 Padding, FCS and mCRC
--------------------------

A frame shorter than 60 bytes is padded with bytes of 0x00 to 60 bytes. The
padded length is ``L' = max(L, 60)``, and the FCS is the CRC-32 of IEEE 802.3
Clause 3 over the ``L'`` bytes.

The CRC of a preempted frame runs over its bytes in order across its
mPackets. A non-final mPacket ends with an mCRC, which is the four bytes that
the FCS would have if the frame ended at the mPacket's last data byte, with
the first two of the four bytes on the wire inverted. The final mPacket ends
with the frame's FCS over all ``L'`` bytes. The mCRC of a verify or respond
mPacket is formed in the same way over its 60 data bytes.

37.5 Gap and deficit idle count
-------------------------------

The gap between two transmissions counts the positions from the Terminate up
to the one before the next Start, so it includes the Terminate. A
transmission whose header starts at ``p0`` and carries ``d`` data bytes has its
Terminate at ``pT = p0 + d + 12``. With ``r = pT mod 4`` and the deficit idle
count ``D`` (0 to 3), the next Start may be placed no earlier than
``ps = pT + G``, where ``G`` and the new ``D`` are::

   r = 0                      G = 12       D unchanged
   r > 0 and D + r <= 3       G = 12 - r   D = D + r
   r > 0 and D + r > 3        G = 16 - r   D = D + r - 4

This is the deficit idle count of IEEE 802.3 Clause 46 (alignment of the Start
control character). Every gap is 9 to 15 bytes, and the mean gap over
back-to-back transmissions is 12 bytes. When the next Start is placed later
than ``ps``, because nothing was chosen in time (section 40.1), ``D`` becomes 0.
``ps`` is always a multiple of 4.

For example, a 60-byte express frame whose Start is in lane 0 of cycle ``m``
fills cycles ``m`` to ``m+8`` and has its Terminate in lane 0 of cycle
``m+9``. The gap is 12, so the next Start can be in lane 4 of cycle ``m+10``.
Back-to-back 60-byte frames take 84 positions each, two frames in 21 cycles.

38 Queues
=========

38.1 Intake
-----------

A frame begins with a valid beat whose ``sof`` is set, presented while no
frame is open, and ends with the beat that has ``tlast`` set. The ``sof`` bit of
a beat inside an open frame is ignored. A valid beat presented while no frame
is open and without ``sof`` is dropped, and so are the following beats up to
and including the next one with ``tlast``. Each beat dropped in this way
increments ``DROP_BEATS``.

A frame is written into the queue of its class ``cls`` as it arrives. The
class enable (``CLASS_EN``) and the maximum frame length (``MAX_FRAME_LEN``) are
sampled at the frame's first beat, so a write in the cycle of the first beat
is not seen by that frame. The length ``L`` of a frame is its number of bytes.

38.2 Buffer and partitions
--------------------------

The packet buffer holds 2,048 words of 32 bytes. Class ``k`` owns the ring of
words from ``BASE`` to ``BASE + SIZE - 1`` of register ``PART_k``. ``BASE`` and
``SIZE`` are even, and the partitions of classes with a nonzero ``SIZE`` do not
overlap (section 43.1). A frame starts on a word boundary and occupies
``ceil(L / 32)`` words. The descriptor memory holds 1,024 descriptors, and the
descriptor ring of class ``k`` holds ``SIZE / 2`` of them.

A frame reserves one descriptor of its class at its first beat and takes a
word with each beat that starts one (beats 0, 4, 8 and so on of the frame,
other than a last beat with no byte).
``U_k`` is the number of words and ``N_k`` the number of descriptors of class
``k`` in use, counting stored frames, frames in transmission or waiting to
resume, and the frame arriving. ``QUEUE_LEVEL_k`` shows both.

38.3 Store and forward
----------------------

When the last beat of a frame arrives in cycle ``c`` and none of the drop causes
of section 38.4 has been met, its descriptor is written and the frame is
stored. A stored frame can be chosen by a decision in cycle ``c+4`` or later
(section 40). The frames of a class are sent in the order in which they
arrived.

38.4 Drops
----------

A frame is dropped by the first cause that it meets. When several causes are
met by one beat, the one that comes first in the order is counted. Each
dropped frame increments one counter of its class and raises the
``FRAME_DROP`` event. The causes are listed below in their order.

.. list-table::
   :header-rows: 1
   :widths: 22 44 18 16

   * - Cause
     - Met at
     - Counter
     - Order
   * - Class disabled
     - the first beat, with the sampled ``CLASS_EN`` bit clear
     - ``DROP_DISABLED``
     - 1
   * - Descriptor ring full
     - the first beat, with ``N_k = SIZE / 2``
     - ``DROP_RING``
     - 2
   * - Queue words full
     - a beat that starts a word, with ``U_k = SIZE``
     - ``DROP_FULL``
     - 3
   * - Over the maximum length
     - the beat that brings the length above the sampled ``MAX_FRAME_LEN``
     - ``DROP_LONG``
     - 4
   * - Runt
     - the last beat, with ``L`` below 33
     - ``DROP_RUNT``
     - 5
   * - Error
     - the last beat, with ``err`` set
     - ``DROP_ERR``
     - 6

The beats of a dropped frame after the dropping beat, up to and including its
``tlast`` beat, are taken and discarded. The words and the descriptor that a
dropped frame held are given back in the cycle of the dropping beat. A frame
whose class is disabled reserves nothing. An enabled class whose ``SIZE`` is 0
drops each frame as ``DROP_RING``.

Because a stored frame of 33 bytes or more fills at least two words and a ring
has one descriptor per two words, the descriptor ring is full only when every
frame in the class fills two words (33 to 64 bytes) and the words are
full as well. The next first beat is then counted as ``DROP_RING``.

38.5 Release and flow control
-----------------------------

The words and the descriptor of a sent frame are given back in the cycle in
which the last byte of its FCS is on ``xgmii_txd_o``. ``U_k`` and ``N_k`` at the
end of cycle ``m`` count what the beats up to cycle ``m`` took, less what was
given back up to cycle ``m``. A beat in cycle ``m`` is judged against the counts
at the end of cycle ``m-1``.

``xoff_o[k]`` in cycle ``m+1`` is high when ``SIZE - U_k`` at the end of cycle
``m`` is below ``XOFF_THRESHOLD_k``, or when class ``k`` is disabled in cycle
``m``. A fabric that stops sending to a class while its xoff bit is high, within
its own reaction time, avoids ``DROP_FULL`` when the threshold covers the words
it may still send.

39 Gate schedule
================

39.1 Time base and delay
------------------------

The time of day of cycle ``m`` in nanoseconds is::

   t(m) = (seconds x 10^9 + nanoseconds) mod 2^64

taken from ``tod_i`` in cycle ``m``, with the fraction ignored. The gate unit
works on ``t(m-6)``. The gate states, the hold request and the time to close of
cycle ``m`` are those that the rules of this section give for the time
``t(m-6)``, which is called the time of cycle ``m`` below. A gate event at time
``E`` therefore takes effect in the first cycle ``m`` with ``t(m-6) >= E``, six
cycles (15.36 ns) after ``tod_i`` reaches ``E``. Software takes this delay and
the delay of the PCS out of the base time when it needs the wire to follow the
time of day more closely.

39.2 Lists, cycles and entries
------------------------------

A gate control list has 1 to 256 entries. Entry ``i`` holds the gate states
``G_i`` (bit ``k`` set when class ``k`` is open), an operation ``op_i`` and a time
interval ``I_i`` in nanoseconds. The operations of IEEE 802.1Q (clause 8.6.8)
are coded as listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - Code
     - Operation
     - Effect on the hold request
   * - 0
     - SetGateStates
     - none
   * - 1
     - Set-And-Hold-MAC
     - hold requested
   * - 2
     - Set-And-Release-MAC
     - hold released
   * - 3
     - reserved
     - refused as a list error (section 39.4)

Entry ``i`` starts at the offset ``S_i`` in the cycle, with ``S_0 = 0`` and
``S_(i+1) = S_i + I_i``. With the cycle time ``CT``, entries with ``S_i >= CT``
are cut and do not run. The ``n`` entries that remain are the kept entries.
Kept entry ``i`` ends at ``S_(i+1)``, except the last, which ends at ``CT``. A
list longer than the cycle is therefore cut at the cycle's end, and in a list
shorter than the cycle the last entry's states hold until the cycle's end.

The oper list runs in cycles that start at ``OperBaseTime + N x CT`` for whole
numbers ``N``. In a cycle that starts at ``C``, entry ``i`` takes effect at the
event time ``C + S_i``, which applies its gate states and its operation. The
end of a cycle is the event at which the next cycle starts and entry 0 takes
effect again, unless section 39.6 extends the cycle or a change takes effect.

39.3 Gate unit
--------------

In each cycle ``m`` the gate unit takes at most one of the actions below, the
first that applies, with ``t`` the time of cycle ``m``:

1. With ``SHAPER_EN`` clear, every gate is open and no hold is requested.
2. With a change armed before cycle ``m`` and ``t`` at or past its change time,
   the change takes effect (section 39.5).
3. In cycles ``mj`` to ``mj+79`` after a time jump, the gates keep their states
   while the recomputation of section 39.7 runs.
4. Without an oper list, the gates keep the states taken from
   ``ADMIN_GATE_STATES`` when the shaper was enabled, and no hold is requested.
5. With an oper list, the jump checks of section 39.7 are made. If they find
   no jump and ``t`` is at or past the next event time ``E``, the event takes
   effect and ``E`` moves to the following event.

A write that changes ``SHAPER_EN`` from 0 to 1 in cycle ``w`` makes the gates
take the value that ``ADMIN_GATE_STATES`` holds in cycle ``w+1``, with no oper
list. A later write to ``ADMIN_GATE_STATES`` does not move the gates, which
change next when a change takes effect or the shaper is disabled. A write that
changes ``SHAPER_EN`` from 1 to 0 in cycle ``w`` discards the oper list, a
change being prepared or armed and a jump recomputation in cycle ``w+1``.
``CONFIG_PENDING`` is low from cycle ``w+2``, and nothing is counted, even
when ``w+1`` is the cycle ``mp`` in which a change would be refused or armed.

The hold request is set by an entry with Set-And-Hold-MAC and cleared by an
entry with Set-And-Release-MAC. Entries with SetGateStates leave it as it is,
across the end of a cycle as well. A change sets it from the new list's entry
0, so a hold does not carry from one list into the next.

Events are at least 32 ns apart (section 39.4), more than a cycle, so the gate
unit keeps up with the time. It falls behind only after a step of the time of
day, and it then takes the missed events one per cycle.

39.4 Admin list and the preparation pass
----------------------------------------

Software writes the admin list through its window (section 43.3), then
``ADMIN_LIST_LEN``, ``ADMIN_CYCLE_TIME``, ``ADMIN_CTE`` (cycle time extension),
``ADMIN_BASE_TIME`` and ``ADMIN_GATE_STATES``, and then writes 1 to
``CONFIG_CHANGE``. The write is accepted when ``SHAPER_EN`` is set and
``CONFIG_PENDING`` is clear, and otherwise gets ``PSLVERR`` and has no effect.

Let the accepted write be in cycle ``mw``, and ``L = ADMIN_LIST_LEN``.
``CONFIG_PENDING`` (ConfigPending) is high from cycle ``mw+1`` up to and
including the cycle in which the change takes effect, is refused or is
discarded, and low from the cycle after. While it is high, a write to the admin
registers or the admin list gets ``PSLVERR``, and so does a read of the admin
list window.
From cycle ``mw+1`` to cycle ``mp = mw + 2L + 100`` the preparation pass reads
the admin list once, checks it, computes the offsets, the cut and the open-time
table of section 39.8, and computes the change time. Its result acts in cycle
``mp``, whatever the list, unless the shaper has been disabled by then
(section 39.3).

The first check that fails refuses the change, and ``LIST_ERROR`` then holds
its code and, for codes 3, 4, 5 and 7, the index of the first entry that
fails. The checks are listed below in the order in which they are made.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Code
     - The change is refused when
   * - 1
     - ``ADMIN_LIST_LEN`` is 0
   * - 2
     - ``ADMIN_CYCLE_TIME`` is below 32 ns
   * - 7
     - an entry below ``L`` has a word that has not been written since reset in
       the RAM that holds the admin list (section 43.3)
   * - 3
     - an entry below ``L`` has an interval below 32 ns
   * - 4
     - an entry below ``L`` has the reserved operation 3
   * - 5
     - a kept entry other than entry 0 starts later than ``CT - 32``, so the cut
       would leave it shorter than 32 ns
   * - 6
     - the change time does not fit in 64 bits

The minimum interval is therefore 32 ns (12.5 cycles). A refused change
increments ``CONFIG_REFUSALS`` and raises the ``CONFIG_ERROR`` event in cycle
``mp``, and the oper list, if any, runs on unchanged.

39.5 Change time and the change
-------------------------------

The change time is computed against the reference time
``tref = t(mw) + 4,000`` ns. It lies past the end of the longest preparation
(612 cycles, 1,566.72 ns), and past the last byte of any frame chosen up to
cycle ``mw``, which was tested against the old schedule alone and can need
3,184.64 ns (section 39.8). With ``B = ADMIN_BASE_TIME``::

   CCT = B                      if B >= tref
   CCT = B + N x CT             otherwise, N = ceil((tref - B) / CT)

so a base time in the past gives the first base time plus a whole number of
admin cycles that lies at or after ``tref``. A sequential divider forms ``N``
within the fixed time of the pass. When ``B < tref`` and an oper list runs,
``CONFIG_CHANGE_ERRORS`` increments in cycle ``mp`` and the change goes ahead
at ``CCT``, as IEEE 802.1Q (clause 8.6.9.3.1) counts ConfigChangeError. A base
time that lies between ``t(mw)`` and ``tref`` is handled as past (section 46).
From cycle ``mp`` the change is armed and ``CONFIG_CHANGE_TIME`` shows ``CCT``.

The change takes effect in the first cycle ``m`` after ``mp`` whose time is at
or past ``CCT``. In that cycle the two list RAMs swap roles, the oper registers
take the admin values, a cycle starts at ``CCT`` with entry 0 in effect, and
the hold request is set from entry 0 alone. ``CONFIG_CHANGES`` increments and
the ``CONFIG_DONE`` event is raised. ``CONFIG_PENDING`` still reads high in
cycle ``m``, so an admin access whose access phase is in cycle ``m`` gets
``PSLVERR``, and it is low from cycle ``m+1``. The next cycles start at
``CCT + j x CT``, on the cycle grid of the new list's base time. A cycle of the
old list in progress at ``CCT`` is cut there, unless section 39.6 extended it.

From cycle ``m+1`` the admin list window shows the list that was oper before
the change. Software writes the entries it needs before the next
``CONFIG_CHANGE``. After the first change since reset, the RAM in the admin
role has never been written, so every entry below the next
``ADMIN_LIST_LEN`` must be written (code 7 of section 39.4).

39.6 Cycle time extension
-------------------------

At the end of an oper cycle that started at ``C``, when a change is armed and
``CCT <= C + CT + OperCycleTimeExtension``, the cycle is extended. No new cycle
starts, the last entry's gate states and the hold request stay, and the next
event is the change at ``CCT``. Otherwise the next cycle starts at ``C + CT``
and, if ``CCT`` falls inside it, the change cuts it. The test is made when the
cycle ends, so a change armed during a cycle can still extend that cycle. A
last cycle of the old list no longer than the cycle time extension is left
only when the change is armed after that cycle has started.

For example, with ``CT = 10,000`` ns, an extension of 5,000 ns, a cycle start
``C0``, a change armed at ``C0 + 12,000`` and ``CCT = C0 + 23,000``, the cycle
that starts at ``C0 + 10,000`` is extended to ``CCT``. Section 46 states how
this differs from the cycle timer of IEEE 802.1Q.

39.7 Time jumps
---------------

A step or load of the time of day can leave the next event far behind or far
ahead of the time. With an oper list running, no recomputation in progress and
no change taking effect, the gate unit checks in each cycle, with ``E`` the
next event time, for:

* a time that has passed ``E`` by more than 256 ns (``t - E > 256``), or
* an event more than ``A`` ahead of the time (``E - t > A``), where ``A`` is the
  oper cycle time, plus the oper cycle time extension while the cycle is
  extended.

Either is a jump. Let it be found in cycle ``mj`` with ``tj = t(mj-6)``. The
gate states and the hold request keep their values, ``TIME_JUMPS`` increments
and the ``TIME_JUMP`` event is raised. During cycles ``mj`` to ``mj+79`` the
divider computes the next cycle start ``C*``, the smallest
``OperBaseTime + N x CT`` with ``N >= 0`` that is at or after ``tj + 1,000`` ns.
From cycle ``mj+80`` the next event is the start of a cycle at ``C*``, and the
gates stay held until the time reaches it. That event is the end of a cycle
for section 39.6, with ``C*`` in the place of ``C + CT``. An extended cycle in progress is
abandoned, and a change stays armed. While the gates are held, only the first
check is made, so a later step forward past ``C*`` by more than 256 ns is a new
jump, and a step back makes the hold last longer.

A step smaller than the thresholds is not a jump. The events that it skips
take effect one per cycle, so the gates follow a step forward a few cycles
late, and a frame already on the wire can overrun its gate (section 46). A
frame chosen after the step is tested against a time to close that counts the
skipped entries (section 39.8).

39.8 Time to close
------------------

The time to close ``TTC_k`` of an open gate ``k`` in cycle ``m`` is in
nanoseconds, from 0 to 8,191, and is 0 for a closed gate. With ``t`` the time of
cycle ``m``, it is listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - State of the gate unit
     - ``TTC_k``
   * - Shaper disabled, or no oper list
     - 8,191
   * - Oper list running, entry ``i`` in effect, next event at ``E``
     - ``min(8191, max(0, (E - t) + T_k(i)))``, with ``E - t`` signed
   * - Cycle extended
     - ``min(8191, max(0, CCT - t))``
   * - Gates held for a jump, cycles ``mj`` to ``mj+79``
     - 0
   * - Gates held for a jump, from cycle ``mj+80``
     - ``min(8191, max(0, C* - t))``

While the gate unit takes the events that a step skipped (``t > E``), the
second row is exact when gate ``k`` stays open through the skipped entries, and
0 when one of them closes it.

While a change is prepared (cycles ``mw+1`` to ``mp-1``) the value is further
limited to ``max(0, tref - t)``, and while it is armed to ``max(0, CCT - t)``.
The old list's table cannot see the new list, so every gate counts as closing
at the change time.

The open-time table holds ``T_k(i)`` for each kept entry ``i`` and class ``k``.
When gate ``k`` is open in entry ``i``, ``T_k(i)`` is the sum of the lengths of
the entries that follow entry ``i``, wrapping from the last kept entry to entry
0 of the next cycle, up to the first entry in which gate ``k`` is closed. When
gate ``k`` is open in every kept entry, and whenever the sum exceeds it, the
value is the saturation value of 8,191 ns. It is 0 when gate ``k`` is closed in
entry ``i``. The hold operations play no part in the table.

The saturation value, less the 256 ns by which ``t`` can pass ``E`` without a
jump, lies above the largest time that the fit test of section 40.4 can need,
3,184.64 ns for a 9,600-byte frame, plus the largest guard margin of 1,023 ns.
Saturation therefore does not change a decision.

39.9 Observation points
-----------------------

The gate states and the hold request of cycle ``m`` are held in cycle ``m`` by
the flops ``u_gate.gate_open_q`` (8 bits) and ``u_gate.hold_q`` inside
``kt_fep_top``. The testbench compares them in each cycle with the model's
schedule. ``GATE_STATUS`` returns the same values.

40 Transmission selection
=========================

40.1 Decisions
--------------

A decision in cycle ``n`` chooses the next transmission, and its Start position
``pstart(n)`` follows from ``n``. There are three kinds of decision:

* A scheduled decision is made in cycle ``ns = floor(ps / 8) - 8`` of the
  transmission in progress, where ``ps`` is the earliest next Start of section
  37.5. The chosen transmission starts at ``ps``, in lane 0 or lane 4. The
  selection lead is therefore 8 cycles.
* An idle decision is made in any later cycle, or in any cycle after reset
  before the first transmission, when the wire is free and something can be
  chosen. The chosen transmission starts in lane 0 of cycle ``n+8``. The
  pipeline lead from a decision to the Start on a free wire is therefore 8
  cycles.
* A preemption decision chooses an express frame while a preemptable
  transmission is in progress, before its ``ns`` (section 41.3). The express
  frame starts at ``w(e) + 16``.

At most one decision is made in a cycle, and an mPacket is preempted at most
once. After a preemption decision the next scheduled decision is that of the
express frame it chose, and the preempted mPacket has none of its own. A
transmission is in progress from its decision until its check's last byte is on
``xgmii_txd_o``. When nothing can be chosen in cycle ``ns``, the wire is free
from cycle ``ns+1``, and the selector tries again in each cycle. Scheduled and
idle decisions are at least 10 cycles apart, because the shortest transmission
with its gap takes 84 positions.

40.2 Priority
-------------

Here and in section 41, preemption active and the class settings mean the
copies in use (section 41.1). At a scheduled or idle decision, the first
available choice in the list below is taken:

1. a respond mPacket, when one is pending (section 42.2),
2. a verify mPacket, when the verify process requests one (section 42.1),
3. with preemption active, the highest eligible express class, and otherwise
   the highest eligible class of all,
4. with preemption active, the continuation of the preempted frame that waits,
   when hold is not in effect,
5. with preemption active, the highest eligible preemptable class.

Choices 1, 2 and 5 are available only when no preempted frame waits, and
choices 1, 2, 3 and 5 only with ``TX_EN`` set. A waiting frame resumes with
``TX_EN`` clear as well, so that it completes. Respond and verify mPackets do
not depend on the gates or the hold request. At a preemption decision only
choice 3 is made. The selector thus makes one express choice and one
preemptable choice, each by strict priority, and takes the express choice
first.

40.3 Eligibility
----------------

Class ``k`` is eligible in cycle ``n`` when all of the following hold:

* its queue holds a stored frame (section 38.3), whose length is ``L``,
* its gate is open in cycle ``n``,
* the frame passes the fit test of section 40.4,
* when the class is preemptable and preemption is active, hold is not in
  effect and no preempted frame waits.

The rule is the same for express and preemptable frames. A preemptable frame
must fit whole even though it may be preempted.

40.4 Fit test
-------------

With ``TTC_k(n)`` from section 39.8 and ``GUARD_MARGIN`` in nanoseconds, the
frame of class ``k`` fits in cycle ``n`` when ``avail >= need``, where::

   avail = floor(25 x max(0, TTC_k(n) - GUARD_MARGIN) / 8)      bytes
   need  = (pstart(n) - 8n) + 8 + max(L, 60) + 4                bytes

``avail`` converts the time to close into byte times of 0.32 ns, rounded down.
``need`` counts from the start of cycle ``n`` to the frame's last FCS byte: the
lead to its Start, its header, its padded length and its FCS. The lead
``pstart(n) - 8n`` is 64, or 68 when a scheduled decision places the Start in
lane 4, and for a preemption decision it is ``w(e) + 16 - 8n``, at most
``84 + F`` (section 41.3).

For example, a 1,500-byte frame on a free wire needs 1,576 bytes (504.32 ns),
so with a guard margin of 4 ns it fits when ``TTC_k`` is at least 509 ns.

Because ``t(m)`` drops the fraction of ``tod_i``, the time to close can be up to
1 ns longer than the true one. With a guard margin of at least 1 ns and a time
of day that advances by 2.56 ns per cycle, every byte from the Start to the
FCS of a frame that fits is on the wire in a cycle in which its gate is open.
The guard margin must also cover the drift of the time of day against
``clk_i`` over one frame, which is 0.32 ns for the longest frame at 100 ppm.

A continuation of a preempted frame is not tested. It resumes whatever its
gate, and its bytes sent while its gate is closed are the one exempt
overrun.

40.5 Latency
------------

On a free wire, with ``TX_EN`` set and the frame's gate open with room for it, a
frame whose last beat arrives in cycle ``c`` is chosen in cycle ``c+4`` and its
Start is in lane 0 of cycle ``c+12``.

41 Frame preemption
===================

41.1 Preemption active and the settings in use
----------------------------------------------

Preemption is active when ``PREEMPT_EN`` is set and either ``VERIFY_DISABLE`` is
set or the verify status is succeeded (section 42). The selector and the
transmitter work with copies of three settings: preemption active,
``CLASS_PREEMPTABLE`` and ``ADD_FRAG_SIZE``. Copies loaded at the end of a
cycle are used from the next cycle. A preemptable transmission is an mPacket of
a frame that was decided while preemption was active in use, and no other
transmission is ever preempted.

The copies are loaded from the registers and the verify status at the end of
each cycle ``n`` in which no preempted frame waits and no preemptable
transmission in progress has an allowed point ``e`` left with
``w(e) >= 8(n + 6)`` (section 41.3). From the first such cycle the transmission
in progress ends with its FCS whatever the settings become, and that cycle
comes at least 6 cycles before the transmission's scheduled decision. A setting
written in cycle ``w`` is therefore used by every scheduled or idle decision
from cycle ``w+2`` on, unless a preempted frame waits in between. A change of
the enable, a verify restart, a failed verification or a change of a class's
setting made while a preempted frame waits is used once the frame's last
continuation has passed its last allowed point. ``MM_STATUS`` shows both the
value from the registers and the copy in use.

While preemption is not active in use, every frame is sent with SMD-E, the
selector uses strict priority over all eight classes whatever their setting,
and the hold request has no effect. A frame sent with SMD-E is not preempted,
even when preemption becomes active in use while it is on the wire.

41.2 Frame count and fragment count
-----------------------------------

The frame count ``f`` (0 to 3) is 0 after reset and becomes 0 when preemption
becomes active in use. Each frame sent as mPackets takes the current ``f`` at
its decision, after which ``f`` advances by one, modulo 4. Its first mPacket
carries SMD-S\ ``f`` and each continuation SMD-C\ ``f``. The fragment count
``c`` of a continuation is 0 for the first continuation of a frame and advances
by one, modulo 4, for each further one. This follows IEEE 802.3 Clause 99.

For example, the third preemptable frame after preemption became active,
preempted twice, is sent as SMD-S2 (0x7F), then SMD-C2 (0x9E) with fragment
count 0 (0xE6), then SMD-C2 with fragment count 1 (0x4C).

41.3 Preemption points
----------------------

An mPacket whose data starts at frame byte ``s`` (0 for the first mPacket) can
end before frame byte ``e``, its allowed point, when:

* ``e`` is a multiple of 8,
* ``e - s`` is at least ``64 x (1 + ADD_FRAG_SIZE) - 4``, the minimum non-final
  fragment that IEEE 802.3 Clause 99 sets, and
* ``L' - e`` is at least 60, so the final mPacket keeps at least 64 bytes with
  its FCS.

With ``F`` the first allowed point after ``s``, the values for each
``ADD_FRAG_SIZE`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 28 22 34

   * - ``ADD_FRAG_SIZE``
     - Minimum non-final data, bytes
     - ``F``, bytes
     - Shortest frame that can be preempted, ``L'``
   * - 0
     - 60
     - 64
     - 124
   * - 1
     - 124
     - 128
     - 188
   * - 2
     - 188
     - 192
     - 252
   * - 3
     - 252
     - 256
     - 316

A preemption is triggered in cycle ``n`` by a preemption decision or by the
first cycle in which hold is in effect while a preemptable transmission is in
progress. With ``p0`` the Start of the mPacket in progress, the allowed point
``e`` has the position ``w(e) = p0 + 8 + (e - s)``. The mPacket ends at the
smallest allowed point with ``w(e) >= 8(n + 6)``, which makes the preemption
lead 6 cycles. Its mCRC fills positions ``w(e)`` to ``w(e) + 3``, the Terminate
is at ``w(e) + 4`` with a gap of 12 and ``D`` unchanged, and the next Start is at
``w(e) + 16``. When no allowed point is left, the transmission is not
preempted. It completes with its FCS, and a waiting express frame is chosen at
the scheduled decision. A point once set stays set, even when hold is
released before the mPacket reaches it. Once a point has been set by a hold,
express frames also wait for the scheduled decision, which gives them the same
Start.

An express frame chosen by a preemption decision in cycle ``n`` starts at a
position of at most ``8n + 84 + F``, which is lane 4 of cycle
``n + 10 + F / 8`` (``n+18`` for ``ADD_FRAG_SIZE`` 0, ``n+42`` for 3). An
express frame that becomes eligible in cycle ``n`` when the preemptable
transmission in progress has no allowed point left starts by position
``8n + 128``. When that transmission has no allowed point at all, because its
data from ``s`` is shorter than ``F + 60`` bytes, the bound is ``8n + 144 + F``.
Express frames are never preempted, and a preemptable frame never preempts
another.

41.4 Hold and release
---------------------

Hold is in effect while the gate unit requests it (section 39.3) and
preemption is active in use. While it is in effect no preemptable class is
eligible and no continuation starts. A preemptable transmission in progress
when it comes into effect is preempted at its next allowed point (section
41.3). Express frames are not affected. ``HOLDS`` counts each cycle in which
hold comes into effect. After the release, preemptable frames and the waiting
frame can be chosen at the next decision.

41.5 Resume
-----------

A preempted frame waits, with its CRC saved, from the cycle that triggers its
preemption (section 41.3) until the cycle in which its continuation is decided.
``MM_STATUS`` bit 6 is set over the same cycles. The frame resumes at the first
scheduled or idle decision at which no express class is eligible and hold is
not in effect, whatever its gate, ``TX_EN`` and its class enable. The
continuation carries the data from frame byte ``e`` on and can itself be
preempted, with ``s = e``. ``FRAGMENTS_TX`` counts each continuation mPacket.

42 Verify process
=================

42.1 Verify
-----------

The verify process follows the verify state diagram of IEEE 802.3 Clause 99,
and its status takes the values of the MAC Merge managed objects of IEEE 802.3
Clause 30. The status codes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Code
     - Status
     - Held while
   * - 0
     - disabled
     - ``VERIFY_DISABLE`` is set
   * - 1
     - initial
     - ``PREEMPT_EN`` is clear and ``VERIFY_DISABLE`` is clear
   * - 2
     - verifying
     - a run is in progress
   * - 3
     - succeeded
     - a respond arrived during the run
   * - 4
     - failed
     - three verify mPackets were each followed by ``verifyTime`` without a
       respond

A run starts in the cycle after a write to ``MM_CTRL`` that leaves
``PREEMPT_EN`` set and ``VERIFY_DISABLE`` clear when, before the write,
``PREEMPT_EN`` was clear or ``VERIFY_DISABLE`` was set. It also starts in the
cycle after a write of 1 to ``MM_RESTART`` while ``PREEMPT_EN`` is set and
``VERIFY_DISABLE`` is clear, and otherwise the restart has no effect. A write
that leaves both bits as they were starts no run, so ``MM_RESTART`` is the only
way to run the process again with the enable unchanged. A run sets the status
to verifying and its attempt count to 0. Each attempt requests one verify
mPacket, which is sent at the next scheduled or idle decision that allows it
(section 40.2), and ``VERIFY_ATTEMPTS`` counts it. The attempt's timer starts
in the cycle in which the verify mPacket's Start is on ``xgmii_txd_o`` and
expires ``ceil(3125 x VERIFY_TIME / 8)`` cycles later, ``VERIFY_TIME`` being
``verifyTime`` in microseconds. At the expiry of the first and second attempts
the next attempt starts. At the expiry of the third the status becomes failed.

A respond pulse that acts during a run, after the run's first verify mPacket
has started, makes the status succeeded from the next cycle. It wins over a
timer expiry in the same cycle. Other respond pulses are ignored. Clearing
``PREEMPT_EN`` makes the status initial, and setting ``VERIFY_DISABLE`` makes it
disabled. Both end a run, and a requested verify mPacket that has not been
chosen is dropped. A verify mPacket already chosen is still sent and counted,
but starts no timer of a new run. The ``VERIFY`` event is raised when the
status becomes succeeded or failed.

42.2 Respond
------------

A verify pulse that acts in cycle ``m`` makes one respond mPacket pending from
cycle ``m``. It is sent at the next scheduled or idle decision that allows it
(section 40.2), whatever ``PREEMPT_EN`` is, and ``RESPONDS_TX`` counts it. A
verify pulse while a respond is pending adds nothing.

43 Registers
============

43.1 Access
-----------

The APB4 port has no wait states. ``apb_pready_o`` is low in reset and high
from cycle 0. A write takes effect at the clock edge that ends its access
phase. Read data shows the registers as they are at the start of the access
phase. The conditions for ``PSLVERR`` are judged in the access phase.

``apb_pslverr_o`` is set in the access phase of:

* a read or write of an address that is not in the map (read data 0, write
  ignored),
* a write to a read-only register,
* a write of a value outside its range: ``MAX_FRAME_LEN`` outside 33 to 9,600,
  ``MM_VERIFY_TIME`` outside 1 to 128,000, ``ADMIN_LIST_LEN`` above 256,
* a write of ``PART_k`` with an odd ``BASE`` or ``SIZE``, with ``BASE + SIZE``
  above 2,048, or with a range that overlaps the range of another class whose
  ``SIZE`` is not 0,
* a write of ``PART_k`` while class ``k`` is enabled or ``U_k`` is not 0,
* a write of an admin register (0x100 to 0x114) or of the admin list window,
  or a read of the window, while ``CONFIG_PENDING`` is high,
* a write of 1 to ``CONFIG_CHANGE`` while ``CONFIG_PENDING`` is high or
  ``SHAPER_EN`` is clear.

A write that gets ``PSLVERR`` changes nothing. ``apb_pstrb_i`` selects the
bytes written to a read-write register, and the range checks apply to the value
after the merge. A write to ``MM_RESTART``, ``COUNTER_CLEAR``,
``CONFIG_CHANGE``, ``INT_STATUS`` or the admin list window acts on the whole
word whatever the strobes. Reserved bits read as zero and ignore writes.

43.2 Map
--------

The address space is 12 bits. The registers are listed below, and the admin
list window takes 0x800 to 0xFFF (section 43.3). Offsets are byte addresses.

.. list-table::
   :header-rows: 1
   :widths: 14 22 8 12 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4645_0001
     - [31:16] block identifier 0x4645, [15:8] major version 0, [7:0] minor
       version 1
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ``TX_EN``, [1] ``SHAPER_EN`` (GateEnabled)
   * - 0x008
     - ``CLASS_EN``
     - RW
     - 0
     - [7:0] class enables
   * - 0x00C
     - ``CLASS_PREEMPTABLE``
     - RW
     - 0
     - [7:0] bit ``k`` set for a preemptable class, clear for express
   * - 0x010
     - ``MAX_FRAME_LEN``
     - RW
     - 1,518
     - [13:0] maximum frame length in bytes, 33 to 9,600
   * - 0x014
     - ``GUARD_MARGIN``
     - RW
     - 4
     - [9:0] guard margin in ns
   * - 0x018
     - ``MM_CTRL``
     - RW
     - 0
     - [0] ``PREEMPT_EN``, [1] ``VERIFY_DISABLE``, [5:4] ``ADD_FRAG_SIZE``
   * - 0x01C
     - ``MM_VERIFY_TIME``
     - RW
     - 10,000
     - [16:0] ``verifyTime`` in microseconds, 1 to 128,000
   * - 0x020
     - ``MM_RESTART``
     - W
     - 0
     - [0] write 1 to restart verification, reads 0
   * - 0x024
     - ``MM_STATUS``
     - RO
     - 0x0000_0001
     - [2:0] verify status, [4] preemption active from the registers, [5]
       preemption active in use, [6] a preempted frame waits (section 41.5),
       [7] hold in effect
   * - 0x028
     - ``INT_ENABLE``
     - RW
     - 0
     - [6:0] interrupt enables, bits as ``INT_STATUS``
   * - 0x02C
     - ``INT_STATUS``
     - RW1C
     - 0
     - [6:0] sticky events (section 43.5)
   * - 0x030
     - ``COUNTER_CLEAR``
     - W
     - 0
     - [0] write 1 to clear every counter, reads 0
   * - 0x040 + 4k
     - ``PART_k``
     - RW
     - 0
     - [10:0] ``BASE``, first word, even, [27:16] ``SIZE``, words, even, 0 to
       2,048
   * - 0x060 + 4k
     - ``XOFF_THRESHOLD_k``
     - RW
     - 0
     - [11:0] free words below which ``xoff_o[k]`` is high
   * - 0x080 + 4k
     - ``QUEUE_LEVEL_k``
     - RO
     - 0
     - [11:0] ``U_k``, [26:16] ``N_k``
   * - 0x100
     - ``ADMIN_GATE_STATES``
     - RW
     - 0xFF
     - [7:0] gate states while no oper list runs (section 39.3)
   * - 0x104
     - ``ADMIN_CYCLE_TIME``
     - RW
     - 0
     - [31:0] cycle time in ns
   * - 0x108
     - ``ADMIN_CTE``
     - RW
     - 0
     - [31:0] cycle time extension in ns
   * - 0x10C, 0x110
     - ``ADMIN_BASE_TIME_LO``, ``_HI``
     - RW
     - 0
     - Base time, 64 bits in ns of the time of day (section 39.1)
   * - 0x114
     - ``ADMIN_LIST_LEN``
     - RW
     - 0
     - [8:0] number of entries, 0 to 256
   * - 0x118
     - ``CONFIG_CHANGE``
     - W
     - 0
     - [0] write 1 to start a config change, reads 0
   * - 0x11C
     - ``LIST_ERROR``
     - RO
     - 0
     - [2:0] code of the last refused change (section 39.4), [15:8] entry
       index
   * - 0x120
     - ``SHAPER_STATUS``
     - RO
     - 0
     - [0] ``CONFIG_PENDING``, [1] preparing, [2] oper list running, [3] cycle
       extended, [4] gates held for a jump
   * - 0x124
     - ``GATE_STATUS``
     - RO
     - 0x0000_00FF
     - [7:0] gate states, [8] hold requested
   * - 0x128
     - ``OPER_CYCLE_TIME``
     - RO
     - 0
     - [31:0] oper cycle time in ns
   * - 0x12C
     - ``OPER_CTE``
     - RO
     - 0
     - [31:0] oper cycle time extension in ns
   * - 0x130, 0x134
     - ``OPER_BASE_TIME_LO``, ``_HI``
     - RO
     - 0
     - Oper base time, 64 bits in ns
   * - 0x138
     - ``OPER_LIST_LEN``
     - RO
     - 0
     - [8:0] ``ADMIN_LIST_LEN`` of the list in use
   * - 0x13C, 0x140
     - ``CONFIG_CHANGE_TIME_LO``, ``_HI``
     - RO
     - 0
     - Change time of the last armed change, 64 bits in ns
   * - 0x200 to 0x224
     - port counters
     - RO
     - 0
     - Section 44
   * - 0x400 + 0x20k + 4i
     - class counters
     - RO
     - 0
     - Section 44

The oper registers change when a change takes effect. ``MM_STATUS`` reads 1
after reset because the verify status is initial.

43.3 Admin list window
----------------------

Entry ``i`` of the admin list, for ``i`` from 0 to 255, takes two words, listed
below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Offset
     - Fields
   * - 0x800 + 8i
     - [7:0] gate states ``G_i``, [9:8] operation ``op_i``
   * - 0x804 + 8i
     - [31:0] time interval ``I_i`` in ns

The window reads and writes the RAM that holds the admin list. A write through
the window sets the written bit of its word, and a word whose bit is clear
reads as unknown data. Section 39.5 describes what the window shows after a
change.

43.4 When settings take effect
------------------------------

The time at which each setting takes effect is listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Setting
     - Takes effect
   * - ``TX_EN``, ``GUARD_MARGIN``
     - for decisions from the cycle after the write
   * - ``CLASS_EN``, ``MAX_FRAME_LEN``
     - for frames whose first beat is in a later cycle, and ``CLASS_EN`` for
       ``xoff_o`` from the second cycle after the write
   * - ``XOFF_THRESHOLD_k``
     - ``xoff_o`` from the second cycle after the write
   * - ``PART_k``
     - at once, for a class that is disabled and empty
   * - ``SHAPER_EN``
     - in the gate unit in the cycle after the write (section 39.3)
   * - ``MM_CTRL``, ``MM_RESTART``
     - the verify status in the cycle after the write, and the settings in use
       as section 41.1 states
   * - ``CLASS_PREEMPTABLE``
     - as the settings in use
   * - ``MM_VERIFY_TIME``
     - for timers that start after the write
   * - ``ADMIN_GATE_STATES``
     - the gates, when ``SHAPER_EN`` next changes from 0 to 1 (section 39.3)
   * - Other admin registers and the admin list
     - when a change takes effect (section 39.5)

A setting does not change a transmission in progress.

43.5 Interrupts
---------------

The bits of ``INT_STATUS`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Name
     - Event, in its event cycle
   * - 0
     - ``CONFIG_DONE``
     - a change takes effect, in cycle ``m`` of section 39.5
   * - 1
     - ``CONFIG_ERROR``
     - a change is refused, in cycle ``mp``
   * - 2
     - ``TIME_JUMP``
     - a time jump is found, in cycle ``mj``
   * - 3
     - ``VERIFY``
     - the verify status becomes succeeded or failed, in the first cycle with
       the new status
   * - 4
     - ``OVERRUN``
     - a transmission overruns its gate, in the event cycle of
       ``GATE_OVERRUNS`` (section 44)
   * - 5
     - ``FRAME_DROP``
     - a frame is dropped by any cause of section 38.4, in the cycle of the
       dropping beat
   * - 6
     - ``BEAT_DROP``
     - a beat is dropped outside a frame, in the cycle of that beat

A bit is set from the cycle after its event cycle. A write of 1 clears it, and
a set in the same cycle wins. ``irq_o`` is high when a bit is set in both
``INT_STATUS`` and ``INT_ENABLE``. It comes from a flop, one cycle after the
registers.

44 Counters
===========

Counters are 32 bits wide, read-only, and saturate at 0xFFFF_FFFF. Each event
has an event cycle ``c``, given in the tables below. A counter includes the
event in every read whose access phase is in cycle ``c+4`` or later, and in no
earlier read. A write of 1 to ``COUNTER_CLEAR`` bit 0 whose access phase is in
cycle ``m`` clears every counter. It discards the events of cycle ``m-3`` and
earlier, and the events from cycle ``m-2`` on are counted. The port counters
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - Offset
     - Name
     - Increments once for every event below, with its event cycle
   * - 0x200
     - ``FRAGMENTS_TX``
     - continuation mPacket sent (a preemption), in the cycle in which its
       Start is on ``xgmii_txd_o``
   * - 0x204
     - ``HOLDS``
     - cycle in which hold comes into effect, which is its event cycle
   * - 0x208
     - ``VERIFY_ATTEMPTS``
     - verify mPacket sent, in the cycle of its Start
   * - 0x20C
     - ``RESPONDS_TX``
     - respond mPacket sent, in the cycle of its Start
   * - 0x210
     - ``CONFIG_CHANGES``
     - change that takes effect, in cycle ``m`` of section 39.5
   * - 0x214
     - ``CONFIG_CHANGE_ERRORS``
     - change armed with ``B < tref`` while an oper list runs
       (ConfigChangeError, section 39.5), in cycle ``mp``
   * - 0x218
     - ``TIME_JUMPS``
     - time jump found, in cycle ``mj``
   * - 0x21C
     - ``GATE_OVERRUNS``
     - transmission of a class other than a continuation with a byte from its
       Start to its last check byte on the wire in a cycle whose gate state for
       its class is closed, in the first such cycle
   * - 0x220
     - ``DROP_BEATS``
     - beat dropped outside a frame (section 38.1), in the cycle of that beat
   * - 0x224
     - ``CONFIG_REFUSALS``
     - change refused by the checks of section 39.4, in cycle ``mp``

``GATE_OVERRUNS`` stays at zero, through changes and cycle time extensions,
while the guard margin covers 1 ns and the drift of section 40.4. Section 46
lists the cases in which it can count.

The eight counters of class ``k`` are at ``0x400 + 0x20k + 4i``, with ``i`` as
listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - ``i``
     - Name
     - Increments once for every event below, with its event cycle
   * - 0
     - ``FRAMES_IN``
     - frame stored, in the cycle of its last beat
   * - 1
     - ``FRAMES_OUT``
     - frame whose last FCS byte was sent, in the cycle in which that byte is
       on ``xgmii_txd_o``
   * - 2
     - ``DROP_DISABLED``
     - frame dropped because its class was disabled
   * - 3
     - ``DROP_RING``
     - frame dropped because the descriptor ring was full
   * - 4
     - ``DROP_FULL``
     - frame dropped because the queue words were full
   * - 5
     - ``DROP_LONG``
     - frame dropped for being longer than ``MAX_FRAME_LEN``
   * - 6
     - ``DROP_RUNT``
     - frame dropped for being shorter than 33 bytes
   * - 7
     - ``DROP_ERR``
     - frame dropped for ``err`` on its last beat

Each frame whose first beat is taken is counted once, in ``FRAMES_IN`` or in
one drop counter, and each stored frame once in ``FRAMES_OUT``. The event cycle
of a drop is the cycle of its dropping beat.

45 Requests that meet
=====================

The outcome of requests that meet on one register or resource is listed below.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Requests
     - Outcome
   * - ``CONFIG_CHANGE`` written while a change is prepared or armed
     - ``PSLVERR``, no effect
   * - ``CONFIG_CHANGE`` written with ``SHAPER_EN`` clear
     - ``PSLVERR``, no effect
   * - Admin register or list written, or the window read, while
       ``CONFIG_PENDING`` is high
     - ``PSLVERR``, no effect, read data 0
   * - Admin access or ``CONFIG_CHANGE`` write in the cycle in which a change
       takes effect or is refused
     - ``PSLVERR``, no effect. From the next cycle they are accepted, and the
       window shows the former oper list after a change
   * - ``SHAPER_EN`` cleared while a change is prepared or armed, also when the
       gate unit sees it in cycle ``mp``
     - The change is discarded, nothing is counted, ``LIST_ERROR`` keeps its
       value and all gates open
   * - ``ADMIN_GATE_STATES`` written while the shaper is enabled and no oper
       list runs
     - The gates do not change
   * - Change with ``B < tref`` accepted while an oper list runs
     - The change takes effect at ``CCT`` of section 39.5, and
       ``CONFIG_CHANGE_ERRORS`` increments
   * - Change time reached in the cycle of an old-list event
     - The change takes effect and the old event is skipped
   * - Change time reached while the gates are held for a jump
     - The change takes effect and the recomputation ends
   * - Step of the time of day while a change is armed
     - The change takes effect when the new time reaches ``CCT``
   * - Respond pulse and the third attempt's timer expiry in one cycle
     - Succeeded
   * - Verify pulse while a respond is pending
     - One respond
   * - ``MM_RESTART`` written during a run
     - A new run starts, with its attempt count at 0
   * - ``MM_CTRL`` written with ``PREEMPT_EN`` and ``VERIFY_DISABLE`` unchanged,
       for example to change ``ADD_FRAG_SIZE``
     - No run starts, and the verify status is kept
   * - ``PREEMPT_EN`` cleared or a class turned express under back-to-back
       preemptable traffic, with no preempted frame waiting
     - Every scheduled or idle decision from the second cycle after the write
       uses the new setting (section 41.1)
   * - ``PREEMPT_EN`` cleared, ``MM_RESTART`` written or a class turned express
       while a preempted frame waits
     - The frame completes with its continuations, then the settings in use
       change (section 41.1)
   * - Express frame eligible and hold coming into effect in one cycle, during
       a preemptable transmission
     - One preemption, at the point of section 41.3, and the express frame is
       chosen by the preemption decision in that cycle
   * - Hold released before the point that it set, with no express frame
       eligible
     - The mPacket still ends at the point, and the continuation follows at
       its scheduled decision
   * - Express frame eligible when hold is released and a preempted frame
       waits
     - The express frame first, then the continuation
   * - ``TX_EN`` cleared while a preempted frame waits
     - The frame resumes and completes, nothing else starts
   * - Class disabled while a frame of it arrives
     - The frame is stored (``CLASS_EN`` is sampled at its first beat)
   * - Class disabled while its frame is on the wire or waits
     - The frame completes, and the frames already stored are still sent
   * - ``PART_k`` written while class ``k`` is enabled or holds words
     - ``PSLVERR``, no effect
   * - ``PART_k`` written to overlap another class's partition
     - ``PSLVERR``, no effect
   * - ``MAX_FRAME_LEN`` or ``CLASS_EN`` written in the cycle of a first beat
     - The frame uses the old value
   * - First beat in the cycle in which a sent frame gives its words back
     - The beat sees the words as used, and the next beat sees them free
   * - Descriptor ring full and queue words full at one first beat
     - ``DROP_RING``
   * - Runt with ``err`` set on its last beat
     - ``DROP_RUNT``
   * - Counter clear or counter read a few cycles before or after a counter
       event
     - Decided by the event cycle of section 44
   * - Event bit set and a write of 1 to it in one cycle
     - The bit is set afterwards

46 Limits
=========

The block has no receive path. The receive side's MAC Merge sublayer
(reassembly and the SMD checks) and link fault signalling are outside it, and
only the two verify pulses come in. A link that goes down does not restart
verification, so software restarts it with ``MM_RESTART``. The block sends no
pause or priority flow control frames. It corrects no PTP residence, so a
one-step transparent clock must not be placed ahead of its queues.

Gate events resolve to one ``clk_i`` period, and the time of day is taken in
whole nanoseconds. Schedule times are 64-bit nanoseconds, which covers seconds
below 18,446,744,073. Cycle times and intervals are whole nanoseconds below
2\ :sup:`32`, where IEEE 802.1Q allows a rational cycle time. The block has no
hold and release advance times, so software places a Set-And-Hold-MAC entry
early enough for the longest fragment of section 41.3 to end before the
express window.

Preemption points lie on 8-byte boundaries of the frame, so the shortest frame
that can be preempted is 124 bytes rather than the 120 bytes that Clause 99
allows. The fit test is conservative in three places: across a change every
gate counts as closing at the change time, during the preparation pass at
``tref``, and in the last entry of a cycle that is later extended at the end of
the entry. A class whose gate never opens keeps its stored frames, so its
partition cannot be changed until the gate opens or the shaper is disabled.

The base time of a change is compared with ``tref`` rather than with the
current time (section 39.5), so a base time less than ``tref - t(mw)`` ahead
of the ``CONFIG_CHANGE`` write is handled as past. The change then takes
effect one or more admin cycles later, and while an oper list runs it counts
in ``CONFIG_CHANGE_ERRORS``. Software must program a base time at least that
far ahead of the write.

The cycle time extension is decided when a cycle of the old list ends (section
39.6). The cycle timer of IEEE 802.1Q (clause 8.6.9.1.1) decides it when the
cycle starts, so for a change that becomes pending during a cycle it keeps that
cycle at its full length and runs one more cycle of the old list, cut short at
the change time. The block extends the cycle in progress instead, which is the
purpose that IEEE 802.1Q (Annex Q.5) gives the extension. In the example of
section 39.6 the cycle timer would run an old cycle of 3,000 ns from
``C0 + 20,000``.

``GATE_OVERRUNS`` can count a frame that was already chosen when the gates
moved for a reason the fit test could not see: ``SHAPER_EN`` changed from 0 to
1 and ``ADMIN_GATE_STATES`` closed its gate, or the time of day was stepped.
