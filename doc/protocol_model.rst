Protocol and pipeline models
============================

The retry rules between workers and the engine, and the slot tracker pipeline
that applies them, are checked with two explicit-state Murphi models run by
rumur. Each model is kept at the smallest size at which requests collide. The
models are ``dv/model/protocol_messages.m`` and ``dv/model/slot_pipeline.m``.
Idle fields (empty link entries, absent rounds, finished members) are
undefined, so that they do not multiply the state count.

Message model
-------------

The message model follows frames between workers and engines. A slot of range
1 holds an accumulating round, a held round and two copies, and every engine
decides frames with the decision table of the Interface specification (section
Decision table). One of three topologies is chosen by ``TOPOLOGY``:

========== ===================================================================
Topology   Nodes
========== ===================================================================
1          two workers (ranks 0 and 1) under a root
2          two workers under an inner node, whose parent root has the inner
           node as its only member
3          one worker under an inner node; the root has the inner node
           (rank 0) and a second worker (rank 1) as members
========== ===================================================================

Links:

- Every link holds at most two frames, and all links together hold at most
  three. A link loses any frame, duplicates any frame while there is room, and
  delivers its frames in any order. A frame sent into a full link is lost.
- Workers send each chunk and retransmit it at any time (a timeout) while it is
  unresolved. A worker sends chunk ``s + 1`` only after it holds the result of
  chunk ``s``, which is the window rule at range 1.
- A STALE_EPOCH NACK moves the worker to the carried epoch, and it resends the
  chunk there.
- Each engine changes its epoch once, either keeping its members or with rank 1
  leaving (that worker then stops).

Inside an engine, every accepted group is a line write queued behind at most
two others. The write that completes a round raises round done, which sets
result-ready and sends the result down (root) or the partial up (inner node).
A replay or resend-up is built from the copy at the moment of the decision. A
resend-up after a NACK is built only if the round is result-ready, which is the
builder's start check.

Checks:

- A worker that receives the result of its current chunk finds its own
  contribution in it, and finds a root's final value, not a partial.
- No contribution is added to a copy twice.
- When a held round is freed, no member of the job still needs its result. For
  an inner node as member, "needs" means that its held round is older or is
  still partial-sent.
- A reply for a chunk that a worker has not yet sent, a RESULT_LOST or NO_JOB
  NACK to a live member, and a result or NACK frame sent to a root are errors.
- Liveness: from every reachable state, every member that has not left can
  still finish all three chunks. Because loss is a choice at every step, this
  is the property "every worker finishes once the links stop losing", and it
  also covers deadlock.

Pipeline model
--------------

The pipeline model runs the engine cycle by cycle on one slot with two member
ports (rank equals port), two lines in two banks and three rounds, so that
copy 0 is reused by the third round. Each cycle every member may end a frame
of its current chunk, the admission queue takes tlast order and ascending port
order, and the tracker decides one frame a cycle.

================ ============================================================
Part             Modelled as
================ ============================================================
slot tracker     read, decide and write stages. The decide stage takes the
                 entry of the decision ahead of it (back-to-back forwarding),
                 else the RAM word read one cycle earlier.
result-ready     a per-slot flop beside the valid bit (``READY_IN_FLOPS``),
                 or a bit of the slot RAM word
scheduler        up to three groups in admission order. One line a cycle per
                 group, one issue a cycle per bank, older updates to a line
                 issue first, and same-line issues are at least ``SPACING``
                 (5) cycles apart.
banks            read, five adder stages and write. The read stage and the
                 adder input both take a value from the write stage when it
                 holds the same line, because a read in the cycle of the write
                 returns the old word.
round done       raised when the completing group's last line is written.
                 Sets result-ready and multicasts to each member, which may
                 lose it.
replay builder   one build at a time and one waiting request. The start check
                 requires the held round and result-ready. The build reads a
                 line a cycle and wins the bank read port. Egress
                 backpressure may hold it for up to ``STALLS`` cycles, which
                 is 0 in the standard run. The copy is pinned while the build
                 runs, so a first write into it waits in the scheduler
                 (``PIN_COPIES``).
================ ============================================================

Each line's value is the round it belongs to and the number of that round's
groups it holds. Checks:

- Each update finds the line holding exactly the earlier groups of its round,
  so lines see their groups in admission order and nothing is lost or counted
  twice.
- No same-line update enters the adder while an older one is still in it.
- Round done is raised only when every line holds the whole round.
- No first write issues into a copy that a build is reading, and every line a
  replay reads holds the round that the build started on.
- Liveness: both members finish their three rounds from every reachable state.

Each frame is its own group here. Window grouping only changes which groups
are summed in the tree, and the tree has one latency, so it does not change
any order the model checks.

What the models leave out
-------------------------

- Sequence wrap. Sequences 0 to 2 never wrap, so serial comparison is plain
  comparison. The model assumes that no frame lives for 2^31 chunks.
- Slot ranges above 1, and with them quota changes and the previous-epoch
  mapping.
- Teardown and the NO_JOB row, more than one job on a slot, a rank that joins,
  and more than one epoch change per engine.
- Type, operation and count mismatches (row 8 is reached only by a rank that
  left).
- In the message model, queued reply descriptors: replies are built when they
  are decided, and the reply pool never fills. In the pipeline model, epochs,
  inner nodes, NACKs and window grouping.
- Timeouts and aging, ECC errors and poisoned rounds.
- In the standard pipeline run, egress backpressure on replay builds. With a
  budget of two held cycles a build the run did not finish in five minutes, so
  the standard run has none. CE-3 was found with no pin and a hold that was
  not bounded, on three threads. The same search with a budget of eight
  cycles (``STALLS`` 8) had not reached it within the five-minute limit, so CE-3 is
  reproduced today only by removing the budget check.

Runs
----

The runs below used two verifier threads on this machine (rumur
v2025.02.02-1, C compiled with ``-O2 -mcx16``). Each run explores every state
and then proves the liveness property on each state.

============================== ============ =========== ========= ===========
Run                            Settings     States      Time (s)  Result
============================== ============ =========== ========= ===========
message model, topology 1      defaults     100,105     9         pass
message model, topology 2      defaults     820,039     108       pass
message model, topology 3      defaults     1,328,539   101       pass
message model, topology 2      overwrite    4,515       0.2       CE-1
                               keeps ready
pipeline model                 defaults     72,431      83        pass
pipeline model                 ready in RAM 87,910      34        CE-2
pipeline model                 no pin,      111,332     10        CE-3
                               hold not
                               bounded
pipeline model                 spacing 4    1,053       0.1       CE-4
============================== ============ =========== ========= ===========

The settings of the failing runs are the rules as first written, kept in the
models as constants so that each counterexample can be reproduced.

Counterexamples
---------------

CE-1. An inner node has round 0 partial-sent and result-ready, and a link has
duplicated rank 1's chunk 0 frame. The parent's result arrives and is queued as
an overwrite, and the state becomes done with result-ready still set. The
duplicate is decided before the overwrite's lines are written. Row 5 replays
the held copy, which still holds the partial, so rank 1 takes the partial as
its result. The rule must clear result-ready when row 2 queues the overwrite,
and round done of the overwrite group sets it again. With that change all
three topologies pass.

CE-2. Rank 1 sends chunk 0, rank 0 completes the round, and a retransmission
of rank 1's chunk 0 reaches the decide stage (row 6, not ready) with the slot
word read before the completing group's last line was written. Round done sets
result-ready in the RAM word, and the duplicate's write-back one cycle later
clears it. Rank 0 has lost the multicast, so it retransmits chunk 0 for ever
and each frame is dropped as a duplicate, while rank 1 waits on round 1. The
result-ready bits must sit in flops beside the valid bits, written by round
done and by the tracker's completion and row 2, and read by the decide stage,
so that the tracker's write-back never carries them.

CE-3. Round 0 completes in copy 0 and rank 0 loses the multicast. Two
retransmissions of chunk 0 each queue a replay. The first gives rank 0 its
result, and rank 0 sends chunk 1. The second build passes its start check
(round 0 is still held and ready) and is held by egress backpressure. Round 1
completes in copy 1, which frees round 0, and rank 1's chunk 2 starts round 2
in copy 0, so its first write lands in the lines that the build has yet to
read. The architecture's pin is needed: a first write into a copy that a build
is reading waits until the build ends. The Interface specification states only
the start check.

CE-4. Two groups of one round issue line 0 four cycles apart. The younger
reaches the adder input while the older is in the last adder stage, so its
forwarded value is missing. Five cycles is the least spacing at which the
write stage can forward, which matches the same-line rule.

Directed tests
--------------

=== ========================================================== ==========================================================
CE  Stimulus                                                   Expected outcome
=== ========================================================== ==========================================================
1   Inner-node job, two members. Both send chunk 0, and the    Rank 1 gets no replay of the partial. Its duplicate is
    partial goes up. Drive the parent's result, and in the     counted in ``DUPLICATES`` and it gets exactly the
    next cycle drive a copy of rank 1's chunk 0 frame.         multicast of the parent's result, and the partial is not
                                                               sent up again.
2   Root job, two members. Rank 1 sends chunk 0, rank 0        The retransmission (two cycles after the completing
    completes it, and rank 1's chunk 0 is sent again so that   frame) is counted as a duplicate. Drop rank 0's
    it is decided in the cycle before round done. Drop the     multicast, then resend rank 0's chunk 0: it gets a
    multicast to rank 0.                                       replay with the round's result. Repeat for each offset
                                                               from 0 to 12 cycles after the completing frame.
3   Root job, two members. Round 0 completes, drop the         The held-off replay carries round 0's result exactly.
    multicast to rank 0, send rank 0's chunk 0 twice. Hold     Round 2's result is exact too, and its result frame
    egress tready low on rank 0's port after the second        follows the end of the replay.
    replay's first beat. Complete round 1 and send rank 1's
    chunk 2 while tready is low.
4   Root job, two members on two ports. Send chunk 0 from      Both contributions are in the result, and it matches
    both ports with tlast one window apart (5 cycles), and     the model bit-exact. This is the back-to-back same-line
    again 4 and 6 cycles apart.                                case of the forwarding proof too.
=== ========================================================== ==========================================================

Decisions taken in the models
-----------------------------

- A frame that finds its link full is lost, which also stands for a full
  reply pool.
- Row 1 resends the partial only when result-ready is set, because the builder
  checks it at start. The reason of the NACK is not looked at, as in the table.
- Round done of an inner node's completing group sends the partial with the
  job's parent epoch. The root's result and replay frames carry the result flag,
  so the inner node decides them by row 2.
- Row 11 drops a frame of the accumulating round's epoch whose sequence is
  newer while that round is open, or older than it. This is the same as the
  Interface specification's wording, because an equal sequence always matches
  rows 5, 6, 9 or 10 first.
- A round is freed when its successor completes. "A member still needs it"
  is checked against the members of the current epoch, so a rank that has left
  is not waited for.

Running the models
------------------

Each model is translated, compiled and run under a 300 second limit. A run
passes only if the verifier prints ``No error found`` and exits with status 0:

.. code-block:: sh

   mkdir -p build/model
   for t in 1 2 3; do
     sed "s/TOPOLOGY : 2;/TOPOLOGY : $t;/" dv/model/protocol_messages.m \
       > build/model/protocol_$t.m
   done
   cp dv/model/slot_pipeline.m build/model/slot_pipeline.m
   for m in protocol_1 protocol_2 protocol_3 slot_pipeline; do
     rumur --threads 2 --deadlock-detection off \
       --output build/model/$m.c build/model/$m.m
     cc -O2 -mcx16 -o build/model/$m build/model/$m.c -lpthread
     timeout 300 build/model/$m > build/model/$m.log
     grep -q "No error found" build/model/$m.log
   done

Deadlock detection is off because a finished system has no enabled rule. The
liveness property covers deadlock instead.
