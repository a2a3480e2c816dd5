Bushbuck-INA interface specification
====================================

Bushbuck-INA reduces aggregation frames that arrive on four ingress ports into
1,024 slots and sends the results on four egress ports. Workers of one job send
their contributions for one chunk of a tensor, and when every member of the job
has contributed, the engine sends one result frame to the job's multicast group.
Up to 64 jobs run at once, each with its own slot range, group, element type and
operation, and software can create, change or tear down one job while the others
run.

Everything here is seen at the block's ports and registers. The reference model
and the tests are written from this document alone. Where two requests can meet
on one resource, the outcome is given, or the order is stated to be free.

Parameters
----------

The sizes are Verilog parameters of ``bbk_top``. The reduced layout build changes
``PORTS``, ``SLOTS`` and ``LANES`` and nothing else.

=========== ========== =====================================================
Parameter   Full size  Meaning
=========== ========== =====================================================
``PORTS``   4          ingress and egress port pairs
``JOBS``    64         job table entries, selected directly by the job tag
``SLOTS``   1024       aggregation slots, each with two result copies
``MEMBERS`` 64         members of one job (6-bit rank, 64-bit bitmap)
``LANES``   64         32-bit lanes of one accumulator line
``BANKS``   4          accumulator banks
=========== ========== =====================================================

A slot round holds at most 512 elements (``ELEMENTS``). This limit and the
header layout do not change with the parameters.

Clock and reset
---------------

The block has one clock, ``clk``, at 575 MHz, and one synchronous active-high
reset, ``rst``. There is no other clock domain.

While ``rst`` is high, every ready and valid output is low (``s_axis_tready``,
``m_axis_tvalid``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``s_axil_bvalid``, ``s_axil_rvalid``), so no port accepts or offers a transfer,
and ``irq`` is low. Reset returns every register and every control state to its
reset value. It empties every buffer and queue, marks every job free and every
slot invalid, and clears every counter. One cycle of ``rst`` is a full reset.
A frame that was partly received or partly sent when reset rose is lost, and the
first beat accepted on an ingress port after reset starts a new frame. The
upstream source must not continue a frame across reset.

The first cycle with ``rst`` low is cycle 0 of the time base (see Groups). In
that cycle ``s_axis_tready`` is high on every port, and ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` are high, so a frame beat or a register
access can be accepted in the first cycle after reset.

Ports
-----

Port ``p`` of a flattened bus occupies the slice ``[p*W +: W]`` of the signal,
where ``W`` is the width of one port's field.

=================== ====== ========= ==============================================
Signal              Dir    Width     Meaning
=================== ====== ========= ==============================================
``clk``             in     1         clock
``rst``             in     1         synchronous reset, active high
``s_axis_tdata``    in     1024 x P  ingress frame data, byte 0 of a beat in [7:0]
``s_axis_tkeep``    in     128 x P   ingress byte enables
``s_axis_tlast``    in     P         last beat of a frame
``s_axis_tuser``    in     32 x P    ingress side band (see below)
``s_axis_tvalid``   in     P         ingress beat valid
``s_axis_tready``   out    P         ingress beat accepted
``m_axis_tdata``    out    1024 x P  egress frame data
``m_axis_tkeep``    out    128 x P   egress byte enables
``m_axis_tlast``    out    P         last beat of a frame
``m_axis_tuser``    out    32 x P    egress side band (see below)
``m_axis_tvalid``   out    P         egress beat valid
``m_axis_tready``   in     P         egress beat accepted by the switch
``s_axil_awaddr``   in     16        register write address (byte address)
``s_axil_awvalid``  in     1
``s_axil_awready``  out    1
``s_axil_wdata``    in     32
``s_axil_wstrb``    in     4
``s_axil_wvalid``   in     1
``s_axil_wready``   out    1
``s_axil_bresp``    out    2         OKAY (0) or SLVERR (2)
``s_axil_bvalid``   out    1
``s_axil_bready``   in     1
``s_axil_araddr``   in     16        register read address (byte address)
``s_axil_arvalid``  in     1
``s_axil_arready``  out    1
``s_axil_rdata``    out    32
``s_axil_rresp``    out    2         OKAY (0) or SLVERR (2)
``s_axil_rvalid``   out    1
``s_axil_rready``   in     1
``irq``             out    1         level interrupt
=================== ====== ========= ==============================================

AXI4-Stream rules
~~~~~~~~~~~~~~~~~

A beat moves when ``tvalid`` and ``tready`` are both high. Once ``m_axis_tvalid``
is high it stays high, and ``tdata``, ``tkeep``, ``tlast`` and ``tuser`` stay
stable, until the beat is accepted. The block expects the same of its ingress
sources. ``s_axis_tready`` can be low at any time and does not wait for
``tvalid``.

Every beat of a frame except the last has ``tkeep`` all ones. The last beat has
``tkeep`` set on a contiguous run of bytes starting at byte 0 (1 to 128 bytes).
Frames carry no frame check sequence. Egress frames obey the same rules.

Ingress ``tuser`` bits [7:0] carry the switch port on which the frame arrived.
The block copies it into the reply addressing (see Egress frames) and ignores
bits [31:8], which carry the multicast group on the switch's own buses.

Egress ``tuser`` tells the switch where to send the frame, and is the same on
every beat of a frame:

========= ===============================================================
Bits      Meaning
========= ===============================================================
[7:0]     destination switch port of a unicast frame, zero for multicast
[23:8]    multicast group of a multicast frame, zero for unicast
[24]      multicast: 1 replicates the frame to the group in [23:8]
[31:25]   zero
========= ===============================================================

Each ingress port has a payload buffer of 64 beats and a descriptor queue of
received frames that wait for admission. ``s_axis_tready`` falls only while one
of them is full, so a port keeps taking frames at full rate while its buffer has
room, even when the ports together offer more frames than admission takes. The
block never drops a frame for lack of space. Egress ports obey ``m_axis_tready``
and may hold a frame for as long as it is low.

AXI4-Lite rules
~~~~~~~~~~~~~~~

The address and data channels of a write are independent and may arrive in
either order. The write takes effect in the cycle after both have been accepted,
and its response follows. One write and one read are outstanding at most, so a
new address is not accepted until the previous response has been taken.
Registers are 32 bits on 4-byte aligned addresses, and the two low address bits
are ignored. A write updates only the bytes whose ``wstrb`` bit is set, except
that a command register (``CMD``, ``TIMEOUT_POP``) acts on any write and takes
its fields from ``wdata`` whatever the strobes.

An access to an unmapped address gets SLVERR, a read of it returns zero, and a
write to it has no effect. A write to a read-only register is ignored and gets
OKAY, and a read of a write-only register returns zero with OKAY.

A read returns the register as it stood in the cycle in which its address was
accepted. A read accepted while a write to the same register still waits for its
address or its data, or in the cycle in which the last of the two is accepted,
therefore returns the value before the write. A read accepted in the next cycle,
in which the write takes effect, returns the new value.

Frames
------

Every frame that the block receives or sends has these headers, in this order,
with all multi-byte header fields big-endian:

- Ethernet II: destination MAC, source MAC, and EtherType.
- An optional 802.1Q tag (EtherType 0x8100, then a 16-bit TCI) ahead of the
  EtherType.
- IPv4 (EtherType 0x0800) with IHL 5, no options and no fragmentation, or IPv6
  (EtherType 0x86DD) with no extension headers.
- UDP to the configured destination port (``UDP_PORT``).
- The 24-byte aggregation header.

The payload therefore starts at one of four byte offsets:

============= ======= ======
Encapsulation Offset  Bytes
============= ======= ======
IPv4          66      14 + 20 + 8 + 24
802.1Q, IPv4  70      18 + 20 + 8 + 24
IPv6          86      14 + 40 + 8 + 24
802.1Q, IPv6  90      18 + 40 + 8 + 24
============= ======= ======

Aggregation header
~~~~~~~~~~~~~~~~~~

Offsets are from the first byte of the aggregation header.

====== ====== =============== =====================================================
Offset Bytes  Field           Meaning
====== ====== =============== =====================================================
0      1      version         1, any other value is a header error
1      1      flags           see below
2      2      job tag         selects job table entry directly, 0 to ``JOBS``-1
4      2      epoch           the job's configuration epoch
6      1      rank            the sender's rank in the group, 0 to 63
7      1      type, op        element type in [7:4], operation in [3:0]
8      4      sequence        chunk sequence number
12     2      count           elements in the payload, 1 to 512 (0 in a NACK)
14     1      reason          NACK reason, zero in other frames
15     9      reserved        sent as zero, ignored on receive
====== ====== =============== =====================================================

======== =========== ==============================================================
Flag     Name        Meaning
======== =========== ==============================================================
bit 0    ``RESULT``  a result (from an engine to its group or a child switch)
bit 1    ``NACK``    a negative acknowledgement, no payload
bit 2    ``ERROR``   the result was poisoned by an uncorrectable memory error
bit 3    ``SAT``     exact mode saturated in some conversion or add of this round
bit 4    ``REPLAY``  a result sent again to one requester
bit 5    ``PARTIAL`` a partial result sent up to a parent switch
bits 7:6             zero
======== =========== ==============================================================

======= ========== ========================================================
Code    Type       Element
======= ========== ========================================================
0       FP32       IEEE 754 binary32, 4 bytes
1       BF16       bfloat16, 2 bytes
2       FP16       IEEE 754 binary16, 2 bytes
3       INT32      two's complement, 4 bytes
4       FIX32      exact-mode 32-bit fixed point, 4 bytes (between switches)
======= ========== ========================================================

======= ========= =========================================================
Code    Operation Reduction
======= ========= =========================================================
0       SUM       sum with FP32 accumulation (INT32: modulo 2^32)
1       MIN       minimum
2       MAX       maximum
3       EXACT     exact fixed-point sum (floating-point inputs)
======= ========= =========================================================

====== ============== ======================================================
Code   NACK reason    Meaning
====== ============== ======================================================
1      STALE_EPOCH    the epoch is older than the job's; the NACK carries the
                      current epoch
2      NO_JOB         no live job has this tag
3      RESULT_LOST    the slot no longer holds the requested round
====== ============== ======================================================

Elements are packed from the first payload byte in element order, each in
little-endian byte order, as they sit in the worker's memory. Element ``i`` of a
frame with ``E``-byte elements occupies payload bytes ``E*i`` to ``E*i+E-1``.

Ingress checks
~~~~~~~~~~~~~~

A frame is accepted for the decision table only if all of these hold:

- the tkeep rules above;
- the frame has no more beats than its headers and ``count`` elements need;
- EtherType (after an optional 802.1Q tag) is 0x0800 or 0x86DD, and the frame
  holds every header up to the payload offset (66, 70, 86 or 90);
- IPv4: version 4, IHL 5, More Fragments clear, fragment offset zero, protocol
  17. IPv6: version 6, next header 17;
- the IPv4 header checksum is correct;
- the UDP destination port equals ``UDP_PORT``;
- IPv4 total length, or IPv6 payload length, UDP length, ``count`` times the
  element size, and the frame's byte count from ``tlast`` and ``tkeep`` all
  agree (a NACK has ``count`` 0 and no payload);
- version is 1, the type code is 0 to 4, the operation code is 0 to 3, ``count``
  is 1 to 512 (0 exactly when ``NACK`` is set), and rank is below 64;
- the UDP checksum is correct. An IPv4 frame may carry checksum zero, which
  means none was computed. An IPv6 frame must carry one, so an IPv6 frame whose
  checksum field is zero fails this check whatever its other words sum to. A
  field of 0xFFFF is correct when the computed checksum is zero.

Destination MAC and IP addresses are not checked, because the switch has already
steered the frame to the engine. The source addresses and ports are kept for
replies. A frame that fails a check is dropped and counted once per port under
the first failing reason in this order:

====== ============== =========================================================
Code   Reason         Check
====== ============== =========================================================
1      ``DISABLED``   ``CTRL.ENABLE`` is zero
2      ``TKEEP``      tkeep rule broken
3      ``OVERSIZE``   more beats than headers and ``count`` elements need
4      ``ETH``        EtherType not IPv4 or IPv6, or the frame ends before its
                      payload offset
5      ``IP``         IP version, IHL, fragmentation or protocol
6      ``IP_CSUM``    IPv4 header checksum
7      ``UDP_PORT``   UDP destination port
8      ``LENGTH``     lengths disagree
9      ``HEADER``     aggregation header field out of range
10     ``UDP_CSUM``   UDP checksum
====== ============== =========================================================

An oversize frame is taken in at full rate to its ``tlast`` and never blocks its
port. A frame whose header cannot be parsed for ``count`` (an Ethernet or IP
drop) is measured against the largest frame, 17 beats.

The beats a frame needs are capped at 17, so a longer frame is ``OVERSIZE``
whatever its ``count``. For the length and size checks an unknown type code
counts as 4 bytes an element. ``CTRL.ENABLE`` and ``UDP_PORT`` are sampled in the
cycle in which the frame's ``tlast`` is accepted.

Jobs and slots
--------------

A job table entry holds the job's state (free, live or tearing down), its
members, its slot range, its format and its addressing, as listed under
Registers. The job tag of a frame selects the entry directly. A tag of ``JOBS``
or above never matches a live job.

A job owns the slots ``base`` to ``base + range - 1``. A frame of the current
epoch with sequence ``s`` uses slot ``base + (s mod range)``. A frame of the
job's previous epoch uses the previous epoch's base and range, so that a quota
change does not strand a held result. A frame of any older epoch uses the
current mapping.

Epochs (16 bits) and sequences (32 bits) are compared as serial numbers: ``a``
is newer than ``b`` when ``(a - b) mod 2^n`` is between 1 and ``2^(n-1) - 1``.
An epoch exactly 2^15 from the job's is neither newer nor older, so rows 4 and 7
of the decision table do not apply to it.

Slot rounds and the two copies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each slot has two result copies. It holds the job tag of its owner, an
accumulating round and a held round:

- The accumulating round has an epoch, a sequence, the bitmap of ranks seen so
  far, their count, its copy and whether it is open.
- The held round has an epoch, a sequence, a copy, a state (none, done or
  partial-sent) and a result-ready bit.

A slot is invalid after reset and after it is released. An invalid slot is free
and behaves as if both rounds were empty.

A round starts in the copy that does not hold the held round. When its count
reaches the number of members, the round completes: it becomes the held round,
and the older held round is freed, because every member has now contributed to
the newer round and so has received the older result. The held round's
result-ready bit is set once every line of the round has been written, and a
result frame or partial is sent then (see Egress frames).

Decision table
~~~~~~~~~~~~~~

Every frame that passes the ingress checks is decided by the first row that it
matches. "Held round matches" means the slot's job tag is the frame's, and the
held round's epoch and sequence are the frame's. "Counted" names the per-job
counter that the decision increments (see Counters). A frame with a tag of
``JOBS`` or above is counted nowhere but in ``NACKS_SENT`` of no job, which the
block does not keep.

==== =============================================== =============================================== ============
Row  Frame                                           Action                                          Counted
==== =============================================== =============================================== ============
1    ``NACK`` set                                    On a live inner-node job whose held round has   ``DROPS``
                                                     that sequence in partial-sent: store the NACK's (or
                                                     epoch as the parent epoch and resend the        ``REPLAYS``)
                                                     partial up with it. Otherwise drop. Never
                                                     answered.
2    ``RESULT`` set                                  On a live inner-node job whose held round (same ``FRAMES``
                                                     job tag) has that sequence, is partial-sent and (or
                                                     result-ready, and whose count is the round's:   ``DROPS``)
                                                     overwrite the held copy with the frame, the
                                                     state becomes done, result-ready is cleared
                                                     until the overwrite's lines are written, and
                                                     the result goes down to the job's group.
                                                     Otherwise drop. Never answered, and its epoch
                                                     is not compared.
3    no live job (free, tearing down, tag too large) NACK ``NO_JOB``                                 ``NACKS``
4    epoch newer than the job's                      drop                                            ``DROPS``
5    held round matches, result-ready                replay the held copy to the sender, or on an    ``REPLAYS``
                                                     inner node in partial-sent resend the partial
                                                     up
6    held round matches, not result-ready            duplicate, drop                                 ``DUPLICATES``
7    epoch older than the job's                      NACK ``RESULT_LOST`` if the slot's held round   ``NACKS``
                                                     belongs to this job and its sequence is newer
                                                     than the frame's, otherwise NACK
                                                     ``STALE_EPOCH`` with the current epoch
8    rank not a member, or type, operation or count  drop                                            ``DROPS``
     not the job's
9    accumulating round of this job, epoch and       duplicate, drop                                 ``DUPLICATES``
     sequence, rank already seen
10   the same, new rank                              accumulate, and complete the round when the     ``FRAMES``
                                                     count reaches the number of members
11   accumulating round of this job and epoch still  drop                                            ``DROPS``
     open with another sequence, or a sequence not
     newer than the newest round of this job and
     epoch in the slot
12   anything else                                   start a new round in the free copy with this    ``FRAMES``
                                                     frame as its first member
==== =============================================== =============================================== ============

Notes on the table:

- The type check of row 8 accepts a frame whose type is the job's input type, or
  ``FIX32`` when the job's operation is ``EXACT``. A result frame (row 2) is
  converted according to its own type.
- Row 12 covers an invalid slot, a slot of another job or of an older epoch, an
  idle slot, and the next round of a slot whose accumulating round has
  completed. The new round takes the slot for this job, and an older round of
  another job or epoch in it is abandoned.
- A member may send chunk ``s + range`` only after it has received the result of
  chunk ``s``. After an epoch change a member first resolves every chunk of the
  old epoch (by a replay or a NACK) before it sends in the new epoch. After the
  sequence wraps, a member receives every outstanding result before it sends
  sequence 0. The block relies on these rules and does not check them.
- A ``STALE_EPOCH`` NACK tells the member to send the chunk again in the carried
  epoch. A ``RESULT_LOST`` NACK tells it that the result is gone and the step
  must be restarted by the application.
- Rows 1 and 2 use the job selected by the frame's tag, like every other row.
  A parent's result frames and NACKs carry the parent job's tag, so an inner-node
  job is given the same tag as its parent's job (``PARENT_TAG`` equal to its own
  tag). A dropped NACK or result frame is counted in ``DROPS`` of the job with
  its tag, live or not, when the tag is below ``JOBS``.
- A NACK of row 1 that finds the partial-sent round not yet result-ready only
  stores the parent epoch and is counted in ``DROPS``. The partial, still to be
  sent, carries the new epoch.
- Result and NACK frames are mapped to a slot with the job's current base and
  range, because their epoch is the parent's.
- A contribution's ERROR and SAT flags join its round's flags.
- An overwrite (row 2) takes the frame's ``ERROR`` and ``SAT`` flags, together
  with any saturation of its own conversion, as the round's flags. The round
  leaves partial-sent, so its partial or a resend-up that still waits to be built
  fails the build-start check (see Egress frames) and is discarded.
- The decision for a frame uses the job table entry as it was at one instant
  while the frame was decided. A commit of the same job in the same cycle is
  either wholly seen or wholly not seen, and which one is free.

Timeouts
~~~~~~~~

Time is counted in units of 4,096 cycles from cycle 0. The age of an open
accumulating round is the number of whole units since the unit in which its
first contribution was decided. A round whose age exceeds its job's ``TIMEOUT``
units is reported once. A report increments the job's ``TIMEOUTS`` counter,
pushes an entry (job, slot) into the timeout event queue and sets
``INT_STATUS.TIMEOUT``. A ``TIMEOUT`` of zero disables aging for the job.

The block checks each slot at least once every ``SLOTS`` cycles in which
admission leaves the slot tracker idle. A check reports the slot's round only if
the round is still open and its age exceeds ``TIMEOUT``, so the report comes
some time after the age first exceeds ``TIMEOUT``, and later under full load. A
reported round stays open. A round closes when it completes, when a new round
replaces it, or when its slot is freed by a teardown or a release. Its report
follows from when it closes:

- A round that closes before its age exceeds ``TIMEOUT`` is never reported.
- A round that is still open when the check reaches its slot after its age has
  exceeded ``TIMEOUT`` is reported.
- A round that closes after its age has exceeded ``TIMEOUT``, but before the
  check has reached its slot, may be reported once or not at all. The counter,
  the event queue and the interrupt bit agree on which.

The event queue holds 16 entries. An event that finds it full is not queued and
is counted in ``TIMEOUT_LOST``, even when a ``TIMEOUT_POP`` takes effect in the
same cycle. It still counts in ``TIMEOUTS`` and sets ``INT_STATUS.TIMEOUT``.

Groups and arithmetic
---------------------

The result of a round is fixed by what is seen at the ingress ports, so that the
model can predict every bit.

Admission order
~~~~~~~~~~~~~~~

Frames are decided in the order in which their ``tlast`` beats were accepted.
Frames whose ``tlast`` was accepted in the same cycle are decided in ascending
port order.

A frame is checked and decided at most 64 cycles after its ``tlast`` was
accepted, or one cycle after the frame decided before it, whichever is later.
The port's drop counter of a dropped frame, and the job counter that a decision
increments, count the frame when it is decided, not when its ``tlast`` is
accepted. A counter read accepted in between may or may not include it.

Groups
~~~~~~

Cycles are counted from cycle 0 (the first cycle after reset) and cut into
windows of five cycles, so window ``w`` holds cycles ``5w`` to ``5w + 4``. A
frame belongs to the window that holds the cycle in which its ``tlast`` was
accepted, not the later cycle in which it is decided. A group is a set of
contributions to one slot round, taken in admission order:

- A frame that starts a round (row 12) or overwrites a copy (row 2) opens a new
  group.
- A frame that accumulates (row 10) joins the round's newest group if that group
  was opened in the same window and holds no frame from the same port.
  Otherwise it opens a new group.
- A frame that contributes nothing (a duplicate, a late or stale frame, a drop)
  neither joins nor closes a group.

A group's value is the sum of its members in a fixed shape,
``((port 0 + port 1) + (port 2 + port 3))``, where an absent member passes its
partner through unchanged. A single member is its own value, and two members are
one add, whichever ports they use. For ``MIN`` and ``MAX`` the shape applies
with the minimum or maximum instead of the sum, and the result does not depend on
it.

Each element of a round is the first group's value, then each later group added
in admission order, with one rounding per add. The same holds for every line of
the slot, and lines do not interact.

Arithmetic
~~~~~~~~~~

- FP32 add rounds to nearest even, keeps subnormal inputs and results, overflows
  to infinity, and returns the canonical quiet NaN 0x7FC00000 for any NaN
  result. ``x + (-x)`` is +0, and ``(-0) + (-0)`` is -0.
- FP32 minimum and maximum follow IEEE 754-2019 ``minimum`` and ``maximum``: a
  NaN operand gives 0x7FC00000, and -0 is below +0. They are order-free.
- BF16 and FP16 inputs widen to FP32 exactly. A NaN input of any floating-point
  type becomes 0x7FC00000 when it is converted, so a single-member round of a
  NaN returns the canonical NaN.
- ``INT32`` sum is two's complement modulo 2^32, and ``INT32`` minimum and
  maximum are signed. They are order-free.
- Results convert to the output type of their round's format (see Egress
  frames): FP32 unchanged, BF16 and FP16 by round to nearest even with overflow
  to infinity, subnormals kept, and the canonical NaN (0x7FC0 for BF16, 0x7E00
  for FP16). ``INT32`` results stay ``INT32``.

Exact mode
~~~~~~~~~~

A job with operation ``EXACT`` takes FP32, BF16 or FP16 inputs and an 8-bit
signed ``SCALE``. Each element ``x`` converts to the integer nearest to
``x * 2^SCALE`` (ties to even), saturated to the 26-bit signed range -2^25 to
2^25 - 1. An infinity saturates to the end of the range on its side, and a NaN
converts to zero. A saturation, an infinity and a NaN each set the round's
``SAT`` flag.

Sixty-four terms in this range fit 32 bits, so the sum is an integer add and
does not depend on order or grouping. An add whose signed result overflows 32
bits, which can only happen when partials of a tree hold more than 64 leaf terms,
saturates to the end of the range and sets ``SAT``. Saturating adds follow the
group shape and order of the Groups section, so a round in which an add
saturates can depend on them (``FIX32`` inputs 0x7FFFFF00, 0x200 and -0x200
from ports 0, 1 and 2 give 0x7FFFFDFF with ``SAT``, and 0x7FFFFF00 without it if
the last two swap ports). ``SAT`` is sticky for the
round and every frame that carries the round carries it.

A ``FIX32`` element is already fixed point and is not converted. Partials sent
up to a parent always carry ``FIX32``. Result frames carry the output type of
their round's format: ``FIX32`` when the job's members are switches, or FP32,
BF16 or FP16 for leaf workers, converted from the fixed value ``v`` to
``v * 2^-SCALE`` with the round's ``SCALE``, rounded once to nearest even.

Poisoned rounds
~~~~~~~~~~~~~~~

Each accumulator word of two lanes (64 bits) is protected by SECDED. A line is
read when a group other than the round's first adds to it, and when a replay or
resend-up is built from a held copy. A result or partial is built either from
the lines as they are written or from a read of them while it waits, and which
one is free.

A single-bit error found by a read is corrected in the data read. Each line read
with one is counted in ``ECC_CORRECTED`` and sets ``INT_STATUS.ECC_CORRECTED``.
The corrected word is not written back, so an error in a held copy is counted
again at every read until the line is written. Every write of a line stores
fresh check bits.

An uncorrectable error in a line that a round adds to poisons the round, and
every frame of the round carries ``ERROR`` from then on. A replay or resend-up
that reads a line with an uncorrectable error also carries ``ERROR``. Each line
read with an uncorrectable error is counted in ``ECC_UNCORRECTABLE`` and sets
``INT_STATUS.ECC_UNCORRECTABLE``. The payload of a frame that carries ``ERROR``
is unspecified. An error in a line that a round's first group or an overwrite
(row 2) writes has no effect, because the line is written without being read.

The layout below matters only to a testbench that writes errors into the bank
RAMs. A slot copy is ``L = 512 / LANES`` lines. Lane ``k`` of line ``l`` of copy
``c`` of slot ``s`` holds element ``LANES * l + k`` of the round, and the line
address is ``a = (2s + c) * L + l``. The line is row ``a / BANKS`` of bank
``a mod BANKS``, and bits 0 to 63 of a row all belong to the word of lanes 0 and 1.
Which copy the first round of an invalid slot uses is free.

Egress frames
-------------

The block builds five kinds of frame. Every frame uses the engine's own source
MAC and IP address (``MAC``, ``IPV4`` or ``IPV6``), ``UDP_PORT`` as UDP source
port, an IPv4 identification of zero with Don't Fragment set, and correct IPv4
and UDP checksums.

The block reads ``MAC_LO``, ``MAC_HI``, ``IPV4``, ``IPV6_0`` to ``IPV6_3`` and
``UDP_PORT`` at more than one stage while it builds a frame, and an IPv6
address takes four writes, so a frame built while one of them changes can carry
source fields that do not match its checksums. Software therefore changes them
only while no frame is sent, with ``CTRL.ENABLE`` at 0 and every bit of
``JOB_LIVE`` and ``JOB_DOWN`` clear. A change of ``UDP_PORT`` under traffic is
still defined for the ingress checks, as stated under Ingress checks.

============ =========================== ================================ =================== ==================
Kind         When                        Destination                      Header fields       Payload
============ =========================== ================================ =================== ==================
result       a root round's lines are    the job's group template,        ``RESULT``, rank 0  the round in the
             written, or an inner node's multicast to ``GROUP``                               output type
             overwrite is written
partial      an inner node's round is    the job's parent template,       ``PARTIAL``, parent the round (FIX32
             written                     unicast to ``PARENT_PORT``       tag, parent epoch,  in exact mode,
                                                                          parent rank         else output type)
replay       row 5 on a done round       the requester                    ``RESULT``,         the held round
                                                                          ``REPLAY``, the
                                                                          request's rank
resend-up    row 1 or row 5 on a         the job's parent template        as a partial        the held round
             partial-sent round
NACK         rows 3 and 7                the requester                    ``NACK``, reason,   none
                                                                          request's rank and
                                                                          sequence, count 0
============ =========================== ================================ =================== ==================

A result, partial, replay or resend-up carries the job tag, epoch and sequence of
the round (for a partial and a resend-up, the parent's tag and the job's parent
epoch as it stands when the frame starts to be built), the output type
(``FIX32`` for a partial or resend-up in exact mode), operation and element
count of the round's format, and the round's ``ERROR`` and ``SAT`` flags.

The format of a round is the output type, operation, ``COUNT`` and ``SCALE``
that the job had in the round's epoch, and its payload is converted with them.
The block keeps the format with the round for as long as it holds the round.
Every frame that carries a round is built in the round's format, whatever
commits came since: a result or partial that waits through a MODIFY, and a
replay or resend-up of a held round of any older epoch, carry the round as its
members received it or would have received it.

A NACK carries the request's tag, type, operation and sequence, and the job's
current epoch for ``STALE_EPOCH`` or the request's epoch otherwise. Replies and
NACKs use DSCP 0 and a TTL or hop limit of 64. The ECN bits are zero, and every
IPv6 frame has flow label 0.

The group and parent templates give the destination MAC, IP address and UDP
port, the IP version, the optional 802.1Q TCI, the DSCP and the TTL or hop
limit. A reply goes back to the requester's source MAC, IP address and UDP port,
in the requester's encapsulation (IP version and 802.1Q TCI), with ``tuser``
[7:0] set to the request's ingress ``tuser`` [7:0]. A resend-up is addressed like
a partial.

A port has at most one result or partial of each job waiting for a slot. When a
newer round of the slot completes while the job's frame waits, the newer frame
takes its place and the older one is discarded and counted in the job's
``DISCARDS``. A frame of a job that has since lost the slot is never sent. It is
discarded and counted in its own job's ``DISCARDS``, at the latest when it would
start to be built, and when that happens is free. It never costs a later owner
of the slot a frame, however often the slot changes owner while the port holds,
though a later owner's frame may wait on the port until it has been discarded. A replay,
resend-up or NACK waits in a pool of 32 reply descriptors. A reply that finds
the pool full is dropped and counted in ``REPLY_DROPS``. A descriptor leaves the
pool when its frame starts to be built, and a port has at most 16 frames that
have started to be built and are not yet wholly sent or discarded. A frame that
has passed its check is always sent whole, even when its job is torn down.
Before a waiting result, partial, replay or resend-up is built, the block checks
that the slot still holds that round of that job, that it is result-ready, and
that it is partial-sent for a partial or resend-up and done for a result or
replay. A descriptor that fails the check is discarded and counted in the job's
``DISCARDS``.

Results, partials and resend-ups leave on the job's ``OUT_PORT``, and replays
and NACKs on the egress port of the request's ingress port.

Frame order on one port
~~~~~~~~~~~~~~~~~~~~~~~

The order of frames on one egress port is free, also between two results or
partials of one job, except that frames start by the deficit round robin below.
A result built from its lines as they are written may leave ahead of one that
completed earlier and is built from a read. How long a frame may wait is bounded
by the latency and back-to-back rules of Performance, which hold whatever the
order.

A frame waits on a port from its round done record or reply until it starts to
be built. Its length is its byte count on the egress bus in its round's format,
with the header of the job's ``SH_ENCAP`` as it stands when the frame begins to
wait. A header is 66 bytes, plus 4 with 802.1Q and plus 20 for IPv6.

=========== ====================================================================
Frame       Length
=========== ====================================================================
result      the header of ``SH_ENCAP``, then the round's ``COUNT`` elements of
            its output type
partial,    the header of ``SH_ENCAP``, then the round's ``COUNT`` elements of
resend-up   its output type, or of ``FIX32`` when its operation is ``EXACT``
replay      the requester's header, then the round's ``COUNT`` elements of its
            output type
NACK        the requester's header alone
=========== ====================================================================

A frame is charged the length it had when it began to wait. A frame that takes
the place of an older frame of its slot is charged the older frame's length.
When a frame starts to be built, its length is computed again in the same way.
If the two differ, because a commit changed the job's ``SH_ENCAP`` in between,
the frame is discarded: it reads no lines, is never sent, and is counted in the
job's ``DISCARDS``. A commit that changes the format leaves the length of
every waiting frame as it was. A NACK's length depends only on its request, so a NACK is never
discarded this way. A frame whose job is committed with such a change between the
frame's trigger and its first beat is either sent, built with one of the two
encapsulations, or discarded, and which one is free.

Each port serves classes by deficit round robin. Every job is a class, and the
NACKs whose tag is ``JOBS`` or above form one more class of their own, so they
never spend a job's deficit. A class is backlogged on a port while one of its
frames waits there. The rules are:

- A class that becomes backlogged joins the end of the port's active list with
  a deficit of zero.
- The class at the head of the list takes a turn. Its credit is added to its
  deficit, and it starts its waiting frames one by one while its deficit is at
  least the length of its next frame. Each frame's length is subtracted as it
  starts. The first frame of a turn always starts, and if its length exceeds the
  deficit, the deficit becomes zero.
- When the turn ends, a class that is still backlogged goes to the end of the
  list and keeps its deficit. A class that is no longer backlogged leaves the
  list and loses its deficit.
- A job's credit is its ``QUANTUM``, raised to ``90 + 4 * COUNT`` where it is
  smaller. That is the longest frame of the job's current format. A job whose
  ``QUANTUM`` is zero has a credit of zero and starts exactly one frame a turn.
  The class of NACKs without a job has a credit of 90 bytes, the longest NACK.

The first-frame rule matters only for a frame longer than its class's credit,
which needs a commit while the frame waited, or a frame of an earlier epoch's
round after a commit that shortened the job's frames. Because every turn starts
a frame, a port never leaves a cycle idle for want of credit, whatever quanta
software writes.

Let classes A and B, with non-zero credits ``CA`` and ``CB``, both be backlogged
on a port throughout an interval in which neither job is committed, and let
``M`` be the longest frame of either class. For this bound a frame keeps its
class backlogged only from the fourth cycle after its round done record, or
after its reply leaves the port's reply queue, until the scheduler picks it,
which is at most four frames of the port before it starts. A reply waits in the
reply queue while round done records for the port arrive back to back. A frame
that waits for a frame of its slot's earlier owner to be discarded (see Egress
frames) does not keep its class backlogged until it has joined the class's
frames on the port, some time after that discard. The charges of the frames of each
class that start in the interval, divided by its credit, must differ by at most
``3 + M / CA + M / CB``. A class whose credit is zero counts each of its frames
as a charge of 1 and has a credit of 1 in this bound. A frame longer than its
class's credit, which only a commit while it waited or a frame of an earlier
epoch's round can be, counts as a charge of one credit. Where ``QUANTUM`` is below
``90 + 4 * COUNT``, the credit is ``90 + 4 * COUNT``, so the job gets the share
of a job with that quantum and not a smaller one. A frame's charge is its length
except for a frame that took the place of an older one.

Because a port holds at most 16 started frames and the scheduler picks at most
four more ahead of their start, a job with more than 20 frames on the port whose
round done record or reply arrived at least four cycles ago and which are not
yet wholly sent is backlogged there. The same bound holds for the bytes that
each class sends, counted from the time both classes are backlogged and the port
has since sent 20 frames, for as long as both stay backlogged.

Reconfiguration
---------------

Software edits the shadow entry and then writes ``CMD``. ``CMD_STATUS.BUSY`` is
set until the command has been decided, which takes at most 64 cycles. A write
of ``CMD`` while it is busy gets SLVERR and has no effect.

========== ==========================================================================
Command    Action
========== ==========================================================================
CREATE     The job must be free. Its range must overlap no slot owned by another job.
           The shadow entry becomes the job's entry, its previous-epoch mapping is
           set equal to the new one, and its counters are cleared.
MODIFY     The job must be live and the shadow epoch newer than its epoch. The range
           check is the same. The old base and range become the previous-epoch
           mapping. Held rounds keep their own format (see Egress frames). Slots
           that leave the job stay owned by it, and replayable, until
           ``max(TIMEOUT, 1)`` time units after the commit, with the ``TIMEOUT``
           that the MODIFY commits, and are then released. A member
           resolves its old-epoch chunks in slots that leave the job within that
           time. While the job stays live and is not modified again, a later frame
           of such a chunk gets ``STALE_EPOCH``, and its result may be lost.
           A MODIFY that changes the base or range while released slots are still
           pending is refused with ``PENDING``. Released slots become free between
           ``max(TIMEOUT, 1)`` and ``max(TIMEOUT, 1) + 1`` units after the commit.
TEARDOWN   The job must be live. It is dead for admission at once, so later frames
           get a ``NO_JOB`` NACK. Its admitted work drains, its waiting results,
           partials, replays and resend-ups are discarded (NACKs are still sent), its slots (and any pending ones) become invalid and
           free, and the job becomes free. ``INT_STATUS.TEARDOWN_DONE`` is set then,
           and from then on ``DISCARDS`` of the job counts every frame that the
           teardown discarded. Every slot is free within 4,096 cycles of the
           command, whatever other jobs send to any port and however many
           TEARDOWN commands were written before it. ``TEARDOWN_DONE`` is one
           bit for every teardown, and ``JOB_DOWN`` tells which have ended.
           Whether a result
           or partial whose round is not yet result-ready when the command takes
           effect is sent, and whether ``DISCARDS`` counts it when it is not, is
           free.
LOAD       Copies the job's entry into the shadow entry with result OK. A free job
           loads its last committed entry, or zeros if it was never created.
========== ==========================================================================

A command takes effect at one cycle between the acceptance of the ``CMD`` write
and ``CMD_DONE``. When several checks fail, the result code is the first of
``BAD_CMD``, ``EXISTS`` or ``NO_JOB``, ``CONFIG``, ``EPOCH``, ``PENDING`` and
``OVERLAP``.

A job owns its slot range while it is live or tearing down, and its pending
slots until they are released. A commit writes the whole entry in one cycle, so
a frame decision never sees a mix of old and new fields. Commits never stall
ingress, admission, the accumulator or egress, and the other jobs' results are
unaffected.

============ ========= ====================================================
Result code  Name      Meaning
============ ========= ====================================================
0            OK        done
1            EXISTS    CREATE of a job that is not free
2            NO_JOB    MODIFY or TEARDOWN of a job that is not live
3            OVERLAP   the range overlaps a slot owned by another job
4            CONFIG    the entry is invalid (see below)
5            EPOCH     MODIFY whose epoch is not newer
6            PENDING   MODIFY of the range while released slots are pending
7            BAD_CMD   unknown opcode or job index of ``JOBS`` or above
============ ========= ====================================================

An entry is invalid when its range is zero, ``base + range`` exceeds ``SLOTS``,
the member bitmap is empty, the count is 0 or above 512, the type or operation
code is unknown, the input type is ``FIX32`` (switches' fixed-point frames are
accepted by every ``EXACT`` job without it), the operation is ``EXACT`` with an
``INT32`` input, the output type does not suit the operation (``INT32`` in and out go
together, ``FIX32`` out only with ``EXACT``), or ``OUT_PORT`` is ``PORTS`` or
above.

Registers
---------

Register offsets are byte addresses. Fields not listed read as zero.

Global
~~~~~~

====== ===================== ==== ========== ==================================================
Offset Name                  Type Reset      Fields
====== ===================== ==== ========== ==================================================
0x0000 ``ID``                RO   0x42424B31
0x0004 ``PARAMS``            RO              [3:0] PORTS, [7:4] BANKS, [15:8] LANES, [27:16] SLOTS
0x0008 ``CTRL``              RW   0          [0] ENABLE
0x000C ``UDP_PORT``          RW   0          [15:0] UDP destination port of aggregation frames
0x0010 ``MAC_LO``            RW   0          engine MAC [31:0]
0x0014 ``MAC_HI``            RW   0          [15:0] engine MAC [47:32]
0x0018 ``IPV4``              RW   0          engine IPv4 address
0x0020 ``IPV6_0``            RW   0          engine IPv6 address [127:96]
0x0024 ``IPV6_1``            RW   0          [95:64]
0x0028 ``IPV6_2``            RW   0          [63:32]
0x002C ``IPV6_3``            RW   0          [31:0]
0x0030 ``INT_STATUS``        W1C  0          interrupt causes, see below
0x0034 ``INT_ENABLE``        RW   0          same bits as ``INT_STATUS``
0x0040 ``CMD``               WO              [2:0] opcode (1 CREATE, 2 MODIFY, 3 TEARDOWN,
                                             4 LOAD), [21:16] job
0x0044 ``CMD_STATUS``        RO   0          [31] BUSY, [21:16] job, [2:0] result code
0x0048 ``JOB_LIVE_LO``       RO   0          bit j: job j is live, jobs 0 to 31
0x004C ``JOB_LIVE_HI``       RO   0          jobs 32 to 63
0x0050 ``JOB_DOWN_LO``       RO   0          bit j: job j is tearing down, jobs 0 to 31
0x0054 ``JOB_DOWN_HI``       RO   0          jobs 32 to 63
0x0060 ``ECC_CORRECTED``     RO   0          line reads with a corrected single-bit error
0x0064 ``ECC_UNCORRECTABLE`` RO   0          line reads with an uncorrectable error
0x0068 ``REPLY_DROPS``       RO   0          replies dropped for a full pool
0x006C ``TIMEOUT_EVENT``     RO   0          [31] VALID, [21:16] job, [10:0] slot of the oldest
                                             event
0x0070 ``TIMEOUT_POP``       WO              removes the oldest event
0x0074 ``TIMEOUT_LOST``      RO   0          events lost to a full queue
====== ===================== ==== ========== ==================================================

``irq`` is high while any bit of ``INT_STATUS & INT_ENABLE`` is set. It follows
the two registers as a read sees them, so it changes in the cycle in which a
write of either one takes effect. A cause bit is set by its event and cleared by
writing 1 to it. An event in the same cycle as the clearing write leaves the bit
set.

===== ====================== ==============================================
Bit   Name                   Set when
===== ====================== ==============================================
0     ``TIMEOUT``            a timeout event is reported
1     ``ECC_CORRECTED``      a single-bit error is corrected
2     ``ECC_UNCORRECTABLE``  an uncorrectable error poisons a round
3     ``TEARDOWN_DONE``      a teardown has freed its last slot
4     ``CMD_DONE``           a command has been decided
5     ``REPLY_DROP``         a reply is dropped for a full pool
===== ====================== ==============================================

Shadow job entry
~~~~~~~~~~~~~~~~

The shadow entry is one set of registers. ``LOAD`` fills it from a job, and
``CREATE`` and ``MODIFY`` copy it into a job.

====== ================= ============================================================
Offset Name              Fields
====== ================= ============================================================
0x0080 ``SH_MEMBERS_LO`` member bitmap [31:0], bit r for rank r
0x0084 ``SH_MEMBERS_HI`` member bitmap [63:32]
0x0088 ``SH_SLOTS``      [10:0] BASE, [26:16] RANGE (1 to ``SLOTS``)
0x008C ``SH_FORMAT``     [3:0] IN_TYPE, [7:4] OP, [11:8] OUT_TYPE, [25:16] COUNT,
                         [29:28] OUT_PORT, [31] INNER (0 root, 1 inner node)
0x0090 ``SH_EPOCH``      [15:0] EPOCH, [31:16] PARENT_EPOCH
0x0094 ``SH_TIMING``     [7:0] SCALE (signed), [31:16] TIMEOUT (units of 4,096
                         cycles)
0x0098 ``SH_PARENT``     [15:0] PARENT_TAG, [21:16] PARENT_RANK, [31:24] PARENT_PORT
                         (switch port, egress ``tuser`` [7:0] of partials)
0x009C ``SH_GROUP``      [15:0] GROUP (multicast group), [31:16] QUANTUM (bytes)
0x00A0 ``SH_ENCAP``      [0] IPV6, [1] VLAN, [7:2] DSCP, [15:8] TTL, [31:16] VLAN TCI
0x00A4 ``SH_GRP_MAC_LO`` group destination MAC [31:0]
0x00A8 ``SH_GRP_MAC_HI`` [15:0] group destination MAC [47:32]
0x00AC ``SH_GRP_IP_0``   group destination IP [127:96] (IPv6)
0x00B0 ``SH_GRP_IP_1``   [95:64]
0x00B4 ``SH_GRP_IP_2``   [63:32]
0x00B8 ``SH_GRP_IP_3``   [31:0], the IPv4 address for IPv4
0x00BC ``SH_GRP_UDP``    [15:0] group destination UDP port
0x00C0 ``SH_PAR_MAC_LO`` parent destination MAC [31:0]
0x00C4 ``SH_PAR_MAC_HI`` [15:0] parent destination MAC [47:32]
0x00C8 ``SH_PAR_IP_0``   parent destination IP [127:96]
0x00CC ``SH_PAR_IP_1``   [95:64]
0x00D0 ``SH_PAR_IP_2``   [63:32]
0x00D4 ``SH_PAR_IP_3``   [31:0], the IPv4 address for IPv4
0x00D8 ``SH_PAR_UDP``    [15:0] parent destination UDP port
====== ================= ============================================================

All shadow registers are read-write and reset to zero. The encapsulation in
``SH_ENCAP`` applies to results and partials. On an inner node the parent's
result frames reach it as members of the parent's group.

Counters
~~~~~~~~

Counters are 32 bits, wrap at 2^32, clear at reset, and are read-only. A counter
read while its events still occur returns a value between the counts at the read
address acceptance and at the read data.

A job's counters also clear when the job is created. The clear falls in the
order of decisions at the CREATE's commit. It removes every count from the
job's life before the CREATE, including that of every frame decided on the
entry before the commit (a ``NO_JOB`` NACK, for example), and keeps every count
that follows from a frame decided on the new entry. A frame decided in the
commit cycle is kept if its decision saw the commit and removed if not. A
counter read accepted after ``CMD_DONE`` of the CREATE includes the clear.

Per-port drop counters are at ``0x0400 + 0x40 * port + 4 * reason`` for the
reason codes 1 to 10 of Ingress checks. The register at
``0x0400 + 0x40 * port + 0x3C`` (``PAYLOAD_PEAK``) holds the highest occupancy of
the port's payload buffer in beats of 128 bytes since reset or since it was last
written, and any write sets it to the current occupancy. The payload of every
frame that passes the ingress checks is held in the buffer, so the peak is at
least one beat once such a frame with elements has been received.

Per-job counters are at ``0x1000 + 0x40 * job + 4 * kind``:

===== ================= =====================================================
Kind  Name              Counts
===== ================= =====================================================
0     ``FRAMES``        contributions admitted (rows 10 and 12) and result
                        frames overwritten (row 2)
1     ``DUPLICATES``    rows 6 and 9
2     ``DROPS``         rows 1, 2, 4, 8 and 11 when the frame is dropped
3     ``REPLAYS``       replays and resend-ups decided (rows 1 and 5)
4     ``NACKS``         NACKs decided (rows 3 and 7), for tags below ``JOBS``
5     ``TIMEOUTS``      timeout events
6     ``RESULTS``       results and partials sent
7     ``DISCARDS``      waiting descriptors discarded by the build-start check, by
                        a length that changed while they waited, by a newer
                        round of their slot, by the loss of their slot, or by
                        a teardown
===== ================= =====================================================

Performance
-----------

These are the block's targets at 575 MHz. They and the decision bound of
Admission order are those of the full-size block.

- Throughput: all four ports carry 400 Gb/s of BF16 contributions of 512
  elements to 16-member groups, with random port-to-slot arrival that includes
  all four ports hitting one line, with no frame dropped and a per-port ingress
  buffer peak under 4 KB.
- Latency: at most 64 cycles from the cycle in which the ``tlast`` of the last
  contribution was accepted (for an inner node's result sent down, the
  ``tlast`` of the parent's result frame) to the first beat of its result or
  partial on ``m_axis``, for every round whose frame is sent. The time that the
  contribution waits for admission is counted. Cycles in which the port
  transfers a beat of another frame are not counted, so a result that waits
  behind other frames gets the time they take and no more. A result alone on
  its port gets no allowance.
- Back-to-back frames: frames that wait for one port leave it back to back,
  whatever their kinds (results, partials, replays, resend-ups and NACKs in any
  mix). The first beat of each follows the last beat of the frame before it with
  no idle cycle, so the port never leaves a cycle idle while a frame waits. A
  frame waits from 64 cycles after the admission cycle of its trigger until its
  first beat. Its trigger is the last contribution of a result or partial, the
  parent's result frame of a result sent down, and the request of a replay,
  resend-up or NACK.
- The admission cycle of a frame is the later of the cycle in which its
  ``tlast`` was accepted and one cycle after the admission cycle of the frame
  ahead of it in admission order (see Admission order), counting every frame of
  every port. It is the frame's ``tlast`` cycle unless the frames ahead of it
  arrived faster than one a cycle, for example two ``tlast`` beats in one cycle
  or four ports that offer short frames back to back.
- The latency and back-to-back rules hold on a port whose ``m_axis_tready`` has
  been high in every cycle since reset. A frame that is discarded (see Egress
  frames) never waits, and a reset ends every wait.
- Admission: one frame a cycle over all ports, whatever the slots and lines that
  the frames address. Frames beyond that rate wait in their ports' buffers, and
  ``s_axis_tready`` holds them off once a buffer or descriptor queue is full.
  Four ports that each offer two-beat frames back to back to one line are
  therefore admitted at one frame a cycle in total. Because a counter read can
  be sampled as late as its read data (see Counters), a rate measured from
  counter reads is timed by the cycles of their read data.
- Reconfiguration: commits on other jobs add no ingress stall cycles and leave
  running jobs bit-exact. A torn-down job's slots are all free within 4,096
  cycles.
