import bbk_model as bm
import frames as fr
import regmap as rm
from run import ENGINE, PORTS, SIZES, fp32_job, random_fp32, reads_of
from tests_owner import last_read
from tests_purge import frames_of, kind_of
from tests_rate import start_cycle

SLOTS = SIZES.get("SLOTS", 1024)
UNIT = 4096
FLOOD_TAG = 63
FLOOD_RANGE = max(SLOTS // 16, bm.STARTED_PER_PORT)
FLOOD_BASE = SLOTS - FLOOD_RANGE
FLOOD_BYTES = 70  # IPv4, no 802.1Q tag, one FP32 element
FLOOD_ROUNDS = 12000  # over all ingress ports, admitted at one a cycle
FLOOD_DELAY = 200  # cycles from the first flood frame to the first TEARDOWN
FILLER_ROUNDS = 20  # of the flood job for each held port, ahead of every other frame
DENSE_PAIRS = 1500
RECREATED_EPOCH = 9
RECREATED_ROUNDS = 4
REPLY_RANGE = 2
PLAIN_RANGE = 16
DOWN_REGS = ("JOB_DOWN_LO", "JOB_DOWN_HI")
REPLY_KINDS = ("replay", "resend-up", "nack")


def down_register(tag):
    return rm.GLOBAL_REGS[DOWN_REGS[tag // 32]]


class ManyTeardowns:
    """Held egress ports whose 16 start places are taken by frames of jobs that live on, then
    waiting frames of many jobs, all torn down back to back while the flood job completes a
    round a cycle for port 0."""

    def __init__(self, stim, label, held):
        self.stim = stim
        self.label = label
        self.held = held
        self.shadow = dict.fromkeys(rm.SHADOW_NAMES)
        self.loader = stim.worker(0, port=1)
        self.askers = {port: stim.worker(0, port=port) for port in held}
        self.parent = stim.worker(9, port=3)
        self.jobs = {}
        self.payloads = {}  # (tag, epoch, seq): payload of the one member
        self.expected = {}  # torn tag: frames that wait at its command and are discarded
        self.nacks = {}  # torn tag: NACKs that still leave after its teardown
        self.replying = {}  # tag: kind of the replies that wait
        self.flood_first = 0  # first sequence of the flood proper
        self.flood_rounds = 0
        self.order = []
        self.recreated = None
        self.stimulus = ""
        stim.egress_held = True
        stim.hold(sum(1 << port for port in held))
        stim.configure_engine()
        stim.plusargs.update(axil_delay=0, watchdog=250000)

    # JOBS AND CHUNKS

    def write_entry(self, job):
        """Only the shadow registers that differ from what is already there are written."""
        for name, value in rm.shadow_values(job).items():
            if self.shadow[name] != value:
                self.stim.write(name, value)
                self.shadow[name] = value

    def create(self, tag, base, size, out_port, count=1, **extra):
        job = fp32_job(None, tag, members=1, count=count, out_port=out_port, rng_range=size, base=base, **extra)
        self.jobs[tag] = job
        self.write_entry(job)
        self.stim.command(rm.CMD_CREATE, tag)
        self.stim.jobs_used.add(tag)
        return job

    def modify(self, tag, **changes):
        self.jobs[tag] = dict(self.jobs[tag], **changes)
        self.write_entry(self.jobs[tag])
        self.stim.command(rm.CMD_MODIFY, tag)

    def chunk(self, worker, tag, seq, not_before=0, epoch=None, gap=0):
        job = self.jobs[tag]
        epoch = job["epoch"] if epoch is None else epoch
        # no NaN, so a one-member round returns the member's own bits
        values = [random_fp32(self.stim.random, special=False) for _ in range(job["count"])]
        data = fr.worker_frame(worker, ENGINE, 0, tag, epoch, seq, job["in_type"], job["op"], values)
        self.payloads.setdefault((tag, epoch, seq), fr.parse_agg(data)["payload"])
        self.stim.frame(worker, data, not_before=not_before, gap=gap, job=tag, seq=seq)
        return data

    def settle(self):
        # Held egress leaves the drain nothing to wait for, so the last rounds get time to
        # complete and every later request comes well after them.
        self.stim.drain()
        self.stim.delay(2 * bm.DECIDE_CYCLES + bm.REPLY_RACE)

    def rounds(self, plan):
        """plan: (tag, sequences) of rounds that the loader completes one after another."""
        self.stim.start()
        first = True
        for tag, seqs in plan:
            for seq in seqs:
                self.chunk(self.loader, tag, seq, not_before=20 if first else 0)
                first = False
        self.settle()

    def ask(self, requests):
        """requests: (worker, tag, sequence, epoch) of copies that the job answers with a reply."""
        self.stim.start()
        for index, (worker, tag, seq, epoch) in enumerate(requests):
            self.chunk(worker, tag, seq, not_before=20 if index == 0 else 0, epoch=epoch, gap=2)
        self.settle()

    # REPLY JOBS

    def reply_jobs(self, first, per_kind, size, count, base):
        """per_kind root jobs that will have replays waiting, as many inner-node jobs that will
        have resend-ups waiting, and as many root jobs that will have NACKs waiting, from tag first
        and slot base up. The NACK jobs take half the range. Returns the next free slot."""
        for index in range(3 * per_kind):
            tag = first + index
            kind = REPLY_KINDS[index // per_kind]
            extra = {}
            if kind == "resend-up":
                extra = dict(inner=1, parent_tag=tag, parent_rank=9, parent_port=self.parent["tuser"],
                             parent_epoch=3, par_mac=0x02CC00000009, par_ip=0x0A0000FE, par_udp=7400)
            width = max(1, size // 2) if kind == "nack" else size
            self.create(tag, base, width, self.held[tag % len(self.held)], count=count, **extra)
            self.replying[tag] = kind
            base += width
        return base

    def reply_rounds(self):
        return [(tag, range(self.jobs[tag]["range"])) for tag in self.replying]

    def ask_replies(self):
        """Two replies for every reply job, from the ingress port of the other held port where
        there is one. A resend-up job gets one from a member and one from a parent NACK."""
        for tag, kind in self.replying.items():
            if kind == "nack":
                self.modify(tag, epoch=2)
        requests = []
        for tag, kind in self.replying.items():
            asker = self.askers[self.held[(tag + 1) % len(self.held)]]
            if kind == "replay":
                requests += [(asker, tag, seq, 1) for seq in range(2)]
            elif kind == "resend-up":
                requests.append((asker, tag, 0, 1))
            else:
                # a sequence newer than the held round's, then an older one
                requests += [(asker, tag, seq, 1) for seq in (100, (1 << 32) - 4)]
                self.nacks[tag] = [fr.NACK_STALE_EPOCH, fr.NACK_RESULT_LOST]
        self.ask(requests)

        stim = self.stim
        stim.start()
        resends = [tag for tag, kind in self.replying.items() if kind == "resend-up"]
        for index, tag in enumerate(resends):
            seq = 1 % self.jobs[tag]["range"]
            data = fr.worker_frame(self.parent, ENGINE, fr.FLAG_NACK, tag, 4, seq, fr.TYPE_FP32, fr.OP_SUM, [],
                                   reason=fr.NACK_STALE_EPOCH)
            stim.frame(self.parent, data, not_before=20 if index == 0 else 0, gap=2, job=tag, seq=seq)
        self.settle()

        for tag, kind in self.replying.items():
            self.expected[tag] = self.jobs[tag]["range"] + (0 if kind == "nack" else 2)

    # FILLERS AND FLOOD

    def fill(self):
        """The flood job completes 20 rounds for each held port in turn, moving to the next port by
        a MODIFY, so the 16 frames that each held port starts are the flood job's. It then returns
        to port 0."""
        self.create(FLOOD_TAG, FLOOD_BASE, FLOOD_RANGE, self.held[0])
        for index, port in enumerate(self.held):
            if index:
                self.modify(FLOOD_TAG, epoch=index + 1, out_port=port)
            self.rounds([(FLOOD_TAG, range(FILLER_ROUNDS * index, FILLER_ROUNDS * (index + 1)))])
        if len(self.held) > 1:
            self.modify(FLOOD_TAG, epoch=len(self.held) + 1, out_port=self.held[0])
        self.flood_first = FILLER_ROUNDS * len(self.held)

    def flood(self):
        """Every ingress port sends the flood job one-beat rounds at 400 Gb/s, port p the sequences
        that leave p as the remainder by PORTS, so each flood slot is fed by one port in rising
        sequence."""
        stim = self.stim
        stim.start()
        workers = [stim.worker(0, port=port) for port in range(PORTS)]
        for index in range(FLOOD_ROUNDS // PORTS):
            for worker in workers:
                seq = self.flood_first + PORTS * index + worker["port"]
                data = self.chunk(worker, FLOOD_TAG, seq, not_before=start_cycle(index, FLOOD_BYTES))
                assert len(data) == FLOOD_BYTES
        self.flood_rounds = self.flood_first + PORTS * (FLOOD_ROUNDS // PORTS)
        stim.delay(start_cycle(0, FLOOD_BYTES) + FLOOD_DELAY)

    # TEARDOWNS

    def teardown(self, tags):
        """Every TEARDOWN as soon as the one before it is decided, each followed by a read of both
        JOB_DOWN registers. Reads of both then run back to back well past the bound, and polls
        that wait for every bit to clear time a late end."""
        stim = self.stim
        self.order = list(tags)
        stim.ops.append(("T", 4 * len(tags), 0, 0))
        for tag in tags:
            stim.write("CMD", rm.CMD_TEARDOWN | tag << 16)
            stim.ops.append(("P", rm.GLOBAL_REGS["CMD_STATUS"], 0x80000000, 0))
            for name in DOWN_REGS:
                stim.read(name)
        stim.ops.append(("T", 2 * DENSE_PAIRS, 0, 0))
        for _ in range(DENSE_PAIRS):
            for name in DOWN_REGS:
                stim.read(name)
        for half, name in enumerate(DOWN_REGS):
            mask = sum(1 << tag % 32 for tag in tags if tag // 32 == half)
            stim.ops.append(("P", rm.GLOBAL_REGS[name], mask, 0))
        stim.read("INT_STATUS")
        for tag in tags:
            stim.read(rm.job_counter(tag, "DISCARDS"))

    def recreate(self, base, size):
        """A new job on the torn jobs' slots, which must all be free by now, completes a few rounds
        that wait on port 0 until the port is released."""
        stim = self.stim
        stim.drain()
        tag = self.order[0]
        self.recreated = tag
        job = fp32_job(None, tag, members=1, count=1, out_port=0, rng_range=size, base=base,
                       epoch=RECREATED_EPOCH, group=0x200 + tag)
        self.jobs[tag] = job
        self.write_entry(job)
        stim.command(rm.CMD_CREATE, tag)
        self.rounds([(tag, range(RECREATED_ROUNDS))])

    def finish(self):
        stim = self.stim
        stim.hold(0)
        stim.delay(300)
        stim.drain()
        stim.delay(4000)
        stim.final_reads()
        stim.post_checks.append(self.check)

    # CHECKS

    def case(self, checks, ok, what, expected, seen):
        return checks.check(ok, f"{self.label}: {what}.\n  stimulus: {self.stimulus}\n  expected: {expected}\n"
                                f"  seen: {seen}")

    def check(self, checks, result):
        events = [event for segment in result["segments"] for event in segment["events"]]
        self.check_times(checks, events)
        self.check_torn(checks, result)
        self.check_flood(checks, result)
        self.check_recreated(checks, result)

    def check_times(self, checks, events):
        """Each teardown is timed from its CMD write to the first JOB_DOWN read, accepted after the
        command was seen decided, that shows its bit clear."""
        writes = [event for event in events if event[2] == "write" and event[3] == rm.GLOBAL_REGS["CMD"]
                  and event[4] & 0x7 == rm.CMD_TEARDOWN]
        if not self.case(checks, [event[4] >> 16 & 0x3F for event in writes] == self.order,
                         "TEARDOWN writes in the log", f"jobs {self.order} in that order",
                         f"jobs {[event[4] >> 16 & 0x3F for event in writes]}"):
            return
        polls = [event for event in events if event[2] == "poll" and event[3] == rm.GLOBAL_REGS["CMD_STATUS"]]
        times = []
        for index, (tag, write) in enumerate(zip(self.order, writes)):
            command = write[0]
            decided = [event for event in polls if event[0] > command and not event[4] >> 31]
            status = decided[0][4] if decided else None
            ok = status is not None and status >> 16 & 0x3F == tag and status & 0x7 == rm.RES_OK
            self.case(checks, ok, f"TEARDOWN {index} of job {tag}", "result OK",
                      f"CMD_STATUS {hex(status) if status is not None else 'never seen decided'}")
            after = decided[0][0] if decided else command
            reads = [(event[0], event[4] >> tag % 32 & 1) for event in events if event[2] in ("read", "poll")
                     and event[3] == down_register(tag) and event[0] > after]
            clear = [cycle for cycle, down in reads if not down]
            set_after = [cycle for cycle, down in reads if down and clear and cycle > clear[0]]
            took = clear[0] - command if clear else None
            last = max([cycle for cycle, down in reads if down and (not clear or cycle < clear[0])], default=None)
            times.append((took, index, tag))
            self.case(checks, took is not None and took <= bm.TEARDOWN_CYCLES and not set_after,
                      f"teardown {index} of job {tag}, written in cycle {command}",
                      f"JOB_DOWN bit {tag} clear within {bm.TEARDOWN_CYCLES} cycles of the command and clear from "
                      "then on",
                      f"{'clear at +' + str(took) if took is not None else 'never read clear'}"
                      f"{', last read set at +' + str(last - command) if last is not None else ''}"
                      f"{', set again at ' + str(set_after[:3]) if set_after else ''}")
        status = [event[4] for event in events if event[2] == "read" and event[3] == rm.GLOBAL_REGS["INT_STATUS"]
                  and event[0] > writes[-1][0]]
        self.case(checks, bool(status) and status[0] & rm.INT_TEARDOWN_DONE, "INT_STATUS after the teardowns",
                  "TEARDOWN_DONE set", f"{hex(status[0]) if status else 'not read'}")

        timed = [item for item in times if item[0] is not None]
        worst = max(timed, default=None)
        missing = [tag for took, _, tag in times if took is None]
        span = writes[-1][0] - writes[0][0]
        print(f"{self.label}: {len(writes)} TEARDOWN commands over {span} cycles, order {self.order}")
        print(f"{self.label}: teardown times {[took for took, _, _ in times]}")
        if worst is not None:
            print(f"{self.label}: worst teardown time {worst[0]} cycles, teardown {worst[1]} (job {worst[2]})"
                  f"{', never ended: jobs ' + str(missing) if missing else ''}")

    def check_torn(self, checks, result):
        for tag in self.order:
            expected = self.expected[tag]
            discards = [data for _, data in reads_of(result, rm.job_counter(tag, "DISCARDS"))]
            first = discards[0] if discards else None
            final = discards[-1] if discards and tag != self.recreated else first
            self.case(checks, first == expected and final == expected, f"DISCARDS of job {tag}",
                      f"{expected}, every frame that waited, once every JOB_DOWN bit is clear and at the end",
                      f"{first} once JOB_DOWN cleared, {final} at the end")

            frames = [(first_beat, fields) for first_beat, fields in frames_of(result, tag)
                      if tag != self.recreated or fields["epoch"] != RECREATED_EPOCH]
            sent = [(first_beat, kind_of(fields), fields["seq"]) for first_beat, fields in frames
                    if not fields["flags"] & fr.FLAG_NACK]
            nacks = [fields["reason"] for _, fields in frames if fields["flags"] & fr.FLAG_NACK]
            wanted = sorted(self.nacks.get(tag, []))
            self.case(checks, not sent and sorted(nacks) == wanted, f"frames of job {tag} after its teardown",
                      f"no frame but its NACKs (reasons {wanted}), because every other frame of the job waited "
                      "unstarted behind the held port's 16 started frames",
                      f"{len(sent)} frames, the first {sent[:4]} as (first beat, kind, sequence), NACK reasons "
                      f"{sorted(nacks)}")
            if tag != self.recreated:
                sent_count = last_read(result, rm.job_counter(tag, "RESULTS"))
                self.case(checks, sent_count == 0, f"RESULTS of job {tag}", "0", f"{sent_count}")

    def check_flood(self, checks, result):
        """The flood job sends its started first rounds and the last round of each of its slots,
        each bit-exact, and DISCARDS counts every other round once the ports have run."""
        rounds, early = self.flood_rounds, self.flood_first
        last = set(range(rounds - FLOOD_RANGE, rounds))
        seen = [fields for _, fields in frames_of(result, FLOOD_TAG)]
        seqs = [fields["seq"] for fields in seen]
        exact = [fields for fields in seen
                 if fields["payload"] == self.payloads.get((FLOOD_TAG, fields["epoch"], fields["seq"]))]
        extra = sorted(set(seqs) - last)
        started = bm.STARTED_PER_PORT * len(self.held)
        counters = {kind: last_read(result, rm.job_counter(FLOOD_TAG, kind)) for kind in ("RESULTS", "DISCARDS")}
        print(f"{self.label}: flood job {FLOOD_TAG}: {rounds} rounds, {len(seen)} results sent, {len(extra)} of them "
              f"early rounds, counters {counters}")
        ok = last <= set(seqs) and len(seqs) == len(set(seqs)) and len(exact) == len(seen) \
            and all(seq < early for seq in extra) and len(extra) <= started \
            and counters == {"RESULTS": len(seen), "DISCARDS": rounds - len(seen)}
        self.case(checks, ok, f"flood job {FLOOD_TAG} once the ports ran",
                  f"the last round of each of its {FLOOD_RANGE} slots and at most {started} of its first {early} "
                  f"rounds, each once and bit-exact, RESULTS the frames sent and DISCARDS the rest of its {rounds} "
                  "rounds",
                  f"{len(seen)} results ({len(exact)} bit-exact, {len(last - set(seqs))} last rounds missing, other "
                  f"sequences {extra[:8]}), counters {counters}")

    def check_recreated(self, checks, result):
        tag = self.recreated
        status = [data for _, data in reads_of(result, rm.GLOBAL_REGS["CMD_STATUS"]) if data >> 16 & 0x3F == tag]
        self.case(checks, bool(status) and status[-1] & 0x7 == rm.RES_OK,
                  f"CREATE of job {tag} on the torn jobs' slots", "result OK",
                  f"CMD_STATUS {[hex(data) for data in status[-1:]]}")
        seen = [fields for _, fields in frames_of(result, tag) if fields["epoch"] == RECREATED_EPOCH]
        exact = sorted(fields["seq"] for fields in seen
                       if fields["payload"] == self.payloads.get((tag, RECREATED_EPOCH, fields["seq"])))
        counters = {kind: last_read(result, rm.job_counter(tag, kind)) for kind in ("RESULTS", "DISCARDS")}
        self.case(checks, exact == list(range(RECREATED_ROUNDS)) and len(seen) == RECREATED_ROUNDS
                  and counters == {"RESULTS": RECREATED_ROUNDS, "DISCARDS": 0},
                  f"job {tag} created again on the freed slots",
                  f"its {RECREATED_ROUNDS} results bit-exact, RESULTS {RECREATED_ROUNDS} and DISCARDS 0",
                  f"{len(seen)} results, bit-exact sequences {exact}, counters {counters}")


# TESTS


def many_jobs(stim, label, moves, replies=0, held=(0, 1), layout=None):
    """The ports in held are held from reset, their 16 start places taken by the flood job's
    first rounds. Every torn job completes a round in each slot of its range for port 0 and,
    with port 1 held, after a MODIFY that moves it to port 1, the next round of each slot. It
    then moves to one slot of its own, and once the range is released, to the range of the job
    before it, where it does the same again, as often as moves says. So every slot of the ranges
    has frames of moves + 1 jobs waiting on each held port, and every job has frames waiting in
    moves ranges that it has lost. With replies, that many jobs of each reply kind join them.
    The jobs are torn down back to back from the highest tag down while the flood job completes
    a round a cycle for port 0."""
    many = ManyTeardowns(stim, label, list(held))
    reply_slots = replies * (2 * REPLY_RANGE + max(1, REPLY_RANGE // 2))
    count, size = layout or rotation_layout(FLOOD_TAG - 3 * replies, FLOOD_BASE - reply_slots)
    many.fill()

    tags = list(range(count))
    for tag in tags:
        many.create(tag, tag * size, size, 0, timeout=1)
    top = count * (size + 1)
    if replies:
        top = many.reply_jobs(count, replies, REPLY_RANGE, 1, top)
    many.rounds([(tag, range(size)) for tag in tags] + many.reply_rounds())
    epoch = stay_on_port_one(many, tags, 1, 0) if 1 in held else 1

    # A released range becomes free between one and two units after its MODIFY, and a job
    # cannot change its range again before its own released slots are free.
    for move in range(1, moves + 1):
        for tag in tags:
            many.modify(tag, base=count * size + tag, range=1, epoch=epoch + 1)
        stim.delay(2 * UNIT + 500)
        for tag in tags:
            many.modify(tag, base=(tag - move) % count * size, range=size, epoch=epoch + 2, out_port=0)
        first = 100 * move
        many.rounds([(tag, range(first, first + size)) for tag in tags])
        epoch += 2
        if 1 in held:
            epoch = stay_on_port_one(many, tags, epoch, first)
        if move < moves:
            stim.delay(2 * UNIT + 500)
    for tag in tags:
        many.expected[tag] = len(held) * size * (moves + 1)
    if replies:
        many.ask_replies()

    plural = "s" if size > 1 else ""
    waiting = len(held) * size * (moves + 1)
    ports = "ports 0 and 1" if 1 in held else "port 0"
    many.stimulus = (f"{ports} held, {count} jobs of {size} slot{plural} each with {waiting} results waiting "
                     f"({waiting * count} in all), one on each held port for each slot of every range that the job "
                     f"has owned, its own first range and {moves} of the jobs before it, all but the last released "
                     "since")
    if 1 in held:
        many.stimulus += ", those on port 1 from a round after the one for port 0"
    if replies:
        many.stimulus += (f", {replies} root jobs each with 2 replays and {replies} inner-node jobs each with 2 "
                          f"resend-ups waiting beside their results, {replies} root jobs each with a STALE_EPOCH and "
                          "a RESULT_LOST NACK waiting")
    many.stimulus += (", the flood job completing a COUNT 1 round a cycle for port 0 from every ingress port, the "
                      f"TEARDOWNs back to back from the highest tag down from {FLOOD_DELAY} cycles into that "
                      "traffic")

    # Teardowns that wait inside the block were seen to be taken lowest tag first, so the
    # early commands of a falling order wait longest.
    many.flood()
    many.teardown(sorted(many.expected, reverse=True))
    many.recreate(0, top)
    many.finish()


def stay_on_port_one(many, tags, epoch, first):
    """A MODIFY moves every job of tags to port 1, and each completes the next round of each of
    its slots there. Returns the new epoch."""
    for tag in tags:
        many.modify(tag, epoch=epoch + 1, out_port=1)
    size = many.jobs[tags[0]]["range"]
    many.rounds([(tag, range(first + size, first + 2 * size)) for tag in tags])
    return epoch + 1


def rotation_layout(jobs_wanted, free):
    """Jobs and range size that fit free slots, when each job moves from its range to one slot
    of its own and back to a range of the same size."""
    size = max(1, free // jobs_wanted - 1)
    return min(jobs_wanted, free // (size + 1)), size


def test_teardown_many_jobs(stim):
    many_jobs(stim, "many teardowns", moves=2)


def test_teardown_many_owners(stim):
    """Six jobs of two slots each and port 0 held alone, so that a run is short."""
    many_jobs(stim, "few teardowns of slots with three owners", moves=2, held=(0,), layout=(6, 2))


def test_teardown_many_small(stim):
    many_jobs(stim, "many teardowns at the layout sizes", moves=2, replies=1)


def test_teardown_many_replies(stim):
    """Ports 0 and 1 are held from reset, their 16 start places taken by the flood job's first
    rounds. Root jobs with replays, inner-node jobs with resend-ups and root jobs with
    STALE_EPOCH and RESULT_LOST NACKs wait on both ports beside their own results, 30 replies in
    all, and the other jobs have only results waiting. The jobs are torn down back to back, in
    an order drawn from the seed, while the flood job completes a round a cycle for port 0."""
    many = ManyTeardowns(stim, "many teardowns with replies", [0, 1])
    many.fill()

    base = many.reply_jobs(0, 5, 8, 8, 0)
    plain = range(15, FLOOD_TAG)
    for tag in plain:
        many.create(tag, base, PLAIN_RANGE, tag % 2)
        many.expected[tag] = PLAIN_RANGE
        base += PLAIN_RANGE
    assert base <= FLOOD_BASE
    many.rounds(many.reply_rounds() + [(tag, range(PLAIN_RANGE)) for tag in plain])
    many.ask_replies()
    many.stimulus = ("ports 0 and 1 held, jobs 0 to 4 each with 8 results and 2 replays waiting, jobs 5 to 9 "
                     "(inner nodes) each with 8 partials and 2 resend-ups waiting, one asked for by a member and "
                     "one by a parent NACK, jobs 10 to 14 each with 4 results and a STALE_EPOCH and a RESULT_LOST "
                     f"NACK waiting, jobs 15 to {FLOOD_TAG - 1} each with {PLAIN_RANGE} results waiting, the flood "
                     "job completing a COUNT 1 round a cycle for port 0 from every ingress port, the TEARDOWNs back "
                     f"to back in an order drawn from the seed from {FLOOD_DELAY} cycles into that traffic")

    order = list(many.expected)
    stim.random.shuffle(order)
    many.flood()
    many.teardown(order)
    many.recreate(0, base)
    many.finish()


TESTS = {
    "teardown_many_jobs": test_teardown_many_jobs,
    "teardown_many_replies": test_teardown_many_replies,
    "teardown_many_small": test_teardown_many_small,
    "teardown_many_owners": test_teardown_many_owners,
}
