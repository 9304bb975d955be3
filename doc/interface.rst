..
   ==========================================================================
   interface.rst : Kamet-TC port, register and behaviour specification
   ==========================================================================

#################################
Kamet-TC interface specification
#################################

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
  section 6.7), ``max(0, 60 - length) + PACE_OVERHEAD``, where ``length`` is
  the number of bytes sent to the MAC.

With the reset overhead of 24 bytes this paces frames at exactly the 25GbE wire
rate, so the MAC needs ready only to pause (for example for PFC). Back-to-back
60-byte frames are admitted alternately 10 and 11 cycles apart. Pacing adds no
gap beyond this rule.

A valid beat transferred between frames with ``sof`` clear is dropped with
every beat up to and including its ``tlast`` beat, and each dropped beat
increments ``EGR_DROP_BEATS``. Dropped beats are not charged.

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
and ``FAB_GAP`` increments once. A cut frame is never counted as a runt. A
cut frame whose whole correctionField arrived before the cut is edited and
counted in ``CORRECTED``, and is stomped like every cut frame. The ``err`` bit
of a dropped beat is ignored.

A fabric last beat with ``tuser.err`` set stomps the frame and increments
``FAB_ERR``.

6.8 Stomped frames
------------------

A frame is stomped (``mac_tx_stomp_o`` on its last beat) when any of the
following holds: it was cut, its fabric last beat had ``err`` set, it is a
corrected frame with its residence out of range, or it is edited and a residue
check failed. The bytes of a stomped frame outside the correctionField and the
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

Each path samples the configuration at the start of a frame and uses it for the
whole frame, so a write never changes a frame in flight. The egress path
samples mode, latency and rate ratio in the cycle of admission. The ingress
path samples mode, link delay and asymmetry in the cycle the first beat is
presented. A write whose access phase ends in the same cycle as an admission
or a first beat is not seen by that frame and is seen by the next one.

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
     - fabric last beat with ``err`` set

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
     - The admitted frame uses the old value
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
