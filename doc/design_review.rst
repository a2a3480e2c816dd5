Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan added the cases marked
S. The design of the pipelined issue scheduler was reviewed the same way, with
the specification, and added the cases marked P. Each row gives the failing case
on the old plan, its severity, the fix now in the specification or the
microarchitecture, and the test or run that covers it.

==== ======================================================== ======== ============================================ ========================================
ID   Failing case                                             Severity Fix                                          Covered by
==== ======================================================== ======== ============================================ ========================================
R1   A link duplicate of the completing frame arrives two     high     A held round has a result-ready bit, set     tracker unit test (duplicate before
     cycles after completion, matches the held round and is            when the round's last line is written. A     result-ready); top-level
     replayed before the completing lines are written, so the          match before it is set is a duplicate, and a retransmit_after_completion
     sender gets a result without the last contribution.               build checks the bit at its start.
R2   A bad frame's verdict rewinds the payload write pointer  high     No rewind. A bad frame goes on as a drop     ingress unit test (bad frame followed at
     while the next frame's beats are already behind it, so a          descriptor and frees its beats in order.     once by a good frame); top-level
     good frame is summed from stale data.                                                                          bad_frames
R3   A parent's result frame matches an inner node's held     high     Result frames are decided first: an          tracker unit test (result and NACK
     round in partial-sent and triggers a resend up, and the           overwrite when the held round is partial-    frames on inner-node jobs); top-level
     two switches loop. A duplicate parent result after the            sent, otherwise a drop. They are never       inner_parent_lost
     overwrite is replayed back up, another loop.                      replayed or NACKed and their epoch is not
                                                                       compared.
R4   Groups {0,2} and {1,3} in one window both need the       high     The second-level adder is granted at issue   accumulator unit test (two two-member
     tree's second-level adder. The younger waits inside the           like a bank, and the tree has one latency    groups spanning both halves in one
     tree, leaves late, misses its forward, and a                      for every group.                             window)
     contribution is lost.
R5   Exact-mode partials of two 64-member inner nodes         high     Exact adds saturate on signed overflow and   lane unit test (saturating add); top-
     overflow 32 bits at the parent and wrap. A result                 set the sticky SAT flag. Frames between      level exact_saturation and
     converted back to float and converted again at an inner           switches carry raw fixed point (FIX32), and  arith_exact_tree (fails, listed)
     node saturates twice.                                             only frames to leaf workers convert back.
R6   A 9,000-byte frame fills the 64-beat payload buffer      high     The parser writes at most the beats the      ingress unit test (jumbo frame on an
     before tlast, tready falls, and the port is dead.                 element count needs and takes a longer frame empty port)
                                                                       at full rate, dropped as oversize.
R7   A quota change from range 8 to 16 maps a held round to   high     The entry keeps the previous epoch's base,   tracker unit test (range 8 to 16 keeps
     another slot, so a late retransmission is NACKed, the             range and reciprocal, old-epoch frames map   the held result replayable); top-level
     member resends alone, and the slot refuses later rounds.          with them, departing slots are released no   reconfig_quota (fails, listed)
                                                                       sooner than one timeout later, and a lost
                                                                       round gets a result-lost NACK.
R8   One shared result builder puts the fourth of four        high     One builder per egress port.                 egress unit test (four results
     simultaneous results at about 119 cycles.                                                                      completing together on four ports); top-
                                                                                                                    level latency_four_ports
R9   The first latency sum left out the payload read,         high     Re-budgeted at 50 cycles with the builder    top-level latency_four_ports and
     crossbar, bank read and the slot modulo stages, and came          taking the completing lines as they are      fp32_single_port
     to 66 to 70 cycles.                                               written.
R10  Four single-member groups on four ports one cycle apart  high     Groups form over aligned five-cycle windows  accumulator unit test (staggered
     serialize on the same-line rule, and a hot slot absorbs           of tlast cycles, at most one frame a port.   arrivals on one slot, latency measured);
     only one group per five cycles.                                                                                top-level throughput_bf16
R11  Scrub writes lose the slot RAM's write port to admission high     Per-slot valid bits in flops, cleared for a  tracker unit test (clears in mid-
     under 64-element frames, so teardown never ends.                  range in a few cycles. Reset and release     traffic); control unit test (teardown
                                                                       clear bits and never sweep the RAM.          bound); top-level reconfig_live
R12  The layout build at two ports and 64 slots keeps LANES = medium   LANES is a real parameter. The layout        make pnr (every module of the block's
     64, far beyond what the flow routes here.                         build narrows it and goes unit by unit,      netlist at two ports, 64 slots and
                                                                       each module of the block's synthesized       eight lanes; the README gives the units
                                                                       netlist laid out alone from one config       that pass)
                                                                       and SDC.
S1   After job A shrinks its range and job B takes the        high     The slot state holds the owner's job tag,    tracker unit test (late frame after a
     released slots, a late frame of A's old epoch matches             and every held-round and open-round match    quota change where another job owns the
     B's held round by epoch and sequence and is replayed B's          compares it, so the frame gets a NACK.       slot)
     data.
S2   Teardown releases slots whose result descriptors are     high     Teardown purges the job's waiting results,   egress unit test (purge with a released
     still linked in a backpressured egress queue. A new               partials, replays and resend-ups before its  slot's descriptor still linked); top-
     owner's result for the same slot overwrites the link,             slots are released.                          level teardown_late_frames
     and two queues share an entry.
S3   A quota change reuses slots, so a new-epoch chunk        high     Members resolve every old-epoch chunk before tracker unit test; protocol model; top-
     completes and frees an old-epoch result a member still            sending in the new epoch, and sequences are  level rank_leaves
     needs, or an old chunk is dropped as older than the               compared only within one epoch, so a newer-
     slot's newest round on every retry.                               epoch frame always starts a round.
S4   Received NACKs meet the no-job row and are answered with high     A NACK or result frame is never answered. A  tracker unit test (NACK and result
     NACKs, so two switches exchange NACKs forever. A parent           NACK on a live inner job stores the parent   frames); protocol model
     that commits a new epoch NACKs the inner node's partial,          epoch and resends the partial with it.
     which drops the NACK, and the round hangs.
S5   A single second-level adder limits four ports to 80 % of high     Tree inputs are multiplexed so any two-      accumulator unit test ({0,2} and {1,3}
     400 Gb/s when ports pair up as {0,2} and {1,3}.                   member group uses either first-level adder,  in one window); top-level
                                                                       and {0,2} and {1,3} run together.            throughput_bf16_aligned
S6   With a range that is not a power of two, sequence 0      medium   Sequences are compared as serial numbers,    tracker unit test (range 12 starting
     after a wrap maps to the slot of 2^32 - 4 and frees its           and a member receives every outstanding      just below 2^32); top-level
     result while a member may still need it.                          result before it sends sequence 0 after a    sequence_wrap
                                                                       wrap.
P1   A complete group is formed while an older group of its   high     Every bank's first line is compared with     accumulator unit test (completing group
     copy issues lines 0 to 3, and its plan compares only              that bank's history, as for any group (the   one to six cycles into an older group)
     line 0 with the history. Line 1 passes dependency (the            text named only line 0). The RTL already did
     older group has issued it) and issues again two cycles            so.
     later, so an update is lost.
P2   Groups {0,2} and {1,3} issue together and both seem to   high     No change. The first-level adder inputs are  accumulator unit test (R4 case); issue
     need the root adder of ((p0 + p1) + (p2 + p3)).                   multiplexed (S5), so a two-member group is   checker tree assertions
                                                                       one add on adder A or B and never uses the
                                                                       root. The text now says so.
P3   The oldest startable group has no bank because its lines medium   A group with no bank in the plan is not a    accumulator unit test (slot 13 behind a
     wait for an older group of its copy. It wins nothing,             start candidate, so younger groups start     group with no bank)
     and no younger group of another slot starts until it              past it.
     does, which adds cycles to their latency and fills the
     table.
P4   Two rounds complete on one result port. The younger, as  medium   A complete group that would take a direct    accumulator unit test (two direct rounds
     start candidate, loses the direct channel to the older            channel held by a started group with more    on one result port)
     every cycle for eight cycles and holds back every other           than one line left is not a candidate. It
     start.                                                            starts in the cycle after the holder's last
                                                                       line.
P5   The history, read as the last five issues of a bank,     high     The history has one entry a cycle, empty     accumulator unit test (same-line wait on
     never ages on an idle bank, so a group behind an older            when the bank took no update, so an address  idle banks)
     group of its copy waits forever.                                  leaves it five cycles after its issue. The
                                                                       RTL already did so, and the text now says
                                                                       it.
==== ======================================================== ======== ============================================ ========================================


Pipelined result path
---------------------

The pipelined egress result path was reviewed in the same way, from the
requirements, the specification and its design text. E8 is a case on the
earlier design with two build contexts a port, which the pipeline removes.

==== ======================================================== ======== ============================================ ========================================
ID   Failing case                                             Severity Fix                                          Covered by
==== ======================================================== ======== ============================================ ========================================
E1   Three ports replay a five-line round every six cycles,   high     Each port may ask only for the bank (phase + egress unit test (four ports re-reading
     all starting together, and among re-reads the lower port          port) mod BANKS in a cycle, with one phase   together under a lower-port-first bank
     wins the bank. Port 3 reaches the bank they keep busy             counter for all ports, so no two ports ask   model, assertion that ports never ask
     and is never accepted, so its pin stays up and nothing            for one bank and every request is accepted   for one bank)
     else leaves port 3.                                               at once.
E2   A replay fails its check and is retired without a        high     A retire pointer frees frames in ring order. egress unit test (overlap batches with
     commit. Nothing frees its buffer frame, so the port               A failed frame is released at the commit     failed checks while older frames
     stops taking frames, or, if it counted as free at once,           stage and passed only once every older frame stream); assertions on takes and
     a take reuses a frame still on the wire.                          is released. The RTL did this, and the text  releases
                                                                       now says so.
E3   A direct partial reads its job entry at its reservation. high     A partial taken at its reservation, or       egress unit test (late epoch, direct and
     A row 1 NACK decided before the round is result-ready             straight from its round done record, reads   queued partials, checksums by tshark)
     stores a new parent epoch, and the partial leaves with            the entry again two cycles after the round
     the old one.                                                      done record. The epoch is added to the
                                                                       checksum at commit.
E4   Sixteen one-beat results queue on one port, and a burst  medium   The scheduler reads the next head and picks  egress unit test (back-to-back burst, no
     of NACKs arrives one a cycle. The scheduler offers a              the next turn in the cycle of the take, so   cycle without an offer while the builder
     result every five cycles and a NACK every two, so the             it offers in every cycle the builder can     can take); unit-egress_burst (no idle
     port idles while frames older than 64 cycles wait.                take. Frame lengths come from a per-job      cycle); top-level egress_burst (fails,
                                                                       table of lengths the builder returned, and   listed as a known issue)
                                                                       the charge is corrected when the frame's own
                                                                       length returns. Eight frames in flight could
                                                                       not cover the build time of one-beat frames,
                                                                       so a port now holds 16 and commits the
                                                                       oldest complete frame first.
E5   A committed frame of a torn-down job waits under         medium   purge_done waits until every taken frame of  egress unit test (purge while six
     backpressure, TEARDOWN_DONE is set, the job is created            the job but NACKs has passed the commit      results are built on a held port, all
     again and the frame leaves, counted in the new job's              stage and its RESULTS or DISCARDS event has  counted before purge_done, none after)
     RESULTS.                                                          left, so the count lands before
                                                                       TEARDOWN_DONE. The frame is still sent
                                                                       whole.
E6   NACKs taken every two cycles need the header record and  low      No change to the RTL. The commit stage reads egress unit test (pool full, NACKs
     a beat-0 header in one cycle from what the text called            the port's frame record RAM and beat 0 reads committed back to back)
     one header RAM.                                                   the buffer's header RAM, two RAMs. The text
                                                                       now names them apart.
E7   A 512-element FP32 frame was counted as 16 lines, and    low      Counts redone: eight lines for every type,   egress unit test (peak frames in flight,
     the longest take-to-first-beat case and the NACK frame            replays 32 cycles for BF16, seven frames     7)
     count were understated.                                           needed, eight provided.
E8   On the two-context design, direct results that overlap   medium   The pipeline takes a descriptor in any cycle egress unit test (overlap batches mixing
     without a gap keep one context building a direct result           without a reservation, and direct results do direct results and replies on one port)
     in every cycle, so a waiting replay is never taken.               not block it.
E9   A queued partial waits under backpressure while the      low      The specification now checks waiting         egress unit test (checks answer partial-
     parent's result overwrites the copy. The specification's          partials and resend-ups for a partial-sent   sent for partials); the reference model
     check did not cover partials, so it would be sent with            round, and results and replays for a done    does not model this discard yet
     the overwritten data.                                             one, as the RTL does.
==== ======================================================== ======== ============================================ ========================================


Bank register copies and bypass
-------------------------------

The bank's register copies, its five-cycle same-line bypass and the spacing of
5 were reviewed in the same way, from the requirements, the specification and
the bank's design text.

==== ======================================================== ======== ============================================ ========================================
ID   Failing case                                             Severity Fix                                          Covered by
==== ======================================================== ======== ============================================ ========================================
B1   Two adds of one line five cycles apart. The text had the high     The compare is with the operation whose      accumulator unit test (bank case, an
     bypass compare look at ALU stage 4 in the newer add's             result leaves the ALU in the next cycle      add and a re-read at every distance from
     cycle 3, which holds an operation issued four cycles              (ALU stage 5, ``a_addr_reg[ALU_LATENCY -     5 to 11 and three adds at every pair of
     earlier, so the older add is missed and its group lost.           2]``). The text had the stage wrong, and     distances); bank forwarding proof
                                                                       both tables now name the register.           (bounded, spacing 5) and its cover task
B2   A one-cycle reset while an update is in the ALU output   low      The bank gates the enables it gives the RAM  bank checker (no RAM access in reset) in
     stage. An enable copy without reset still performs its            wrapper with reset, so the copies load zero  every test, with resets under traffic in
     write after reset, and the copies are unknown after               at every reset edge. The bypass selects take top-level reset_mid_traffic
     reset in a run from X.                                            the bank's reset.
==== ======================================================== ======== ============================================ ========================================


Same-line grouping and pace
---------------------------

The grouping of same-line contributions (one frame a port in a five-cycle
window, a group closed by a newer group of its copy, the pre-add tree, and one
add of a line every five cycles through the ALU bypass) was reviewed the same
way, from the requirements, the specification and the accumulator's design
text.

==== ======================================================== ======== ============================================ ========================================
ID   Failing case                                             Severity Fix                                          Covered by
==== ======================================================== ======== ============================================ ========================================
G1   Four one-beat FP32 frames (2^24, 1, 1, 0) on four ports  high     The specification now says a frame belongs   the top-level tests with same-window
     with ``tlast`` in one cycle. The specification did not            to the window of the cycle in which its      groups (``bf16_four_ports``,
     say which cycle puts a frame in a window: by ``tlast``            ``tlast`` was accepted. The design and the   ``arith_types``,
     they form one group (0x4B800000), by admission cycle              reference model already did so.              ``frames_admission_rate``), compared
     two groups (0x4B800001).                                                                                       bit-exact with a model that windows by
                                                                                                                    the ``tlast`` cycle
G2   Ports 0 to 3 send 16 two-beat frames each to one line    medium   None in this release. Window edges split     ``unit-acc_pace`` (19 port mixes),
     with port 0 one cycle off the others. Window edges split          one-frame groups off, and each group is one  listed as failing in
     off one-frame groups, 20 groups add five cycles apart,            add five cycles after the last. One group a  ``dv/known_failing.txt``
     and the result leaves 80 cycles after the last                    line a window in admission order, or two
     contribution (target 64).                                         partial sums a line, is not built.
G3   One port sends most of a round's two-beat frames to one  medium   None in this release, as G2. A line takes    ``unit-acc_pace`` (single-port mixes),
     line. Same-port frames never share a group, so the line           0.2 of one port's frames a cycle against     listed as failing
     takes 0.2 frames a cycle against 0.5 offered: 16 frames           the 0.5 that a port offers.
     give 92 cycles, and 64 frames fill the group table so
     other jobs' frames wait.
G4   A one-member job of range 64 whose port 0 sends one-beat medium   A one-line candidate no longer keeps a       accumulator unit test (one-line stream
     BF16 frames back to back, each to a new slot. The plan            younger group of its ports waiting in the    of 48 single-member rounds on one port,
     counted the group starting in its cycle as unstarted, so          plan, because it issues its only line and    one start a cycle)
     the next group of the port started only every other               retires in the cycle it starts. The issue
     cycle, results fell behind by a cycle a frame and the             stage's port order test still holds any
     24-entry table filled after about 48 cycles.                      group planned behind a candidate that does
                                                                       not start. Completion records went from 8
                                                                       to 32, because each is held about 27 cycles
                                                                       and eight limited such a stream to eight
                                                                       starts in 27 cycles.
G5   Four ports offer two-beat frames back to back so         medium   Checks have their own read path: a copy of   tracker unit test (descriptors back to
     decisions run one a cycle with a lasting backlog, while           the held-round fields beside the slot state  back beside checks from every port)
     replays are built, each after a check. Every check took           RAM and a second read of the flag flops. The
     an admission cycle and blocked the next one, so each              answer comes three cycles after acceptance
     check cost every later frame a cycle while the backlog            and takes no admission cycle.
     lasted.
G6   ``FIX32`` inputs 0x7FFFFF00, 0x200 and -0x200 on ports   low      The specification now says that saturating   lane unit test (saturating add); top-level
     0, 1 and 2. The specification said an exact sum does not          adds follow the group shape and order, with  ``arith_exact_tree``, bit-exact against
     depend on order, but a saturating add does.                       this case as its example.                    the model's group shape
G7   Group {1,2,3} of 2^24, 1 and 1. The design text let      low      The text now says adder A takes ports 0 and  top-level ``arith_types`` and
     either first-level adder take any two ports, where the            1 and adder B ports 2 and 3 for three or     ``bf16_four_ports``, bit-exact
     specification's shape gives ``p1 + (p2 + p3)``.                   four members, as the RTL does.
G8   A duplicate on port 1 between two accumulating frames    low      The text now says that only an item that     no change in RTL (the group table closes
     of one window. The text said a work item closes the               accumulates, starts or overwrites joins or   on a new group only when the item is not
     open group that it does not join, which would split the           closes a group, as the RTL does.             ``WORK_FREE``); top-level
     group if it applied to a dropped frame.                                                                        ``lossy_replay`` and ``soak_1`` send
                                                                                                                    duplicates among contributions
G9   The design text kept a fourth history entry that no test low      The text's close-marker case and the         not a design fault; accumulator unit
     reads, counted a cycle for a close marker in the cycle            admission example are corrected. The RTL     test and ``unit-acc_pace`` give the same
     of a join (never together), and gave the 61-cycle figure          history now keeps the three entries that     results with three entries as with four
     without its aligned port phase.                                   the plan compares.
==== ======================================================== ======== ============================================ ========================================


Same-line pace with admission windows
-------------------------------------

A design that keeps pace with admission was reviewed the same way, from the
requirements, the specification and its design text. A window becomes five
admission cycles, a group takes every contribution of its round admitted in
one window from any ports (at most five), a five-leaf pre-add tree sums it,
and a bank calendar replaces the issue history, because groups with several
members on one port or five members reach the bank later. It needs changes to
the pre-add tree and the admission merge and is not built, so G2 and G3 still
stand. These rows are faults of that design text and its fixes are in the text
only. No RTL has them, so no test or run covers them, and each becomes a test
when the design is built.

==== ======================================================== ======== ============================================ ========================================
ID   Failing case                                             Severity Fix                                          Covered by
==== ======================================================== ======== ============================================ ========================================
G10  A five-member group on ports 0, 1, 2, 0 and 1 (a run of  high     The same-line test is one-sided: the bank    none, the design is not built
     two, so a bank offset of six) and a completing single             cycle of a line is at least five after every
     member on port 3 close together under admission windows.          calendar entry of that line, so a younger
     The symmetric same-line test let the younger group's              group's update always lands later.
     bank cycle come five cycles before the older group's
     first write, so rank 5 was lost (5.0 for 6.0), and an
     exact-mode variant lost its SAT.
G11  One port of one-beat frames to one line with a duplicate medium   The chain wait is taken in the bank offset,  none, the design is not built
     every ten frames, four ports of two-beat frames with              with a value delay line of up to 14 lines a
     duplicates, and one port alternating between two slots.           bank, so a group issues once its ports and
     Groups held at the issue stage for the chain idled their          tree block are free. A cycle model of the
     port, which has no spare read cycle at one frame a                rules counts 59, 56 and 54 cycles.
     cycle: 69, 68 and up to 77 cycles.
G12  Five one-beat frames of one port in one window. Read     high     A run is read last member first, so a        none, the design is not built
     first member first, member 0 of a run sat at a history            member's history depth is its run index and
     depth that depends on the run length, which a leaf                leaf i needs depths 0 to i (60 line inputs).
     multiplexer with one depth a port for each run index
     cannot reach.
G13  Two eight-line frames of one port admitted in one window medium   None in the design. The port reads those     none, the design is not built (the
     behind a six-cycle backlog, and a third member that               lines one a cycle, as it does in the present figures are cycle counts on the
     completes the round in the next window. The group issues          RTL, which was not measured in this case. It design's latency budget)
     its lines two cycles apart, and the last group waits for          needs a wider payload read or an allowance
     its last line: 65 cycles, and up to 94 with five such             in the latency rule.
     frames of one port.
G14  An inner node's partial of 1.0 + 2.0 is overwritten by   low      The text says that an overwrite is no group  none, the design is not built
     the parent's result of 10.0. The draft text kept the              and replaces the held copy's value.
     overwrite as a later group of the round, so the round
     could be read as 13.0.
==== ======================================================== ======== ============================================ ========================================

Result path with several pins a port
------------------------------------

The result path with four pins a port, owned bank slots and commit of the
oldest complete frame was reviewed in the same way, from the requirements, the
specification and its design text, and added the cases marked F. Of that
design, the accumulator's side (pins, owned slots and the re-read path) was
built first, and the result port's side (four frames of a port re-reading at
once) followed with the release of a buffer frame at its last beat (F5, F6). The
design that makes every buffer frame a build context (F7 to F10) was reviewed
in the same way before its RTL and added F11 to F16. F17 to F19 were found by
tests of its RTL.

==== ======================================================== ======== ============================================ ========================================
ID   Failing case                                             Severity Fix                                          Covered by
==== ======================================================== ======== ============================================ ========================================
F1   A queued BF16 round of eight lines completes on a port   medium   None in this change. A context for every     top-level result_queued_round, which
     whose two contexts hold one-line rounds that completed            buffer frame would make the round direct,    fails the latency check (69 cycles, 71
     one and two cycles earlier. It is re-read after its               but it needs a wider R_CTX and a busy bit    counting the two one-beat results) and
     round done record and its first beat leaves 67 cycles             for each frame in the accumulator. Listed    is listed as a known failure
     after its admission, not counting the two one-beat                under Known limits with its figure (55 + 2L
     results ahead of it.                                              cycles).
F2   One-beat replays are requested one a cycle on one port.  medium   Checks of pinned frames and copy hints take  top-level result_replay_rate (24 replays
     Each sends a copy hint and a build-start check on the             turns while both wait. The buffer frame      start over 46 cycles, one every two
     port's one check channel, so the port builds at most one          count and Known limits name the check        cycles after the first six)
     replay in two cycles. Checks of pinned frames went ahead          channel as the limit. Carrying the held copy
     of hints, and a hint's answer starts a pin whose check            in the reply descriptor would leave one
     reaches the channel five cycles after the hint, so the            check for each replay, but it is a tracker
     two kinds went in runs of five and the replays left in            change and is not built.
     bursts of five every ten cycles (24 starts over 48
     cycles). The text had named the frame count as the
     limit.
F3   The pin argument had a re-read share the issue delay     low      Re-reads bypass the delay line and enter the accumulator unit test (re-reads checked
     line with the group it holds back, while the budget took          bank two cycles after the grant, in a slot   against the model, with owned and
     five cycles for a re-read, and the delay line alone has           that issue leaves free, and come back seven  refused requests); issue checker
     13 stages. In the RTL a re-read line came back about 20           cycles after it. An owned request refused    p_reread_first and p_one_reread; top-
     cycles after its request, so queued results in                    for want of a slot keeps its bank from       level exact_saturation and sequence_wrap
     exact_saturation and sequence_wrap left late.                     issue, which frees the slot that the port is
                                                                       granted 12 cycles later. The argument now
                                                                       rests on the group's 14-cycle lead.
F4   A port whose request loses a bank asks for another line  low      rr_* is specified as a request of one cycle  egress checker a_owned_bank and
     in the next cycle with rr_valid still high, so rr_*               that rr_ready grants and that the port may   a_distinct_owned_banks; egress unit test
     broke the valid and ready rule that the Interfaces                change or withdraw after a refusal. The      (random refusals of every request)
     section gives every channel not marked as a pulse. The            table lists rr_owned and PORTS * PINS pins.
     accumulator table still showed one pin a port.
F5   Eighteen two-beat frames of job 14 wait for port 1 while medium   A frame is released in the cycle in which    top-level stats_reply_pool (DISCARDS
     the switch holds the port, and the job is then torn               the switch takes its last beat, from the     after the teardown); buffer checker
     down. A buffer frame was freed once its last beat                 frame index that each output queue entry     a_release_at_last_beat
     entered the four-beat output queue, so the held port              carries. The held port starts 16 frames and
     started all eighteen, two more than the 16 started                the rest wait in the scheduler, where the
     frames of the specification, and the teardown found none          teardown discards them.
     to discard (DISCARDS 0).
F6   With the release of F5, a port held by the switch takes  low      A bypassed take enters the length queue with egress unit tests egress and
     every result through the scheduler bypass, uncharged,             its charge bit clear. Its length fills the   egress_burst (a cycle without an offer
     and learns no frame length. After the release the first           table and corrects no deficit.               while a descriptor waits fails)
     result taken from a list found no length for its job and
     kind and held the turn until its length returned, so the
     port was offered nothing while results waited.
F7   A BF16 round of eight lines completes one and two cycles medium   Every buffer frame is a build context. A     top-level result_queued_round; the
     after two one-line rounds of its port. Both contexts              completing group asks for a frame 19 cycles  accumulator and egress unit tests
     are busy, so it is queued until its round done record             after its first issue and is direct whenever (request refused with 16 frames held)
     and leaves 69 cycles after its admission.                         the port has a free frame then.
F8   A queued round's re-read lines wait on the line path     medium   Queued rounds arise only when 16 frames are  top-level egress_burst,
     behind the eight direct lines of a newer round, and the           held, and each direct line that goes ahead   reset_mid_traffic,
     port idles while the frame waits (egress_burst 8,                 belongs to a frame of at least as many beats reconfig_commit_in_flight and
     reset_mid_traffic 10, reconfig_commit_in_flight 4,                that is sent first. Direct lines keep        result_reset (no idle cycle while a
     result_reset 19 idle cycles).                                     priority, and no queue is added.             frame waits)
F9   A single-member job completes a round with every one-    medium   The frame is taken 19 cycles after issue,    top-level stress_round_rate
     beat frame on one port. A direct frame held from issue            so a one-beat result holds it 14 cycles and
     needs 32 frames at one result a cycle, and two contexts           16 frames carry one a cycle.
     give 0.46 results a cycle.
F10  The result port's late-read pick drives the job table's  medium   The late parent epoch read has a port of its make synth at full size on the release
     egress read ports through about eight levels into 19              own (F11), so the entry read carries only    before, with the pick on the path: no
     64:1 read multiplexers and the RAM address (-309.8 ps).           the take's select. A registered read was     failing endpoint in the job table
                                                                       built and taken back (F17).
F11  An inner node's single-member job sends one-beat         high     The late parent epoch read has a read port   egress unit test (a direct partial's
     frames back to back on one port, so every cycle carries           of its own on the job table's parent epoch   round done while its port gets a request
     a frame request. The late parent epoch read ran only in           flops, so no request or take holds it off,   every cycle); result port checkers
     a cycle without a request, so partials 0 to 15 held all           and a partial is complete once its answer    a_epoch_read_job and a_epoch_answer
     16 frames without committing, later rounds were refused,          is back.
     and the port stayed idle until the stream ended.
F12  A queued result is charged 1,090 bytes, and a MODIFY     none     Not a fault of the design. The specification top-level drr_commit_length; result port
     that adds an 802.1Q tag lands before its entry read.              now charges the length a frame had when it   unit test (an offered length no frame can
     The frame is built 1,094 bytes long, fails the compare            began to wait and discards a frame whose     have is discarded, counted, and reads no
     with offer_bytes and is discarded.                                length changed (Frame order on one port).    line)
F13  Jobs A and B each have a replay waiting on port 0, and   medium   A request gets no grant while its job is     egress unit test egress_share (charges of
     A also completes a one-line round every cycle there.              backlogged on the port and another class is  frames that start: 3.1 credits apart
     Every request wins over the scheduler offer, so B                 too, by the scheduler's registered bit of    against 4.62, and 6.96 on the design
     starts nothing while A starts 12.5 quanta in 100                  each class (set by its E2 link, cleared by   without the rule); scheduler checkers
     cycles, against the bound of 3.25. The top-level test             the decision that takes its last waiting     a_backlog_counts and a_backlog_multi;
     drr_four_jobs failed on the design as written.                    descriptor) and a registered bit for two or  result port checkers a_request_share_hold
                                                                       more classes. The bits rise in the fourth    and a_direct_not_backlogged; top-level
                                                                       cycle after the round done record, from      drr_four_jobs
                                                                       which the specification counts the frame,
                                                                       so no direct frame of either class starts
                                                                       while the bound applies, and the refused
                                                                       round goes through deficit round robin.
                                                                       The last-free-frame rule is kept.
F14  The buffer frame count kept 18 + L and 8 cycles from     medium   The table and Known limits are recomputed    none; the figures follow from the latency
     take to the first beat after the entry read gained a              from 19 + L and 9 (one-beat re-read results  table, whose NACK and re-read figures the
     cycle, so every hold was one cycle short (one-beat re-            idle 5 cycles in 21), and a direct 512-      egress unit test and top-level
     read results idle 5 cycles in 21, not 4 in 20).                   element BF16 result holds its frame 29       result_replay_rate measure
                                                                       cycles.
F15  A direct frame taken between two scheduler takes         low      Only offered frames return a length, and a   result port checker a_cost_of_offer;
     returned its length into the scheduler's length queue,            record with R_DIRECT set is never linked     egress unit test (direct and queued
     and a direct record for a slot with a queued result               and never rewrites a waiting result.         rounds of one port in the overlap
     could have rewritten it, as the text read.                                                                     batches)
F16  The text kept a context map that freed a direct frame    low      The map and direct_release are deleted, and  result port checkers a_request_free_frame
     the cycle after its round done record, while it was               the stage cycles (A + 3, A + 5), the three-  and a_no_take_of_committed
     still in commit or streaming, and stale stage cycles              cycle late read and the spare cycle of a
     (A + 2, A + 4, a two-cycle late read, three spare                 direct frame are aligned.
     cycles for a direct frame).
F17  Found by make unit-egress_burst on the RTL: 24 one-      low      The job entry read is made in the take cycle egress unit test egress_burst (0 idle
     beat results held on a port are released with 24 NACKs            again (F10), so re-read frames and NACKs     cycles)
     one a cycle, and the port leaves 2 cycles idle between            gain no cycle.
     beats (0 before), because a registered entry read adds
     a cycle to every NACK and re-read frame.
F18  Found by make top-result_reset on the RTL: each port     none     Not a fault of the design, traced. Only      top-level result_reset, which passes
     gets a 17-beat result every 9 cycles, twice its bus               eight results a port are admitted before     (0 idle cycles, latency 52)
     rate, so most requests find 16 frames held and are                the reset, every request finds at least
     queued, and the port idles 18 cycles while old frames             nine frames free, so no round is queued,
     wait. F8 had named this test as covered. Each idle                and every port sends a beat in every cycle
     cycle's cause was not traced.                                     from its first result to the reset. The 18
                                                                       cycles were the beats of the frame that the
                                                                       reset cut on each port (6, 5, 4 and 3 on
                                                                       ports 1, 2, 3 and 0), which the testbench
                                                                       logged only for frames that reached their
                                                                       last beat. The testbench now logs the beats
                                                                       of a cut frame, and the timing rules count
                                                                       them as beats of another frame.
F19  Found by make top-result_purge on the RTL: 64 eight-     high     A completing group never waits for its       top-level result_purge; accumulator unit
     line rounds of two jobs complete on port 3 at four                result port's direct channel. When a         tests (of two and of three rounds of one
     frames in 9 cycles. A completing group that waited for            started group holds it with more than one    result port, only the first asks for a
     its result port's direct channel held back the younger            line left, it starts at once without it,     frame and none waits); issue checker
     groups of its member ports, so the ingress ports were             makes no request and is queued. This         p_one_direct_line
     held 125 to 133 cycles each and admission fell behind.            replaces the wait of P4. An eight-line
     Allowing one waiting group a port did not help.                   round queued this way behind a two-line
                                                                       round can take 70 counted cycles (worked,
                                                                       not run).
==== ======================================================== ======== ============================================ ========================================

Egress scheduler rebuild
------------------------

The egress scheduler is rebuilt in the classic form of deficit round robin,
with an active FIFO, exact frame lengths charged at enqueue and a credit that
covers the longest frame of each job. Rows D1 to D3 are faults of the previous
scheduler that the rebuild removes. Both drr_small_quantum and drr_nack_quantum,
which failed on the previous scheduler, pass on the rebuilt one. The design
text of the rebuild was reviewed the same way before its RTL was written, and
rows D4 to D10 are the faults of its first version. Each test named for them
was written against the fixed design and passes on its RTL. The first version
was not built whole, but copies of the RTL with one fix taken back each were
run on the DRR unit test: without D4's fix the list count checker fails in the
first case, without D5's the newer round is lost at offset 3, without D8's only
3 NACKs are decided in the 23 cycles of the purge, and without D9's no record
is taken in its own cycle. D6 and D7 were not run that way. The cases of D10
fail on the RTL before its fix, where job 2's result is discarded in the
teardown case.

==== ======================================================== ======== ============================================ ========================================
ID   Failing case                                             Severity Fix                                          Covered by
==== ======================================================== ======== ============================================ ========================================
D1   Twenty NO_JOB NACKs for tag 64 wait alone on port 0      medium   NACKs whose tag is JOBS or above form a      top-level drr_nack_quantum (NACKs for
     while job 0 is live with a quantum of 1 byte, and leave           class of their own (class 64) with a credit  tag 64 beside a live job 0 with a
     with about 2,430 idle cycles between them.                        of 90 bytes, so they never spend job 0's     quantum of 1) and drr_nack_tags
     bbk_slot_issue builds the reply request's job field from          deficit. The class is taken from the tag
     the tag's low six bits, so tag 64 gives job 0, and the            when the reply is linked. The specification
     scheduler links the reply into job 0's list by that               names the class and its credit.
     field and charges it job 0's quantum.
D2   Jobs 14 and 15 have quanta of 1 and 64 bytes and frames  high     The credit is QUANTUM raised to 90 + 4 *     top-level drr_small_quantum
     of 98 and 322 bytes. A turn added one quantum, so most            COUNT, the job's longest frame, so every
     turns started no frame, and each such turn cost the port          turn starts a frame, and the first frame of
     cycles. The port was idle for 3,228 cycles while frames           a turn always starts. A turn that ends hands
     waited, against the back-to-back rule.                            over to the next set in the same cycle. The
                                                                       share bound is stated in credits.
D3   A MODIFY changes job 3 from 512 to 16 BF16 elements      medium   Every descriptor carries its exact length    top-level drr_two_jobs_random and
     while ten of its results wait. Each is charged the                from job_frame from the cycle it is linked,  drr_deficit_reset (share bound with
     learned length of the old entry (1,090 bytes) and                 and the builder returns nothing. A frame     mixed lengths); a top-level test of a
     corrected after its take, so the turn                             whose length at its build differs from its   commit that changes a waiting frame's
     decisions use lengths the frames do not have, and a               charge is discarded and counted in           length is to be written with the RTL
     frame of a kind with no learned length holds the turn             DISCARDS, which the specification now
     until its length returns.                                         states.
D4   Job A's only result is popped from the current set while high     A turn that ends counts the class as         unit egress_drr (a second result of one
     a second result of A is in E2, with job B in the next             backlogged when an E2 link of it lands in    job at 14 offsets around the first one's
     set and the FIFO empty. B takes the next cycle, A's set           the same cycle, by compares of registered    pop, beside one-frame turns of another
     is cleared as not backlogged, and the E2 link lands in            class ids, and a class at the FIFO head with job and a third job joining)
     A's cleared entry, so A has one waiting result, is                nothing waiting is dropped only if no link
     inactive and is in no set or FIFO. The result and every           of it lands. A bound checker requires every
     later one of A on the port are never decided.                     class with waiting descriptors to be active
                                                                       and in a set or the FIFO.
D5   A queued result R1 is taken in the cycle of the E0 read  high     E0 masks the queued bit with the registered  unit egress_drr (newer round of a
     of the newer round R2 of its slot, or in the cycle                takes and discards of its cycle, and E1      waiting slot, sent at 16 offsets around
     before it. E1 still sees the slot queued, so R2 rewrites          masks it again with those of its own cycle,  the older round's take)
     a descriptor that is gone: R2 is never sent and R1 is             so the two cycles in which a clear is not
     counted twice in DISCARDS.                                        yet in the bit are both covered.
D6   Job A's last frame is taken, B takes the next turn and   medium   A set that is empty or vacated in the cycle  unit egress_drr (same sweep as D4, job C
     A's set is left empty because the FIFO is empty, while            loads the FIFO head whenever the FIFO holds  joining at seven offsets)
     E2 activates job C in the same cycle and pushes it into           a class, and a class that E2 activates while
     the FIFO. No rule loads the empty set, B's one-frame              the FIFO is empty is loaded into such a set,
     turn cannot end, and no decision is made again.                   also one vacated in the same cycle.
D7   Job A's records arrive every five cycles and each waits  medium   The specification counts a class as          unit egress_drr and egress share checks,
     at least six, so by the specification A is backlogged             backlogged for the bound from the fourth     measured while both classes stay
     throughout, but the scheduler sees each frame three               cycle after its record, or after its reply   backlogged; no test can fail on the
     cycles after its record and A's list empties between              leaves the reply queue, until the scheduler  first design, because the fix is to the
     them. A gets 200 frames and B 300 in 1,000 cycles, far            picks its frame. No scheduler can give a     specification
     outside the share bound.                                          class more frames than arrive.
D8   Job J has 300 queued results and job K's results wait    medium   A third link RAM copy, written with the      unit egress_drr (purge of a job in the
     when J is torn down. The purge holds every decision               other two, is read by the walk. The decision current turn beside a stream of NACKs:
     while the walk visits one descriptor a cycle, so the              is held only for the two cycles that flush   no cycle without an offer while frames
     port is idle for about 260 cycles while K's frames wait.          the reply queue and the cycle of the detach, wait)
                                                                       and other classes are served during the
                                                                       walk.
D9   With the bypass removed, an idle record is offered six   medium   A record that finds the scheduler wholly     unit egress_drr (idle bypass: three
     cycles after it arrives, so queued rounds of 2 to 4               empty is offered on s_done in its own cycle  records each taken in its own cycle);
     lines on an otherwise idle port take 65 to 69 cycles to           with its length from job_frame, as the first top-level latency tests
     their first beat and miss the 64-cycle target that they           frame of its class's turn, and is linked
     met before.                                                       only if the builder does not take it.
D10  Job J's result for slot X waits on a held port when a    medium   A generation bit for results: an id is a     unit egress_reuse (teardown after reuse,
     MODIFY moves J off X and job K takes X. K's record finds          slot and a generation, and an owner RAM      newer round of the new job, slot back to
     X queued and rewrites J's descriptor, in J's list. A              keeps the job of each generation. K's        the old job, three owners, reuse around
     teardown of J then discards K's live result and counts            record is linked in K's class under the free the take); checker a_result_own_class
     it to J.                                                          generation. J's result stays in J's list,
                                                                       fails its check or is purged, and is counted
                                                                       to J. A record that finds both generations
                                                                       held by other jobs is parked (see D13).
D11  Jobs 1 and 2 have credits of 3,000 bytes and frames of   high     A turn that ends because the class has       unit egress_drr share checks, which
     2,114 and 98 bytes. Job 2's list empties at a decision            nothing ready clears its deficit, also when  failed this way on a copy without the
     in the cycle in which its next record is linked, so its           a link of the class lands in that cycle. A   idle bypass (found there, not by the
     turn ends early but it counts as backlogged (the fix of           bound checker requires every deficit to stay design review)
     D4) and keeps its deficit, and every such short turn              below the credit plus 4,096.
     adds a credit. Its deficit reached 28,628 bytes and job
     1 started one frame in a window in which job 2 started
     9.8 credits.
D12  Jobs 17, 18 and 19 with credits of 890, 490 and zero     medium   None in the scheduler, which offered a frame top-level drr_tiny_quanta, which fails
     bytes keep queued results of 466, 486 and 670 bytes               in every cycle in which the port had a free  and is in the known-failing list; unit
     (4, 2 and 5 lines) waiting on port 0 with tready high.            buffer frame. The re-read path needs a line  egress_drr (three classes of tiny
     The last round is admitted 64 cycles before cycle                 rate above the port's payload rate, or a     quanta: turns rotate, every turn starts
     1273, and the port still idles for 2 cycles at cycle              share of the bank slots while groups issue.  a frame, no cycle without an offer)
     1289 while frames wait. Each frame was taken as soon              That change belongs to the result pipeline
     as a buffer frame came free, but its lines came late.             and is not built.
     While rounds were still being added, the accumulator
     accepted 154 of the port's 273 re-read requests in
     cycles 1000 to 1272, because an issued operation takes
     the bank slot first. A 16-bit result needs a line for
     every beat of payload, so the lag shrinks only by the
     spare beats of jobs 18 and 19, 3 in 18 cycles, and the
     port runs back to back only from cycle 1291.
D13  Slot X passes from job 1 to job 2 and then to job 4 by   high     Both waiting results belong to jobs that     unit egress_reuse (three owners, four
     quota changes while port 0 holds (tready low) a result            have lost the slot. The record is parked,    owners, five owners with the slot back
     of job 1 and one of job 2 for X. Job 4's round done               one a slot in a parked record RAM, and is    to the first, a parked record rewritten
     record finds both generations queued for other jobs and           injected into E0 once a generation of its    1, 2 and 10 cycles later, a parked
     is dropped, so job 4 loses a result although both                 slot clears. A later record of the slot      record's job torn down and created
     waiting results will fail their checks.                           takes its place and counts it to its own     again, the first owner torn down);
                                                                       job. A purge drops the purged job's parked   checkers a_park_behind_others,
                                                                       records (at once since the fix of T7).       a_parked_other_job and a_inject_parked
                                                                                                                    and top-level owner_three_jobs,
                                                                                                                    owner_five_jobs, owner_two_ports and
                                                                                                                    owner_teardown_third
D14  Job 1 (FP32 SUM, COUNT 8) has a result of epoch 1        high     Every round done record and reply request    unit egress (four listed results and a
     waiting on a held port and a replay of its epoch 1                carries its round's format. The scheduler    replay across a change to BF16 with
     round asked for, when two MODIFYs that change only                charges it behind the current header and     three times COUNT, and random builds
     QUANTUM move it to epoch 3. The job table kept the                keeps it with the frame (format RAM, reply   whose job table entry shows another
     format of two epochs and refused the round as lost,               RAM), and the builder builds from it. The    format); result port unit test (each
     so neither the result, the replay nor a NACK came. A              job table keeps the current format only      kind of frame takes the round's format,
     waiting result of the previous epoch failed the same              and refuses no round, so only a changed      not the entry's); top-level
     way once a MODIFY changed COUNT or SCALE.                         SH_ENCAP can fail a waiting frame.           epoch_replay_* and stress_format_change
                                                                                                                    and the format_* tests (replays and a
                                                                                                                    waiting result two epochs old, overwrites
                                                                                                                    after COUNT and SCALE changes, a resend-up)
D15  Port p holds while jobs A and D lose slots 1000 to 1019, medium   A parked record is injected only while the   unit egress_reuse with the fix; no test
     E's 20 records for them park, E is torn down and tready           four-entry discard queue has three free      drives builder discards and injections
     rises. The builder discards a stale result every cycle            entries, because its E1 drop comes two       together
     and the purge sweep injects one of E's records every              cycles later and one push a cycle can come
     three cycles, each dropped at E1 with a discard event.            first.
     The discard queue pops only in a cycle without a builder
     discard, so it overflows and E's DISCARDS loses counts.
D16  Job C's record is parked behind stale results of jobs A  low      The specification now counts such a frame as specification change, no test
     and B, and A has 200 frames ahead of its stale one. C is          backlogged only once it has joined its
     not backlogged in the scheduler until A's frame is                class's frames on the port.
     discarded, so job D starts about 200 frames while C
     starts none, against the share bound.
==== ======================================================== ======== ============================================ ========================================

Round format
------------

The first case below fails on the design that kept the format of a job's current
and previous epochs only, and the fix keeps the format with the round. The second
was found in the review of that fix.

==== ======================================================== ======== ============================================ ========================================
ID   Failing case                                             Severity Fix                                          Covered by
==== ======================================================== ======== ============================================ ========================================
K1   An inner node's round of BF16 with ``COUNT`` 12 goes up  high     The slot state keeps the held round's format tracker unit test (inner round after a
     as a partial, and a MODIFY sets ``COUNT`` 6 before the            (``S_H_FORMAT``), written when the round     COUNT change and after a SCALE change,
     parent's 12-element result arrives. Row 2 compares the            completes. Row 2 compares the parent's count replay two epochs on); accumulator unit
     count with the job's current ``COUNT`` and drops the              with its ``COUNT``, and the overwrite, every test (round done format); tracker proof
     result, so the members never get it. With an EXACT job            round done record and every replay or        and checkers a_held_count,
     whose ``SCALE`` changes from 3 to 0, the overwrite                resend-up request carry the round's format.  a_overwrite_format, a_reply_format
     converts with ``SCALE`` 0 and every element is 2^-3
     times the right value.
K2   Job A (QUANTUM 1) holds 64 done rounds of 512 FP32       low      None in the scheduler, which shares the port specification change; no test
     elements, and a MODIFY sets COUNT 16, so its credit is            fairly by frames. The specification counts a
     154 bytes. Replays of the old rounds (2,114 bytes) keep           frame longer than its class's credit as a
     waiting on port 0 beside job B's results (credit 2,138).          charge of one credit in the bound.
     Each turn A starts one replay by the first-frame rule,
     so A's charge in credits grows by 13.7 a turn against
     B's 1 and passes the share bound after two turns.
==== ======================================================== ======== ============================================ ========================================

Teardown under other traffic
----------------------------

The cases below fail on the purge that moved only in cycles that the port's
other traffic left free, and the fixes make every step of a purge independent
of that traffic.

==== ======================================================== ======== ============================================ ========================================
ID   Failing case                                             Severity Fix                                          Covered by
==== ======================================================== ======== ============================================ ========================================
T1   Port 0 holds 940 waiting results of job 3 while job 5's  high     The walk's and the dead entries' discards    top-level teardown_busy_port (both
     one-beat rounds reach it every cycle, each rewriting              are all of the purged job, so they are       sizes), purge_back_to_back; unit
     job 5's waiting frame of its slot. TEARDOWN of job 3:             summed in a purge count that is offered to   egress_purge (walk beside rewrites)
     the walk visits a descriptor only in a cycle without an           the ``DISCARDS`` bank once at the end. The
     E1 event, so the teardown ends only when job 5 stops,             purge returns pool entries through a release
     12,786 cycles after the command.                                  port of its own. The walk waits only for a
                                                                       dead entry.
T2   About 940 records of job 3 are parked on port 0, and job high     No injection while a purge runs. The purged  top-level teardown_busy_parked (both
     4, which has nothing on any port, is torn down while              job's parked records are dropped without     sizes), purge_parked, purge_parked_twice;
     job 5's rounds arrive every cycle. The sweep injects              waiting for any cycle, at once since the     unit egress_purge (parked records beside
     every parked record, each only in a cycle without an              fix of T7.                                   rewrites)
     arriving record, so the teardown takes 14,748 cycles.
T3   28 replays of job 1 wait in port 0's reply queue, which  high     The purged job's replies are marked spent in top-level purge_replays,
     moves only in a cycle without a record, and the purge             the queue at the purge's first cycle and as  purge_resend_ups; unit egress_purge
     waits for them to reach E1. With job 50's rounds                  they arrive, counted then, and leave at the  (replies held by back-to-back records)
     arriving every cycle the teardown takes 6,276 cycles.             head without a link.
T4   A NACK in the purged list is requeued only in a cycle    medium   The reply queue takes a requeued NACK and a  unit egress_purge (requeue beside a reply
     without ``enq_valid``, so replies arriving every cycle            new reply in one cycle.                      every cycle)
     hold the walk.
T5   A sweep that waits at a slot while a record of the slot  high     Found in the design of T2. The drop of T7    unit egress_purge (drop races); drop
     is in E0 to E2 never ends behind a job that rewrites its          never waits: a record in E1 that takes a     assertions in the scheduler checker
     result there every three cycles (the two copies of a              dropped place counts it, and E0's view is
     slot alternate, each at most every ``LINE_SPACING``).             masked with the drop.
==== ======================================================== ======== ============================================ ========================================

The review of these fixes found the cases below.

==== ======================================================== ======== ============================================ ========================================
ID   Failing case                                             Severity Fix                                          Covered by
==== ======================================================== ======== ============================================ ========================================
T6   A replay of job J waits in the reply queue while a       high     A spent reply is not marked again, and a     unit egress_purge (second purge of a
     record arrives every cycle. TEARDOWN of J marks and               spent head that is not owed leaves beside a  job, pool entries back beside records)
     counts it. J is created again and torn down again, and            record, returning its pool entry at once.
     the reply, still queued and spent, is counted a second
     time. The spent replies also keep their pool entries,
     so later replies of every job find the pool full.
T7   A record is parked on port 3, which holds, and five      medium   The purge drops every parked record of its   top-level teardown_queue_parked,
     TEARDOWN commands of jobs with nothing on any port are            job at once in its first hold cycle, from    teardown_queue_owners,
     written back to back. Teardowns run one at a time and             the job of each parked record kept in flops  teardown_queue_table (both sizes),
     each purge sweeps every slot, about 1,046 cycles each,            beside its bit, and counts the drop before   teardown_many_owners; unit egress_purge
     so the fifth ends about 5,100 cycles after its command.           the walk. A purge's length no longer depends (quiet purges beside a parked record,
                                                                       on the slots or on parked records.           parked records of several jobs, drop
                                                                                                                    races, mixed parked slots); drop
                                                                                                                    assertions in the scheduler checker
T8   ``count_reg`` and ``purge_job_reg`` of the purge are not low      Both are reset.                              reset of the scheduler in unit tests
     reset, although the count chooses the next phase.
T9   All four ports hold 4,442 waiting frames, each of 63     medium   None. Purging several jobs at once would be  top-level teardown_ports_full (known
     jobs' frames on one port. All 63 jobs are torn down back          needed.                                      failing); listed in Known issues
     to back. Teardowns run one at a time, so the second
     command's job is down only 6,265 cycles after its
     command.
T10  Random purges beside slot moves faster than the top      medium   None. The overflow was already listed; no    unit egress_purge_random (known failing)
     level allows: three builder discards in a row beside an           legal top-level case is shown.
     E1 rewrite every cycle overflow the discard queue, and
     DISCARDS loses an event.
==== ======================================================== ======== ============================================ ========================================
