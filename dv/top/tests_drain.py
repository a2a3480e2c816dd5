from collections import Counter

import frames as fr
from run import ENGINE, LATENCY_TARGET, EgressTiming, admitted, check_no_drops, fp32_job, latency_start, pair_egress
from tests_burst import parent_answer, random_value, typed_job, values
from tests_drr import check_all_pairs, describe_jobs, result_bytes

STARTED_LIMIT = 20  # frames a port may have started, or picked and not started
ONE_BEAT = 15  # FP32 elements of a 126-byte frame
TWO_BEATS = 31  # BF16 elements of a one-beat contribution, FP32 elements of a two-beat result


# JOBS AND PACED TRAFFIC


def single_job(tag, base, rounds, in_type, out_type, count, out_port, quantum=2048):
    """Every contribution completes a round, so each frame sends one result. The range
    covers every round of the run, so no waiting result is replaced by a newer one."""
    return fp32_job(None, tag, members=1, count=count, out_port=out_port, rng_range=rounds, base=base,
                    in_type=in_type, out_type=out_type, quantum=quantum, ipv6=0, vlan=0)


def beats(size):
    return -(-size // fr.BEAT_BYTES)


def paced_rounds(stim, worker, tag, job, rounds, start, period, jitter=0):
    """Rounds 0 onward, one every period cycles on average from cycle start of the phase.
    Returns the contributions by sequence."""
    sent = {}
    for seq in range(rounds):
        data = fr.worker_frame(worker, ENGINE, 0, tag, job["epoch"], seq, job["in_type"], job["op"],
                               values(stim.random, job))
        gap = period - 1 + (stim.random.randint(-jitter, jitter) if jitter else 0)
        stim.frame(worker, data, not_before=start, gap=max(gap, 0), job=tag, seq=seq)
        sent[seq] = data
    return sent


class Streams:
    """Jobs of one test, each fed by a worker of its own at a fixed pace."""

    def __init__(self, stim):
        self.stim = stim
        self.jobs = {}
        self.phase_of = {}
        self.offered = []
        self.base = 0

    def add(self, phase, tag, in_port, out_port, in_type, out_type, count, rounds, period, jitter=0, **extra):
        job = single_job(tag, self.base, rounds, in_type, out_type, count, out_port, **extra)
        self.base += rounds
        self.stim.create(tag, job)
        self.jobs[tag] = job
        self.phase_of[tag] = phase
        self.offered.append((phase, tag, in_port, rounds, period, jitter))
        return job

    def start(self, phase, begin=20):
        """Workers and frames of the phase's jobs. Every worker is rank 0 and a member of its
        job's group."""
        for name, tag, in_port, rounds, period, jitter in self.offered:
            if name != phase:
                continue
            job = self.jobs[tag]
            worker = self.stim.worker(0, port=in_port)
            self.stim.groups.append((job["group"], worker["id"]))
            paced_rounds(self.stim, worker, tag, job, rounds, begin, period, jitter)

    def load(self, phase):
        """Result beats per cycle on each egress port, and contribution beats per cycle on each
        ingress port, at the offered pace or at one frame a cycle over all ports where the pace
        exceeds the admission limit."""
        egress = Counter()
        ingress = Counter()
        streams = [entry for entry in self.offered if entry[0] == phase]
        scale = min(1.0, 1.0 / sum(1.0 / entry[4] for entry in streams))
        for _, tag, in_port, _, period, _ in streams:
            job = self.jobs[tag]
            egress[job["out_port"]] += scale * beats(result_bytes(job)) / period
            ingress[in_port] += scale * beats(66 + job["count"] * fr.ELEMENT_BYTES[job["in_type"]]) / period
        return egress, ingress


# WHAT THE PORTS SHOW


def port_frames(result, ports):
    """Each segment's frames seen on the ports, paired with their predictions."""
    out = []
    for model, segment in zip(result["models"], result["segments"]):
        matched, _, _ = pair_egress(model, segment)
        out.append((segment, [(seen, item) for seen, item in matched if seen["port"] in ports]))
    return out


def waiting_peak(pairs):
    """The most frames with a trigger that had not started on the port at one time."""
    steps = Counter()
    for seen, item in pairs:
        if item["trigger"] is not None:
            steps[admitted(item)] += 1
            steps[seen["first"]] -= 1
    level = peak = 0
    for cycle in sorted(steps):
        level += steps[cycle]
        peak = max(peak, level)
    return peak


def timing_figures(segment, pairs, since=None):
    """Worst latency of a result or partial, not counting beats of other frames, and the idle
    cycles of the port while a frame waited. With since, a frame's latency and wait count from
    LATENCY_TARGET cycles before that cycle at the earliest, and only frames that start after it
    are taken."""
    timing = EgressTiming(segment)
    latencies = []
    waiting = []
    floor = None if since is None else since - LATENCY_TARGET
    for seen, item in pairs:
        if item["trigger"] is None:
            continue
        if since is not None and seen["first"] < since:
            continue
        if item["kind"] in ("result", "partial"):
            start = latency_start(item) if floor is None else max(latency_start(item), floor)
            latencies.append((seen["first"] - start - timing.other_beats(seen, start), item, seen))
        waits = admitted(item) if floor is None else max(admitted(item), floor)
        waiting.append((seen["port"], waits, seen["first"]))
    return latencies, timing.idle_while_waiting(waiting)


def frame_name(item):
    fields = fr.parse_agg(item["bytes"]) or {}
    return f"{item['kind']} of job {fields.get('job')} round {fields.get('seq')}"


def phase_report(checks, result, streams, phase, backlog, skip=()):
    """Prints the phase's figures. The harness applies the latency and idle rules to the whole
    run, so this adds only the check that the phase built the backlog it was meant to."""
    egress, ingress = streams.load(phase)
    tags = {tag for tag, name in streams.phase_of.items() if name == phase}
    ports = sorted(port for port in egress if port not in skip)
    print(f"drain {phase}: offered result beats per cycle by egress port "
          f"{ {port: round(rate, 2) for port, rate in sorted(egress.items())} }, contribution beats per cycle by "
          f"ingress port { {port: round(rate, 2) for port, rate in sorted(ingress.items())} }")
    for segment, pairs in port_frames(result, ports):
        mine = [(seen, item) for seen, item in pairs if (fr.parse_agg(item["bytes"]) or {}).get("job") in tags]
        expected = sum(streams.jobs[tag]["range"] for tag in tags if streams.jobs[tag]["out_port"] in ports)
        checks.check(len(mine) == expected, f"drain {phase}: {len(mine)} of {expected} results seen")
        for port in ports:
            on_port = [(seen, item) for seen, item in mine if seen["port"] == port]
            if not on_port:
                continue
            peak = waiting_peak(on_port)
            latencies, idle = timing_figures(segment, on_port)
            worst = max(latencies, key=lambda entry: entry[0]) if latencies else None
            span = (min(seen["first"] for seen, _ in on_port), max(seen["last"] for seen, _ in on_port))
            print(f"drain {phase}: port {port}: {len(on_port)} results in cycles {span[0]} to {span[1]}, at most "
                  f"{peak} waiting at once, worst latency {worst[0] if worst else '-'}"
                  f"{' (' + frame_name(worst[1]) + ')' if worst else ''}, {len(idle)} idle cycles while one waited")
            for _, cycle, trigger in idle[:3]:
                print(f"drain {phase}: port {port} idle in cycle {cycle}, a frame admitted in cycle {trigger} waited")
            if backlog:
                checks.check(peak > STARTED_LIMIT, f"drain {phase}: port {port} had at most {peak} results waiting, "
                             f"the phase needs more than {STARTED_LIMIT}")


# OVERLOAD AND DRAIN


# One-beat results cannot overload a port, because admission takes one frame a cycle over all
# ports, so that phase runs at exactly the port's rate and is not required to build a backlog.
# phase: egress ports, input type, output type, count, rounds per job, period in cycles, backlog
OVERLOAD_PHASES = [
    ("17-beat results at twice the rate of port 0", [0], fr.TYPE_BF16, fr.TYPE_FP32, 512, 30, 34, True),
    ("17-beat results at four times the rate of port 1", [1], fr.TYPE_BF16, fr.TYPE_FP32, 512, 30, 17, True),
    ("17-beat results at twice the rate of ports 2 and 3", [2, 3], fr.TYPE_BF16, fr.TYPE_FP32, 512, 30, 17, True),
    ("17-beat results at 3.8 times the rate of ports 0 and 1", [0, 1], fr.TYPE_BF16, fr.TYPE_FP32, 512, 30, 9,
     True),
    ("1-beat results at the admission limit on port 2", [2], fr.TYPE_FP32, fr.TYPE_FP32, ONE_BEAT, 40, 1, False),
    ("2-beat results at the admission limit on port 3", [3], fr.TYPE_BF16, fr.TYPE_FP32, TWO_BEATS, 40, 1, True),
]

# mixed lengths on ports 2 and 3: (ingress port, egress port, input type, output type, count)
MIXED_LENGTHS = [
    (0, 2, fr.TYPE_FP32, fr.TYPE_FP32, ONE_BEAT), (0, 3, fr.TYPE_BF16, fr.TYPE_FP32, 512),
    (1, 2, fr.TYPE_BF16, fr.TYPE_FP32, 512), (1, 3, fr.TYPE_BF16, fr.TYPE_FP32, TWO_BEATS),
    (2, 2, fr.TYPE_BF16, fr.TYPE_FP32, 200), (2, 3, fr.TYPE_FP16, fr.TYPE_FP16, 512),
    (3, 2, fr.TYPE_FP16, fr.TYPE_FP16, 512), (3, 3, fr.TYPE_BF16, fr.TYPE_FP32, 200),
]
MIXED_PHASE = "mixed lengths at about 2.4 times the rate of ports 2 and 3"
MIXED_ROUNDS = 25
MIXED_PERIOD = 14


def test_drain_overload(stim):
    """Single-member jobs on all four ingress ports send their results to one or two egress
    ports faster than the ports can carry them, then go quiet. Each phase drains before the
    next starts, and tready is high throughout."""
    stim.configure_engine()
    streams = Streams(stim)
    tag = 0
    for phase, ports, in_type, out_type, count, rounds, period, _ in OVERLOAD_PHASES:
        for in_port in range(4):
            streams.add(phase, tag, in_port, ports[in_port % len(ports)], in_type, out_type, count, rounds, period)
            tag += 1
    for in_port, out_port, in_type, out_type, count in MIXED_LENGTHS:
        streams.add(MIXED_PHASE, tag, in_port, out_port, in_type, out_type, count, MIXED_ROUNDS, MIXED_PERIOD,
                    jitter=4)
        tag += 1
    phases = [(spec[0], spec[-1]) for spec in OVERLOAD_PHASES] + [(MIXED_PHASE, True)]
    for phase, _ in phases:
        stim.start()
        streams.start(phase)
        stim.drain()
    stim.final_reads()
    stim.plusargs.update(watchdog=60000)

    def post(checks, result):
        check_no_drops(checks, result, "drain")
        for phase, backlog in phases:
            phase_report(checks, result, streams, phase, backlog)

    stim.post_checks.append(post)


# TWO QUANTA ON ONE PORT


def test_drain_two_jobs(stim):
    """Job 2 (17-beat results, credit 6000) from ingress ports 0 and 1 and job 3 (9-beat
    results, credit 2500) from ports 2 and 3 overload port 0 together, every ingress port at its
    full rate, and then drain."""
    stim.configure_engine()
    jobs = {2: single_job(2, 0, 160, fr.TYPE_BF16, fr.TYPE_FP32, 512, 0, quantum=6000),
            3: single_job(3, 160, 160, fr.TYPE_FP16, fr.TYPE_FP16, 512, 0, quantum=2500)}
    for tag, job in jobs.items():
        stim.create(tag, job)
    stim.start()

    # each job's rounds alternate between its two ingress ports
    for tag, ports in ((2, (0, 1)), (3, (2, 3))):
        job = jobs[tag]
        workers = [stim.worker(0, port=port) for port in ports]
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))
        for seq in range(job["range"]):
            worker = workers[seq % 2]
            data = fr.worker_frame(worker, ENGINE, 0, tag, job["epoch"], seq, job["in_type"], job["op"],
                                   values(stim.random, job))
            stim.frame(worker, data, not_before=20, gap=8, job=tag, seq=seq)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(watchdog=60000)
    label = "drain two jobs"
    print(f"{label}: {describe_jobs(jobs)}")

    def post(checks, result):
        check_no_drops(checks, result, label)
        for segment, pairs in port_frames(result, [0]):
            latencies, idle = timing_figures(segment, pairs)
            print(f"{label}: port 0: {len(pairs)} frames, at most {waiting_peak(pairs)} waiting at once, worst "
                  f"latency {max(entry[0] for entry in latencies) if latencies else '-'}, {len(idle)} idle cycles "
                  "while one waited")
        check_all_pairs(checks, result, jobs, label, 100)

    stim.post_checks.append(post)


# REPLAYS, NACKS AND AN INNER NODE ON AN OVERLOADED PORT


MIXED_PORT = 1
INNER_TAG = 12
INNER_ROUNDS = 30
REPLAY_COUNT = 20
NACK_COUNT = 24


def test_drain_mixed_kinds(stim):
    """Port 1 carries the 17-beat results of two root jobs at twice its rate, and in the same
    cycles the partials and results sent down of a single-member inner-node job, replays of the
    root jobs' held rounds and NO_JOB NACKs. The requests come in on ingress port 1, so the
    replies leave on port 1 too."""
    stim.configure_engine()
    streams = Streams(stim)
    phase = "mixed kinds on port 1"
    roots = {10: 0, 11: 2}
    for tag, in_port in roots.items():
        streams.add(phase, tag, in_port, MIXED_PORT, fr.TYPE_BF16, fr.TYPE_FP32, 512, 40, 17)
    parent = stim.worker(30, port=3)
    inner = typed_job(INNER_TAG, fr.TYPE_FP32, fr.OP_SUM, fr.TYPE_FP32, 100, MIXED_PORT, inner=1, parent=parent,
                      members=1, range=INNER_ROUNDS, base=streams.base)
    stim.create(INNER_TAG, inner)
    stim.start()

    sent = {}
    for tag, in_port in roots.items():
        job = streams.jobs[tag]
        worker = stim.worker(0, port=in_port)
        stim.groups.append((job["group"], worker["id"]))
        sent[tag] = paced_rounds(stim, worker, tag, job, job["range"], 20, 17)

    # the inner node's member, and its parent answering every partial once it has arrived
    member = stim.worker(0, port=3)
    stim.groups.append((inner["group"], member["id"]))
    paced_rounds(stim, member, INNER_TAG, inner, INNER_ROUNDS, 40, 20)
    for seq in range(INNER_ROUNDS):
        parent_answer(stim, parent, INNER_TAG, inner, seq)

    # Each request asks for a round completed at least 200 cycles earlier, whose lines are
    # long written, so every replay is required.
    echo = stim.worker(0, port=MIXED_PORT)
    for index in range(REPLAY_COUNT):
        tag = 10 + index % 2
        seq = index
        stim.frame(echo, sent[tag][seq], not_before=20 + 17 * seq + 240, job=tag, seq=seq)
    stranger = stim.worker(5, port=MIXED_PORT, ipv6=1)
    for index in range(NACK_COUNT):
        tag = (64, 40, 300)[index % 3]
        data = fr.worker_frame(stranger, ENGINE, 0, tag, 1, index, fr.TYPE_FP32, fr.OP_SUM,
                               [random_value(stim.random, fr.TYPE_FP32) for _ in range(4)])
        stim.frame(stranger, data, not_before=100, gap=20, job=tag, seq=index)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(watchdog=60000)
    label = "drain mixed kinds"

    def post(checks, result):
        check_no_drops(checks, result, label)
        for segment, pairs in port_frames(result, [MIXED_PORT]):
            kinds = Counter(item["kind"] for _, item in pairs)
            down = sum(1 for seen, item in pairs if item["kind"] == "result"
                       and (fr.parse_agg(item["bytes"]) or {}).get("job") == INNER_TAG)
            latencies, idle = timing_figures(segment, pairs)
            print(f"{label}: port {MIXED_PORT}: {dict(kinds)} ({down} results sent down), at most "
                  f"{waiting_peak(pairs)} waiting at once, worst latency "
                  f"{max(entry[0] for entry in latencies) if latencies else '-'}, {len(idle)} idle cycles while one "
                  "waited")
            expected = {"result": 80 + INNER_ROUNDS, "partial": INNER_ROUNDS, "replay": REPLAY_COUNT,
                        "nack": NACK_COUNT}
            for kind, count in expected.items():
                checks.check(kinds[kind] == count, f"{label}: {kinds[kind]} {kind} frames seen on port "
                             f"{MIXED_PORT}, {count} intended")
            checks.check(down == INNER_ROUNDS, f"{label}: {down} of {INNER_ROUNDS} inner results sent down")
            checks.check(waiting_peak(pairs) > STARTED_LIMIT, f"{label}: at most {waiting_peak(pairs)} frames "
                         f"waited on port {MIXED_PORT}, the test needs more than {STARTED_LIMIT}")

    stim.post_checks.append(post)


# RELEASE AFTER A LONG HOLD


HELD_PORT = 2
OPEN_PORT = 3
HOLD_CYCLES = 500


def test_drain_after_hold(stim):
    """Port 2 is held for 500 cycles while 17-beat results for it arrive at about twice its
    rate, so every frame it may start fills and the later rounds queue. It is then released with
    rounds still arriving. Port 3 carries 7-beat results from the same ingress ports with tready
    high throughout.

    The latency and back-to-back rules bind only a port whose tready has been high since
    reset, so port 3 is held to them here and port 2 only to delivery, bit-exact and without
    drops. Port 2's idle cycles from the release are printed for reference."""
    stim.own_timing = True
    stim.configure_engine()
    streams = Streams(stim)
    phase = "hold"
    for in_port in range(4):
        streams.add(phase, 50 + in_port, in_port, HELD_PORT, fr.TYPE_BF16, fr.TYPE_FP32, 512, 40, 36)
        streams.add(phase, 54 + in_port, in_port, OPEN_PORT, fr.TYPE_FP32, fr.TYPE_FP32, 200, 40, 36)
    stim.hold(1 << HELD_PORT)
    stim.start()
    streams.start(phase)
    stim.delay(HOLD_CYCLES)
    stim.hold(0)
    stim.delay(200)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(watchdog=60000)
    label = "drain after hold"

    def post(checks, result):
        check_no_drops(checks, result, label)
        phase_report(checks, result, streams, phase, backlog=False, skip=(HELD_PORT,))
        release = release_cycle(result)
        if not checks.check(release is not None, f"{label}: release of port {HELD_PORT} not found"):
            return
        for segment, pairs in port_frames(result, [HELD_PORT]):
            before = sum(1 for seen, item in pairs if item["trigger"] is not None and admitted(item) < release)
            latencies, idle = timing_figures(segment, pairs, since=release)
            print(f"{label}: port {HELD_PORT} released about cycle {release} with {before} results triggered before "
                  f"it, at most {waiting_peak(pairs)} waiting at once; from the release {len(idle)} idle cycles "
                  "while one waited (no rule applies to a port that has been held)")
            for _, cycle, trigger in idle[:3]:
                print(f"{label}: port {HELD_PORT} idle in cycle {cycle}, a frame admitted in cycle {trigger} waited")
            checks.check(before > STARTED_LIMIT, f"{label}: only {before} results for port {HELD_PORT} arrived "
                         f"while it was held, the test needs more than {STARTED_LIMIT}")
        open_port_rules(checks, result, label)

    stim.post_checks.append(post)


def release_cycle(result):
    """The hold ends where the register script reaches it, which the log does not record, so the
    first beat on the held port stands for it."""
    firsts = [seen["first"] for segment in result["segments"] for seen in segment["egress"]
              if seen["port"] == HELD_PORT]
    return min(firsts) if firsts else None


def open_port_rules(checks, result, label):
    """The latency and idle rules on the port whose tready stayed high."""
    for segment, pairs in port_frames(result, [OPEN_PORT]):
        for seen, _ in pairs:
            cycles = sum(1 for cycle in range(seen["first"], seen["last"] + 1)
                         if cycle not in segment["gaps"].get(OPEN_PORT, set()))
            checks.check(cycles == beats(len(seen["bytes"])), f"{label}: frame on port {OPEN_PORT} from cycle "
                         f"{seen['first']} took {cycles} beat cycles for {beats(len(seen['bytes']))} beats")
        latencies, idle = timing_figures(segment, pairs)
        for latency, item, seen in latencies:
            checks.check(latency <= LATENCY_TARGET, f"{label}: {frame_name(item)} on port {OPEN_PORT} triggered in "
                         f"cycle {latency_start(item)} started in cycle {seen['first']}, latency {latency} cycles not "
                         f"counting beats of other frames, above {LATENCY_TARGET}")
        for port, cycle, trigger in idle[:5]:
            checks.check(False, f"{label}: port {port} idle in cycle {cycle} while a frame admitted in cycle "
                         f"{trigger} had not started")
        checks.check(len(idle) <= 5, f"{label}: {len(idle) - 5} more idle cycles on port {OPEN_PORT}")
        checks.check(len(latencies) == 160, f"{label}: {len(latencies)} of 160 results timed on port {OPEN_PORT}")
        print(f"{label}: port {OPEN_PORT}: worst latency {max(entry[0] for entry in latencies) if latencies else '-'}, "
              f"{len(idle)} idle cycles while a frame waited")


TESTS = {
    "drain_overload": test_drain_overload,
    "drain_two_jobs": test_drain_two_jobs,
    "drain_mixed_kinds": test_drain_mixed_kinds,
    "drain_after_hold": test_drain_after_hold,
}
