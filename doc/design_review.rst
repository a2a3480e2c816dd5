Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan added the cases marked
S. Each row gives the failing case on the old plan, its severity, the fix now in
the specification or the microarchitecture, and the test or run that covers it.
A covering test named here that does not exist yet is marked "not written yet".

==== ======================================================== ======== ============================================ ==========================================
ID   Failing case                                             Severity Fix                                          Covered by
==== ======================================================== ======== ============================================ ==========================================
R1   A link duplicate of the completing frame arrives two     high     A held round has a result-ready bit, set     tracker unit test (duplicate before
     cycles after completion, matches the held round and is            when the round's last line is written. A     result-ready); top-level replay test not
     replayed before the completing lines are written, so              match before it is set is a duplicate, and   written yet
     the sender gets a result without the last contribution.           a build checks the bit at its start.
R2   A bad frame's verdict rewinds the payload write pointer  high     No rewind. A bad frame goes on as a drop     ingress unit test (bad frame followed at
     while the next frame's beats are already behind it, so            descriptor and frees its beats in order.     once by a good frame)
     a good frame is summed from stale data.
R3   A parent's result frame matches an inner node's held     high     Result frames are decided first: an          tracker unit test (result and NACK frames
     round in partial-sent and triggers a resend up, and the           overwrite when the held round is             on inner-node jobs); top-level test not
     two switches loop. A duplicate parent result after the            partial-sent, otherwise a drop. They are     written yet
     overwrite is replayed back up, another loop.                      never replayed or NACKed and their epoch is
                                                                       not compared.
R4   Groups {0,2} and {1,3} in one window both need the       high     The second-level adder is granted at issue   accumulator unit test (two two-member
     tree's second-level adder. The younger waits inside the           like a bank, and the tree has one latency    groups spanning both halves in one window)
     tree, leaves late, misses its forward, and a                      for every group.
     contribution is lost.
R5   Exact-mode partials of two 64-member inner nodes         high     Exact adds saturate on signed overflow and   lane unit test (saturating add);
     overflow 32 bits at the parent and wrap. A result                 set the sticky SAT flag. Frames between      top-level exact-mode tree test not written
     converted back to float and converted again at an                 switches carry raw fixed point (FIX32), and  yet
     inner node saturates twice.                                       only frames to leaf workers convert back.
R6   A 9,000-byte frame fills the 64-beat payload buffer      high     The parser writes at most the beats the      ingress unit test (jumbo frame on an empty
     before tlast, tready falls, and the port is dead.                 element count needs and takes a longer       port)
                                                                       frame at full rate, dropped as oversize.
R7   A quota change from range 8 to 16 maps a held round to   high     The entry keeps the previous epoch's base,   tracker unit test (range 8 to 16 keeps
     another slot, so a late retransmission is NACKed, the             range and reciprocal, old-epoch frames map   the held result replayable)
     member resends alone, and the slot refuses later                  with them, departing slots are released no
     rounds.                                                           sooner than one timeout later, and a lost
                                                                       round gets a result-lost NACK.
R8   One shared result builder puts the fourth of four        high     One builder per egress port.                 egress unit test (four results completing
     simultaneous results at about 119 cycles.                                                                      together on four ports)
R9   The first latency sum left out the payload read,         high     Re-budgeted at 50 cycles with the builder    top-level latency measurement in
     crossbar, bank read and the slot modulo stages, and               taking the completing lines as they are      fp32_single_port; full four-port
     came to 66 to 70 cycles.                                          written.                                     measurement not written yet
R10  Four single-member groups on four ports one cycle apart  high     Groups form over aligned five-cycle windows  accumulator unit test (staggered arrivals
     serialize on the same-line rule, and a hot slot absorbs           of tlast cycles, at most one frame a port.   on one slot, latency measured)
     only one group per five cycles.
R11  Scrub writes lose the slot RAM's write port to           high     Per-slot valid bits in flops, cleared for a  tracker unit test (clears in mid-traffic);
     admission under 64-element frames, so teardown never              range in a few cycles. Reset and release     control unit test (teardown bound)
     ends.                                                             clear bits and never sweep the RAM.
R12  The layout build at two ports and 64 slots keeps         medium   ``LANES`` is a real parameter, and the       not run yet: make pnr has not been run
     ``LANES = 64``, far beyond what the flow routes here.             layout build narrows it.
S1   After job A shrinks its range and job B takes the        high     The slot state holds the owner's job tag,    tracker unit test (late frame after a
     released slots, a late frame of A's old epoch matches B's         and every held-round and open-round match    quota change where another job owns the
     held round by epoch and sequence and is replayed B's              compares it, so the frame gets a NACK.       slot)
     data.
S2   Teardown releases slots whose result descriptors are     high     Teardown purges the job's waiting results,   egress unit test (purge with a released
     still linked in a backpressured egress queue. A new               partials, replays and resend-ups before      slot's descriptor still linked)
     owner's result for the same slot overwrites the link,             its slots are released.
     and two queues share an entry.
S3   A quota change reuses slots, so a new-epoch chunk        high     Members resolve every old-epoch chunk before tracker unit test; protocol model
     completes and frees an old-epoch result a member still            sending in the new epoch, and sequences are
     needs, or an old chunk is dropped as older than the               compared only within one epoch, so a
     slot's newest round on every retry.                               newer-epoch frame always starts a round.
S4   Received NACKs meet the no-job row and are answered with high     A NACK or result frame is never answered. A  tracker unit test (NACK and result frames);
     NACKs, so two switches exchange NACKs forever. A parent           NACK on a live inner job stores the parent   protocol model
     that commits a new epoch NACKs the inner node's partial,          epoch and resends the partial with it.
     which drops the NACK, and the round hangs.
S5   A single second-level adder limits four ports to 80 %    high     Tree inputs are multiplexed so any           accumulator unit test ({0,2} and {1,3} in
     of 400 Gb/s when ports pair up as {0,2} and {1,3}.                two-member group uses either first-level     one window); four-port throughput test not
                                                                       adder, and {0,2} and {1,3} run together.     written yet
S6   With a range that is not a power of two, sequence 0      medium   Sequences are compared as serial numbers,    tracker unit test (range 12 starting just
     after a wrap maps to the slot of 2^32 - 4 and frees its           and a member receives every outstanding      below 2^32)
     result while a member may still need it.                          result before it sends sequence 0 after a
                                                                       wrap.
==== ======================================================== ======== ============================================ ==========================================
