import random

import bbk_model as bm
import frames as fr
import regmap as rm
from run import ENGINE, fp32_job, random_fp32, reads_of

FILLER_RESULTS = 20
FILLER_QUIET = 600  # later results trigger well after every filler result has started
BUSY_PER_PORT = 1600
BUSY_RANGE = 64
BUSY_PACE = 104  # 70-byte frames plus 20 bytes of preamble and gap at 400 Gb/s
TEARDOWN_AFTER = 200
DENSE_READS = 1400
SPARSE_READS = 40
SPARSE_GAP = 250
RELEASE_CYCLES = 4000
UNIT = 4096

FILLERS = {0: (60, 960), 1: (61, 984)}  # held port: tag, base
BUSY_ZERO = (50, 832, BUSY_RANGE, 0)  # tag, base, range, out port
BUSY_ONE = (51, 896, BUSY_RANGE, 1)
PARKED_SLOTS = 900


class HeldModel(bm.Model):
    """The model lacks the rule that a newer round of a slot takes the place of its job's
    frame still waiting for that slot on the port, so these tests add it. A frame seen to
    start before the newer round completed is kept, and any other may have started and is
    optional."""

    def reset(self):
        super().reset()
        self.waiting_results = {}

    def _send_result(self, state, entry, cycle):
        key = (state["job"], state["slot"], entry["out_port"])
        older = self.waiting_results.get(key)
        if older is not None and not older.get("discardable") and not older.get("discarded"):
            content = bm.compare_key(older["port"], older["tuser"], older["bytes"])
            if not any(first <= cycle for first in self.egress_starts.get(content, [])):
                older["optional"] = True
                older["discardable"] = True
                self._uncount(state["job"], "RESULTS")
                self.count(state["job"], "DISCARDS", 0, 1)
        super()._send_result(state, entry, cycle)
        self.waiting_results[key] = self.egress[-1]


def last_read(result, addr):
    reads = reads_of(result, addr)
    return reads[-1][1] if reads else None


def frames_of(result, tag):
    """(first beat cycle, aggregation fields) of every egress frame of tag."""
    return [(frame["first"], fields) for segment in result["segments"] for frame in segment["egress"]
            for fields in [fr.parse_agg(frame["bytes"]) or {}] if fields.get("job") == tag]


def kind_of(fields):
    flags = fields["flags"]
    if flags & fr.FLAG_NACK:
        return "nack"
    if flags & fr.FLAG_REPLAY:
        return "replay"
    if flags & fr.FLAG_PARTIAL:
        return "partial"
    return "result"


def teardown_span(result, tag):
    """Cycle of the TEARDOWN command, of the last read after it that shows JOB_DOWN still set,
    and of the first that shows it clear."""
    commands = [record["command"] for model in result["models"] for record in model.teardowns
                if record["job"] == tag]
    if not commands:
        return None, None, None
    name = "JOB_DOWN_LO" if tag < 32 else "JOB_DOWN_HI"
    reads = [(cycle, data >> (tag % 32) & 1) for cycle, data in reads_of(result, rm.GLOBAL_REGS[name])
             if cycle >= commands[0]]
    clear = [cycle for cycle, down in reads if not down]
    down = [cycle for cycle, down in reads if down and (not clear or cycle < clear[0])]
    return commands[0], down[-1] if down else commands[0], clear[0] if clear else None


class Purge:
    """Held egress ports, each filled first by a filler job whose 16 started frames take every
    place, then the torn-down jobs' waiting frames, then busy jobs whose one-beat rounds
    complete one a cycle while the teardowns run."""

    def __init__(self, stim, ports, label, stimulus, hold=True):
        # the rule is installed here so that it applies to this run alone
        bm.Model = HeldModel
        self.stim = stim
        self.ports = ports
        self.label = label
        self.stimulus = stimulus
        self.rng = random.Random(stim.random.getrandbits(32))
        self.loader = stim.worker(0, port=2)
        self.busy_workers = [stim.worker(0, port=port) for port in range(4)]
        self.late_workers = [stim.worker(0, port=0), stim.worker(0, port=2)]
        self.jobs = {}
        self.busy_rounds = {}
        self.torn = {}  # tag: DISCARDS expected once its teardown has ended
        self.late = {}  # tag: NO_JOB NACKs expected
        self.nacks = {}  # tag: other NACKs expected
        self.stale = {}  # tag: DISCARDS expected at the end of a job that lost its slots
        self.recreated = []
        stim.egress_held = True
        stim.hold(sum(1 << port for port in ports) if hold else 0)
        stim.configure_engine()
        stim.plusargs.update(pace=BUSY_PACE, watchdog=120000)

    # JOBS AND CHUNKS

    def job(self, tag, base, size, out_port, count=8, **extra):
        job = fp32_job(None, tag, members=1, count=count, out_port=out_port, rng_range=size, base=base, **extra)
        self.jobs[tag] = job
        return job

    def chunk(self, worker, tag, seq, not_before=0, epoch=None, gap=0):
        job = self.jobs[tag]
        # no NaN, so a one-member round returns the member's own bits
        values = [random_fp32(self.rng, special=False) for _ in range(job["count"])]
        data = fr.worker_frame(worker, ENGINE, 0, tag, job["epoch"] if epoch is None else epoch, seq,
                               job["in_type"], job["op"], values)
        self.stim.frame(worker, data, not_before=not_before, gap=gap, job=tag, seq=seq)

    def modify(self, tag, **changes):
        self.jobs[tag] = dict(self.jobs[tag], **changes)
        for name, value in rm.shadow_values(self.jobs[tag]).items():
            self.stim.write(name, value)
        self.stim.command(rm.CMD_MODIFY, tag)

    def fill(self):
        """Every filler result triggers before any later frame, so the 16 frames that each held
        port starts are all the filler's."""
        stim = self.stim
        for port in self.ports:
            tag, base = FILLERS[port]
            job = self.job(tag, base, 24, port, count=1)
            stim.groups.append((job["group"], self.loader["id"]))
            stim.create(tag, job)
        stim.start()
        for port in self.ports:
            for seq in range(FILLER_RESULTS):
                self.chunk(self.loader, FILLERS[port][0], seq, not_before=20 + 2 * seq)
        stim.drain()
        stim.delay(FILLER_QUIET)

    def rounds(self, tag, seqs, epoch=None, create=True):
        """One chunk of each sequence from the loader, each completing its round."""
        stim = self.stim
        if create:
            stim.groups.append((self.jobs[tag]["group"], self.loader["id"]))
            stim.create(tag, self.jobs[tag])
        stim.start()
        for index, seq in enumerate(seqs):
            self.chunk(self.loader, tag, seq, not_before=20 if index == 0 else 0, epoch=epoch)
        # Held egress leaves the drain nothing to wait for, so the rounds get time to complete.
        stim.drain()
        stim.delay(200)

    def ask(self, worker, tag, seqs, epoch=None):
        """Copies of chunks that the job answers with a reply to worker."""
        self.stim.start()
        for index, seq in enumerate(seqs):
            self.chunk(worker, tag, seq, not_before=20 if index == 0 else 0, epoch=epoch, gap=2)
        self.stim.drain()
        self.stim.delay(200)

    # BUSY TRAFFIC

    def busy(self, jobs, late_tags=(), blocks=None):
        """Rounds of one-member COUNT 1 jobs, given as (tag, base, range, out port), from all four
        ingress ports at 400 Gb/s a port. Two jobs alternate in blocks, of 1 to 200 frames a port
        unless blocks gives (tag, frames) in turn, every ingress port sending the same job at a
        time, so each out port in turn gets a round a cycle."""
        stim = self.stim
        for tag, base, size, port in jobs:
            job = self.job(tag, base, size, port, count=1)
            for worker in self.busy_workers:
                stim.groups.append((job["group"], worker["id"]))
            stim.create(tag, job)
        stim.start()
        tags = [tag for tag, _, _, _ in jobs]
        schedule = [tag for tag, frames in blocks or () for _ in range(frames)]
        while len(schedule) < BUSY_PER_PORT:
            schedule += [self.rng.choice(tags)] * self.rng.randint(1, 200)
        sent = dict.fromkeys(tags, 0)
        for tag in schedule[:BUSY_PER_PORT]:
            # each slot's rounds come from one ingress port, in rising sequence
            for port, worker in enumerate(self.busy_workers):
                self.chunk(worker, tag, 4 * sent[tag] + port)
            sent[tag] += 1
        for tag in tags:
            self.busy_rounds[tag] = 4 * sent[tag]

        # Late frames of the torn-down jobs queue behind the busy frames of their ports, so two
        # reach admission while the teardowns run and two at the end.
        for tag in late_tags:
            for not_before in (400, BUSY_PER_PORT + 100):
                for worker in self.late_workers:
                    self.chunk(worker, tag, 1000 + not_before, not_before=not_before)
            self.late[tag] = 2 * len(self.late_workers)
        stim.delay(TEARDOWN_AFTER)

    # TEARDOWN

    def teardown(self, tags):
        """TEARDOWN of each job in turn, then reads of JOB_DOWN back to back, and sparser ones
        past the bound so that a late end is still timed."""
        stim = self.stim
        for tag in tags:
            stim.command(rm.CMD_TEARDOWN, tag)
        name = "JOB_DOWN_LO" if max(tags) < 32 else "JOB_DOWN_HI"
        stim.ops.append(("T", DENSE_READS, 0, 0))
        for _ in range(DENSE_READS):
            stim.read(name)
        for _ in range(SPARSE_READS):
            stim.delay(SPARSE_GAP)
            stim.read(name)
        stim.read("INT_STATUS")
        for tag in tags:
            stim.read(rm.job_counter(tag, "DISCARDS"))

    def recreate(self, tag, job):
        """A new job on the torn-down job's slots, which must be free by now."""
        fresh = dict(job, epoch=9, group=0x200 + tag, timeout=0)
        for name, value in rm.shadow_values(fresh).items():
            self.stim.write(name, value)
        self.stim.command(rm.CMD_CREATE, tag)
        self.stim.jobs_used.add(tag)
        self.recreated.append(tag)

    def finish(self):
        stim = self.stim
        stim.drain()
        stim.hold(0)
        stim.delay(RELEASE_CYCLES)
        stim.read("JOB_DOWN_LO")
        stim.final_reads()
        stim.post_checks.append(self.check)

    # CHECKS

    def case(self, checks, ok, what, expected, seen):
        checks.check(ok, f"{self.label}: {what}.\n  stimulus: {self.stimulus}\n  expected: {expected}\n"
                         f"  seen: {seen}")

    def check(self, checks, result):
        for tag, discards in self.torn.items():
            self.check_teardown(checks, result, tag, discards)
        for tag, discards in self.stale.items():
            seen = [kind_of(fields) for _, fields in frames_of(result, tag) if not fields["flags"] & fr.FLAG_NACK]
            final = last_read(result, rm.job_counter(tag, "DISCARDS"))
            self.case(checks, final == discards and not seen, f"job {tag}, which lost its slots, at the end",
                      f"no frame of it sent and DISCARDS {discards}", f"{len(seen)} frames sent {seen[:4]}, "
                      f"DISCARDS {final}")
        for port in self.ports:
            tag = FILLERS[port][0]
            seqs = sorted(fields["seq"] for _, fields in frames_of(result, tag))
            counters = {kind: last_read(result, rm.job_counter(tag, kind)) for kind in ("RESULTS", "DISCARDS")}
            self.case(checks, seqs == list(range(FILLER_RESULTS)) and counters == {"RESULTS": FILLER_RESULTS,
                                                                                   "DISCARDS": 0},
                      f"filler job {tag} on port {port}", f"results 0 to {FILLER_RESULTS - 1}, RESULTS "
                      f"{FILLER_RESULTS} and DISCARDS 0", f"results {seqs}, counters {counters}")
        for tag, rounds in self.busy_rounds.items():
            size = self.jobs[tag]["range"]
            seqs = sorted(fields["seq"] for _, fields in frames_of(result, tag))
            counters = {kind: last_read(result, rm.job_counter(tag, kind)) for kind in ("RESULTS", "DISCARDS")}
            wanted = list(range(rounds - size, rounds))
            print(f"{self.label}: busy job {tag}: {rounds} rounds, {len(seqs)} results sent, counters {counters}")
            self.case(checks, seqs == wanted and counters == {"RESULTS": size, "DISCARDS": rounds - size},
                      f"busy job {tag} once the ports ran",
                      f"the last round of each of its {size} slots sent (sequences {wanted[0]} to {wanted[-1]}), "
                      f"RESULTS {size} and DISCARDS {rounds - size}",
                      f"{len(seqs)} results (sequences {seqs[:3]}..{seqs[-3:]}), counters {counters}")
        for tag in self.recreated:
            status = [data for _, data in reads_of(result, rm.GLOBAL_REGS["CMD_STATUS"])
                      if data >> 16 & 0x3F == tag]
            self.case(checks, bool(status) and status[-1] & 0x7 == rm.RES_OK,
                      f"CREATE of job {tag} on the torn-down job's slots", "result OK",
                      f"CMD_STATUS {[hex(data) for data in status]}")

    def check_teardown(self, checks, result, tag, discards):
        command, last, done = teardown_span(result, tag)
        if command is None:
            checks.check(False, f"{self.label}: no teardown of job {tag} in the model")
            return
        took = None if done is None else done - command
        if done is None:
            span = f"JOB_DOWN still set at the last read, {last - command} cycles after the command"
        else:
            span = f"JOB_DOWN set {last - command} and clear {took} cycles after the command"
        print(f"{self.label}: teardown of job {tag} at cycle {command}: {span}")
        self.case(checks, took is not None and took <= bm.TEARDOWN_CYCLES, f"teardown of job {tag}",
                  f"JOB_DOWN bit {tag} clear and TEARDOWN_DONE set within {bm.TEARDOWN_CYCLES} cycles", span)
        done = last if done is None else done

        reads = [(cycle, data) for cycle, data in reads_of(result, rm.job_counter(tag, "DISCARDS"))
                 if cycle >= command]
        first = reads[0] if reads else (None, None)
        state = "set" if first[0] is None or done is None or first[0] < done else "clear"
        self.case(checks, len(reads) > 1 and first[1] == discards and reads[-1][1] == discards,
                  f"DISCARDS of job {tag}", f"{discards} (every waiting frame of the job) once JOB_DOWN clears "
                  "and at the end", f"{first[1]} at cycle {first[0]} with JOB_DOWN {state}, "
                  f"{reads[-1][1] if reads else None} at the end")

        frames = frames_of(result, tag)
        after = [(first, kind_of(fields)) for first, fields in frames if first >= command and not
                 fields["flags"] & fr.FLAG_NACK]
        self.case(checks, not after, f"frames of job {tag} after its teardown",
                  "none but NACKs, because every frame of the job waited unstarted behind the filler",
                  f"{len(after)} frames, the first {after[:4]} as (first beat, kind), TEARDOWN_DONE by cycle {done}")
        no_job = [fields for _, fields in frames if fields["flags"] & fr.FLAG_NACK
                  and fields["reason"] == fr.NACK_NO_JOB]
        other = [fields for _, fields in frames if fields["flags"] & fr.FLAG_NACK
                 and fields["reason"] != fr.NACK_NO_JOB]
        self.case(checks, len(no_job) == self.late.get(tag, 0) and len(other) == self.nacks.get(tag, 0),
                  f"NACKs of job {tag}",
                  f"{self.late.get(tag, 0)} NO_JOB NACKs to its late frames and {self.nacks.get(tag, 0)} others",
                  f"{len(no_job)} NO_JOB and {len(other)} others")


# TESTS


def test_purge_replays(stim):
    label = "teardown with replays waiting"
    stimulus = ("port 0 held with 16 started filler results, job 1 (one member, 28 rounds held, results out on "
                "port 2) asked again for all 28 chunks from ingress port 0 so that 28 replays wait, job 50 "
                "completing a COUNT 1 round a cycle for port 0 from all four ingress ports, TEARDOWN of job 1 "
                f"{TEARDOWN_AFTER} cycles into that traffic")
    purge = Purge(stim, [0], label, stimulus)
    purge.fill()
    purge.job(1, 0, 32, 2, count=64)
    purge.rounds(1, range(28))
    purge.ask(purge.late_workers[0], 1, range(28))
    purge.busy([BUSY_ZERO], late_tags=[1])
    purge.teardown([1])
    purge.torn[1] = 28
    purge.recreate(40, purge.jobs[1])
    purge.finish()


def test_purge_resend_ups(stim):
    label = "teardown with resend-ups waiting"
    stimulus = ("port 0 held with 16 started filler results, job 1 (an inner node, one member) sent 28 partials "
                "up on out port 2 and got no answer, then a MODIFY to epoch 2 moved it to out port 0, and 20 "
                "members' retransmissions in epoch 1 and 8 parent NACKs asked for every partial again so that "
                "28 resend-ups wait on port 0, job 50 completing a COUNT 1 round a cycle for port 0, TEARDOWN "
                f"of job 1 {TEARDOWN_AFTER} cycles into that traffic")
    purge = Purge(stim, [0], label, stimulus)
    parent = stim.worker(9, port=3)
    purge.fill()
    purge.job(1, 0, 32, 2, count=64, inner=1, parent_tag=1, parent_rank=9, parent_port=parent["tuser"],
              parent_epoch=3, par_mac=0x02CC00000009, par_ip=0x0A0000FE, par_udp=7400)
    purge.rounds(1, range(28))
    purge.modify(1, epoch=2, out_port=0)
    stim.start()
    for seq in range(20):
        purge.chunk(purge.late_workers[1], 1, seq, not_before=20 if seq == 0 else 0, epoch=1, gap=2)
    for seq in range(20, 28):
        data = fr.worker_frame(parent, ENGINE, fr.FLAG_NACK, 1, 4, seq, fr.TYPE_FP32, fr.OP_SUM, [],
                               reason=fr.NACK_STALE_EPOCH)
        stim.frame(parent, data, not_before=0, gap=2, job=1, seq=seq)
    stim.drain()
    stim.delay(200)
    purge.busy([BUSY_ZERO], late_tags=[1])
    purge.teardown([1])
    purge.torn[1] = 28
    purge.recreate(40, purge.jobs[1])
    purge.finish()


def test_purge_nacks(stim):
    label = "teardown with NACKs waiting"
    stimulus = ("port 0 held with 16 started filler results, job 1 (one member, rounds 0 to 3 held) moved to "
                "epoch 2, then 20 epoch-1 frames of new sequences and 4 of older ones from ingress port 0 so "
                "that 20 STALE_EPOCH and 4 RESULT_LOST NACKs wait, job 50 completing a COUNT 1 round a cycle "
                f"for port 0, TEARDOWN of job 1 {TEARDOWN_AFTER} cycles into that traffic")
    purge = Purge(stim, [0], label, stimulus)
    purge.fill()
    purge.job(1, 0, 4, 2, count=64)
    purge.rounds(1, range(4))
    purge.modify(1, epoch=2)
    purge.ask(purge.late_workers[0], 1, list(range(100, 120)) + [(1 << 32) - 4 + index for index in range(4)],
              epoch=1)
    purge.nacks[1] = 24
    purge.busy([BUSY_ZERO], late_tags=[1])
    purge.teardown([1])
    purge.torn[1] = 0
    purge.recreate(40, purge.jobs[1])
    purge.finish()


def two_ports(stim, label, traffic, blocks=None):
    stimulus = ("ports 0 and 1 held, each with 16 started filler results, job 1 with 400 results waiting on "
                "port 0 from epoch 1 and 400 on port 1 after a MODIFY to epoch 2 and out port 1, 8 replays "
                f"waiting on each port, jobs 50 (out port 0) and 51 (out port 1) completing a COUNT 1 round a "
                f"cycle {traffic}, TEARDOWN of job 1 {TEARDOWN_AFTER} cycles into that traffic")
    purge = Purge(stim, [0, 1], label, stimulus)
    purge.fill()
    purge.job(1, 0, 800, 0)
    purge.rounds(1, range(400))
    purge.modify(1, epoch=2, out_port=1)
    purge.rounds(1, range(400, 800), create=False)
    stim.start()
    asker = stim.worker(0, port=1)
    for seq in range(8):
        purge.chunk(purge.late_workers[0], 1, seq, not_before=20, epoch=1, gap=2)
        purge.chunk(asker, 1, 400 + seq, not_before=20, gap=2)
    stim.drain()
    stim.delay(200)
    purge.busy([BUSY_ZERO, BUSY_ONE], late_tags=[1], blocks=blocks)
    purge.teardown([1])
    purge.torn[1] = 816
    purge.recreate(40, purge.jobs[1])
    purge.finish()


def test_purge_two_ports(stim):
    two_ports(stim, "teardown with results waiting on two ports", "in alternating blocks of 1 to 200 frames a port")


def test_purge_two_ports_halves(stim):
    """Port 0 gets every round for the first half of the busy traffic and port 1 for the second."""
    two_ports(stim, "teardown with results waiting on two ports, busy in halves",
              f"first job 50 for {BUSY_PER_PORT // 2} frames a port, then job 51 for as many",
              blocks=[(50, BUSY_PER_PORT // 2), (51, BUSY_PER_PORT // 2)])


def parked(stim, torn, label):
    """Jobs 1 and 2 each complete a round in every one of 900 slots and then leave them by a
    MODIFY, so that their results wait on port 0 with the slots released. Job 50 then takes the
    slots over with a round a cycle, and its frames may wait until the stale ones have been
    discarded."""
    names = " and ".join(f"job {tag}" for tag in torn)
    stimulus = (f"port 0 held with 16 started filler results, jobs 1 and 2 each completing a round in slots 0 "
                f"to {PARKED_SLOTS - 1} in turn and leaving them by a MODIFY to one slot of their own, so that "
                f"{2 * PARKED_SLOTS} stale results wait, then job 50 created on those slots and completing a "
                f"COUNT 1 round there a cycle, TEARDOWN of {names} {TEARDOWN_AFTER} cycles into that traffic")
    purge = Purge(stim, [0], label, stimulus)
    purge.fill()
    for tag in (1, 2):
        purge.job(tag, 0, PARKED_SLOTS, 0, timeout=1)
        purge.rounds(tag, range(PARKED_SLOTS))
        purge.modify(tag, base=PARKED_SLOTS + tag, range=1, epoch=2)
        stim.delay(2 * UNIT + 200)
    purge.busy([(50, 0, PARKED_SLOTS, 0)], late_tags=torn)
    purge.teardown(torn)
    for tag in (1, 2):
        if tag in torn:
            purge.torn[tag] = PARKED_SLOTS
        else:
            purge.stale[tag] = PARKED_SLOTS
    for index, tag in enumerate(torn):
        purge.recreate(40 + index, purge.jobs[tag])
    stim.plusargs.update(watchdog=150000)
    purge.finish()


def test_purge_parked(stim):
    parked(stim, [1], "teardown of a job that lost its slots")


def test_purge_parked_twice(stim):
    parked(stim, [2, 1], "two teardowns of jobs that lost their slots")


def test_purge_back_to_back(stim):
    label = "two teardowns back to back"
    stimulus = ("port 0 held with 16 started filler results, job 1 (results out on port 2) with 16 replays "
                "waiting on port 0, job 2 with 300 results waiting on port 0, job 50 completing a COUNT 1 "
                f"round a cycle for port 0, TEARDOWN of job 1 {TEARDOWN_AFTER} cycles into that traffic and "
                "TEARDOWN of job 2 as soon as the first command is done")
    purge = Purge(stim, [0], label, stimulus)
    purge.fill()
    purge.job(1, 0, 32, 2, count=64)
    purge.rounds(1, range(16))
    purge.ask(purge.late_workers[0], 1, range(16))
    purge.job(2, 32, 300, 0)
    purge.rounds(2, range(300))
    purge.busy([BUSY_ZERO], late_tags=[1, 2])
    purge.teardown([1, 2])
    purge.torn.update({1: 16, 2: 300})
    purge.recreate(40, purge.jobs[1])
    purge.recreate(41, purge.jobs[2])
    purge.finish()


TESTS = {
    "purge_replays": test_purge_replays,
    "purge_resend_ups": test_purge_resend_ups,
    "purge_nacks": test_purge_nacks,
    "purge_two_ports": test_purge_two_ports,
    "purge_two_ports_halves": test_purge_two_ports_halves,
    "purge_parked": test_purge_parked,
    "purge_parked_twice": test_purge_parked_twice,
    "purge_back_to_back": test_purge_back_to_back,
}
