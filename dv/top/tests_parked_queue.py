import bbk_model as bm
import frames as fr
import regmap as rm
from run import SIZES, reads_of
from tests_owner import last_read, modify
from tests_teardown import HELD_PORT, MOVED_TAGS, UNIT, BusyPort, check_results, fields_of, single_job

OTHER_PORT = 1
IDLE_TAGS = tuple(range(10, 20))
TABLE_TAGS = (0,) + tuple(range(4, 64))
OWNER_TAGS = tuple(range(20, 28))
SURVIVOR_TAG = 28
FILLER_TAG = 60
FILLER_RESULTS = 20
FILLER_QUIET = 600
ACCESS_CYCLES = 3  # a register access back to back with the next
DENSE_CYCLES = 5500  # back-to-back sampling past the commands
COMMAND_CYCLES = 20
SPARSE_GAP = 250
LATE_CYCLES = 1200  # sparse sampling for each teardown, so that a late end is still timed
IRQ_SLACK = 4  # irq may be logged a few cycles after a read has shown the end


# LAYOUT
# Jobs 1 and 2 complete rounds in the parked range and then move to a slot of their own, so
# both places of each such slot on the held port are taken by stale results. The later
# owners' rounds there park behind them.


def queue_layout():
    slots = SIZES.get("SLOTS", 1024)
    idle = slots - len(IDLE_TAGS)
    return {"backlog": idle - 2, "moved": (idle - 2, idle - 1), "idle": idle}


def table_layout():
    slots = SIZES.get("SLOTS", 1024)
    return {"backlog": slots - 3, "moved": (slots - 3, slots - 2), "left": slots - 1}


def owners_layout():
    slots = SIZES.get("SLOTS", 1024)
    owners = len(OWNER_TAGS) + 1
    size = (slots - FILLER_RESULTS - 8) // owners
    return {"size": size, "parked": size * 3 // 4, "owners": owners, "filler": slots - FILLER_RESULTS - 4,
            "moved": (slots - 2, slots - 1)}


class ParkedPort(BusyPort):
    def __init__(self, stim, layout):
        super().__init__(stim)
        self.layout = layout
        self.old_payloads = {}  # (tag, seq): payload of the job's life before its teardown
        self.new_payloads = {}  # (tag, seq): payload of the job's life after it

    def rounds(self, tag, seqs):
        self.rounds_of([(tag, seq) for seq in seqs])

    def rounds_of(self, pairs):
        """One round of each (tag, sequence) from the feeder, each completing at once."""
        stim = self.stim
        stim.start()
        for tag, seq in pairs:
            self.frame(self.feeder, tag, seq, 20)
            self.chunks[tag] = self.chunks.get(tag, 0) + 1
        stim.drain()
        stim.delay(2 * bm.DECIDE_CYCLES + bm.REPLY_RACE)

    def move_away(self, seqs):
        """Jobs 1 and 2 in turn complete the rounds of seqs in the parked range and then leave it."""
        for tag, slot in zip(MOVED_TAGS, self.layout["moved"]):
            self.create(tag, single_job(tag, 0, self.layout["backlog"], timeout=1))
            self.rounds(tag, seqs)
            self.leave(tag, slot)

    def leave(self, tag, slot):
        job = dict(self.jobs[tag], base=slot, range=1, epoch=2)
        modify(self.stim, tag, job)
        self.jobs[tag] = job
        # the old slots are released one to two units after the commit
        self.stim.delay(2 * UNIT + 200)

    def fill(self):
        """A filler job's results trigger first on the held port, so its 16 started frames are
        the filler's and every later frame there waits."""
        stim = self.stim
        self.create(FILLER_TAG, single_job(FILLER_TAG, self.layout["filler"], FILLER_RESULTS))
        stim.start()
        for seq in range(FILLER_RESULTS):
            self.frame(self.feeder, FILLER_TAG, seq, 20)
        self.chunks[FILLER_TAG] = FILLER_RESULTS
        stim.drain()
        stim.delay(FILLER_QUIET)

    def teardowns(self, tags):
        """TEARDOWNs as fast as the control port takes them, then JOB_DOWN reads, each followed
        by a clear of TEARDOWN_DONE so that every later end raises irq again."""
        stim = self.stim
        names = sorted({down_register(tag) for tag in tags})
        stim.write("INT_ENABLE", rm.INT_TEARDOWN_DONE)
        stim.write("INT_STATUS", 0x3F)
        stim.ops.append(("T", 3 * len(tags), 0, 0))
        for tag in tags:
            stim.command(rm.CMD_TEARDOWN, tag)

        def sample():
            for name in names:
                stim.read(name)
            stim.write("INT_STATUS", rm.INT_TEARDOWN_DONE)

        samples = (DENSE_CYCLES + COMMAND_CYCLES * len(tags)) // (ACCESS_CYCLES * (len(names) + 1))
        stim.ops.append(("T", samples * (len(names) + 1), 0, 0))
        for _ in range(samples):
            sample()
        # sparser reads time an end that comes late
        for _ in range(LATE_CYCLES * len(tags) // SPARSE_GAP):
            stim.delay(SPARSE_GAP)
            sample()
        for tag in tags:
            stim.read(rm.job_counter(tag, "DISCARDS"))

    def recreate(self, tags, seqs):
        """The same entries again on the same job numbers, with new rounds of old sequences."""
        stim = self.stim
        for tag in tags:
            self.old_payloads.update({key: value for key, value in self.payloads.items() if key[0] == tag})
            stim.create(tag, self.jobs[tag])
        stim.start()
        for tag in tags:
            for seq in seqs:
                self.frame(self.feeder, tag, seq, 20)
                self.new_payloads[(tag, seq)] = self.payloads[(tag, seq)]
        stim.drain()
        stim.delay(2 * bm.DECIDE_CYCLES + bm.REPLY_RACE)

    def release(self):
        stim = self.stim
        stim.hold(0)
        stim.delay(300)
        stim.drain()
        stim.delay(4000)
        stim.final_reads()
        stim.plusargs.update(watchdog=400000)


# CHECKS


def down_register(tag):
    return "JOB_DOWN_LO" if tag < 32 else "JOB_DOWN_HI"


def irq_high_between(segment, start, end):
    """Whether irq was high in any cycle from start to end, and the first rise in that span."""
    level = 0
    for cycle, value in segment["irq"]:
        if cycle > start:
            break
        level = value
    rises = [cycle for cycle, value in segment["irq"] if value and start < cycle <= end]
    return bool(level or rises), rises[0] if rises else None


def queue_times(checks, result, tags, label):
    """Each teardown timed from its own command to the first JOB_DOWN read that shows its bit
    clear. irq, enabled for TEARDOWN_DONE alone and cleared after every read, must be high
    between the last read that shows the bit set and that first clear one."""
    segment = result["segments"][0]
    times = {}
    previous = None
    for index, tag in enumerate(tags):
        command = [event[0] for event in segment["events"] if event[2] == "write" and event[6] == 0
                   and event[3] == rm.GLOBAL_REGS["CMD"] and event[4] & 0x3F0007 == rm.CMD_TEARDOWN | tag << 16]
        if not checks.check(len(command) == 1, f"{label}: {len(command)} TEARDOWN writes of job {tag} accepted"):
            continue
        command = command[0]
        after = [(event[0], event[6], event[4] >> tag % 32 & 1) for event in segment["events"]
                 if event[2] in ("read", "poll") and event[3] == rm.GLOBAL_REGS[down_register(tag)]
                 and event[0] > command]
        clear = [(cycle, data_cycle) for cycle, data_cycle, down in after if not down]
        last_set = max((cycle for cycle, _, down in after if down and (not clear or cycle < clear[0][0])),
                       default=command)
        took = clear[0][0] - command if clear else None
        if clear:
            high, rise = irq_high_between(segment, last_set, clear[0][1] + IRQ_SLACK)
        else:
            high, rise = False, None
        times[tag] = took
        spacing = "" if previous is None else f", {command - previous} cycles after the one before"
        previous = command
        print(f"{label}: teardown {index + 1} of {len(tags)} (job {tag}) written at cycle {command}{spacing}: "
              f"JOB_DOWN bit last read set at "
              f"+{last_set - command}, first read clear "
              f"{'at +' + str(took) if took is not None else 'never'}, TEARDOWN_DONE "
              f"{'raised at +' + str(rise - command) if rise is not None else 'already set' if high else 'not seen'}")
        checks.check(took is not None and took <= bm.TEARDOWN_CYCLES and high,
                     f"{label}: teardown {index + 1} of {len(tags)} back to back.\n"
                     f"  expected: JOB_DOWN bit {tag} clear and TEARDOWN_DONE set within {bm.TEARDOWN_CYCLES} "
                     "cycles of its own command\n"
                     f"  seen: JOB_DOWN bit {tag} clear {'at +' + str(took) if took is not None else 'never'}, "
                     f"TEARDOWN_DONE {'seen' if high else 'not seen'} by then")
    timed = [(took, tag) for tag, took in times.items() if took is not None]
    if timed:
        worst, tag = max(timed)
        print(f"{label}: worst teardown time {worst} cycles, teardown {tags.index(tag) + 1} of {len(tags)} "
              f"(job {tag})")
    return times


def check_lives(checks, result, parked, tag, old_sent, label):
    """The job sent old_sent frames of its first life, and after it was created again only the
    new rounds, each once and bit-exact, with its counters cleared of the first life."""
    seen = [fields for fields, _, _ in fields_of(result, tag)]
    new = [fields for fields in seen if fields["payload"] == parked.new_payloads.get((tag, fields["seq"]))]
    old = [fields for fields in seen if fields["payload"] == parked.old_payloads.get((tag, fields["seq"]))]
    wanted = sorted(seq for key, seq in parked.new_payloads if key == tag)
    counters = {kind: last_read(result, rm.job_counter(tag, kind)) for kind in ("RESULTS", "DISCARDS")}
    print(f"{label}: job {tag} sent {len(old)} frames of its first life and {len(new)} of the new one, "
          f"{len(seen) - len(old) - len(new)} others, counters at the end {counters}")
    checks.check(len(old) == old_sent and sorted(fields["seq"] for fields in new) == wanted
                 and len(seen) == len(old) + len(new) and counters == {"RESULTS": len(wanted), "DISCARDS": 0},
                 f"{label}: job {tag} created again after its teardown.\n"
                 f"  expected: {old_sent} frames of the first life, the new rounds {wanted} sent once each "
                 f"bit-exact, RESULTS {len(wanted)} and DISCARDS 0\n"
                 f"  seen: {len(old)} old frames, new rounds {sorted(fields['seq'] for fields in new)}, "
                 f"{len(seen) - len(old) - len(new)} others, counters {counters}")


def check_discards(checks, result, tag, expected, label):
    """DISCARDS read once every teardown of the queue has ended."""
    reads = [data for _, data in reads_of(result, rm.job_counter(tag, "DISCARDS"))]
    first = reads[0] if reads else None
    print(f"{label}: job {tag} DISCARDS after the teardowns {first}")
    checks.check(first == expected, f"{label}: DISCARDS of the torn-down job {tag}.\n"
                 f"  expected: {expected}, every frame of the job that waited or was parked on port "
                 f"{HELD_PORT}, counted once\n"
                 f"  seen: {first}")


def check_stale(checks, result, parked, limit, label):
    for tag in sorted(limit):
        seen = fields_of(result, tag)
        discards = last_read(result, rm.job_counter(tag, "DISCARDS"))
        print(f"{label}: job {tag} sent {len(seen)} stale results, DISCARDS {discards}")
        checks.check(len(seen) <= limit[tag] and discards == parked.chunks[tag] - len(seen),
                     f"{label}: stale results of job {tag}.\n"
                     f"  expected: at most {limit[tag]} sent, the rest of its {parked.chunks[tag]} counted in "
                     "DISCARDS\n"
                     f"  seen: {len(seen)} sent, DISCARDS {discards}")


# TESTS


def test_teardown_queue_parked(stim):
    """Port 0 is held from reset. Ten jobs complete one round each on port 1, which sends it.
    Jobs 1 and 2 complete a round in each slot of the backlog range and move away, and job 3's
    rounds there park behind their stale results. The ten jobs, with nothing on any port, are
    then torn down back to back, created again and each sent a new round of the old sequence."""
    label = "teardowns queued beside parked records"
    parked = ParkedPort(stim, queue_layout())
    parked.begin()
    for index, tag in enumerate(IDLE_TAGS):
        parked.create(tag, single_job(tag, parked.layout["idle"] + index, 1, out_port=OTHER_PORT))
    parked.rounds_of([(tag, 0) for tag in IDLE_TAGS])

    backlog = list(range(parked.layout["backlog"]))
    parked.move_away(backlog)
    parked.create(3, single_job(3, 0, parked.layout["backlog"]))
    parked.rounds(3, backlog)

    parked.teardowns(IDLE_TAGS)
    parked.recreate(IDLE_TAGS, [0])
    parked.release()

    def post(checks, result):
        queue_times(checks, result, IDLE_TAGS, label)
        for tag in IDLE_TAGS:
            check_discards(checks, result, tag, 0, label)
            check_lives(checks, result, parked, tag, 1, label)
        check_results(checks, result, parked, 3, label)
        check_stale(checks, result, parked, {1: bm.STARTED_PER_PORT, 2: 0}, label)

    stim.post_checks.append(post)


def test_teardown_queue_owners(stim):
    """Port 0 is held from reset and a filler job takes its 16 started places. Jobs 1 and 2
    complete rounds in the first three quarters of every owner's range and move away. Nine
    owners then complete a round in each slot of their ranges, so each has records parked
    behind the stale results and others that only wait. Eight owners are torn down back to
    back and created again with a new round in one parked and one waiting slot, and the port
    is released."""
    label = "teardowns of jobs with parked records"
    layout = owners_layout()
    size, parked_slots = layout["size"], layout["parked"]
    parked = ParkedPort(stim, dict(layout, backlog=size * layout["owners"]))
    parked.begin()
    parked.fill()

    parked.move_away([seq for seq in range(size * layout["owners"]) if seq % size < parked_slots])
    for index, tag in enumerate(OWNER_TAGS + (SURVIVOR_TAG,)):
        parked.create(tag, single_job(tag, size * index, size))
        parked.rounds(tag, list(range(size)))

    parked.teardowns(OWNER_TAGS)
    parked.recreate(OWNER_TAGS, [0, size - 1])
    parked.release()

    def post(checks, result):
        queue_times(checks, result, OWNER_TAGS, label)
        for tag in OWNER_TAGS:
            check_discards(checks, result, tag, size, label)
            check_lives(checks, result, parked, tag, 0, label)
        check_results(checks, result, parked, SURVIVOR_TAG, label)
        check_results(checks, result, parked, FILLER_TAG, label)
        check_stale(checks, result, parked, {1: 0, 2: 0}, label)

    stim.post_checks.append(post)


def test_teardown_queue_table(stim):
    """Port 0 is held from reset. Jobs 1 and 2 complete a round in each slot of the backlog range
    and move away, job 3's rounds there park behind their stale results, and job 3 then moves
    away as well. The other 61 jobs of the table are created on the freed slots, one each, and
    complete a round each on port 1. They are torn down back to back, created again and each
    sent a new round of the old sequence."""
    label = "whole job table torn down beside parked records"
    parked = ParkedPort(stim, table_layout())
    parked.begin()
    backlog = list(range(parked.layout["backlog"]))
    parked.move_away(backlog)
    parked.create(3, single_job(3, 0, parked.layout["backlog"], timeout=1))
    parked.rounds(3, backlog)
    parked.leave(3, parked.layout["left"])

    for index, tag in enumerate(TABLE_TAGS):
        parked.create(tag, single_job(tag, index, 1, out_port=OTHER_PORT))
    parked.rounds_of([(tag, 0) for tag in TABLE_TAGS])
    parked.teardowns(TABLE_TAGS)
    parked.recreate(TABLE_TAGS, [0])
    parked.release()

    def post(checks, result):
        queue_times(checks, result, TABLE_TAGS, label)
        for tag in TABLE_TAGS:
            check_discards(checks, result, tag, 0, label)
            check_lives(checks, result, parked, tag, 1, label)
        check_stale(checks, result, parked, {1: bm.STARTED_PER_PORT, 2: 0, 3: 0}, label)

    stim.post_checks.append(post)


TESTS = {
    "teardown_queue_parked": test_teardown_queue_parked,
    "teardown_queue_owners": test_teardown_queue_owners,
    "teardown_queue_table": test_teardown_queue_table,
}
