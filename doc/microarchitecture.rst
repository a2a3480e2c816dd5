Bushbuck-INA microarchitecture
==============================

A frame is checked and stored whole in its port's payload buffer, decided
against its job and slot, and then its payload is converted, combined with
same-slot frames of the same five-cycle window, and added line by line into a
banked accumulator. When a round has every member, the completing lines are
taken by the result port's builder as they are written (or the copy is read
back later), converted to the job's output type, framed and sent. Everything
runs on one clock.

::

   s_axis[p] -> bbk_ingress (parser[p], payload buffer[p], merge) -----------+
                    |  descriptors                          payload lines    |
                    v                                                        v
             bbk_slot_tracker --- work items ---> bbk_accumulator (issue, convert, tree, banks)
               ^   |    ^  |                          |          |
    job table -+   |    |  +-- replies --+            | round    | completing lines,
        ^          |    +--- checks --+  |            | done     | re-reads, pins
        |          |                  |  v            v          v
   bbk_reconfig <--+-- clears     bbk_egress (reply pool, scheduler[p], builder[p], buffer[p]) -> m_axis[p]
        ^
   bbk_csr <-> s_axil, irq, counters

The top level, ``bbk_top``, instantiates ``bbk_timebase``, ``bbk_ingress``,
``bbk_slot_tracker``, ``bbk_accumulator``, ``bbk_egress``, ``bbk_job_table``,
``bbk_reconfig`` and ``bbk_csr``, and nothing else. Shared codes, widths and the
packed layouts of descriptors, work items, job entries and templates are in
``rtl/bbk_defs.vh``. Every RAM is a ``bbk_ram_1r1w``.

Module ports use the shared widths, so modules declare their ports after the
include (port names in the header, directions in the body). A bus of ``N``
instances is flattened with instance ``i`` in slice ``[i*W +: W]``.

Sizes
-----

At full size a slot copy is ``512 / LANES`` lines. A line is ``LANES`` lanes of
32 bits. A 16-bit element beat (64 elements) fills one line at ``LANES = 64``,
and a 32-bit line is two beats. With fewer lanes the issue path takes a beat in
``64 / LANES`` slices. The accumulator line address of line ``l`` of copy ``c``
of slot ``s`` is ``(2 * s + c) * LINES + l``, and its bank is that address modulo
``BANKS``.

Time base
---------

``bbk_timebase`` counts cycles from the end of reset. ``now_cycle`` (12 bits,
wrapping) stamps ``tlast`` acceptance for the merge order, ``now_window`` and
``now_phase`` give the five-cycle window without a divider, and ``now_unit``
counts time units of 4,096 cycles for aging and slot release.

Interfaces between units
------------------------

Each channel below moves on ``valid`` and ``ready`` unless it is marked as a
pulse, which the receiver must take in the cycle it is asserted.

Ingress to tracker
~~~~~~~~~~~~~~~~~~

``bbk_ingress`` holds the parsers, the payload buffers and the admission merge.

============================= ===== ============================ =====================================================
Signal                        Dir   Width                        Meaning
============================= ===== ============================ =====================================================
``s_axis_*``                  in    per port                     ingress AXI4-Stream ports
``cfg_enable``                in    1                            ``CTRL.ENABLE``
``cfg_udp_port``              in    16                           ``UDP_PORT``
``now_cycle``, ``now_window`` in                                 time base
``m_desc_valid/ready``        out   1                            merged descriptor, oldest ``tlast`` first, lowest port
                                                                 on a tie
``m_desc_data``               out   ``DESC_W``                   ingress descriptor (``D_*`` layout); a frame that
                                                                 failed a check has ``D_BAD`` set and only frees beats
``m_desc_port``               out   ``PORT_W``                   ingress port
``m_close_valid/ready``       out   1                            every frame of windows up to ``m_close_window`` has been
                                                                 presented; only while no descriptor waits
``m_close_window``            out   ``WINDOW_W``
``pay_rd_en``                 in    ``PORTS``                    payload line read, one a port a cycle
``pay_rd_addr``               in    ``PORTS*BEAT_ADDR_W``        first beat; beats ``addr`` and ``addr + 1`` (mod 64)
``pay_rd_data``               out   ``PORTS*2*BEAT_BITS``        ``PAY_RD_LATENCY`` cycles after ``pay_rd_en``, realigned
                                                                 payload, bytes beyond the frame zero
``pay_free_valid``            in    ``PORTS``                    pulse: release the oldest frame's beats
``pay_free_beats``            in    ``PORTS*NBEATS_W``           its beat count (``D_NBEATS``)
``drop_valid``                out   ``PORTS``                    pulse: a frame failed a check
``drop_reason``               out   ``PORTS*DROP_W``
``pay_level``                 out   ``PORTS*7``                  payload buffer occupancy in beats
============================= ===== ============================ =====================================================

Payload beat ``k`` of a frame holds payload bytes ``128k`` to ``128k + 127``.
Beats of a frame are consecutive in its port's 64-beat circular buffer from
``D_ADDR``. Frames are freed in arrival order, every frame exactly once, bad or
good, so the consumer frees each port's frames in the order that port's
descriptors left the merge.

The descriptor of every frame reaches ``m_desc`` three cycles after its
``tlast`` was accepted when the tracker is ready, whatever the encapsulation and
length. We measured this in the ingress testbench, which takes every descriptor
no earlier, and the bound checker holds each queue push to exactly two cycles
after ``tlast``. The parser gets there as follows:

- Beat 0 is decoded in the cycle after it is accepted: format, header fields,
  the header checks and the IPv4 header sum (as two carry-save words) are
  registered then. Sizes that only a frame of two or more beats needs follow a
  cycle later.
- Every beat is reduced to four 16-bit words by a carry-save tree in ones'
  complement arithmetic, so the carry out of bit 15 wraps into bit 0 and no
  word grows. Beat 0 adds from the pseudo header's addresses on, together with
  the UDP length a second time and the protocol. The frame sum is kept as two
  words.
- In the cycle after that, the last beat's four words and the frame sum are
  compressed to two words. A checksum is correct when these two add to a
  multiple of ``2^16 - 1``, which needs no carry chain: the words are
  complements, or both are all ones, or both are zero. The length checks use a
  carry-free test of ``a + b == k``. The verdict and the descriptor are pushed
  into the port's queue in the same cycle.
- The zero test of the UDP checksum field is registered with the header at
  beat 0, and a zero field is never tested against the frame sum. An IPv6
  frame with a zero field fails ``UDP_CSUM`` from that register alone, because
  its other words can still sum to all ones. An IPv4 frame with a zero field is
  taken unchecked. The verdict gains one OR gate and nothing behind the frame
  sum.
- The beats a frame writes to the payload buffer follow from the beat count,
  the last beat's bytes and the frame's write limit, so ``D_NBEATS`` and
  ``D_ADDR`` are known at the verdict although the tail is written a cycle
  later. The beat index stops at 31 in a long frame, so the count of beats seen
  is one bit wider than the index. A frame of 32 beats or more whose tail
  reaches the payload offset still gets the span it wrote, and the next frame
  of the port starts at the right beat. The bound checker holds the write
  pointer, two cycles after each push, to the descriptor's address plus its
  beat count.
- The byte length that the length checks compare is built from a separate
  10-bit beat number that stops at 1,023. It is exact up to 1,023 beats. A
  longer frame reads at least 130,944 bytes, more than an IP or UDP length can
  state (65,593 bytes at most), so it still fails the length check. Only bit 7
  of the last beat's byte count carries into the beat number, so the next
  number is registered beside the number, and the length is a multiplexer after
  the byte count with no adder. The bound checker compares the length of every
  frame whose last tkeep is a run from byte 0 with its own count of the beats.
- ``cfg_enable`` and ``cfg_udp_port`` are registered in the cycle after
  ``tlast`` is accepted. The register file loads a write at the end of the
  cycle in which it takes effect, so the next cycle is the first in which the
  new value is seen, and a frame whose ``tlast`` meets the write is checked
  against the new value.

The merge keeps a queue with one entry for each cycle in which any port pushed
a descriptor, holding the ports that pushed. Because every push follows its
``tlast`` by the same two cycles, the head entry names the oldest frames, and
its lowest port not yet taken is the next descriptor. ``m_desc`` is driven
straight from that port's queue head, so the merge adds no register and no
compare of stamps.

A close marker is sent only while no descriptor waits, once the open window's
last cycle is three cycles old. A descriptor of a later window closes the open
window in the accumulator by itself. A marker in front of it would take an
admission cycle at every window edge, and four ports offering two-beat frames
would then be decided at 10 frames in 11 cycles instead of one a cycle. The
ingress testbench measures the rate with two-beat frames back to back on all
four ports and every output taken at once, and finds a descriptor in every
cycle in which one is due.

Job table
~~~~~~~~~

``bbk_job_table`` holds ``JOBS`` entries (``J_*`` layout) and templates (``T_*``
layout). Reads return the entry as one snapshot.

========================== ===== ============================ ==========================================================
Signal                     Dir   Width                        Meaning
========================== ===== ============================ ==========================================================
``trk_rd_en``, ``_job``    in    1, ``JOB_W``                 tracker read
``trk_rd_entry``           out   ``JOB_ENTRY_W``              ``JT_RD_LATENCY`` cycles later
``egr_rd_en``, ``_job``    in    ``PORTS``, ``PORTS*JOB_W``   one read port a builder
``egr_rd_entry``           out   ``PORTS*JOB_ENTRY_W``        ``JT_RD_LATENCY`` cycles later
``egr_rd_tpl``             out   ``PORTS*TPL_W``
``egr_pe_job``             in    ``PORTS*JOB_W``              one parent epoch read port a builder, read every cycle
``egr_pe_epoch``           out   ``PORTS*EPOCH_W``            the job's parent epoch ``JT_RD_LATENCY`` cycles later
``cfg_rd_en``, ``_job``    in    1, ``JOB_W``                 reconfiguration read (LOAD)
``cfg_rd_entry``, ``_tpl`` out                                ``JT_RD_LATENCY`` cycles later
``commit_valid``           in    1                            pulse: write a whole entry and template in one cycle
``commit_job``             in    ``JOB_W``
``commit_entry``           in    ``JOB_ENTRY_W``
``commit_tpl``             in    ``TPL_W``
``state_valid``            in    1                            pulse: set one job's state field only
``state_job``, ``state``   in    ``JOB_W``, 2
``pe_valid``               in    1                            pulse: set one job's parent epoch (row 1); a commit or
                                                              state write of the same job landing in the same cycle
                                                              wins
``pe_job``, ``pe_epoch``   in    ``JOB_W``, ``EPOCH_W``
``job_live``               out   ``JOBS``                     state is live
``job_down``               out   ``JOBS``                     state is tearing down
``job_timeout``            out   ``JOBS*TIMEOUT_W``
``job_quantum``            out   ``JOBS*QUANTUM_W``
``job_frame``              out   ``JOBS*JOB_FRAME_W``         header and frame lengths and turn credit of each job
                                                              (``F_*`` layout), flops written with each commit
========================== ===== ============================ ==========================================================

``job_frame`` gives, for each job, the bytes on the egress bus of the header
that ``SH_ENCAP`` gives (``F_HEADER``), of a result (``F_RESULT``) and of a
partial (``F_PARTIAL``) in the current format behind that header, and the turn
credit (``F_CREDIT``). The credit is ``QUANTUM``, raised to ``90 + 4 * COUNT``
where it is smaller, and zero for a quantum of zero. A header is 66 bytes, plus
4 with 802.1Q and 20 for IPv6. The lengths are written in the cycle in which
the commit lands, so a scheduler that reads them sees the entry's own lengths.

The table keeps the current format only. Every round done record and reply
request carries its round's format (``R_FORMAT``, ``Q_FORMAT``), and the
egress builds each frame from that, so an egress read returns the entry as
stored, like the tracker and configuration reads. The builder takes only the
addressing, tags, parent fields and group from it.

Commits and state writes are registered at the table's input and land one cycle
after ``bbk_reconfig`` issues them. The controller's job register fans out to
its own tables, and the table's write decode would otherwise follow it in the
same cycle. A command still takes effect before its ``CMD_DONE``. Parent epoch
writes come straight from a register in the tracker and land in the cycle they
are issued, because a partial reads its parent epoch again three cycles after
its round done record (see Egress). That read has its own port on the parent
epoch flops, a 64:1 multiplexer of 16 bits for each builder, so that it never
competes with the entry reads of the builder's takes. ``job_live`` and ``job_down`` are flops written
beside the state field, not decodes of it, because each bit fans out to the
plan of every accumulator group.

Tracker
~~~~~~~

``bbk_slot_tracker`` takes one descriptor (or close marker) a cycle, reads the
job entry, maps the slot, reads the slot state, decides by the table of the
specification, and writes the slot state back, with back-to-back decisions on
one slot forwarded. The slot is ``base + (seq mod range)``, computed as
``q = (seq * recip) >> 32`` with ``recip = floor(2^32 / range)`` (``J_RECIP``),
``r = seq - q * range``, and one subtraction of ``range`` when ``r >= range``.

A work item leaves eight cycles after its descriptor was accepted, which we
measured in the tracker testbench. The stages are:

============ ================================================================
Stage        Work
============ ================================================================
0 to 2       job table read (``JT_RD_LATENCY``)
2            ``seq * recip`` partial products for both the current and the
             previous mapping, while the epoch compare picks one
3            sum of the picked partial products, quotient estimate
4            ``base + r`` and ``base + r - range`` and the sign of
             ``r - range``, three sums of products side by side, pick the slot
5            slot state read
6            compares of the frame with the slot state
7            decision, written into the output queue
============ ================================================================

The 32-bit serial compares do not fit in the decision's loop with the state
written back one cycle before, so they run a stage ahead. The compare stage
forwards the states written two and three decisions earlier over the RAM word.
The decision just ahead is still being made at that point, so the stage also
compares the frame with that decision's input state, with its accumulating
round taken as a held round, and with its frame. The decision stage picks among
these by what the decision ahead wrote (a new round, a completed round, or
neither), so its loop holds only a few multiplexers and the decision table.
Aging is tested the same way. ``bbk_slot_store`` holds the slot state RAM with
the write and forward registers and the compare stage's pick of the newest
state.

The slot state word is 221 bits. The valid, result-ready, error and saturation
bits of a slot are kept in flops beside it (see below).

================ ==== ==============================================================
Field            Bits Meaning
================ ==== ==============================================================
``S_JOB``        6    owner of the slot
``S_A_EPOCH``    16   accumulating round
``S_A_SEQ``      32
``S_A_BITMAP``   64   ranks seen so far
``S_A_COUNT``    7    number of ranks seen
``S_A_COPY``     1    copy the round accumulates in
``S_A_OPEN``     1    the round still takes members
``S_A_START``    16   time unit of the first member
``S_A_REPORTED`` 1    the round's timeout has been reported
``S_H_FORMAT``   26   format of the held round (``FMT_*`` layout)
``S_H_EPOCH``    16   held round
``S_H_SEQ``      32
``S_H_COPY``     1    copy that holds the round
``S_H_STATE``    2    none, done or partial-sent (``HELD_*``)
================ ==== ==============================================================

The held round keeps its format, the operation, output type, ``COUNT`` and
``SCALE`` that the job had in the round's epoch, for as long as the slot holds
the round. Row 7 NACKs every older epoch before a round can open or complete,
so rounds open and complete only in the job's current epoch, and the decision
that completes a round writes the entry's format into ``S_H_FORMAT``. The
format is data beside the held epoch and sequence and adds no compare to the
decision loop. Row 2 compares the
parent's count with the held ``COUNT``, and that compare is made in the compare
stage like the others: against the RAM word, against the input state of the
decision ahead, and against that decision's job ``COUNT`` for a round it
completes.

``bbk_slot_issue`` takes the decision stage's result: it builds the work item
and the reply request, registers the counter event, timeout report and parent
epoch write, and holds the output queue with its credits and busy counts.
The head of the output queue is a register of its own in front of a 15-entry
flop queue, so ``m_work_*`` and ``m_close_*`` leave from flops. A decision
still reaches the head in the cycle after it is pushed.

Build-start checks do not enter the pipeline, so a check never takes an
admission cycle and descriptors keep their one-a-cycle pace while builders
check. One check a cycle is accepted, by round robin over the ports, beside a
descriptor or close marker. ``bbk_slot_check`` answers it from its own read
path:

======= ===================================================================
Cycle   Work
======= ===================================================================
0       check accepted, request registered
1       read of the held-round copy
2       forward and compare, flag read, answer registered
3       ``chk_resp_valid`` and the answer fields
======= ===================================================================

The held-round copy is a 1R1W RAM of ``SLOTS`` words that holds the job and
the held round's epoch, sequence, copy and state of each slot state word (57
bits). A check does not need the format. It is written with
the same word, address and cycle as the slot state RAM. As in the slot store,
the check forwards the write register (the decision of the cycle before) and
the forward register (the decision two cycles before, whose RAM write meets
the read). The valid, result-ready, error and saturation bits come from a
second read port of the flag flops in cycle 2.

============================ ===== ============================ ==========================================================
Signal                       Dir   Width                        Meaning
============================ ===== ============================ ==========================================================
``s_desc_*``, ``s_close_*``  in                                 from the merge
``trk_rd_*``, ``pe_*``       out                                job table
``m_work_valid/ready``       out   1                            work item (``W_*`` layout), in decision order
``m_work_data``              out   ``WORK_ITEM_W``              every descriptor yields one item (``WORK_FREE`` when
                                                                its frame contributes nothing)
``m_close_valid/ready``      out   1                            close marker, in order with work items, never together
``m_close_window``           out   ``WINDOW_W``
``done_valid``               in    1                            pulse: round done record (``R_*`` layout); sets
``done_data``                in    ``DONE_W``                   result-ready and keeps the round's flags
``chk_valid/ready``          in    ``PORTS``                    build-start check from builder ``p``
``chk_slot``                 in    ``PORTS*SLOT_W``
``chk_job``                  in    ``PORTS*JOB_W``
``chk_epoch``                in    ``PORTS*EPOCH_W``
``chk_seq``                  in    ``PORTS*SEQ_W``
``chk_resp_valid``           out   ``PORTS``                    pulse: check answer
``chk_ok``                   out   ``PORTS``                    held round matches and is result-ready
``chk_copy``                 out   ``PORTS``
``chk_flags``                out   ``PORTS*2``                  [0] error, [1] saturation of the held round
``chk_partial``              out   ``PORTS``                    held round is partial-sent
``m_reply_valid``            out   1                            pulse: reply request (``Q_*`` layout), one a cycle at
``m_reply_data``             out   ``REPLY_W``                  most
``m_stat_valid``             out   1                            pulse: per-job counter event of a decision
``m_stat_job``, ``_kind``    out   ``JOB_W``, ``STAT_W``
``m_timeout_valid``          out   1                            pulse: a round timed out
``m_timeout_job``, ``_slot`` out   ``JOB_W``, ``SLOT_W``
``job_timeout``              in    ``JOBS*TIMEOUT_W``
``now_unit``                 in    ``UNIT_W``
``clr_valid``                in    1                            pulse: invalidate slots ``base`` to ``base + range - 1``
``clr_base``, ``clr_range``  in    ``SLOT_W``, ``RANGE_W``
``clr_done``                 out   1                            pulse: the last clear has taken effect
``job_busy``                 out   ``JOBS``                     the job has descriptors inside the tracker
============================ ===== ============================ ==========================================================

Result-ready bits are kept in flops beside the valid bits, never in the slot
state RAM. Round done, completion and row 2 write them, and the decide stage
and the check read them, so a decision that read the slot word before a round
done can never write back a stale bit (the protocol model's counterexample
CE-2).

A check accepted in cycle ``c`` sees every decision made up to cycle ``c + 1``
and no later one, so it has a fixed place in the decision order. The result
pipeline raises the pin of a re-read no later than its check request, so a
first write or overwrite into the checked copy that is decided after the check
always sees the pin (see Egress).

Work items carry the frame's ``ERROR`` and ``SAT`` flags (``W_ERROR``,
``W_SAT``), which join the flags of the frame's round (see Accumulator).

Every work item carries the format of its round (``W_OP``, ``W_OUT_TYPE``,
``W_COUNT`` and ``W_SCALE``). That is the entry's format, except in an
overwrite, which carries the held round's. A replay or resend-up carries the
held round's format in ``Q_FORMAT`` of its reply request, and a NACK carries
zero there.

Accumulator
~~~~~~~~~~~

``bbk_accumulator`` forms groups from work items over the five-cycle windows,
issues them under the bank, tree and same-line rules, converts, adds and writes,
and raises round done. Its parts are the scheduler (``bbk_acc_sched``), the
payload line slice and input converters (``bbk_acc_payload``), the pre-add tree
(``bbk_acc_tree``), one ``bbk_acc_bank`` a bank with its lane ALUs, the payload
release (``bbk_acc_free``) and round done (``bbk_acc_done``).

============================ ===== ============================ ==========================================================
Signal                       Dir   Width                        Meaning
============================ ===== ============================ ==========================================================
``s_work_*``, ``s_close_*``  in                                 from the tracker
``pay_rd_*``, ``pay_free_*`` out                                payload buffers
``job_down``                 in    ``JOBS``                     a waiting group of a job in teardown is discarded, its
                                                                payload freed
``m_done_valid``             out   1                            pulse: round done (``R_*`` layout), to the tracker and to
``m_done_data``              out   ``DONE_W``                   the egress of ``R_OUT_PORT``
``rsv_valid``                out   ``PORTS``                    pulse: request for a buffer frame of port ``p``,
                                                                ``RSV_AT`` cycles after the issue of a completing group
``rsv_data``                 out   ``PORTS*DONE_W``             the round (flags not yet final)
``rsv_grant``                in    ``PORTS``                    pulse, one cycle after ``rsv_valid``: the port took a
                                                                buffer frame for the request
``rsv_frame``                in    ``PORTS*CTX_W``              the buffer frame taken, with ``rsv_grant``
``dl_valid``                 out   ``PORTS``                    pulse: a completing line as the bank writes it
``dl_ctx``                   out   ``PORTS*CTX_W``              the buffer frame that takes the line
``dl_line``                  out   ``PORTS*LINE_IDX_W``
``dl_data``                  out   ``PORTS*LINE_W``
``rr_valid/ready``           in    ``PORTS``                    builder re-read of one line, a request of this cycle
                                                                only: ``rr_ready`` grants it, and after a refusal the
                                                                port may ask for another line or none (see Bank read
                                                                slots)
``rr_slot``, ``rr_copy``     in    ``PORTS*SLOT_W``, ``PORTS``
``rr_line``                  in    ``PORTS*LINE_IDX_W``
``rr_owned``                 in    ``PORTS``                    the request is on the bank that its port owns this cycle
``rr_data_valid``            out   ``PORTS``                    the line, corrected, in request order, seven cycles
                                                                after the grant
``rr_data``                  out   ``PORTS*LINE_W``
``rr_err``                   out   ``PORTS``                    uncorrectable error in this line
``pin_valid``                in    ``PORTS*PINS``               pin ``i`` of builder ``p`` (bit ``PINS*p + i``) names a
``pin_slot``, ``pin_copy``   in    ``PORTS*PINS*SLOT_W``,       copy being read; a first write or overwrite into it
                                   ``PORTS*PINS``               waits
``ecc_corrected``            out   3                            lines read with a corrected word this cycle
``ecc_uncorrectable``        out   3                            lines read with an uncorrectable word this cycle
``job_busy``                 out   ``JOBS``                     the job has groups waiting or in flight
============================ ===== ============================ ==========================================================

A group keeps the ``W_ERROR`` and ``W_SAT`` of its members' work items, ORed
as they join, and every line that the group writes carries them beside the
line's own saturation and uncorrectable error. The round flags of a copy
restart at the first line write of each round with the flags of that write,
and every later write of the round adds its own. A round's first frame, a
frame that joins a group and a later group all reach the round flags this
way, and an overwrite's round starts from the flags of the parent's frame.

A group's record takes the format of the round from its work items, and the
completing item writes it again, so every round done record, direct or queued,
and every frame request carries the format that its round was accumulated in
(``R_FORMAT``, ``FMT_*`` layout). The accumulator itself converts with
``W_OP`` and ``W_SCALE`` of the item that opens each group.

Every buffer frame of an egress port is a build context. A completing group
asks its result port for a buffer frame ``RSV_AT`` (19) cycles after it issues
its first line, and the port answers in the next cycle with the frame it took
or with no grant. A granted round is direct. Its completion record keeps the
frame, every line of the round leaves on ``dl_*`` with ``dl_ctx`` set to that
frame, and ``m_done`` follows the round's last ``dl_valid`` with ``R_DIRECT``
set and ``R_CTX`` naming the frame. A round with no grant is queued by the
egress of its result port on ``m_done``. The request waits until
``RSV_AT`` because a buffer frame taken at issue would hold no line for the
23 cycles to the first write, and one-beat results at one a cycle would then
need 32 frames a port (see Buffer frame count).

The accumulator keeps no busy bit for a context. The frame is named by the
port, the request by the completion record that the group took at its start,
and at most one group starts a cycle, so at most one request is outstanding
in the whole accumulator. The request register holds its record index and
port for the cycle of the request, and the grant register for the cycle of
the answer. ``bbk_acc_done`` holds the delay line, both registers and, beside
each completion record, its direct bit and frame (``CTX_W`` = 4 bits).

============ ===================================================================
Cycle        Reservation of a group that issues line 0 in cycle ``I``
============ ===================================================================
``I``        registered issue of line 0, completion record ``r`` allocated, and
             ``(valid, r)`` enters the reservation delay line
``I + 18``   the delay line reaches its end, and record ``r`` and its result
             port ``p`` are selected
``I + 19``   ``rsv_valid[p]`` and ``rsv_data`` (registered from record ``r``),
             and ``r`` and ``p`` in the request register. The port takes a
             frame in this cycle if one is free.
``I + 20``   ``rsv_grant[p]`` and ``rsv_frame[p]``, and ``r`` and ``p`` in the
             grant register. Record ``r`` registers its direct bit and its
             frame at the end of the cycle.
``I + 23``   the earliest write of a line of the round, which reads the direct
             bit and the frame of the record
``I + 24``   the earliest ``dl_valid`` of the round
============ ===================================================================

The direct bit is final two cycles before the first write can read it. A
request whose port is in reset gets no grant, so the round is queued and its
round done record is dropped by the port in reset. A group of a job that is
torn down after its start still makes its request, because it issues all its
lines, and the purge waits for its frame as for any taken frame.

Lines of two direct rounds of one port can interleave, because groups of
different slots issue together. The scheduler therefore issues at most one line
a cycle from the groups on the direct channel of one result port, whether they
will be granted or not, because the grant is not known at issue. A completing
group starts on the channel unless a started group on it has more than one
line left. Otherwise it starts at once without the channel, makes no request
and is queued. No group waits for a channel, because a waiting group holds
back the younger groups of its member ports, and rounds that complete faster
than one line a cycle on one port then filled the group table and held off
admission (design review F19).

A group whose completing contribution has arrived
is closed at once, because no later contribution can join its round. A group is
also closed when a younger group of its slot and copy is opened, because only the
newest group of a copy can be joined. Otherwise it stays open until its window
closes. Under a backlog of admitted frames a window's work items reach the
scheduler well after the window itself, so a replaced group would otherwise wait
for the last item of its window before it could start.

Issue scheduler
^^^^^^^^^^^^^^^

The scheduler decides over two cycles. In cycle ``t`` the plan stage reads the
group table and works out, for every group, the banks it may take in cycle
``t + 1`` and the two groups that may start then. In cycle ``t + 1`` the issue
stage corrects that plan for what cycle ``t`` issued, arbitrates banks and
result ports by age, starts at most one group, and registers the issue outputs
as before. Both stages run every cycle, so every cycle issues from a plan made
one cycle earlier, and up to one line a bank issues each cycle.

=================== ==========================================================
Module              Contents
=================== ==========================================================
``bbk_acc_sched``   the four parts below and their wiring
``bbk_acc_groups``  work items into groups, the 24-entry group table and its
                    updates
``bbk_acc_plan``    plan stage and the plan registers
``bbk_acc_issue``   issue stage: start choice, bank and result port
                    arbitration
``bbk_acc_route``   the winners' lines to the payload ports, tree and banks,
                    the issue history and the registered issue outputs
``bbk_acc_fields``  inside ``bbk_acc_route``: each group's line on the bank
                    it wants, the line's element count and the group's tree use
=================== ==========================================================

Registered state
""""""""""""""""

- Group table, one entry a group: valid, open, newest, started, complete,
  kind, member ports with their payload addresses and free tokens, slot and
  copy, job, the element type of each member's frame, the ORed ``ERROR`` and
  ``SAT`` of the members' frames, mode, scale, line count, elements in the last
  line, lines left, the next line to issue on each bank, the preferred bank, the round record, the record
  index, the channel flag (started on its result port's direct channel), and
  the matrices ``older[g][h]`` (``h`` was in the
  table when ``g`` was formed) and ``dep[g][h]`` (``h`` is older and of the same
  slot and copy).
- Plan registers: for each group a first and a second bank with a valid bit
  each, and two start candidates (one-hot over the table), each with its ports,
  its result port, whether it is complete and whether its job is tearing
  down.
- Issue stage: the bank each group issued on in the previous cycle
  (``last[g]``).
- Issue history: for each bank, one entry for each of the last three cycles,
  holding the address written in that cycle. The history shifts every cycle,
  and an entry is empty when the bank took no update in its cycle (an idle bank
  or a re-read), so an address stays in it for the three cycles after its
  issue whatever the bank does.

Plan stage
""""""""""

The plan of cycle ``t`` reads the table as registered at ``t``. It reads the
fields that the issue stage writes (started, next lines, lines left, preferred
bank, and the valid bit that a retiring group clears) without cycle ``t``'s
issue, and it takes cycle ``t``'s work item and close marker into account only
where the list below says so. The one exception is the start of a one-line
candidate, which the ready test below already counts. The slot compare of the work item is too slow to
feed every group's start test, so the table rows are judged without it and the
group that the work item forms or completes is judged on its own.

- A group may take bank ``b`` when it has a line left there, that line's
  address is not among history entries 0 to 2 of bank ``b``, and no group in
  ``dep[g]`` still has that line to issue (its next line on ``b`` is at or
  below ``g``'s).
- The first and second banks are the first two such banks in rotation from
  the preferred bank.
- A row is ready when it is valid and not started, no older waiting group
  shares a port with it, no started group with more than one line left shares
  a port with it, and either its job is tearing down, or all of the following
  hold: it is not held by its copy, it is not complete or a record is free, it
  has a first bank. A first write or overwrite is held by its
  copy while an older group of the copy is valid, a record of the copy waits
  for its round done, or a builder pins the copy. Ports, completion and result port are the registered ones. A
  waiting group is a valid unstarted group other than a one-line group that is
  the first or second candidate registered for cycle ``t``. Such a candidate
  issues its only line in the cycle it starts and retires, so it frees its
  ports and its result port's direct channel for the next cycle. Both candidates count as started here, because the issue stage picks between them too late
  for the plan. A younger group planned behind a candidate that then does not
  start is held back by the issue stage's own port test.
- A row is startable when it is ready and closed. Two start choices are made
  in full, one with the open groups left open and one with every open group
  closed. The window test of cycle ``t`` (a work item of a later window or a
  close marker) selects the second, unless the work item joins a group.
  Otherwise the work item closes at most one open group, the open group of
  its slot and copy that it does not join. Only an item that accumulates,
  starts a round or overwrites a copy joins or closes a group this way. A
  ``WORK_FREE`` item (a duplicate, a late or stale frame) closes open groups
  only through the window test, when it belongs to a later window. That group is added to the first
  choice at its place in age, because each group has registered whether no
  ready row or exactly one ready row is older than it.
- The formed group is the group that cycle ``t``'s work item opens, or the
  group that its completing contribution joins. It is startable when the
  contribution completes the round, no waiting group that the new group
  would follow (for a joined group, no older waiting group) has one of its
  ports, and the tests of a row hold with the work item's port, result port
  and completion. A new group's banks come from the work item. It has issued
  nothing, so its line on bank ``b`` is line ``b``, whose address is compared
  with history entries 0 to 2 of bank ``b`` as for any other group. Its
  ``dep`` is the valid groups of its slot and copy, and bank ``b`` is left out
  while any of them still has line ``b`` to issue. Its rotation starts at bank
  0.
- The first candidate is the oldest startable row and the second candidate
  the second oldest. The formed group comes after the rows, whatever its age.

Issue stage
"""""""""""

- The start candidate is the first candidate, unless it started or left the
  table in cycle ``t``, in which case it is the second. It starts only if it is
  still valid and not started, no older valid unstarted group shares a port
  with it, none of its ports is held by a valid started group, all as
  registered at ``t + 1``, and, when it is complete and its job is not tearing
  down, a record is free at ``t + 1``. The older-group test is needed because
  the plan judged the rows without cycle ``t``'s join, so a row younger than
  the joined group may share the joining port with it.
- A candidate of a job tearing down is discarded: it leaves the table without
  issuing and its payload is freed.
- The active groups are the valid started groups and the start candidate.
- An active group uses its first bank unless it issued on that bank in cycle
  ``t`` or an owned re-read was refused on the bank, and then its second bank
  under the same two tests.
- A complete group uses the direct channel of its result port when it
  started on it. A complete candidate starts on it unless a started group on
  the channel has more than one line left, and otherwise starts without it.
- Of the groups that want one bank, or one result port's direct channel, the
  oldest wins. A winning candidate starts and takes the lowest free record,
  and one that starts on the channel puts its record into the reservation
  delay line.

The issue outputs, the table updates (next line, lines left, preferred bank,
started, record index, retire) and the history are written at the
end of cycle ``t + 1``, as in the single-cycle scheduler.

Each line read from a payload port carries its element count to that port's
input converter, in the same cycle as the line's data. Line ``l`` of a round of
``count`` elements holds ``min(LANES, max(0, count - l * LANES))`` of them, so
every line but the last is full. The lanes past the count hold buffer contents
that are not the frame's: the rest of the last beat and, for a 32-bit line at
``LANES = 64``, a second beat past the frame's end. They are converted as zero,
so they raise no ``SAT`` in exact mode and add nothing. The group table keeps
the elements in the round's last line. Each group's line count and its
members' payload addresses (frame address plus the line's beat) are worked out
for the bank that the group wants, beside the bank arbitration, so only a
select by the winners follows it.

A group can mix element types, because in exact mode a ``FIX32`` partial of a
child switch joins a group of floating-point frames of the same window. Each
member port therefore takes the line place and the converter type of its own
frame: a 16-bit frame holds a line in half the payload bits of a 32-bit one,
a ``FIX32`` element passes the converter unchanged, and a floating-point
element is converted with the job's scale. The group's mode, scale and exact
bit are the job's and are kept once.

Hazards of the pipelined decision
"""""""""""""""""""""""""""""""""

A line issued in cycle ``t`` advances its group's next line on that bank, goes
into the history, and may retire the group or start it. The plan of cycle ``t``
saw none of this, and the plan of ``t + 1`` sees all of it.

- The issuing group's plan for bank ``b`` names the line it has just issued.
  ``last[g]`` masks that bank, and the group takes its second bank, so a group
  alone still issues a line every cycle.
- Any other valid group that can want the same address is of the same slot
  and copy, so one of the two is in the other's ``dep``. When the issuer is the
  older, the younger's plan of ``t`` found the line still to issue and left
  bank ``b`` out. From ``t + 1`` the address is in history entry 0, and the
  plans of ``t + 1`` to ``t + 3`` find it in entries 0 to 2, so the earliest
  issue of the same line again is ``t + 5``. This is the spacing of
  ``LINE_SPACING`` (5) cycles that the bank's forwarding proof assumes. When
  the issuer is the younger, the older had already issued the line at least
  five cycles before and no longer wants it.
- A group that retires in cycle ``t`` is invalid at ``t + 1``, which masks its
  plan, and the ports it held are free in the issue stage's port check at
  ``t + 1``.
- A group that starts in cycle ``t`` is taken out of the start choice by the
  consumed test above. Its ports are held at ``t + 1``, and its record is seen
  as taken at ``t + 1``.

Rules
"""""

- Bank rule. Each bank takes at most one line a cycle, from the oldest group
  that wants the bank, and none in a cycle in which an owned re-read was
  refused on it. Re-reads enter the bank in the cycles that issue leaves free
  (see Bank read slots).
- Same-line rule. Exact, as shown above: every older update to a line issues
  first, and two issues of one line are at least five cycles apart.
- Ports. Each member port reads one line a cycle, so at most one started group
  holds a port. The issue stage checks the candidate's ports against every
  started group, whatever its age. This also covers a case that the
  single-cycle scheduler missed: an older open group joined by a frame from a
  port that a younger started group holds could start while that group still
  issued.
- Tree rule. The adders a group uses follow from its member set. The inputs
  of both first-level adders are multiplexed, so either takes any two ports. A
  two-member group is one add on adder A when it has port 0 and on adder B
  otherwise, and its value bypasses the root adder with the tree's one latency,
  as the specification's "two members are one add, whichever ports they use"
  requires. A group of three or four members uses A for ports 0 and 1, B for
  ports 2 and 3, and the root, so {1,2,3} is ``p1 + (p2 + p3)`` with port 1
  passed through A. Groups
  that issue together have disjoint ports, so a group of three or four members
  issues only beside single members, and two two-member groups (for example
  {0,2} and {1,3}) use A and B. So at most one issuing group spans both halves
  and no two issuing groups need one adder. The oldest wins only in the sense
  that a younger group cannot start while an older group shares its ports.
- Start order. At most one group starts a cycle. It is the oldest startable
  row in the plan's view, or the second oldest when the oldest has just
  started, and the formed group only when fewer rows are startable. A group
  that waits for a bank or for a busy direct channel is not startable, so it
  holds back no younger group of other ports. A group that becomes startable
  only through cycle ``t``'s issue (an older group of its copy retires) is
  first seen by the plan of ``t + 1``, so a younger candidate already planned
  can start ahead of it once. Whatever the plan chose, no group starts while
  an older unstarted group shares one of its ports.
- Teardown. The plan samples ``job_down``, so the candidate is discarded one
  cycle after teardown reached the scheduler. A group that starts in that cycle
  issues normally, and teardown waits for it through ``job_busy`` as for any
  started group.
- Full table. ``s_work_ready`` is low while all 24 entries are valid, and an
  entry freed by a retire in cycle ``t`` can be written from ``t + 1``, as
  before.
- Direct channel. At most one line a cycle from the groups on the direct
  channel of one result port. Exact, because the issue stage computes it from
  the registered completion, channel flag and result port of each group, and
  nothing from the egress enters the plan or the issue stage.

Latency
"""""""

A completing group whose table is not contended issues in the same cycle as in
the single-cycle scheduler. Its work item is accepted in cycle ``a``, the plan
of ``a`` takes it as the formed group, closed, so the group starts in cycle
``a + 1`` and its first issue leaves the output registers in ``a + 2``. A group
closed in cycle ``a`` by the window or by a younger group of its copy is also
a candidate for ``a + 1``. Four groups that complete in consecutive cycles on
four result ports start in consecutive cycles through the second candidate,
as long as no older row is startable at the same time. One-line groups that
share a port also start in consecutive cycles, because each is released as a
waiting group while it is a candidate.

A completing group holds a completion record in ``bbk_acc_done`` from its start
to its round done. For a one-line group that is 27 cycles in the accumulator
testbench (payload read, conversion, tree, bank and the record's emit), so we
keep 32 records, enough for a completing group to start in every cycle.

Two completing groups of one result port that start one after the other, while
the older still has more than one line left, both start at once. The older
keeps the direct channel, and the younger issues beside it without the channel
and is queued.

Otherwise a cycle is added only when a group waits on a change made by the
previous cycle's issue: a first write behind
an older group of its copy, a record freed in that cycle, a group whose only
free bank is the one it has just issued on, or a first candidate whose bank a
refused owned re-read keeps. A cycle is also added when a row candidate loses
its start to the older-group port test, and when two rows are startable ahead
of the formed group.

Round done
^^^^^^^^^^

``bbk_acc_done`` holds the round flags of every slot copy, the 32 completion
records and the direct line registers. It has no RAM, and every bit below is a
flop.

======================================== ===================================== =========
Storage                                  Bits                                  Full size
======================================== ===================================== =========
round flags (``error_reg``, ``sat_reg``) ``4 * SLOTS``                         4,096
completion records                       ``32 * (DONE_W + NLINE_W + 1)``       3,456
direct bits and frames of the records    ``32 * (1 + CTX_W)``                  160
frame request delay line and registers   ``18 * (REC_W + 1) + DONE_W +         230
                                         2 * (REC_W + PORT_W) + PORTS + 1``
emit registers                           ``38 + SC_W``                         49
direct line registers                    ``PORTS * (LINE_W + LINE_IDX_W + 2)`` 8,212
======================================== ===================================== =========

The two flags of a copy are kept in ``bbk_acc_flags`` slices of 128 copies
each, 16 slices at full size. With fewer than 128 slots there are two slices of
``SLOTS`` copies. A slice takes its number as an input, not as a parameter, so
all slices are the same module and synthesis maps it once. Each slice decodes
the four bank write ports for its own copies, and it returns the flags of the
copy on ``rd_sc``, or zero when that copy is in another slice.
The slices' outputs are ORed into ``m_done_data``.

The record to emit is picked one cycle ahead, from the state that every record
will have in the next cycle: a record allocated in this cycle with no lines, or
a held record, not emitting now, with no lines left after this cycle's write.
The lowest such record wins. Its index and copy (``emit_index_reg``,
``emit_sc_reg``) are registered, so the flag read in the emit cycle starts from
a register and does not follow the priority pick and the record select.

===== ==========================================================================
Cycle Round done of a record
===== ==========================================================================
t     ``wr_valid`` of the round's last line. The flags take the write, and the
      pick registers the record.
t + 1 The record is freed, and ``m_done_data`` is registered with the record and
      the flags read through ``emit_sc_reg``.
t + 2 ``m_done_valid``.
===== ==========================================================================

This is the two cycles from the last write to round done in the latency budget,
the same as with the pick made in the emit cycle.

Accumulator bank
^^^^^^^^^^^^^^^^

``bbk_acc_bank`` holds one ``bbk_ram_1r1w`` of ``BANK_DEPTH`` lines and the
read, correct, forward, add, encode and write pipeline in front of it. A line
of ``LANES`` FP32 words is kept as ``(LANES + 1) / 2`` SECDED words of 64 data
and 8 check bits. At full size a bank is 4,096 x 2,304 bits, which the
synthesis wrapper maps onto 32 macro rows (128 consecutive lines each) by 36
macro columns (64 bits of the word each) of ``fakeregfile_128x64``, 1,152
macros.

The control of an operation reaches the bank four cycles ahead of its value.

================== ===== =========================================================
Port               Cycle Meaning
================== ===== =========================================================
``in_valid`` and   0     read, update or both, with address, ALU mode and sideband
the other ``in_*``
``in_value``,      4     the tree's value for the update
``in_value_sat``
``rd_*``           4     the line as read and forwarded, for re-reads
``wr_*``           10    the line being written, to round done and the direct
                         channel
================== ===== =========================================================

Pipeline
""""""""

Cycles count from the bank input of one operation.

===== ======= ====================================================================
Cycle Stage   Work
===== ======= ====================================================================
0     input   The wrapper registers its read copies, and the bank registers the
              control and ``r_addr_reg``.
1     r       The macros read the line. ``r_addr_reg`` is compared with the write
              stage (distance 9).
2     s1      Macro outputs, row select and syndrome. The address is compared
              with the write stage (distance 8).
3     s2      Correction. The address is compared with the ALU output (distance
              6), with the write stage (distance 7), and with the operation in
              ALU stage 5, whose result leaves the ALU in the next cycle
              (``a_addr_reg[ALU_LATENCY - 2]``, distance 5), which sets the
              bypass select. The newest forwarded value or the corrected word is
              registered in ``e_old_reg``.
4     e       The value arrives. The ALU's second operand is the ALU output when
              the bypass select is set and ``e_old_reg`` otherwise, and the same
              operand leaves as ``rd_data``. ALU stage 1.
5-8   a       ALU stages 2 to 5.
9     a out   ALU result, encoded. The wrapper registers its write copies and
              data, and the bank registers ``w_valid_reg``, ``w_addr_reg``,
              ``w_value_reg`` and the sideband.
10    w       The macros write the line, and ``wr_*`` leave the bank.
===== ======= ====================================================================

Forwarding window
"""""""""""""""""

Updates of one line reach the bank at least ``LINE_SPACING`` (5) cycles apart,
which the scheduler keeps. An operation ``d`` cycles behind an update of its
line takes that update's result as follows:

===== ========================================== ==================================
``d`` Older update                               Taken by
===== ========================================== ==================================
5     ALU output in the newer one's cycle 4      the bypass: ALU output straight
                                                 into the operand multiplexer
6     ALU output in cycle 3                      cycle-3 compare, into
                                                 ``e_old_reg``
7     write stage in cycle 3                     cycle-3 compare with
                                                 ``w_addr_reg``
8     write stage in cycle 2                     cycle-2 compare, held in
                                                 ``s2_fwd_value_reg``
9     write stage in cycle 1, while the macros   cycle-1 compare, held in
      return the old word                        ``s1_fwd_value_reg``
10 or written before cycle 1                     macro read
more
===== ========================================== ==================================

Every compare is qualified by the valid of an update in the stage it looks at
(``a_update_reg`` along the ALU, the ALU's output valid, ``w_valid_reg``), so a
re-read is never a forwarding source. Two updates of a line in the window would
be at most four cycles apart, so at most one older update can be forwarded, but
the selects still take the youngest source first. An operation that takes a
forwarded value counts no ECC event. First writes and overwrites write the line
too and are forwarded like adds. A re-read obeys the same spacing and takes the
same operand as an add would.

The bank forwarding proof drives one lane of four lines with first writes,
integer adds and re-reads under the spacing of 5 and compares every write and
re-read with sequential read-modify-write. It is bounded at depth 30, enough
for a first write and two adds each nine cycles behind the one before, with
the last add's write checked. Its cover task reaches a checked add at every
distance from 5 to 10 and a re-read through the bypass, and its drain task is
unbounded. All three passed, the bounded task in about eight minutes.

The bypass adds a 2:1 multiplexer in front of the lane ALU's first stage, which
met 575 MHz with 553 ps to spare on its own (measured on an earlier release).

Register copies
"""""""""""""""

No register drives the address, enable or write data pins of more than one
macro row. These pins are driven by registers with no gate between, so
synthesis has no logic in which to buffer them, and one write address register
on every macro of a bank made a 1,156-load net that missed 575 MHz by 10.6 ns
before placement. The copies are made inside ``bbk_ram_1r1w`` when its
``INPUT_STAGE`` parameter is 1, which only the banks set. The wrapper then
registers all its inputs, so a read is performed one cycle after ``rd_en`` and
its word returns one cycle after that, and a write is performed one cycle after
``wr_en``. A read and a write of one address performed in the same cycle still
return the old word. The simulation model registers its inputs the same way in
one register.

The fan-out limit is 36 loads a register, the pins of one macro row. At full
size:

=============================== ====== ========================================= =====
Register                        Copies Drives                                    Loads
=============================== ====== ========================================= =====
write address, 7 bits           32     ``waddr_in`` of the 36 macros of its row  36
write enable, decoded from the  32     ``wen_in`` of its row                     36
row bits
write data                      1      each bit to ``wdata_in`` of one macro a   32
                                       row, in its column
read address, 7 bits            32     ``raddr_in`` of its row                   36
read enable, decoded            32     ``ren_in`` of its row                     36
read row                        1      the output select, through gates          gates
``w_addr_reg``                  1      the three write-stage compares and        4
                                       ``wr_addr``
``r_addr_reg``                  1      the cycle-1 compare and ``s1_addr_reg``   2
bypass select                   LANES  the 32 operand multiplexers of its lane   32
=============================== ====== ========================================= =====

The registers that feed the copies are within the limit too. An address bit at
the bank input drives 32 read copies or enable decoders, ``r_addr_reg`` and at
most the read row register (34). An address bit of the ALU output stage drives
32 write copies or decoders, ``w_addr_reg`` and the cycle-3 compare (34).

A copy with 36 macro pins of 5 fF carries about 180 fF, more than the 92 fF
for which the ``DFFHQx4`` that synthesis maps it to is characterized. Placement
buffers the net inside its row, and the copy has a whole cycle to reach its
macros. The write data registers drove 32 pins each before the copies were
added and were never among the failing paths.

Yosys's ``opt_merge``, which ``synth`` runs in its coarse and fine passes,
merges flops that have the same inputs, and would fold the copies back into
one register and the compare copies into them. Every copy is therefore
written in an ``always`` block of its own that carries ``(* keep *)``. The
attribute on the ``reg`` declaration does not help, because it marks the wire
and not the flop, and equal bits of one kept register are still merged, so
each lane's bypass select is a one-bit register of its own. In the netlist of
``make synth-unit UNIT=bbk_acc_bank`` every macro address and enable net is
driven by its own ``DFFHQx4`` with at most 36 loads (224 address and 32 enable
nets on each side), every write data net by its own register with 32, and
``r_addr_reg``, ``w_addr_reg`` and the 64 bypass selects are flops of their
own. That run meets 575 MHz before placement with 631.7 ps of worst slack, from
``e_mode_reg`` into the lane ALUs' first stage, and no failing endpoint.

The enables are reset. The wrapper has no reset port, so the bank gives it
``wr_en`` and ``rd_en`` already gated with ``rst``, and the copies load zero
at every reset edge. The gate sits before the copies, so the macro pins are
still driven by registers alone, and no write is performed in the cycle after
a reset, even for an update that was in the ALU output stage when reset rose.
The bypass selects take the bank's synchronous reset. Address and data copies
are not reset, because the macros ignore them without an enable.

Latency budget
^^^^^^^^^^^^^^

The read copies put a cycle between the bank input and the macro read. The
accumulator pays it back in its control delay line, which hands the control to
the bank one stage earlier (``READ_AT = SELECT_AT - 3``), so the macro read,
the value and the write fall in the same cycles after the issue as they did
without the copies. Nothing else in the accumulator moves, and ``FLIGHT``
stays 25 cycles. Re-reads do not use the delay line (see Bank read slots).

=========== ============================================================
After issue Event
=========== ============================================================
0           registered issue outputs (bank control, payload read)
2           payload pair (``PAY_RD_LATENCY``)
5           converted lines enter the pre-add tree (``TREE_AT``)
13          bank control at the bank input (``READ_AT``)
14          macro read
16          tree output and crossbar select (``SELECT_AT``)
17          value at the bank
19          ``rsv_valid`` of a completing group (``RSV_AT``)
20          ``rsv_grant``, and the record's direct bit and frame are registered
22          ALU result
23          macro write and ``wr_valid``
24          ``dl_valid`` of a direct line
25          ``m_done_valid``, when the line was the round's last
=========== ============================================================

From the ``tlast`` of a round's last contribution, a one-port round of eight
lines takes:

================================================ ======
Step                                             Cycles
================================================ ======
``tlast`` to descriptor (ingress)                3
descriptor to work item (tracker)                8
work item to the registered issue of line 0      2
issue to the write of line 0                     23
the other seven lines, one a cycle               7
last write to round done                         2
round done to the first beat of a direct result  7
total, against the target of 64                  52
================================================ ======

When four ports send two-beat frames to one line at one decided frame a cycle,
with the ports' frames aligned to the windows, a 64-member round forms 16
groups, which add to that line one after the other. With a spacing of 5
the last group issues 75 cycles after the first instead of 90, so the result
leaves 15 cycles sooner than with a spacing of 6.

The top-level tests measured these worst latencies with the copies and the
spacing of 5:

========================= ======= ===================================
Test                      Cycles  With a spacing of 6, without copies
========================= ======= ===================================
``latency_four_ports``    52      52
``fp32_single_port``      49      49
``throughput_bf16``       52      52
``frames_admission_rate`` 61      76
========================= ======= ===================================

``frames_admission_rate`` also leaves no egress cycle idle while a result waits
64 cycles or more (48 before), and ``throughput_bf16`` keeps its payload
buffer peak at 24 beats a port.

Egress
~~~~~~

``bbk_egress`` holds the reply descriptor pool and, for each port, the egress
scheduler (``bbk_egress_sched``), the result pipeline (``bbk_result_port``) and
the egress buffer (``bbk_egress_buffer``). The result pipeline takes at most one
frame a cycle, direct or queued, and gives it a free buffer frame. Many frames
are built at once, each in its own buffer frame with its own checksum, and each
is committed to the buffer as soon as it is complete, oldest first. The buffer
sends frames in commit order. ``bbk_result_port`` holds the frame descriptors,
the line parameters, the line merge and the purge tracking, and instantiates the
units below. Each handles a new frame every cycle, so a frame taken while
earlier frames fetch lines, convert or wait for commit starts at once.

===================== ====================================== ==================================================
Unit                  Takes                                  Gives
===================== ====================================== ==================================================
``bbk_result_take``   frame requests (``rsv_*``), scheduler  frame ``f`` and its descriptor fields, the grant
                      offers and backlog bits                of a request, the job entry read, late parent
                      (``share_hold``), round done records   epoch reads
``bbk_result_params`` the taken frame, job entry and         line parameters of ``f`` at ``A + 2``, the length
                      template                               check against ``offer_bytes``, the header record
                                                             of ``f`` at ``A + 4``
``bbk_result_reread`` re-read frames in take order, their    up to ``PINS`` pins, line requests (``rr_*``,
                      line parameters and copies, check      ``rr_owned``), build-start checks, a tag (frame,
                      answers                                line, last) for every returned line
``bbk_result_lines``  one direct or re-read line a cycle     buffer writes of ``f``, the line sum of ``f`` four
                      with its frame and line index          cycles after the line
``bbk_result_status`` takes, parameters, check answers,      status bits, flags and payload sum of every frame,
                      round done records, line sums          the complete vector
``bbk_result_commit`` the complete vector and header records the commit of the oldest complete frame, free
                                                             frames, the age order
``bbk_egress_buffer`` line writes and commits                ``m_axis``, and the release of a frame once the
                                                             switch takes its last beat
===================== ====================================== ==================================================

``bbk_result_params`` and ``bbk_result_commit`` share the ones' complement fold
of ``bbk_result_fold.vh``.

The ports of ``bbk_egress`` are:

============================== ====== ============================ ==========================================================
Signal                         Dir    Width                        Meaning
============================== ====== ============================ ==========================================================
``m_axis_*``                   out    per port                     egress AXI4-Stream ports
``cfg_mac``, ``cfg_ipv4``,     in                                  engine addresses and UDP port
``cfg_ipv6``, ``cfg_udp_port``
``s_reply_valid/data``         in                                  from the tracker
``s_done_valid/data``          in                                  from the accumulator
``rsv_*``, ``dl_*``,           in/out                              with the accumulator
``rr_*``, ``pin_*``
``chk_*``                      in/out                              with the tracker
``egr_rd_*``, ``egr_pe_*``     in/out                              with the job table
``job_down``                   in     ``JOBS``                     the job is tearing down
``job_frame``                  in     ``JOBS*JOB_FRAME_W``         frame lengths and turn credit of each job (``F_*``
                                                                   layout)
``purge_valid``                in     1                            pulse: discard the job's waiting results, partials,
``purge_job``                  in     ``JOB_W``                    replays and resend-ups (NACKs stay), returning pool
                                                                   entries
``purge_done``                 out    1                            pulse: every port has finished the purge and has
                                                                   counted every taken frame of the job
``res_sent_valid``             out    ``PORTS``                    pulse: a result or partial left
``res_sent_job``               out    ``PORTS*JOB_W``
``discard_valid``              out    ``PORTS``                    pulse: a descriptor was discarded
``discard_job``                out    ``PORTS*JOB_W``
``purge_discard_valid``        out    ``PORTS``                    the port's purge offers its discard count, held until
                                                                   ready
``purge_discard_ready``        in     ``PORTS``                    the port's ``DISCARDS`` bank takes the count
``purge_discard_job``          out    ``PORTS*JOB_W``              the purged job
``purge_discard_count``        out    ``PORTS*DISCARD_COUNT_W``    discards of the purge on the port, never zero
``reply_drop``                 out    1                            pulse: a reply found the pool full
============================== ====== ============================ ==========================================================

Scheduler
^^^^^^^^^

Each port's ``bbk_egress_sched`` keeps the port's waiting descriptors in linked
lists, one for each class, and serves the classes by deficit round robin in the
classic form, with an active FIFO of backlogged classes. Classes 0 to 63 are
the jobs and class 64 holds NACKs whose tag is ``JOBS`` or above, so
``CLASS_W`` is 7. A result or partial is named by its slot and a generation
bit, and a reply by its pool index, so the link RAM has ``2 * SLOTS + 32``
words and needs no free list. The two generations let a slot that has passed
to another job hold a waiting result of each owner, and a round done record
that finds both taken by jobs that have lost the slot is parked until one of
them clears (see Rewrites).
Every descriptor carries its charge from the cycle it is linked: the job's
header (``F_HEADER``) and the payload of its round's format. The builder
computes the length again and discards a frame whose length differs.

The module is split as follows:

- ``bbk_egress_enq``: the round done register, the reply side table, the
  enqueue pipeline, the tails, the queued bit of each result id, the owner
  compare, and the parked records with their injection and the purge drop.
- ``bbk_egress_reply_queue``: the reply queue and the spent marks that a purge
  leaves on it.
- ``bbk_egress_drr``: the class table, the two serve sets, the active FIFO and
  the decision.
- ``bbk_egress_offer``: the descriptor read, the offer queue, the rewrite of
  decided descriptors and the idle bypass.
- ``bbk_egress_purge``: the purge phases, the walk, which reads a link RAM copy
  of its own, the purge discard count, the pool returns and the discard events.

A round done record with ``R_DIRECT`` set belongs to a frame that the result
pipeline took at its request, so the scheduler never links it and it never
rewrites a waiting result.

``bbk_egress_sched`` itself holds the RAMs.

Ports
"""""

============================ ===== ========================== =====================================================
Signal                       Dir   Width                      Meaning
============================ ===== ========================== =====================================================
``s_done_valid``, ``_data``  in    1, ``DONE_W``              round done records of every port, registered first
``enq_valid``, ``_index``,   in    1, 5, ``REPLY_W``          a reply from the pool (registered there)
``enq_data``
``job_down``                 in    ``JOBS``                   the job is tearing down
``job_frame``                in    ``JOBS*JOB_FRAME_W``       header, lengths and credit of each job (``F_*``
                                                              layout)
``purge_valid``, ``_job``    in    1, ``JOB_W``               pulse: start a purge
``purge_busy``               out   1                          a purge has not finished in the lists, or its count
                                                              has not been taken
``offer_valid``              out   1                          the head of the offer queue is offered
``offer_take``               in    1                          the builder takes it, a few gates after its flops
``offer_reply``, ``_index``  out   1, 5                       a reply and its pool index
``offer_slot``, ``_job``,    out                              descriptor fields, as before
``_kind``, ``_epoch``,
``_seq``, ``_copy``,
``_data``
``offer_bytes``              out   ``FLEN_W``                 the frame's own length, which the builder compares
``taken_listed``             out   1                          registered: the result taken in the last cycle came
                                                              from a list, not the bypass
``taken_format``             out   ``FORMAT_W``               the format of the result taken in the last cycle
``bld_discard_valid``,       in    1, ``JOB_W``               a taken frame failed its check or its length
``_job``
``discard_valid``, ``_job``  out   1, ``JOB_W``               pulse: one discard to count
``purge_discard_valid``      out   1                          the purge's discard count is offered, held until
                                                              ready
``purge_discard_ready``      in    1                          the counters take the count in this cycle
``purge_discard_job``,       out   ``JOB_W``,                 the purged job and its discards on this port, stable
``purge_discard_count``            ``DISCARD_COUNT_W``        while offered
``rel_valid``, ``rel_index`` out   1, 5                       pulse: a pool entry returned by E1 (a spent reply)
``purge_rel_valid``,         out   1, 5                       pulse: a pool entry returned by the walk or by a dead
``purge_rel_index``                                           entry
``backlog``                  out   ``JOBS + 1``               registered: the class has a linked descriptor that is
                                                              not yet decided (see Share bound)
``backlog_multi``            out   1                          registered: two or more classes are backlogged
============================ ===== ========================== =====================================================

``offer_bytes`` is the length computed when the descriptor was written. It
equals the charge except for a result that took the place of an older one of
its slot (see Rewrites). The builder computes the frame's length again in the
same way at its parameters stage, from the round's format and the header of
the template it reads. Only a commit that changed ``SH_ENCAP`` in between can
make the two differ, and the builder then fails the frame as it fails a
build-start check. The frame reads no lines and is counted in ``DISCARDS`` at
the commit stage. A NACK always agrees. A result taken from the idle bypass is
offered with ``job_frame``'s length in the current format, and reads its header
in the cycle of its take, so it is not compared.

Every frame is built in its round's format. A reply has it in ``Q_FORMAT`` of
the reply RAM word, which ``offer_data`` carries. A listed result has it in the
format RAM, written with the result RAM at E2 and read at the taken id
(``take_clear_id``) in the cycle of the take. The scheduler gives the builder
the word, or the bypassed record's ``R_FORMAT``, a cycle later on
``taken_format``, with ``taken_listed`` set for a listed result. A take never
meets a write to its own slot, because a slot with a record in E1 or E2 is not
offered.

Storage
"""""""

========================= ================================ ========================== ================================
Storage                   Words x bits                     Written                    Read
========================= ================================ ========================== ================================
link RAM, three copies    ``(2 * SLOTS + 32)`` x 24        E2, at the old tail (flop) copy k by serve set k at its
                          (successor id, successor charge)                            head id (flop), copy 2 by the
                                                                                      walk at its visited id (flop)
result RAM                ``2 * SLOTS`` x (job, kind,      E2, at the generation and  D1, at the decided id (flop)
                          epoch, seq, copy, length)        slot (flops)
owner RAM                 ``SLOTS`` x 18 (job of each      E2, at the slot (flop)     E0, at the slot (flop)
                          generation and of the parked
                          record)
parked record RAM         ``SLOTS`` x ``DONE_W``           E2, at the slot (flop)     at the injection candidate
                                                                                      (flop)
reply RAM                 32 x ``REPLY_W``                 ``enq_*``, at the index    D1, at the decided id (flop)
                                                           (flop)
format RAM                ``2 * SLOTS`` x ``FORMAT_W``     E2, at the generation and  take, at the taken id
                          (round format)                   slot (flops)
reply side table, flops   32 x 24 (class, kind, IPv6,      ``enq_*``                  E1, at the reply queue head,
                          802.1Q, payload length)                                     and the purge start
reply queue, flops        32 x 5 (pool index), and in-     ``enq_*`` and the walk's   E1, at the head
                          queue, spent and owed bits       requeue in one cycle
tails, flops              65 x (2 x 12 + 1)                E1, read and written in    E1
                                                           one cycle
queued bits, flops        ``2 * SLOTS``                    E2 set, take clear         E0, at the slot (flop), both
                                                                                      generations, and the sweep
parked bits, flops        ``SLOTS``, and a count           E1 set and clear,          E0, the clears, the drop, the
                                                           injection and drop clear   sweep and the candidate
parked jobs, flops        ``SLOTS`` x 6 (job of the        E1 park, at the slot       the drop, every slot at once
                          parked record), 6 x 1,024 flops
                          and 1,024 six-bit compares a
                          port at full size
drop count, flops         ``SLOTS / 32`` x 6 (group        the drop and the cycle     purge count, parked count
                          counts), and a total of 11       after it
purge count, flops        ``DISCARD_COUNT_W``              walk, dead entries, spent  ``purge_discard_count``
                                                           replies, drop count
class table, flops        65 x 79 (count, strand,          write-back and E2          load, at the FIFO head (flop)
                          deficit, two strand heads with
                          charges), active bit
serve sets, flops         2 x about 115                    every cycle                the decision
active FIFO, flops        65 x 7, two write ports          re-append and E2           load
offer queue, flops        4 x about 410                    capture                    offer
backlog bits, flops       65 + 1                           E2, decision, detach       result port take
========================= ================================ ========================== ================================

The link word at a descriptor's id names its successor in the strand and the
successor's charge, so one read gives both. The three link RAM copies are
written together and hold the same words. Each serve set reads its own copy
every cycle at its own registered address, so neither the choice between the
sets nor the decision reaches a RAM address. The third copy belongs to the purge
walk, so that decisions for other classes go on while a purged list is walked.

Strands
"""""""

A class's list is kept as two strands, and its descriptors are linked into
them alternately. A strand is walked at one hop every two cycles, because a
link read is issued from a flop and its data is registered before it is used as
an address again. Two strands popped alternately give one descriptor a cycle
from a single class.

Each class has a count ``n`` of waiting descriptors and a dequeue strand
``deq``. The strand popped next is ``deq`` and holds ``ceil(n / 2)`` of them,
and the other holds ``floor(n / 2)``. An enqueue goes to strand
``enq = deq ^ n[0]``, which is the tail owner's own toggle, because a pop flips
both ``deq`` and the parity of ``n``. The enqueue side keeps ``enq`` and the two
tails, and the dequeue side keeps ``n``, ``deq``, the deficit and the head of
each strand (id and charge). The strand of an enqueue already holds
``floor(n / 2)`` descriptors, so the new descriptor becomes that strand's head
when ``n`` is at most 1 and is linked behind the tail otherwise.

Enqueue pipeline
""""""""""""""""

Round done records with ``R_DIRECT`` clear and ``R_OUT_PORT`` equal to the port,
and replies from the pool, are linked at most one a cycle:

===== ======================================================================================
Stage Work
===== ======================================================================================
E0    ``s_done_*`` is captured in the round done register, unless the idle bypass took
      it. The port and ``R_DIRECT`` are compared after it. The queued bits of both
      generations of the slot are read at the registered slot and masked with the
      registered takes and discards of this cycle, and the owner RAM and the parked bit
      are read there. In a cycle in which no record of the port arrives, a parked record
      may be injected into the register instead (see Rewrites). A reply is written into
      the reply RAM and its side table and pushed into the reply queue.
E1    The round done register goes ahead. Its queued bits are masked again with the
      registered takes and discards of this cycle, and the owner word arrives. The reply queue head goes ahead in a cycle
      without a record, so a reply waits while records arrive back to back and is never
      lost, because the queue holds every pool entry at most once. The class is the job,
      or 64 for a NACK whose tag is ``JOBS`` or above (the reply request's job field is
      only the tag's low bits). The length is a header plus the payload of the round's
      format (one 12-bit add). The header is the requester's for a replay or NACK and
      ``F_HEADER`` of the job otherwise. The payload is ``COUNT`` elements of the output
      type, or of FIX32 for a partial or resend-up of an exact-mode round, and none for a
      NACK. It is registered from ``R_FORMAT`` as the record enters E1, and from
      ``Q_FORMAT`` into the side table as the reply is written. Class 64 has
      ``NOJOB_CREDIT``. The
      record is dropped if its job is tearing down. It rewrites in place if a
      generation of its slot is queued for its own job, it is parked if both are queued
      for other jobs, and it takes a free generation otherwise (see Rewrites). A
      descriptor to link has the tail of strand ``enq`` of its class read and replaced
      by its id, and ``enq`` flips, all in this stage.
E2    The descriptor is written. With ``n`` at least 2, the three link RAM copies are
      written at the old tail (a flop from E1) with the id and charge. With ``n`` at most 1 the
      descriptor becomes the head of its strand. ``n`` grows by one, in the class table
      or in the serve set that holds the class. A class whose ``n`` was 0 and that is
      not active is made active: it is loaded straight into a free serve set when the
      FIFO is empty, and pushed into the FIFO otherwise. A result's id is marked queued
      as the record enters E2, so E0 sees the mark from then on, and the owner RAM is
      written with the record's job in its generation. The descriptor is visible to the
      decision in the next cycle.
===== ======================================================================================

``n`` at E2 is read where the class is, before a pop of the class in the same
cycle, so the link write enable does not wait for the decision. When that pop
empties the strand of the new descriptor (``n`` = 2), the descriptor also
becomes the strand's head by forwarding (see Hazards). A descriptor linked in
cycle ``t`` is decided at ``t + 1`` at the earliest.

Decision
""""""""

Two serve sets hold loaded classes, the current set ``S`` and the next set
``T``. A set holds a class's id, count, strand, deficit ``d``, the deficit plus
credit ``dc``, its credit, a fresh bit (a turn started and no frame taken yet),
the head of each strand with its charge, and a registered copy of the head to
pop next (its id is the set's link read address and its charge is ``L``). A
class is loaded with ``d`` raised by its credit and ``dc`` by twice its credit,
through the one load adder, from the class table at the FIFO head or from E2.

Each cycle in which the offer queue has room and no purge holds the decision, the
decision is made from registers:

- ``take_S`` when ``S`` has a ready head and one of these holds: ``fresh`` is
  set, ``d >= L``, or ``S`` is alone (``T`` and the FIFO are empty).
- ``take_T`` when ``take_S`` is low and ``T`` has a ready head.

A take by ``S`` sets ``d`` to ``d - L``, or to ``dc - L`` when ``S`` is alone
and ``d < L``, which renews the turn in place. Both differences are made in
parallel and each is clamped at zero. ``dc`` becomes ``dc - L`` after a plain
take and ``dc + credit - L`` after a renewal, or the credit where the deficit
clamps at zero. The three differences come from registers, so no add follows
the decision.

A take by ``T`` ends the turn of ``S`` and makes ``T`` current. The set that held
``S`` is then refilled in the same cycle:

- ``S`` still backlogged and the FIFO empty: ``S`` stays as the next set, with
  ``d`` set to ``dc`` and ``fresh`` set. This is the case of two classes that
  take turns of one frame.
- ``S`` still backlogged and the FIFO not empty: ``S`` is written back to the
  class table and pushed into the FIFO, and the set is loaded with the FIFO head.
- ``S`` empty: its deficit is cleared in the class table, its active bit
  cleared, and the set is loaded with the FIFO head or left empty.

``S`` counts as backlogged when an E2 link of its class lands in the same cycle,
compared by registered class ids, so such a class is kept or queued and never
cleared while a descriptor is being linked into it. A turn that ends because
``S`` has no ready descriptor still clears its deficit, and ``S`` is kept or
queued with a deficit of zero. Otherwise a class whose descriptors arrive just
in time would end many short turns and gather a credit in each. A set whose class has no
descriptor left, takes nothing and gets no link is emptied in the same way. A
class at the FIFO head that has no descriptor and gets no link in that cycle
leaves the FIFO without a load (this follows a purge).

Each cycle makes at most one load, through the one load adder. A set that is
empty, or vacated in this cycle, is loaded with the FIFO head whenever the FIFO
holds a class. When the FIFO is empty, a class that E2 makes active is loaded
into such a set, also one vacated in the same cycle, and otherwise pushed into
the FIFO. Both pushes into the FIFO (the turn that ends and a class that E2
makes active) can happen in one cycle, and the ended turn goes first. While the
FIFO holds a class, a set is empty for at most the cycle in which it is
reloaded. One frame is therefore decided in every cycle in which a class has a
waiting frame in a set and the offer queue has room: a turn that ends hands over
to ``T`` in the same cycle.

A pop of strand ``r`` takes its head. The link read of the set's copy, issued
in that cycle at the head's id, returns the successor and its charge in the next
cycle, and they become the strand's head at the end of that cycle. Strand ``r``
is not popped in that cycle, because the next pop is on the other strand. A set
with ``n`` at most 1 after the pop ignores the read.

Pipeline
""""""""

=========== ========= ==============================================================================
Stage       Cycle     Work
=========== ========= ==============================================================================
D0 decide   ``t``     ``take_S`` or ``take_T``, deficit, count and strand updates, set refill and
                      load, FIFO pushes and pop. Both sets read their link copies at their head ids.
D1 read     ``t + 1`` The link data refill the popped strand's head. The result or reply RAM is read
                      at the decided id (flop).
D2 offer    ``t + 2`` The RAM data with the id, kind and length are captured into the offer queue,
                      and offered from the RAM output in this cycle when the queue is empty.
=========== ========= ==============================================================================

D2 writes its descriptor into the queue entry at the tail in every cycle in
which it is valid, taken or not, and only the tail pointer and the count wait
for the take, so the take drives no entry enable. The entry at the tail is free
then, because at most four decisions are outstanding.

The offer queue holds four descriptors. A decision is made only while fewer than
four are decided and not taken, counted from registers without this cycle's
take, so the decision never waits for ``offer_take``. A take in cycle ``t + 2``
frees its entry for the decision in ``t + 3``, so three entries keep one
decision a cycle going, and the fourth absorbs a cycle of ``offer_take`` low.

Two classes with one-frame turns (A in set 0, B in set 1, each credit equal to
its frame length):

===== =================== ============================== =================================
Cycle Set 0               Set 1                          Decision
===== =================== ============================== =================================
0     A, ``S``, d = L     B, ``T``, d = L                ``take_S`` (A), d = 0
1     A, d = 0 < L        B                              ``take_T`` (B), A renewed, d = L
2     A, ``T``, d = L     B, ``S``, d = 0                ``take_T`` (A), B renewed
3     A, ``S``            B, ``T``, d = L                ``take_T`` (B)
===== =================== ============================== =================================

With many classes of one frame a turn, every cycle is a ``take_T``, the vacated
set loads the FIFO head and the ended class goes to the FIFO tail. A single
class with ``n`` frames pops strands 0, 1, 0, 1 in consecutive cycles, each
strand's head refilled one cycle after its pop.

Hazards
"""""""

=============================================== ==========================================================
Case                                            Handling
=============================================== ==========================================================
E2 makes the new descriptor the head of the     Only with ``n`` = 2 before the pop, when both are on
strand popped in the same cycle                 strand ``deq``. The descriptor and its charge are
                                                forwarded into the strand's head and the link read is
                                                ignored. This is the one forwarding register.
E2 writes the link word that a set reads in the Happens only in the case above, since a pop reads the
same cycle                                      head's word and E2 writes the tail's, which are equal
                                                only in a strand of one. The RAM returns the old word,
                                                and it is ignored.
E2 targets a class held in a set, loaded this   E2's count, head and active updates are merged into that
cycle or written back this cycle                set's next state or into the write-back word, by compares
                                                of registered class ids.
The link data of a pop arrive in the cycle in   They are merged into the write-back, so the class table
which the class is written back                 is whole when the class is loaded again.
A class is loaded in the cycle after its write- It can only reach the FIFO head after a class that was
back                                            ahead of it, so its write-back has landed (flops).
A commit lands while E1 reads ``job_frame``     Either entry is used, and which one is free.
Two FIFO pushes in one cycle                    Two write ports. A class is in the FIFO at most once, so
                                                65 entries never overflow.
=============================================== ==========================================================

Rewrites
""""""""

A slot has two generations, and each has a queued bit and, in the owner RAM,
the job whose result it holds. A round done record compares its job with the
owner of each queued generation of its slot:

- A queued generation of its own job is rewritten in place. This is the usual
  case of a newer round of a waiting slot. The result and format RAMs are
  written at that id in E2 and the older round is counted in ``DISCARDS``. The descriptor keeps
  its place and its charge in the list, so no link word changes, but
  ``offer_bytes`` is the new record's own length, which is what the builder
  compares. A partial rewritten by an overwrite's result is charged the
  partial's length and sent as a result.
- With no such generation, the record is linked in its own class under a free
  generation, generation 0 when both are free.
- With both generations queued for other jobs, the record is parked (see
  Parked records).

A TEARDOWN frees its slots only after its purge, so only a MODIFY can release a
slot while a result of its old job still waits. When another job takes such a
slot, its record finds the old job's result queued and is linked under the
other generation. That result stays in the old job's
list and is not touched. It fails its check at the builder, because the slot
no longer holds that round of that job, or it is discarded by the old job's
purge walk, and either way it is counted in the old job's ``DISCARDS``. Its
queued bit clears on that take or discard like any other. A record of the old
job, after the slot has come back to it, rewrites its own generation. Both generations
are queued for other jobs only when the slot has changed owner twice while the
first result waited, which needs a port held through two release delays. A
record that the idle bypass takes is never linked, so it takes no generation.

The queued bit is set as the record enters E2 and cleared when the descriptor
is taken or discarded, one cycle late from a registered take or discard of its
id. A record reads both bits in E0 and masks them there and again in E1 with
the registered clears of each cycle, so a take in the cycle of the E0 read or
in the cycle before it is always seen. E1 also adds a link of the same slot in
E2. The owner RAM is read in E0 and written in E2, so a word written in the
cycle of the read is kept in E0 and a word written in the cycle of E1 is taken
from E2. Two records of one slot in consecutive cycles therefore link once and
rewrite once. A decided descriptor is still waiting, so a rewrite also reaches it:

- The offer is held back (``offer_valid`` low) in a cycle in which the offered
  descriptor is a result whose slot equals that of the record in E1 or E2, so a
  rewrite never loses its frame to a take in the same cycle. The compare is of
  the slot alone, so a result of the other generation may wait a cycle.
- E2 compares the id (generation and slot) with D1, D2 and the offer queue
  entries, and rewrites the matching entry's fields and length. A rewrite in
  the cycle of the D1 read returns the old word, so it is marked in D1 and the
  record's fields are taken at D2.

Parked records
""""""""""""""

Live jobs' ranges never overlap, so a record that finds both generations of its
slot queued for other jobs finds two results that will fail their checks. We
keep the record aside rather than drop it. It is written into the parked record
RAM at its slot in E2, its job goes into the parked field of the owner word, and
the slot's parked bit is set, with the job kept in flops beside it for the purge
drop. A slot holds at most one parked record, so any
number of owner changes while a port holds needs no more storage. The parked
bit is read in E0 beside the queued bits, and E1 takes a park or a link of the
same slot in E2 into account, as it does for the owner word.

A later record of the slot that links or parks takes the place of the parked
one. The parked record is then an older round of the same job or a round of a
job that has lost the slot, and it is counted in its own job's ``DISCARDS``
(its job comes from the owner word). A record that rewrites leaves the parked
record alone. Its job owns a queued generation, which the parked record's job
cannot, because a record of that job linked after the park would have taken
the parked record's place. One record therefore makes at most one discard.

A parked record is injected into E0 once a generation of its slot has cleared,
and then goes on as any record, so it takes the free generation. The injection
uses one candidate register:

- A registered take or discard of a parked slot loads the candidate at once
  when the candidate is free.
- A sweep pointer visits one slot a cycle while any record is parked, and loads
  a parked slot with a free generation. It finds the slots that cleared while
  the candidate was taken. The pointer stops at each slot that it loads, and an
  injection holds the candidate for at least three cycles, so a turn takes
  ``SLOTS`` cycles plus about three for each injection (about 3,100 cycles with
  every slot parked).
- The candidate's word is read from the parked record RAM at its registered
  slot. It is injected once the read has returned and the slot is still parked,
  while no purge runs,
  in a cycle in which no record of the port arrives and the discard queue has
  three free entries (one push a cycle can come before the injected record's
  own in E1), and when no record of its
  slot is in E0 or E1, or parks in E2, in that cycle or the one before. This
  keeps the word read fresh and keeps the injected record behind every record
  of its slot.
- The injection clears the parked bit, so the injected record finds none at E1.

An injection waits while records of the port arrive back to back, as a reply
does. The idle bypass is off while any record is parked, so that a newer round
of a parked job is never sent ahead of it.

Purge
"""""

A purge (``purge_busy``) holds the decision only for the two cycles in which
the reply queue is held and the cycle of the detach. No step of it waits for a
cycle that the port's other traffic leaves free, so its length is set by the
purged list and ``SLOTS`` alone. It proceeds as follows:

- Entries of the purged job in D1, D2 and the offer queue, other than NACKs,
  are dead and never offered. A decision made in the cycle of ``purge_valid``
  reaches the offer queue by the detach, and none of the class is made after
  it, so from the walk on every dead entry is in the queue. The oldest is
  discarded where it stands as soon as it is found, one a cycle, with a pool
  return for a reply. It is then marked spent and leaves without an offer once
  it reaches the head, so a purge finishes while a held port keeps a live entry
  at the head. At most four entries are dead.
- The reply queue is held for two cycles, so that E1 and E2 hold no descriptor
  of the class (its records are dropped at E1), and the class is detached in
  the third cycle. NACKs that keep arriving for a torn-down job's tag therefore
  never delay the detach. The class's heads and counts go into the walk
  registers, and the class gets ``n`` = 0, ``d`` = 0 and ``deq`` equal to ``enq``. A set that holds it
  empties. A class in the FIFO stays there and is dropped when it is loaded with
  ``n`` = 0. Records of the job are dropped at E1 because ``job_down`` is set.
- In the first hold cycle every reply of the job other than a NACK in the reply
  queue is marked spent, from the in-queue bits and the side table's class and
  kind, and such a reply that arrives later in the purge is marked as it is
  pushed. A reply already spent is not marked again by a later purge of the
  same job. A spent reply leaves the queue at the head without a link, also in
  a cycle in which E1 holds a record, and its pool entry is returned then
  (``rel_valid``). The purge counts it when it is marked, so it never waits for
  the pop. A spent reply behind a live one leaves only after it, and a live
  reply at the head waits for a cycle without a record. A reply marked while
  the count is offered is owed instead, and is counted as an E1 discard when it
  leaves in a cycle without a record. Its pool entry stays in use until then,
  so its index is never pushed again while it is still in the queue.
- The walk reads the detached list through link copy 2, alternating between the
  strands in list order, so it visits one descriptor a cycle while the serve
  sets go on deciding for the other classes. A result or partial is discarded
  and the queued bit of its id cleared, a replay or resend-up is discarded and
  its pool entry returned (``purge_rel_valid``), and a NACK goes back into the
  reply queue to be linked again. The reply queue takes the requeued NACK and a
  reply on ``enq_valid`` in the same cycle. The walk waits only in a cycle in
  which a dead entry leaves, because both use the queued bit clear and the
  purge's pool return, so a list of ``n`` descriptors is walked in at most
  ``n + 4`` cycles.
- In the first hold cycle every parked record of the purged job is dropped at
  once, and the drop is counted by the detach (see Purge drop). Parked records
  of other jobs stay parked and are injected after the purge as usual.
- Every discard of the walk, the dead entries, the spent replies and the drop
  is of the purged job. They are summed in the purge count. Once the walk and
  the dead entries have ended and the drop is counted, a count other than zero
  is offered on ``purge_discard_*`` and held with its job until
  ``purge_discard_ready``. The counters add it to the job's ``DISCARDS`` for
  the port.
- ``purge_busy`` falls when the walk has ended, no dead entry is left, the
  drop is counted and the count has been taken or is zero.

A list holds at most ``2 * SLOTS + 32`` descriptors, so at full size the walk
ends within 2,088 cycles of ``purge_valid``. The purge then waits only for the
counters. Its length is set by the purged job's own list and not by the slots
or by the records parked on the port, so teardowns written back to back are
bounded by their own lists. A purge with nothing to walk and nothing to count
lowers ``purge_busy`` four cycles after ``purge_valid``. The count takes the
drop (at most ``SLOTS``) and the 32 spent replies of the start, and at most
three discards a cycle after, so 16 bits never overflow.

Discard events of E1 (a record of a job tearing down, a rewrite, a parked
record whose place is taken, an owed spent reply) go through the four-entry
discard queue, and the builder's discards (``bld_discard_*``) go first on
``discard_valid``. Pool entries return through three release ports of each
port: the builder, E1 and the purge. Class 64 is never purged.

Purge drop
""""""""""

Each slot's parked bit has the job of its record beside it in flops, written
with the bit when a record parks in E1. A record that takes a parked one's
place either parks and writes its own job, or links and clears the bit, so no
other write is needed. In the first hold cycle (``purge_start``) every parked
bit whose job equals the purged job is cleared. No record of the job parks once
its ``job_down`` is set, which is no later than ``purge_valid``, so the set is
complete in that cycle and stays empty for the rest of the purge. The compares
read copies of the start and the job, loaded from ``purge_valid`` and
``purge_job``, so that their load stays off the purge's own registers, which
the spent reply count and ``purge_busy`` read.

The dropped records are counted by an adder tree over the drop vector:

======= ===============================================================================
Cycle   Work
======= ===============================================================================
hold 1  The bits are cleared. The count of each group of 32 slots is registered, and
        so is the exclusion of a record in E1 (below).
hold 2  The sum of the group counts, less the exclusion, is registered.
detach  The sum is added to the purge count and taken off the parked count.
======= ===============================================================================

The drop is counted before the walk starts, so it adds no cycle to the purge.
Until the detach the parked count is high by the dropped records, which only
keeps the idle bypass off, as the purge does anyway.

The drop meets the enqueue pipeline as follows:

- E2 in the drop cycle wrote its park or link into the bits at the end of the
  cycle before, so the drop sees it.
- A record that parks in E1 in the drop cycle sets its bit as usual, and the
  set wins over the drop. A record in E1 that takes the place of a parked
  record of the purged job counts that discard itself, as in any cycle, so the
  drop count leaves it out. Such a record is a park or a link of a live job,
  so afterwards the slot holds its park or, after a link, no parked record.
- A record in E0 in the drop cycle read the parked bit before the clear, so
  its view is masked with the drop of its slot.
- Nothing is injected while a purge runs. A candidate whose slot was dropped
  finds the bit clear and is given up.

One record therefore makes at most one discard, and the purge never reads the
parked record RAM.

Reset clears the stage valids, the sets, the FIFO, the active bits, every count,
deficit and strand bit, the queued bits, the parked bits and their count, the
injection candidate and its sweep pointer, the valids of the drop count, the
reply queue with its spent and owed bits, the offer queue and the purge phase.
RAM contents and the parked jobs are not cleared, and a word is read only where
a count, a queued bit or a parked bit says it was written.

Idle bypass
"""""""""""

A round done record that finds the scheduler empty is offered on ``s_done_*``
in its own cycle, as the first frame of its class's turn. The scheduler is empty
when no class is in a serve set or the FIFO, E0 to E2, D1, D2, the offer queue
and the reply queue are empty and no purge runs, all from registers. The offer
carries the record's fields and its length from ``job_frame``. A record that the
builder takes here is marked in the round done register and never linked, and
one that is not taken goes on through E0 as usual. Because its class is not
backlogged before or after the frame, the frame is deficit round robin's first
frame of a turn that ends at once.

The builder's take follows the bypass in the same cycle, so the allow is read
from lightly loaded flops:

- E1 keeps a copy of its record valid (``e1_valid_copy_reg``) for the allow
  and the offer's hold compare. The record valid itself drives about a
  thousand loads, the queued bits among them.
- The offer's idle flag (``offer_busy_reg``) is set a cycle ahead from the
  inputs of D1, D2 and the queue count, which themselves drive the wide offer
  selects.
- The allow rules out a purge and a record in E1 or E2, so a bypassed record
  is never dead or held, and its offer skips those compares. ``offer_valid``
  is the bypass term (allow, record valid, direct bit, port and ``job_down``)
  or the offer from the queue and D2.

Both copies carry ``keep`` so that Yosys does not merge them back into the
loaded register. The bypass adds no cycle (see Idle latency).

Idle latency
""""""""""""

=========== ================================================
Cycle       Event
=========== ================================================
``r``       ``s_done_valid`` with the record
``r + 1``   E0, round done register
``r + 2``   E1, class, length and tail
``r + 3``   E2, link, and the class is loaded into a set
``r + 4``   D0, ``take_T``
``r + 5``   D1, result RAM read
``r + 6``   D2, ``offer_valid`` from the RAM output
=========== ================================================

A round done record that finds the scheduler wholly empty is offered in its own
cycle by the idle bypass, as before the rebuild. The table gives the path of a
record that meets other waiting frames or that the builder cannot take at once:
it reaches the offer six cycles after it is on ``s_done_valid`` when nothing is
ahead of it. A reply on ``enq_valid`` in cycle ``q`` is in the reply queue in
``q + 1`` and in E1 from then on, so it is offered in ``q + 4`` at the
earliest.

Share bound
"""""""""""

The specification bounds the charges of the frames that two classes A and B
start while both are backlogged, and it counts every frame of a job, also one
that the result port takes at its request and that never enters a list. We
keep direct frames out of such intervals instead of charging them to a
deficit.

For the frames that the scheduler picks, take an interval in which A and B are
both backlogged by the specification's definition and no commit touches either
job:

- A frame is linked at E2, three cycles after its round done record or one
  cycle after its reply leaves the reply queue, and stays counted in its
  class's ``n`` until the decision that picks it. Both classes therefore have
  ``n`` of at least 1, and sit in a set or the FIFO, in every cycle of the
  interval.
- Neither class is ever alone and neither turn ends for want of a frame, so a
  turn ends only when the deficit no longer covers the next frame. The deficit
  carried between turns is below the longest frame ``M``, so ``k`` consecutive
  turns of A pick between ``k * CA - M`` and ``k * CA + M`` bytes of charges.
- An ended turn goes to the tail of the FIFO, behind every class already
  waiting, or stays as the next set when the FIFO is empty. Between two turns
  of A there is therefore exactly one turn of B, and the picks of the two
  classes in the interval differ by at most ``1 + M / CA + M / CB`` credits.

Frames start in the order in which they are picked, and at most four decided
descriptors of the port wait for their take at any time, so the frames that
start in the interval differ from those picked in it by at most four at each
end. We have not written out a proof that this shift always stays within the
specification's constant of 3. The unit tests egress_drr and egress_share
measure the bound on frames as they start.

For the frames taken outside the scheduler:

- ``backlog`` has one bit a class. E2 sets the bit of its class, and it is
  cleared by the decision that takes the class's last waiting descriptor
  (``take_last`` from ``bbk_egress_drr``, a count of 1 and no E2 link into the
  set) or by the detach of a purge. It therefore equals ``n != 0`` of the class
  in every cycle. ``backlog_multi`` is the two-or-more reduction of the next
  state of the bits, a balanced tree of seven levels, so both are registered in
  the same cycle.
- A round done record in cycle ``r`` is linked at E2 in ``r + 3``, so its
  class's bit is set from ``r + 4``, the cycle from which the specification
  counts the frame. The bit falls in the cycle after the decision that picks
  the class's last frame, and the specification counts the class until that
  decision. A reply is linked before the specification counts it. The bit is
  therefore set in every cycle in which the specification counts the class as
  backlogged, and it may be set a few cycles earlier.
- The result port refuses a request of job J in every cycle in which
  ``backlog[J]`` and ``backlog_multi`` are both set (see Taking frames). In an
  interval in which A and B are both backlogged, both bits are set in every
  cycle, so no direct frame of A or B starts in it, and the frames of A and B
  that start there are all picked by the scheduler. The bound with direct
  frames counted as charges of their class is then the scheduler's own.
- A direct frame of J taken while J is not backlogged, or is backlogged alone,
  lies outside every such interval of J, so no deficit needs its charge. A bit
  that is set earlier than the specification requires only refuses a request
  that could have been granted, and that round is queued.

Departures from the specification
""""""""""""""""""""""""""""""""""

- The specification counts a class as backlogged for the share bound from the
  cycle its frame can first be decided, the fourth cycle after its round done
  record, or after a reply leaves the reply queue. A frame that waits in E0 to
  E2 or in the reply queue does not keep its class in the active list.
- A class renewed in place or loaded from the class table uses the credit of
  ``job_frame`` at its load, which a commit can change one turn late.

Cost and timing
"""""""""""""""

The decision compares an 18-bit deficit with a 12-bit charge from flops, selects
one of three parallel subtractions with the result and writes about 250 flops of
the two sets, which needs a buffer tree. The compare, clamp and select take
about 1.1 ns of the 1.739 ns cycle at the slow corner. The load path (a 65:1
multiplexer of the class table and of ``F_CREDIT`` at the FIFO head, then one
17-bit add) and E1 (a 64:1 multiplexer of ``job_frame``, then a 12-bit add) are
each about the same. No RAM address comes from logic other than a multiplexer of
flops by flops.

``make synth-unit UNIT=bbk_egress_sched`` synthesizes one port's scheduler at
full size and times it at the slow corner. It meets 575 MHz with a worst slack
of 52.1 ps and no failing endpoint, in 184,359 cells and 58,727 um2. Of these,
123 ``fakeregfile_128x64`` macros take about 33,800 um2 (51 for the three link
RAM copies, 32 for the result RAM, 16 for the format RAM, 16 for the parked
record RAM and 8 for the owner RAM), the enqueue side with its parked bits,
parked jobs and drop count is 89,788 cells and its reply queue 2,059, and the
class table, serve sets and FIFO (``bbk_egress_drr``) are 71,147 cells. The
backlog bits, their clears from the decision and the tree of ``backlog_multi``
add about 1,200 cells. The worst path runs from the reply queue head through
the side table into E2's frame length fields. The purge drop and its count
have more than 490 ps of slack, and the decision itself is not among the ten
worst paths.

The result and link RAM write data and the owner RAM addresses come from
registers of their own, because a register that drove both the serve sets'
head words and the write data of all 51 link macros would be slowed past the
cycle by that load. The estimate of 30,000 cells was low, because
every class table entry has four writers and three 65:1 read ports.

Result pipeline
^^^^^^^^^^^^^^^

The buffer has ``FRAMES`` = 16 frames a port. A frame is taken in cycle ``A``
and passes these stages:

=========== ================== ============================================================
Stage       Cycle              Work
=========== ================== ============================================================
take        ``A``              a request (``rsv_valid``) or a scheduler descriptor gets
                               buffer frame ``f``, the job entry read is issued and the
                               descriptor fields are stored for ``f``
parameters  ``A + 2``          job entry and template arrive, and the line parameters of
                               ``f`` (output type, exact mode, scale, lines, bytes of the
                               last line), the header fields and the frame length are
                               registered from the round's format, registered at
                               ``A + 1``, and a length that differs from ``offer_bytes``
                               fails the frame
header sums ``A + 3``,         address, field and IPv4 header sums, then the header record
            ``A + 4``          of ``f`` is written to the frame record RAM
copy hint   from ``A + 1``     replays and resend-ups only: a build-start check whose
                               answer gives the held copy
re-read     from ``A + 4``     pin, build-start check and one line request a cycle
lines       per line           input register, conversion (2 cycles), masking, buffer
                               write and word sums, line sum, then the line sum is added
                               into the sum of ``f``
commit      3 cycles           pick of the oldest complete frame and header record read,
                               total sum, then fold, header and commit
stream      from commit        the buffer sends committed frames back to back
=========== ================== ============================================================

A frame carries these through the pipeline:

=================== =========================================================================
State of frame f    Meaning
=================== =========================================================================
descriptor          kind, direct or queued, pool index of a reply, slot, copy, job, epoch,
                    sequence
line parameters     output type, exact mode, scale, 16-bit output, lines, bytes of the last
                    line
header record       the header fields and the address, field and IPv4 sums (frame record
                    RAM of the port)
header epoch        the epoch field, kept apart because a partial may read it again
payload sum         32-bit sum of the 16-bit payload words written so far
flags               ``ERROR`` and ``SAT`` of the round, from the round done record or the
                    check answer, and any uncorrectable re-read line
status bits         parameters ready, header ready, epoch ready, copy known, lines complete,
                    checked, failed, open (taken and not yet picked for commit)
=================== =========================================================================

The address sum adds the destination address words to a sum of the engine's
own address words. The sums of ``IPV4`` and of the four ``IPV6`` words are
registered from the configuration every cycle, so the address sum has nine terms
rather than sixteen, and none of them comes from the configuration inputs. The
header bytes take the engine's addresses at the commit stage, so an address
written while a frame is between its header sums and its commit gives that frame
a wrong checksum. The one-cycle delay of the source sums does not change this.

Only the take stage and the commit stage are shared by all kinds, and each
handles one frame a cycle. Direct frames do no check. NACKs read no lines and
are complete when their header record is written. The ones' complement payload
sum does not depend on line order, so lines of several frames can interleave on
the line path.

Taking frames
^^^^^^^^^^^^^

Every buffer frame is a build context. A request (``rsv_valid``) in cycle
``A`` takes the lowest free frame in ``A`` if one is free, ahead of a scheduler
offer, and the port registers ``rsv_grant`` and ``rsv_frame`` for the
accumulator. A request gets no grant, and its round is queued like any other
round without a frame, in these cases:

- No frame is free.
- Its job is backlogged in the port's scheduler while another class is
  backlogged there. The port takes ``share_hold``, which is ``backlog[J] &
  backlog_multi`` of the scheduler for each job J, and ANDs the bit of the
  request's job into the grant. The queued round then goes through deficit
  round robin, which keeps the share bound (see Scheduler, Share bound, and
  design review F13).
- It would take the last free frame while the scheduler offered a charged
  descriptor in the cycle before, and the offer takes the frame.

The share bound does not need the last-frame rule. It remains because it stops
a job that is not backlogged from taking every frame that comes free while
another class waits alone. Its refused round is queued, and once that round is
linked the job is backlogged and the second rule holds it. The refusals read
only flops (the backlog bit of the take stage, the scheduler's ``backlog`` and
``backlog_multi``), so the share rule adds one 64:1 select by the request's job
ahead of the grant. ``make synth-unit UNIT=bbk_result_port`` meets 575 MHz
with a worst slack of 232.9 ps in 240,013 cells and 34,145 um2. The same bit
of ``share_hold`` must hold back every frame that is given to a round outside
the scheduler. The port decides alone and in the cycle of the request, so a
request never races a scheduler take for the last frame. A scheduler descriptor is taken in a cycle without a granted
request and with a free frame.

A request comes ``RSV_AT`` (19) cycles after the round's first issue, so a
frame taken for it in ``I + 19`` has its line parameters in ``I + 22``, ready
for the input register one cycle before the round's first line can arrive in
``I + 24``, and its header record in ``I + 24``. The frame of a direct round is
named by ``dl_ctx`` and by ``R_CTX`` of its round done record, so the port
keeps no map from contexts to frames.

A queued round cannot be taken before its round done record, because its lines
are neither on their way to a frame nor final in the copy. Its record enters
the scheduler, which offers it at once when nothing else waits, and it is
taken in the first cycle with a free frame.

A scheduler frame is built in its round's format, with the addressing of the
job entry as it is read after the take. A commit of the job between the charge
and the read can change the header (a new encapsulation), and the parameter
stage then finds a length other than the charge and discards the frame, which
is counted in the job's ``DISCARDS``. A frame taken by the idle bypass is not
compared, because it is taken in its record's own cycle.

A replay, resend-up or NACK returns its pool entry one cycle after its take,
because the descriptor leaves the pool when its frame starts to be built. The
builder keeps every field it needs from the descriptor, so the entry can be
reused at once. The pool therefore holds only descriptors that wait in the
scheduler, and a port holds at most 16 started frames.

A take gets the lowest free frame. A frame is free again when the switch takes
its last beat, or at the commit stage when it failed its check, so a frame is
never taken while it is still streaming or waiting in the output queue. An age
matrix (one bit for each ordered pair of frames, set at take) records which of
two frames in flight was taken first.

A scheduler take is decided late in its cycle, because the offer can come
through the scheduler's idle bypass. The take itself drives only the frame
count, the one-hot register of the frame taken (``taken_reg`` in the commit
stage), the grant, the job entry read, the re-read and hint queues, the input
register of the parameter stage, the pool return and the scheduler's
``offer_take``. In the scheduler, ``offer_take`` moves only the offer queue's
pointers and counts and the registers of the queued-bit clear and the round
done register. The rest of frame ``f``'s state is written from ``taken_reg`` in
``A + 1``:

- The status bits of ``f`` are stored in ``A + 1``. In that cycle they are read
  as their take values, and every update of the cycle starts from those values,
  so the bits are exactly those that a write at the take would give.
- The free bit, the open bit and the purge count bit of ``f`` are written in
  ``A + 1``. In that cycle the take passes over ``f``, and ``f`` reads as open
  and as counted from ``taken_reg``, which again gives the values of a write at
  the take.
- The age matrix, the header ready bits and the payload sum of ``f`` are
  written in ``A + 1``. Nothing uses them for ``f`` in that cycle, because ``f``
  cannot be complete before its epoch is ready in ``A + 3``, its header record
  is written in ``A + 4``, and its first line sum follows its line parameters.
- The descriptor fields of the lowest free frame are written in every cycle,
  taken or not. A free frame's fields are never read.

The port's bound checker asserts each of these conditions. ``make synth-unit
UNIT=bbk_egress``, which holds the scheduler-to-port path of all four ports,
meets 575 MHz with +56.5 ps in 1,694,750 cells and 371,912 um2, measured before
the line mask and packing select were registered. Its worst path runs from the
reply queue head through the purge compare of the enqueue stage into the purge
walk count, and no path through the builder's take is among its ten worst.

A direct frame is free again like any other frame, when the switch takes its
last beat, and not at its round done record. Direct results do not wait for
queued ones. The specification leaves the order of frames on a port
free, and a queued result that waits behind direct frames waits while its port
transfers their beats.

A row 1 NACK that finds a partial-sent round not yet result-ready stores a new
parent epoch in the job entry, and the partial still to be sent must carry it.
A partial taken at its request, or straight from its round done record, may
have read the entry before that. Such a partial reads its parent epoch again
three cycles after its round done record (the NACK's epoch is in the entry by
then) and takes the epoch from that read. The epoch is kept out of the header
sums and added at the commit stage. The late read has a port of its own on the
job table's parent epoch flops (``egr_pe_job``, ``egr_pe_epoch``), answered
three cycles after the read is picked, so requests and takes never hold it off.
A partial is complete only once the answer is back, because the parameter
stage of a partial taken from its round done record comes after its late read.

Line path
^^^^^^^^^

Direct lines (``dl_*``) and re-read data (``rr_*``) share one converter and one
buffer write port a port. A direct line always goes first, because it cannot be
held. Re-read data goes through an eight-line queue, and the port has at most
eight line requests outstanding or queued, so the queue never overflows. The
re-read latency of the accumulator is seven cycles, so eight credits keep one
line a cycle flowing.

The selected line, its frame's line parameters and its side fields are
registered before the converter, because the direct line select and the lookup
of the frame's parameters leave too little of the cycle for the converter's
first stage. Each line carries its frame, line index and source through the
converter and the masking stage. The last line of a frame is masked to the
frame's payload, and lines past it are masked to zero. The masked line is
written to buffer frame ``f``, its eight-word group sums are registered beside
the write (the word sum stage), the line sum is registered in the next cycle and
is then added to the payload sum of ``f``.

The group sums take most of their cycle, so their inputs come from flops and a
few gates. The byte keeps of the mask are registered from the side fields of
the converter's first stage. The converter's half-width packing select is a
kept register for each lane (32 output bits each), because one select of all
2,048 bits was a deep buffer tree ahead of the sums.

A frame's lines are complete once its last line is in the word sum stage. Lines
of a re-read frame come back in request order, so its last line marks it
complete. Direct lines arrive in any order, so the round done record of a
context puts a marker into a shift register one stage shorter than the line
path to the word sum stage. The marker leaves once every line of the round has
reached that stage, because the record follows the round's last ``dl_valid`` by
at least one cycle, and marks the frame complete. The last line's sum is then
one cycle short of the payload sum, and the commit stage adds it from the line
sum register (see Commit and buffer). The input register therefore adds no
cycle to a frame's latency.

We keep the direct line first and add no queue for direct lines. A re-read line
waits only in a cycle in which a direct line arrives, and the accumulator sends
a port at most one direct line a cycle. Every direct line that goes ahead
belongs to a frame of at least as many beats as lines (a line of 2-byte
elements fills at least one beat), and that frame completes before the waiting
re-read frame and is sent ahead of it. Each cycle that a re-read frame loses
on the line path is therefore a beat of another frame, which the latency rule
of the specification does not count. A queue of direct lines would cost a
2,048-bit line a place, and a second line path a second converter and buffer
write port, for no gain in that count.

Re-reads, pins and checks
^^^^^^^^^^^^^^^^^^^^^^^^^

Queued results, partials, replays and resend-ups re-read their copy. A port
holds up to ``PINS`` (4) such frames pinned at once, and their line requests
interleave on the port's re-read channel at one request a cycle. Re-read frames
leave the re-read order queue in take order. The frame at its head takes the
lowest free pin when its line parameters are ready and its copy is known:

- In that cycle it pushes its build-start check, and from the next cycle its
  pin (slot and copy) is seen by the accumulator and its line requests may be
  made.
- Its pin stays up until the accumulator accepts its last line request, and is
  down in the next cycle.
- A pin that comes down is free for another frame one cycle later, so a pin
  shown for two cycles in a row always names one copy.

The accumulator holds a first write or overwrite of any copy named by one of
the ``PORTS * PINS`` pins (see Plan stage). A result or partial takes its copy
from the round done record, which the scheduler keeps with the descriptor. A
replay or resend-up does not know its copy, so it sends a first check (the copy
hint) when it is taken. A hint that fails discards the frame before any line
is read.

The check does not come before the pin. It is raised with the pin and takes its
place in the tracker's decision order at least one cycle later, while the lines
are being read. This order is safe for these reasons:

- A descriptor exists only once its round is result-ready. A queued result is
  made by the round done record, which sets result-ready, and a replay or
  resend-up is decided on a result-ready round. Until the copy is written again,
  its lines are final.
- A first write into the copy needs the round to have stopped being held. If it
  is decided before the check, the check fails. If it is decided after the
  check, it reaches the accumulator while the pin is up or after the last read
  request was accepted, because the pin rose before the check was decided.
- An overwrite (row 2) turns a partial-sent round into a done one. If it is
  decided before the check, the check sees the state change. If it is decided
  after, the pin holds it back as above.
- A group that a pin held back issues after the last re-read request of the
  frame was accepted. The re-read reaches the bank two cycles after its grant
  and the group's operation 14 cycles after its issue, so the bank reads the
  line before the group writes it.

A check passes when ``chk_ok`` is set, ``chk_copy`` equals the pinned copy, and
``chk_partial`` is set exactly for partials and resend-ups. A frame that fails
is retired in its turn at the commit stage without a commit, once its lines
have come back, and it is counted in ``DISCARDS`` then. Its lines were written
into its own buffer frame and are never sent.

The check and copy hint requests of a port share ``chk_valid``. While both
kinds wait, they take turns, one check of a pinned frame and then one copy
hint. Taking turns rarely delays a frame, because a pinned frame's answer is
back three cycles after its grant while its lines take at least 12 cycles from
its pin. We do not give pinned frames priority, because a hint's answer starts a
pin whose check reaches the channel five cycles after the hint, so the two
kinds would go in runs of five and a run of replays would leave in bursts of
five every ten cycles. A request stays on the channel until it is accepted,
answers come back in request order, and a queue of the outstanding requests
matches each answer to its frame.

Commit and buffer
^^^^^^^^^^^^^^^^^

A frame is complete when its header record is written, its epoch is known, its
lines are complete, and it is checked or its direct round is done. In each cycle
the commit stage picks the oldest open frame that is complete and reads its
header record from the frame record RAM. A frame counts as complete in the cycle
in which its record is written, its last line enters the word sum stage or its
round done marker leaves. The record written in the pick cycle is taken from the
write port, because the RAM returns the old word for a read in the cycle of the
write. In the next cycle (c1) the stage adds the payload sum, the header sum and
the flags. The frame's last line sum is in the line sum register in that cycle
and reaches the payload sum only at its end, so c1 also adds the line sum
register whenever it holds a line of the frame. Every other value c1 reads is
final by then. In the cycle after that the stage folds the sum, composes the
header (``bbk_result_header``) and commits the frame. A failed frame is freed
there without a commit. One frame a cycle can commit.

The buffer holds ``FRAMES`` frames of eight two-beat words and a header RAM of
``FRAMES`` words, which is a RAM of its own and not the port's frame record RAM.
The reader sends one frame at a time beat by beat from its current-frame
registers, which hold the frame's index, length, header length and ``tuser``.
A frame committed while another is being sent goes into an order queue with
the same fields, and the reader loads the queue head in the cycle in which it
reads the last beat of the current frame, so frames leave back to back. Beat 0
reads the header RAM in the same cycle as the payload. A frame committed while
the reader is idle starts in its commit cycle from the commit port. The reader
selects between its registers and the commit port by its own valid, not by
``commit_valid``, because the commit arrives late in the cycle and would
otherwise drive every select of the beat stage.

On the read side, no net driven by logic reaches more than eight macro pins.
Each segment is split into RAMs of at most eight macros (two of
512 bits at 64 lanes), and each RAM has its own registered copies of the
current frame, the beat and the read enable, which are formed a cycle ahead.
The only logic in front of a RAM's read address is the word select from its
beat copy and one select between its frame copy and ``commit_frame``. The read
enable is the output credit, which is also formed a cycle ahead from the output
queue's pop and the reader's read. The write side still forms each segment's
write enable and the write word from ``wr_half`` and ``wr_line`` in one gate
level, which drives 16 and 32 macro pins. Registering it would need the reads
delayed too, because the last line of a frame is written one cycle before the
frame can commit. That adds a cycle to every frame's hold time, and with it the
egress testbench's burst (make unit-egress_burst) was measured with one idle
cycle at 16 frames in flight.

The header RAM has its own registered inputs, so a header is written in the
cycle after its commit. A frame started in its commit cycle takes its header
from a register copy of the commit port, and a frame whose first beat is read
in the cycle after its commit takes it from a second copy, because the RAM
returns the old word in the cycle of a write. These copies add no cycle to a
frame's latency.

The beat stage writes into an output queue of four beats, and a beat is read
from the buffer only while the queue and the beats in flight to it leave room.
Each queue entry carries its frame index, so the frame is released
(``release_valid``) in the cycle in which the switch takes its last beat. The
release is combinational from ``m_axis_tready``, a path as short as the queue
pop, and the builder can take the frame again in the next cycle. A frame whose
beats wait in the output queue therefore still counts against the port's 16
started frames, and while the switch holds the port, the descriptors behind
those 16 wait in the scheduler, where a teardown can still discard them.

Buffer frame count
^^^^^^^^^^^^^^^^^^

A re-read frame of ``L`` lines needs 18 + ``L`` cycles from take to its first
beat: four to the first request, ``L - 1`` more requests, seven of re-read
latency, five on the line path, and three through commit and the buffer. A
replay or resend-up adds its copy hint, 3 cycles. A NACK needs 8. A 512-element
round has eight lines whatever its type, and its frame has nine beats in BF16
and 17 in FP32.

A frame holds its buffer frame from take until the switch takes its last beat,
and the builder can take it again one cycle later. The first-beat figures count
to the beat on ``m_axis``, so they include the beat stage and the output queue,
which holds at most one beat of a frame while the switch takes a beat every
cycle. A frame of ``B`` beats therefore holds its buffer frame for its
first-beat time plus ``B`` cycles.

Frames in flight on a port are limited in three places:

- at most ``FRAMES`` = 16 frames from take until the switch takes the last beat,
  which is also the specification's limit on frames started and not yet wholly
  sent,
- at most ``PINS`` = 4 re-read frames pinned, from the start of their line
  requests until the last request is accepted,
- at most eight re-read lines requested and not yet on the line path.

To send frames back to back, a port taking frames of one kind needs as many
buffer frames as the hold time divided by ``B``, because it sends one such frame
every ``B`` cycles:

================================================ ======== ======= ================
Frames                                           Hold     Beats   Frames needed
================================================ ======== ======= ================
NACKs                                            9        1       9
one-line results of two beats                    21       2       11
512-element BF16 results                         35       9       4
512-element BF16 replays                         38       9       5
one-line results of one beat                     20       1       20
================================================ ======== ======= ================

The four pins are enough for each of these. When the banks have free slots, a
pin can take the next frame ``L + 1`` cycles after its frame left the re-read
order, so a 512-element round keeps a pin for nine cycles and a run of one-line
frames needs two pins. A direct result holds its frame from its request,
``RSV_AT`` cycles after the round's first issue, which is six cycles before
its round done record for a one-line round. A one-beat direct result holds its
frame for 14 cycles (from ``I + 19`` to its beat in ``I + 32``), a two-beat one
for 15, and a 512-element BF16 result for 29 (to its last beat in ``I + 47``).

We keep ``FRAMES`` = 16. It covers every mix whose frames average two beats or
more, and runs of NACKs. A frame has one beat only when its payload is at most
62 bytes (15 FP32 elements behind an IPv4 header). A continuous run of one-beat
re-read results sends 16 frames in every 20 cycles and leaves the port idle in
the other four (see Known limits). The buffer RAM per port is 16 x 8 words of
2,048 bits.

This count holds only because frames commit out of order. If they committed in
take order, a NACK taken behind a one-line result would wait for it, and every
frame of the mixed case would hold its buffer frame for about 23 cycles, which
needs 23 frames and more with longer results.

Replays and resend-ups are limited before the frame count is. Each sends a copy
hint and a build-start check on the port's check channel, which moves one
request a cycle, so a port builds at most one in two cycles. The tracker
accepts one check a cycle from all ports together, beside its descriptors, so
this is also the limit for the whole engine.

In the egress testbench, 24 one-beat FP32 results held on a port and then
released together with 24 NACKs arriving one a cycle leave no idle cycle
between beats, with 16 frames of the port in flight at the peak (make
unit-egress_burst). A registered job entry read would add a cycle to every NACK
and re-read frame and leaves two idle cycles there (design review F17).

Order
^^^^^

Frames of a port are committed oldest complete first and sent in commit order.
We chose this over take order because a frame is then never held by an older
frame that is still reading lines or waiting for its check, so a NACK or a
short result leaves as soon as it is built and the frame count above stays
small. The specification leaves the order of frames on a port free. Among
frames complete in the same cycle the oldest goes first, so frames of one job
that complete together leave in take order. Re-read frames take their pins in
take order, and the line requests of pinned frames interleave, the oldest frame
first on each bank. Direct lines and re-read lines may interleave on the line path
in any order, because each frame keeps its own sum and its own buffer frame. A
direct result may be taken ahead of a queued result that is still in the
scheduler.

Bank read slots
^^^^^^^^^^^^^^^

Line ``l`` of a copy is in bank ``l mod BANKS``. A free-running phase counter,
shared by the ports and cleared by reset, advances one step a cycle. In a given
cycle port ``p`` owns bank ``(phase + p) mod BANKS``. Each cycle the port makes
at most one line request, chosen as follows:

- If a pinned frame has a line left on the owned bank, the oldest such frame
  asks for its lowest line there, and ``rr_owned`` is set.
- Otherwise the oldest pinned frame with a line left asks for its lowest line,
  on whatever bank that line is.

The request is picked one cycle ahead, from the pins and lines as the current
cycle's acceptance and new pin leave them, and is registered, so the
accumulator's bank arbitration starts from flops. Two ports never make owned
requests on one bank in the same cycle.

A re-read does not pass through the issue delay line. A request granted in
cycle ``t`` is registered twice and enters its bank in ``t + 2``, in a cycle in
which the delay line brings the bank nothing, and its line comes back on
``rr_data`` in ``t + 7``. The accumulator grants bank ``b`` in cycle ``t`` as
follows:

- The slot is free when the delay line stage that reaches the bank input in
  ``t + 2`` is empty, that is when no group issued on ``b`` in ``t - 12``.
- An owned request on ``b`` gets a free slot.
- Otherwise the lowest port whose request is not owned gets a free slot.
- An owned request that finds the slot taken keeps ``b`` from issue in cycle
  ``t``. The slot that this frees is the one granted in ``t + 12``, and the
  port owns ``b`` again in that cycle, because 12 is a multiple of ``BANKS``.

A request that is refused is made again, possibly for another line, in a later
cycle. While a frame is the oldest pinned frame of its port and the port has
re-read credits, the port owns each bank once in every ``BANKS`` cycles and uses
that slot for this frame whenever the frame has a line there, and a refused
owned request is granted 12 cycles later. A frame of ``L`` lines therefore has
made all its requests within ``BANKS * ceil(L / BANKS) + 12`` cycles of becoming
the oldest pinned frame, 20 for a 512-element round, and within
``BANKS * ceil(L / BANKS)`` when the banks have free slots. A younger frame
waits at most for the lines of the frames ahead of it. When only one port
re-reads and the banks have free slots, every request is granted at once, so
its frames get one line a cycle. This needs ``PORTS`` no larger than ``BANKS``,
which holds at full size and in the layout build.

Re-reads cost issue a bank cycle only when an owned request is refused, at most
one a port a cycle and one for every line that waits. At the throughput target
a round issues about 16 lines for each line of its result, most results are
direct, and the banks have free slots in most cycles, so contributions lose
few bank cycles to re-reads.

Round flags
^^^^^^^^^^^

A frame's ``ERROR`` and ``SAT`` come from the round done record of a direct
frame and from the check answer of a re-read frame, and an uncorrectable
re-read line sets ``ERROR``. An inner node's overwrite starts the copy's round
flags from the ``W_ERROR`` and ``W_SAT`` of the parent's result frame (see
Accumulator), so the result sent down carries the parent's flags whether it is
built direct or re-read.

Purge, reset and backpressure
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

- A purge walks the job's list in the scheduler and discards every descriptor
  but NACKs. A frame already taken is built to the end. Its check is decided
  before the job's slots are cleared and passes or fails on what the tracker
  holds then. Its ``RESULTS`` or ``DISCARDS`` count is made at its commit stage,
  and ``purge_done`` waits until every taken frame of the job other than a NACK
  has passed that stage and its count has left the port. The count therefore
  reaches the counters before ``TEARDOWN_DONE``, and a later CREATE of the job
  clears it. The wait is bounded by the build of at most 16 frames and does not
  depend on backpressure. A port keeps a bit for each frame other than a NACK
  from its take to its commit stage, and registers each frame's job compare with
  ``purge_job``, so ``purge_open`` is a few gates after flops. The compares are
  then a cycle old, so ``purge_open`` is also raised in every cycle in which
  ``purge_job`` differs from the cycle before. That is the first cycle of a
  purge, in which the scheduler is still busy with it, so no cycle is lost. A
  committed frame held by backpressure is still sent whole, possibly after
  ``TEARDOWN_DONE``.
- Reset clears every valid and status bit, the free and open bits, the age
  matrix, the pins, the check queues, the line queue and the buffer queue.
  Frames in flight are lost. RAM contents are never cleared, and no frame is
  marked complete until it has been taken again and rebuilt.
- Backpressure stops the buffer reader. Frames stay committed, every frame fills,
  no request is granted and no descriptor is taken, so results wait in the
  scheduler. Frames already taken finish their lines, because each owns its
  buffer frame. A frame stopped in mid-stream continues where it stopped.

Latency
^^^^^^^

============================================ ==========================================
Frame                                        Cycles from take to the first beat
============================================ ==========================================
NACK                                         8
re-read frame of ``L`` lines                 18 + ``L`` (26 for a 512-element result),
                                             when the check answer is back by the last
                                             line, the frame is the oldest pinned one
                                             and every request is granted
replay or resend-up                          the above plus the copy hint, 3
direct result                                taken 5 cycles before its first line arrives,
                                             first beat 7 after its round done record
============================================ ==========================================

The job entry read is made in the take cycle, from the take's select of a
request or an offer. The late parent epoch read, whose pick made this path
about eight levels deep, has a port of its own (design review F11). The
full-size synthesis of the release before, in which that pick still drove the
read, found no failing path into the job table.

A frame is picked for commit in the cycle in which its last line is in the word
sum stage, four cycles after that line's select (input register, two cycles of
conversion, then masking into the word sum stage), and c1 adds that line's sum
from the line sum register. The figures above include the input register.

A round done record that finds the scheduler empty and the pipeline able to
take it is offered in the same cycle and never linked (see Idle bypass).
Otherwise it is linked three cycles later and, with nothing ahead of it,
offered three cycles after that (decision, RAM read, then offer). A port with waiting descriptors is offered one in every
cycle in which the builder can take it.

The latency target leaves little room for a queued result. Its round done record
leaves the accumulator with the round's last line, so a one-line result that
takes the scheduler bypass sends its first beat 19 cycles later, and one of
eight lines 26 cycles later. A direct result needs 7 cycles after its round
done record.

Known limits
^^^^^^^^^^^^

A continuous run of one-beat re-read results holds each buffer frame for 20
cycles and sends one frame a cycle, so 16 buffer frames leave the port idle in
four cycles of 20 (see Buffer frame count). Such frames carry at most 62
payload bytes. Covering them needs 32 frames a port, which doubles the buffer RAM
and changes the specification's limit of 16 started frames. Line 0 of every
copy is in bank 0, so a run of one-line frames is also held to the cycles in
which bank 0 has a free slot.

A run of one- or two-beat replays is held to one in two cycles by the check
channel, which carries a copy hint and a build-start check for each replay
(see Buffer frame count). When 24 one-beat replays are requested one a cycle
on one port, the rest start one every two cycles after the first few (make
top-result_replay_rate). Carrying the held copy in the reply descriptor would
leave one check for each replay, which needs a change in the tracker.

A request of a job that is backlogged on its port beside another class gets
no grant, so direct frames never start inside an interval that the share bound
covers (see Scheduler, Share bound). With jobs 1 and 2 backlogged on port 0 at
credits of 160 bytes, job 1 asking for a frame in every cycle from an idle port
and one-beat frames for job 1, the frames that start in 240 cycles are 3.1
credits apart against the bound of 4.62 (make unit-egress_share). Without the
rule, job 1 took every frame while two or more were free, and the same test
measured 6.96 credits.

A job that is not backlogged on a port is outside the bound, and its requests
still take frames ahead of the frames that wait for a class backlogged alone,
for as long as two or more frames are free. The waiting frames get a frame once
the free frames run down to the last one. The latency rule does not count these
cycles when the port sends a beat of another frame in each of them.

A round is queued when all 16 frames of its port are held or taken in its
request cycle, or when it starts off its result port's direct channel. It is
taken after its round done record and needs ``55 + 2 * L`` cycles from the
admission of its last contribution to its first beat, 71 for eight lines. In
the first case the 16 frames ahead of it send at least 16 beats before it,
which the latency rule does not count, so it leaves within 55 counted cycles.
In the second, the group on the channel goes ahead with at least two lines
left, so at least two beats, and an eight-line round queued behind a two-line
round of its port could take 69 counted cycles when nothing else is sent. This
figure is worked from the design and has not been run.

These top-level tests measured the buffer frame contexts. Their latencies were
counted from the admission cycle of the last contribution, as the testbench
counted them then. The testbench now counts from the last contribution's
``tlast``, and the README gives the figures of the tests that miss 64 cycles
that way.


=============================== =============================== ========================
Test                            Worst result latency            Idle cycles while a frame
                                                                waited 64 cycles or more
=============================== =============================== ========================
``egress_burst``                51                              0
``reset_mid_traffic``           52                              0
``reconfig_commit_in_flight``   52                              0
``result_queued_round``         50 (the eight-line BF16 round)  0
``stress_round_rate``           45, one result a cycle          0
``result_reset``                52                              0
``drain_two_jobs``              63                              62
``drain_overload``              98                              154
=============================== =============================== ========================

``result_reset`` admits only eight results a port before its reset, and every
request finds at least nine frames free, so no round is queued. The 18 idle
cycles it once showed were the beats of the frames that the reset cut, which
the testbench did not log (design review F18). The drain tests overload one or
two ports from all four ingress ports. Their rounds are mostly queued, and the
re-reads of the queued rounds get about half the bank slots while issue keeps
the banks busy, so a port's 16 frames wait for lines and the port idles
(design review D12).

At 400 Gb/s a port's share of results is limited by the admission rate of one
frame a cycle over all ports and by its own bus. With four ingress ports each
offered 400 Gb/s (20 bytes of preamble and gap a frame), single-member jobs
and no egress backpressure, the budget is:

================================ ========== ========== ======== ============ ==============
Frames                           Offered a  Admitted   Egress   Frames held  Result
                                 port       in total   port max a port
================================ ========== ========== ======== ============ ==============
one beat, 70 bytes               0.966      1          0.966    13.5 of 16   met
one beat, 128 bytes              0.588      1          0.588    8.2 of 16    met
one line of two beats, 129 bytes 0.584      1          0.5      7.5 of 16    not met at one
                                                       (bus)                 port
one line of two beats, 256 bytes 0.315      1          0.315    4.7 of 16    met
================================ ========== ========== ======== ============ ==============

Rates are frames a cycle. Four ports of short frames offer up to 3.86 frames a
cycle, and the specification admits one, so the ingress buffers fill and
``s_axis_tready`` holds the rest. Every admitted frame is a direct result, so
no bank read slot is used. A port that gets every result of 129-byte two-beat
frames at 400 Gb/s would need 1.17 beats a cycle, more than its bus carries.
Its frames queue in the scheduler while the port sends a beat in every cycle,
so it is never idle, but results wait without a bound for as long as the rate
lasts. Two-beat frames of 154 bytes or more fit one port at 400 Gb/s. These
figures are worked from the design and have not been run.

Reconfiguration and CSR
~~~~~~~~~~~~~~~~~~~~~~~

``bbk_csr`` holds the registers, the shadow entry, the counters, the timeout
event queue and the interrupt. It is split into ``bbk_csr_axil`` (the AXI4-Lite
channels), ``bbk_csr_regs`` (global registers, shadow entry, commands, payload
peaks, the global counters, the timeout queue and the interrupt) and
``bbk_csr_counters`` (per-job and per-port counters, built from
``bbk_csr_count_bank``). ``bbk_reconfig`` runs commands. Between them:

========================= ===== ============================ ==========================================================
Signal                    Dir   Width                        Meaning
========================= ===== ============================ ==========================================================
``cmd_valid``             csr>  1                            pulse: a ``CMD`` write
``cmd_op``, ``cmd_job``   csr>  3, ``JOB_W``
``cmd_entry``             csr>  ``JOB_ENTRY_W``              the shadow entry (computed fields zero)
``cmd_tpl``               csr>  ``TPL_W``
``cmd_busy``              >csr  1
``cmd_done``              >csr  1                            pulse with ``cmd_result``
``cmd_done_next``         >csr  1                            ``cmd_done`` of the next cycle
``cmd_result``            >csr  3
``load_valid``            >csr  1                            pulse: fill the shadow from ``load_entry``, ``load_tpl``
``stat_clear_valid/job``  >csr                               pulse: a CREATE's counter clear, 9 cycles after commit
``teardown_done``         >csr  1                            pulse
========================= ===== ============================ ==========================================================

``bbk_reconfig`` also drives the job table's ``commit_*``, ``state_*`` and
``cfg_rd_*`` ports, the tracker's ``clr_*``, the egress ``purge_*``, and reads
``job_busy`` of the tracker and the accumulator and ``now_unit``. Teardown runs:
state to tearing down, wait until neither the tracker nor the accumulator is
busy with the job, purge its egress descriptors, clear its slots (and any
pending ones), state to free. Before it tests the busy flags, teardown waits
``JT_RD_LATENCY + 3`` cycles, one of them for the job table's input register.
The teardowns and the releases of departing slots
run in ``bbk_reconfig_release``, one job at a time, and the ownership tables
and the command sequence stay in ``bbk_reconfig``.

``bbk_csr`` takes ``drop_*`` and ``pay_level`` from ingress, ``m_stat_*`` and
``m_timeout_*`` from the tracker, ``ecc_*`` from the accumulator,
``res_sent_*``, ``discard_*`` and ``reply_drop`` from egress, and ``job_live``
and ``job_down`` from the job table, and drives ``cfg_*`` and ``irq``.

``irq`` comes from a register, but it must change in the cycle in which a write
of ``INT_STATUS`` or ``INT_ENABLE`` takes effect, because a read accepted in
that cycle already returns the new value. The register is therefore loaded one
cycle ahead:

- ``bbk_csr_axil`` passes on the write that will fire in the next cycle
  (``wr_next_*``), from the address and data being accepted or already held.
- The event inputs are registered once before they set a cause bit, so the
  inputs themselves are the next cycle's events. ``cmd_done_next`` gives the
  same for ``CMD_DONE``.
- ``irq_reg`` takes the causes and enables that the registers will hold after
  the next cycle's write and events.

Counters
~~~~~~~~

The per-job and per-port counters are kept in RAM, in one bank for each event
source. In one cycle ``bbk_top`` can deliver one tracker event, one timeout,
four result-sent, four discard and four drop events, a counter clear, up to
four corrected and four uncorrectable ECC counts and a reply drop. The first
fourteen sources each own a bank, so a bank takes at most one event a cycle and
no event ever waits in a queue.

============ ====== ===================== ============================================
Bank         count  words x bits          events
============ ====== ===================== ============================================
tracker      1      64 x 160              ``m_stat``, kinds ``FRAMES`` to ``NACKS``
timeouts     1      64 x 32               ``m_timeout``
results      a port 64 x 32               ``res_sent`` of the port
discards     a port 64 x 32               ``discard`` and purge counts of the port
drops        a port 16 x 32               ``drop`` of the port, reasons 1 to 10
============ ====== ===================== ============================================

A job's ``RESULTS`` and ``DISCARDS`` are the sums of its words in the four port
banks. Ports that count one job in the same cycle therefore update different
banks, and their events are merged when the register is read. The ECC,
reply-drop and timeout-lost counters are single registers, so they stay in
flops with their own adders, as do the ``PAYLOAD_PEAK`` registers.

A bank runs a three-stage pipeline. The issue stage reads the event's row, the
add stage adds the increment and the write stage writes the row back. The RAM
read misses the two rows still in flight behind it, so the add stage takes the
newer of the write stage and the last written row when either is the same row.
Back-to-back events on one counter are therefore counted exactly.

Each row has a valid bit in flops. Reset and ``stat_clear`` drop the valid bit,
and the add stage takes zero for a row that is not valid, so the RAM is never
swept. A clear also kills every operation on its row that is in the pipeline,
including the event that arrives in the same cycle, so the clear wins.

The clear of a CREATE must fall between the tracker events of the decisions
on the old entry and those on the new one. The job table lands a commit one
cycle after ``commit_valid``, so a tracker read in the cycle after the commit
still returns the old entry, and the tracker sends a decision's ``m_stat``
eight cycles after its table read. ``bbk_reconfig`` therefore raises
``stat_clear_valid`` nine cycles after ``commit_valid``, in the cycle of the
last event decided on the old entry, which the clear removes. The first event
decided on the new entry comes one cycle later and is kept. The command stays
in its commit state until the clear and raises ``cmd_done`` in the next cycle,
so a read after ``CMD_DONE`` includes the clear, and a CREATE takes nine cycles
longer than a MODIFY.

The other sources count nothing of the job between the commit and the clear.
Its timeouts, results and discards after the commit come from rounds decided
on the new entry, which take longer than nine cycles. Those of its earlier life
are all counted, or held as a purge count (see Purge counts), by the end of its
teardown, and a CREATE spends at least ``RECIP_SHIFT + 1`` cycles in the divider
before it commits. A purge count that is still held when the clear comes is
dropped by it.

Updates need the RAM read port in every cycle at full rate, so a register read
takes it from them:

- A read takes the port from the event of that cycle, which is then kept as a
  pending bit (one a counter, in flops) and added by the next update of its row.
- A read may take the port only when the event of that cycle finds its own
  counter not yet pending. Each refused cycle folds at least one pending bit and
  no bit is set while the read waits, other than by a held purge count, so the
  wait is bounded by the bank's pending bits (320 in the tracker bank).
- The read adds its row's pending bits and is forwarded like an update, so it
  returns the count of every event before the cycle in which it was granted.
- A read of ``RESULTS`` or ``DISCARDS`` is granted only when all four port banks
  can give up the port in the same cycle, so the sum is a count that held at one
  cycle. Two add stages sum the words.

Purge counts
^^^^^^^^^^^^

A purge counts the job's own discards on each egress port and offers them once,
as ``purge_discard_count`` (``DISCARD_COUNT_W`` bits) for ``purge_discard_job``,
held on ``purge_discard_valid`` until ``purge_discard_ready``. The purge does not
finish until every port's count is taken. The port's discards bank takes the
count into a holding register from which ready is driven, and later adds it to
the job's row as one more operation through its pipeline, with the count in
place of the increment. The add stage stays one 32-bit add, and the count
never reaches the RAM address. Ports that offer in the same cycle use their own
banks.

The held count shares the read port with events and reads:

- It takes the port by the rule that a read uses, when the event of that cycle
  can be deferred into its pending bit.
- It goes ahead of a read, so a read never passes a count that its bank holds.
  A read of ``DISCARDS`` accepted after the purge has finished includes the
  count.
- The bank takes no count while a read of ``DISCARDS`` waits, so a read waits
  for at most one count a bank.
- A clear of the row drops a held count and kills one in the pipeline. Because
  the clear is registered once on its way in and the count is not, a count
  taken in the cycle of ``stat_clear_valid`` for its job is removed and one
  taken a cycle later is kept, as for events.

Every party has a bounded wait at full size:

======================== ========================================================
Party                    Longest wait
======================== ========================================================
event                    none, it is issued or deferred in its own cycle
held purge count         64 refused cycles, one for each pending bit of the bank,
                         so it takes the port within 65 cycles
read of ``DISCARDS``     264 refused cycles (256 pending bits, and in each of the
                         four banks one held count and the event that it defers),
                         so it is granted within 265 cycles
purge count offer        330 refused cycles, a held count of the port (65) and
                         then one read of ``DISCARDS`` (265). When the port's
                         previous count has left the bank, 265
======================== ========================================================

The other reads keep the bound of their banks' pending bits. The bound checkers
assert the held count bound (``a_bulk_bound``), every read bound
(``a_read_bound``) and the offer bound (``a_offer_bound``).

In the synthesis build the RAM wrapper keeps arrays of up to 4,096 bits in
flops, so only the tracker bank maps to macros there. The other banks are flop
arrays with one adder a bank instead of one a counter.

RAMs
----

==================== ====== ======================================== ==========
RAM                  count  words x bits                             owner
==================== ====== ======================================== ==========
accumulator bank     4      4,096 x 2,304 (32 SECDED words)          accumulator
payload buffer       a port 64 beats x 1,024                         ingress
slot state           1      1,024 x 221                              tracker
egress buffer        a port 16 frames of 16 beats x 1,024            egress
egress headers       a port 16 x 720                                 egress
frame records        a port 16 x 434                                 egress
job templates        1      64 x 416                                 job table
counters             14     one 64 x 160, nine 64 x 32, four 16 x 32 csr
descriptor links     1      result and reply descriptors             egress
slot owners          a port 1,024 x 18 (three jobs a slot)           egress
parked records       a port 1,024 x 103 (one record a slot)          egress
round formats        a port 2,048 x 26 (one a result id)             egress
descriptor queue     a port 32 x 352                                 ingress
==================== ====== ======================================== ==========

Queues in RAM
~~~~~~~~~~~~~

``bbk_fifo`` keeps a queue of more than 4,096 bits (``WIDTH * DEPTH``) and
at least 32 entries in a ``bbk_ram_1r1w``, and any other queue in flops. The
bit limit is the RAM wrapper's own, so every queue in RAM maps onto macros in
the synthesis build. The depth limit is the word count of the smallest macro
(``fakeregfile_32x46``). A shallow wide queue would take a column of macros
and use a few words of each, so it stays in flops. The choice follows from the
instance's parameters, and no instance names it.

Only the ingress descriptor queue (32 x 352, 11,264 bits) is in RAM, in eight
``fakeregfile_32x46`` macros a port with every word used. The re-read line
queue (8 x 2,049) and the egress output queue (4 x 1,185) are over the bit
limit but shallow, so they stay in flops. The layout sizes keep the same
choice.

Every push writes the RAM at the tail. The head is the RAM's read word, which
holds between reads, except for an entry that became the head in the cycle in
which it was pushed (a push into an empty queue, or a push and a pop while one
entry is held). That entry cannot be read back in time, so it is also taken
from ``s_data`` into a bypass register, and ``m_data`` selects between the two.
A pop reads the entry behind the head, which was written at least one cycle
earlier, so a read and a write never meet on one word and the write-first
question of the macros does not arise.

The RAM form is cycle-identical to the flop form at its ports. ``s_ready``,
``m_valid`` and ``count`` are equal in every cycle, and ``m_data`` is equal in
every cycle in which ``m_valid`` is asserted. ``m_data`` of an empty queue
differs between the forms and must not be used. We checked the identity in
two ways:

- ``make unit-fifo`` runs both forms side by side, with random valid and ready
  at changing rates and resets in mid-traffic, against a reference queue, at
  nine sizes from 1 x 1 to the descriptor queue and the two shallow wide
  queues, each forced into the RAM form.
- ``dv/formal/fifo`` proves both forms equal at every step with abc pdr,
  without bound, at depths 1 to 5 and 8.

The macro address and write data pins are driven by ``tail_reg``,
``next_head_reg`` and ``s_data`` as the flop store was. Only the read enable
depends on ``m_ready``, through one gate. ``m_data`` comes from the macro
output (218 ps after the clock in the slow corner library) through a 2:1
multiplexer, where the flop form had a select over every entry.

``make synth-unit UNIT=bbk_ingress_port`` gives 36,767 cells and 9,440 um2
with the descriptor queue in macros, against 82,836 cells and 16,036 um2 with
the queue in flops (48,076 cells of them in the queue). Before placement the
queue's worst paths have 920.3 ps of slack into the macro write data, 1,008.8
ps into the read enable and 1,148.1 ps from the macro output to the port. The
unit's worst path is in the parser in both runs (+231.1 ps, against +272.4 ps
with the queue in flops).

Proofs
------

The proofs cover at small sizes what simulation misses most easily. Each one is
a SymbiYosys task under ``dv/formal/<unit>/``, and ``make formal`` runs every
task as a run of its own, three at a time. A task passes only when SymbiYosys
reports PASS, so a counterexample, an unreached cover, an undecided proof or a
time-out fails it. A bounded task checks every trace from reset up to its depth
and says nothing about longer ones, so its depth is chosen to reach the window
that the property is about.

Every property is also a concurrent assertion in the unit's bound checker, so
the unit and top-level tests check it at full size in Verilator.

=================== ============================= ======================== ============================================
Task                Size                          Engine, depth            Properties and bound checker assertions
=================== ============================= ======================== ============================================
tracker ``bmc``     one port, two jobs, two       smtbmc yices, 14 steps   An add joins the open round of the same job,
                    slots, four members                                    epoch and sequence, with a rank not yet seen,
                                                                           and never a completed round. A round
                                                                           completes once, with exactly the job's member
                                                                           count. A slot turns valid only for a live job
                                                                           whose range holds it. No slot of a cleared
                                                                           range is valid when ``clr_done`` is seen. A
                                                                           parent result overwrites only a partial-sent
                                                                           round. ``bbk_tracker_sva``: ``a_add_*``,
                                                                           ``a_complete_members``, ``a_valid_owner``,
                                                                           ``a_clear_*``, ``a_overwrite_partial``
tracker ``cover``   as above                      smtbmc yices, 14 steps   Completion by an add, a three-member round,
                                                                           a clear that leaves both slots invalid, an
                                                                           overwrite
job table           two jobs, one egress port     abc pdr, unbounded       Every read returns the entry and template of
                                                                           one commit, apart from the state and parent
                                                                           epoch, which have writers of their own.
                                                                           ``bbk_job_table_sva``: ``a_trk_snapshot``,
                                                                           ``a_cfg_snapshot``, ``a_egr_snapshot``
count bank          four rows of 8 bits, 3-bit    abc pdr, unbounded       A held purge count takes the port within five
``bounds``          purge counts                                           cycles, a read is refused at most six times,
                                                                           no count is taken while a read waits, and no
                                                                           read passes a held count.
                                                                           ``bbk_csr_count_bank_sva``: ``a_bulk_*``
count bank          two rows of 4 bits, 2-bit     abc pdr, unbounded       Every read returns the reference count of its
``counts``          purge counts                                           row as it stood in the grant cycle, or zero
                                                                           after a clear of the row, with events, purge
                                                                           counts and clears in any cycle
bank ``forward``    one lane, four lines,         abc bmc3, 30 steps       Every write equals sequential
                    integer add, same-line                                 read-modify-write in issue order, a re-read
                    issues five cycles apart                               returns the newest value, and written words
                                                                           are never reported as errors.
                                                                           ``bbk_acc_bank_sva``
bank ``cover``      as above                      smtbmc bitwuzla,         A checked add at every distance from 5 to
                                                  24 steps                 10 cycles, and a re-read through the bypass
bank ``drain``      as above                      abc pdr, unbounded       Nothing leaves the bank 10 cycles after its
                                                                           last issue (read issue to write stage, plus
                                                                           one). ``bbk_acc_bank_sva``: ``p_drain``
=================== ============================= ======================== ============================================

The tracker harness can offer a descriptor in every cycle, and each is decided
seven or eight cycles after it is accepted. Fourteen steps therefore hold at
least five decisions after reset: a whole four-member round and a duplicate of
one of its ranks, with a clear anywhere among them. The compare stage forwards
the states of the three decisions ahead of it, so a decision with every
forwarding path in use falls inside the window. The covers are reached within
11 steps.

The count bank harness grants a read only on yield, as the counters do, and
starts the next read a cycle after a grant at the earliest. Its reference adds
a purge count in the cycle after the bank takes it, the cycle in which the
holding register meets the bank's clears.

The job table proof writes one free bit into every field of each commit, so an
entry that mixes two commits shows two values. It is built with one egress port,
so it covers egress port 0 only. The checker asserts at full size, on the
tracker, configuration and every egress read port, that a read returns
``JT_RD_LATENCY`` cycles later the entry (and template) of the job it named, as
the table stood in the read cycle. The egress assertions delay their expected
entries through registers instead of ``$past``. Verilator 5.052 gives a
``$past`` in a generate loop one register, fed by the first iteration, when its
expression uses a signal declared in the loop. Every port would then be compared
with the entry named on port 0. The bank proof keeps same-line issues five cycles
apart, as the issue scheduler does, and compares each write with a reference
that applies the updates one at a time (see Accumulator bank for its depth).
