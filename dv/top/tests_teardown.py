import bbk_model as bm
import frames as fr
import regmap as rm
from run import ENGINE, PORTS, SIZES, fp32_job, random_fp32, reads_of
from tests_owner import last_read, modify
from tests_rate import start_cycle

UNIT = 4096
HELD_PORT = 0
FEED_PORT = 1
FLOOD_FRAMES = 3000  # a port
FLOOD_BYTES = 70  # IPv4, no 802.1Q tag, one FP32 element
FLOOD_DELAY = 200  # cycles from the first flood frame to the TEARDOWN

BACKLOG_TAG = 3
IDLE_TAG = 4
FLOOD_TAG = 5
MOVED_TAGS = (1, 2)


# LAYOUT
# The flood job takes the slots just below the last one, which the idle job holds. The jobs
# that move out of the low slots go just below the flood job, and the rest is the backlog
# range. The flood spans a sixteenth of the slots, and at least as many as the 16 frames
# that a port may have started (64 at full size, 16 at the layout sizes).


def layout():
    slots = SIZES.get("SLOTS", 1024)
    flood_range = max(slots // 16, bm.STARTED_PER_PORT)
    flood_base = slots - 1 - flood_range
    return {"backlog": flood_base - 3, "moved": (flood_base - 3, flood_base - 2), "flood": (flood_base, flood_range),
            "idle": slots - 1}


def single_job(tag, base, size, out_port=HELD_PORT, **extra):
    return fp32_job(None, tag, members=1, count=1, out_port=out_port, rng_range=size, base=base, **extra)


def fields_of(result, tag):
    """Aggregation fields and first beat of every frame of tag seen at egress."""
    return [(fields, frame["first"], frame["port"]) for segment in result["segments"] for frame in segment["egress"]
            for fields in [fr.parse_agg(frame["bytes"]) or {}] if fields.get("job") == tag]


class BusyPort:
    def __init__(self, stim):
        self.stim = stim
        self.layout = layout()
        self.feeder = stim.worker(0, port=FEED_PORT)
        self.payloads = {}  # (tag, seq): payload of the one member
        self.chunks = {}  # tag: chunks sent
        self.jobs = {}

    def create(self, tag, job):
        self.jobs[tag] = job
        self.stim.groups.append((job["group"], self.feeder["id"]))
        self.stim.create(tag, job)

    def frame(self, worker, tag, seq, not_before, gap=0):
        data = fr.worker_frame(worker, ENGINE, 0, tag, self.jobs[tag]["epoch"], seq, fr.TYPE_FP32, fr.OP_SUM,
                               [random_fp32(self.stim.random, special=False)])
        self.payloads[(tag, seq)] = fr.parse_agg(data)["payload"]
        self.stim.frame(worker, data, not_before=not_before, gap=gap, job=tag, seq=seq)
        return data

    def begin(self):
        stim = self.stim
        stim.egress_held = True
        stim.hold(1 << HELD_PORT)
        stim.configure_engine()

    def backlog(self, tag):
        """One round in every slot of the backlog range, each completing at once, so port 0 starts
        what it can and the rest wait."""
        stim = self.stim
        stim.start()
        for seq in range(self.layout["backlog"]):
            self.frame(self.feeder, tag, seq, 20)
        self.chunks[tag] = self.layout["backlog"]
        # Held egress leaves the drain nothing to wait for, so the last rounds get time to
        # complete, and the flood that follows comes more than REPLY_RACE cycles after them.
        stim.drain()
        stim.delay(2 * bm.DECIDE_CYCLES + bm.REPLY_RACE)

    def flood(self):
        """Every ingress port sends the flood job one-beat rounds at 400 Gb/s, port p the sequences
        p, p + PORTS and on, so each flood slot is fed by one port."""
        stim = self.stim
        stim.start()
        workers = [stim.worker(0, port=port) for port in range(PORTS)]
        for worker in workers:
            stim.groups.append((self.jobs[FLOOD_TAG]["group"], worker["id"]))
        for index in range(FLOOD_FRAMES):
            for worker in workers:
                data = self.frame(worker, FLOOD_TAG, PORTS * index + worker["port"], start_cycle(index, FLOOD_BYTES))
                assert len(data) == FLOOD_BYTES
        self.chunks[FLOOD_TAG] = PORTS * FLOOD_FRAMES

    def teardown(self, tag):
        """TEARDOWN while the flood runs, timed by irq, which only TEARDOWN_DONE drives."""
        stim = self.stim
        stim.delay(start_cycle(0, FLOOD_BYTES) + FLOOD_DELAY)
        stim.command(rm.CMD_TEARDOWN, tag)
        stim.ops.append(("P", rm.GLOBAL_REGS["JOB_DOWN_LO"], 1 << tag, 0))
        stim.read("INT_STATUS")
        stim.read(rm.job_counter(tag, "DISCARDS"))

    def release(self, tag):
        stim = self.stim
        stim.drain()
        stim.delay(2 * bm.DECIDE_CYCLES)
        stim.read(rm.job_counter(tag, "DISCARDS"))
        stim.hold(0)
        stim.delay(300)
        stim.drain()
        stim.delay(4000)
        stim.final_reads()
        stim.plusargs.update(watchdog=400000)

    def arm_irq(self):
        stim = self.stim
        stim.write("INT_ENABLE", rm.INT_TEARDOWN_DONE)
        stim.write("INT_STATUS", 0x3F)

    def newest(self, tag):
        """Sequence of the last round of every slot of the job."""
        size = self.jobs[tag]["range"]
        return {seq for seq in range(self.chunks[tag]) if seq + size >= self.chunks[tag]}


# CHECKS


def teardown_time(checks, result, tag, label):
    """Cycles from the TEARDOWN write to TEARDOWN_DONE, and the JOB_DOWN polls around it."""
    segment = result["segments"][0]
    command = [event[0] for event in segment["events"] if event[2] == "write"
               and event[3] == rm.GLOBAL_REGS["CMD"] and event[4] & 0x3F0007 == rm.CMD_TEARDOWN | tag << 16]
    if not checks.check(len(command) == 1, f"{label}: {len(command)} TEARDOWN writes of job {tag} in the log"):
        return None
    command = command[0]
    rises = [cycle for cycle, level in segment["irq"] if level and cycle > command]
    polls = [(event[0], event[4] >> tag & 1) for event in segment["events"]
             if event[2] in ("read", "poll") and event[3] == rm.GLOBAL_REGS["JOB_DOWN_LO"] and event[0] > command]
    last_set = max((cycle for cycle, down in polls if down), default=None)
    first_clear = min((cycle for cycle, down in polls if not down), default=None)
    done = rises[0] if rises else None
    print(f"{label}: TEARDOWN of job {tag} written in cycle {command}, TEARDOWN_DONE "
          f"{'after ' + str(done - command) + ' cycles' if done is not None else 'never seen'}, JOB_DOWN bit {tag} "
          f"last read set {'+' + str(last_set - command) if last_set is not None else 'never'} and first read clear "
          f"{'+' + str(first_clear - command) if first_clear is not None else 'never'}")
    late = last_set is not None and last_set > command + bm.TEARDOWN_CYCLES
    checks.check(done is not None and done - command <= bm.TEARDOWN_CYCLES and first_clear is not None and not late,
                 f"{label}: teardown time.\n"
                 f"  expected: JOB_DOWN bit {tag} clear and TEARDOWN_DONE set within {bm.TEARDOWN_CYCLES} cycles of "
                 "the command\n"
                 f"  seen: TEARDOWN_DONE {'at +' + str(done - command) if done is not None else 'never'}, JOB_DOWN "
                 f"bit {tag} still set at +{last_set - command if last_set is not None else 0}")
    return done


def check_torn_down(checks, result, busy, tag, done, label):
    """Frames of the torn-down job after TEARDOWN_DONE can only be those that had started, at most
    16 on its port, and DISCARDS counts every other frame that waited."""
    seen = fields_of(result, tag)
    after = [(fields, first, port) for fields, first, port in seen if done is None or first > done]
    waited = busy.chunks.get(tag, 0)
    discards = [data for _, data in reads_of(result, rm.job_counter(tag, "DISCARDS"))]
    sent = last_read(result, rm.job_counter(tag, "RESULTS"))
    exact = [fields for fields, _, _ in seen if fields["flags"] & fr.FLAG_RESULT
             and fields["payload"] == busy.payloads.get((tag, fields["seq"]))]
    print(f"{label}: job {tag} sent {len(seen)} frames ({len(after)} after TEARDOWN_DONE), DISCARDS reads "
          f"{discards}, RESULTS {sent}, {waited} results waited at the command")
    checks.check(len(after) <= bm.STARTED_PER_PORT and all(port == HELD_PORT for _, _, port in after)
                 and len(exact) == len(seen),
                 f"{label}: frames of the torn-down job {tag}.\n"
                 f"  expected: after TEARDOWN_DONE only frames that had started, at most {bm.STARTED_PER_PORT} on "
                 f"port {HELD_PORT}, each its round's result\n"
                 f"  seen: {len(after)} after TEARDOWN_DONE on ports {sorted({port for _, _, port in after})}, "
                 f"{len(exact)} of {len(seen)} bit-exact")
    checks.check(len(discards) == 3 and all(count == waited - len(seen) for count in discards) and sent == len(seen),
                 f"{label}: DISCARDS of the torn-down job {tag}.\n"
                 f"  expected: the {waited} results that waited less the {len(seen)} sent, read once JOB_DOWN "
                 f"clears, once the flood has ended and after the port ran, and RESULTS {len(seen)}\n"
                 f"  seen: DISCARDS reads {discards}, RESULTS {sent}")


def check_results(checks, result, busy, tag, label):
    """Every last round of the job's slots is sent once, bit-exact, and no earlier one."""
    seen = [fields for fields, _, _ in fields_of(result, tag) if fields["flags"] & fr.FLAG_RESULT]
    wanted = busy.newest(tag) if tag == FLOOD_TAG else set(range(busy.chunks[tag]))
    exact = {fields["seq"] for fields in seen if fields["payload"] == busy.payloads.get((tag, fields["seq"]))}
    stray = sorted(fields["seq"] for fields in seen if fields["seq"] not in wanted)
    each = "last round of a slot" if tag == FLOOD_TAG else "round"
    print(f"{label}: job {tag} sent {len(seen)} results, {len(exact & wanted)} of the {len(wanted)} expected "
          "bit-exact")
    checks.check(len(seen) == len(wanted) and exact == wanted,
                 f"{label}: results of job {tag}.\n"
                 f"  expected: {len(wanted)} results, one for each {each}, each bit-exact\n"
                 f"  seen: {len(seen)} results, {len(exact & wanted)} of them expected and bit-exact, other sequences "
                 f"{stray[:8]}")


def check_moved(checks, result, busy, label):
    """Job 1's first results had started when it lost its slots, so only they may leave. Job 2's
    never start, and both count every other frame in DISCARDS once the port has run."""
    for tag in MOVED_TAGS:
        seen = fields_of(result, tag)
        discards = last_read(result, rm.job_counter(tag, "DISCARDS"))
        limit = bm.STARTED_PER_PORT if tag == MOVED_TAGS[0] else 0
        print(f"{label}: job {tag} sent {len(seen)} stale results, DISCARDS {discards}")
        checks.check(len(seen) <= limit and discards == busy.chunks[tag] - len(seen),
                     f"{label}: stale results of job {tag}.\n"
                     f"  expected: at most {limit} sent, the rest of its {busy.chunks[tag]} counted in DISCARDS\n"
                     f"  seen: {len(seen)} sent, DISCARDS {discards}")


# TESTS


def test_teardown_busy_port(stim):
    """Port 0 is held from reset. Job 3 completes one round in each of most slots, so port 0
    starts 16 of its results and the rest wait. Job 5 then floods its slots from every ingress
    port, each round replacing the waiting result of its slot, and job 3 is torn down 200
    cycles into the flood."""
    label = "teardown busy port"
    busy = BusyPort(stim)
    busy.begin()
    base, size = busy.layout["flood"]
    busy.create(FLOOD_TAG, single_job(FLOOD_TAG, base, size))
    busy.create(BACKLOG_TAG, single_job(BACKLOG_TAG, 0, busy.layout["backlog"]))
    busy.backlog(BACKLOG_TAG)

    busy.arm_irq()
    busy.flood()
    busy.teardown(BACKLOG_TAG)
    busy.release(BACKLOG_TAG)

    def post(checks, result):
        done = teardown_time(checks, result, BACKLOG_TAG, label)
        check_torn_down(checks, result, busy, BACKLOG_TAG, done, label)
        check_results(checks, result, busy, FLOOD_TAG, label)

    stim.post_checks.append(post)


def test_teardown_busy_parked(stim):
    """Port 0 is held from reset. Jobs 1 and 2 in turn complete a round in each backlog slot and
    move to a slot of their own, so their results wait on port 0 with the slots released. Job 3
    then completes a round in each of those slots, and its results park behind the stale ones.
    Job 4, on port 1 and never sent to, is torn down 200 cycles into job 5's flood."""
    label = "teardown busy parked"
    busy = BusyPort(stim)
    busy.begin()
    busy.create(IDLE_TAG, single_job(IDLE_TAG, busy.layout["idle"], 1, out_port=1))
    base, size = busy.layout["flood"]
    busy.create(FLOOD_TAG, single_job(FLOOD_TAG, base, size))

    for tag, moved in zip(MOVED_TAGS, busy.layout["moved"]):
        job = single_job(tag, 0, busy.layout["backlog"], timeout=1)
        busy.create(tag, job)
        busy.backlog(tag)
        # the old slots are released one to two units after the commit
        modify(stim, tag, dict(job, base=moved, range=1, epoch=2))
        busy.jobs[tag] = dict(job, base=moved, range=1, epoch=2)
        stim.delay(2 * UNIT + 200)

    busy.create(BACKLOG_TAG, single_job(BACKLOG_TAG, 0, busy.layout["backlog"]))
    busy.backlog(BACKLOG_TAG)

    busy.arm_irq()
    busy.flood()
    busy.teardown(IDLE_TAG)
    busy.release(IDLE_TAG)

    def post(checks, result):
        done = teardown_time(checks, result, IDLE_TAG, label)
        check_torn_down(checks, result, busy, IDLE_TAG, done, label)
        check_results(checks, result, busy, BACKLOG_TAG, label)
        check_results(checks, result, busy, FLOOD_TAG, label)
        check_moved(checks, result, busy, label)

    stim.post_checks.append(post)


TESTS = {
    "teardown_busy_port": test_teardown_busy_port,
    "teardown_busy_parked": test_teardown_busy_parked,
}
