from collections import Counter

import frames as fr
import regmap as rm
from run import ENGINE, LATENCY_TARGET, admitted, fp32_job, pair_egress, reads_of
from tests_burst import random_value

DRR_PORT = 0
STARTED_LIMIT = 20  # frames a port may have started, or picked and not started, and not wholly sent
HEADER_BYTES = {(0, 0): 66, (0, 1): 70, (1, 0): 86, (1, 1): 90}
JOBS = 64
NACK_CLASS = "nacks"  # NACKs whose tag names no job
NACK_CREDIT = 90


# JOBS AND TRAFFIC


def drr_job(tag, base, span, quantum, elem_type, count, ipv6=0, vlan=0):
    """A single-member job, so every contribution completes a round and sends one result on the port."""
    job = fp32_job(None, tag, members=1, count=count, out_port=DRR_PORT, rng_range=span, base=base,
                   in_type=elem_type, out_type=elem_type, quantum=quantum, ipv6=ipv6, vlan=vlan,
                   tci=0x0500 + tag)
    if ipv6:
        job["grp_ip"] = 0xFF0E0000000000000000000000000200 + tag
    return job


def result_bytes(job):
    return HEADER_BYTES[(job["ipv6"], job["vlan"])] + job["count"] * fr.ELEMENT_BYTES[job["out_type"]]


def credit(job):
    """A job's turn credit: its quantum raised to the longest frame it can have, 90 + 4 * COUNT,
    or zero for a zero quantum."""
    longest = 90 + 4 * job["count"]
    return job["quantum"] if job["quantum"] == 0 or job["quantum"] >= longest else longest


def setup_jobs(stim, specs, ports):
    """Creates the jobs of specs (tag: quantum, type, count, ipv6, vlan, rounds) with packed slot
    ranges, and gives each job one rank 0 worker on each of its ingress ports."""
    jobs = {}
    workers = {}
    base = 0
    for tag, (quantum, elem_type, count, ipv6, vlan, rounds) in specs.items():
        jobs[tag] = drr_job(tag, base, rounds, quantum, elem_type, count, ipv6, vlan)
        base += rounds
        stim.create(tag, jobs[tag])
    for tag in specs:
        workers[tag] = [stim.worker(0, port=port) for port in ports[tag]]
        for worker in workers[tag]:
            stim.groups.append((jobs[tag]["group"], worker["id"]))
    return jobs, workers


def send_rounds(stim, tag, job, workers, first, rounds, not_before=0, gap=0):
    """Rounds first to first + rounds - 1, taken in turn by the job's workers."""
    for seq in range(first, first + rounds):
        worker = workers[seq % len(workers)]
        data = fr.worker_frame(worker, ENGINE, 0, tag, job["epoch"], seq, job["in_type"], job["op"],
                               [random_value(stim.random, job["in_type"]) for _ in range(job["count"])])
        stim.frame(worker, data, not_before=not_before, gap=gap, job=tag, seq=seq)


def describe_jobs(jobs):
    return "; ".join(f"job {tag} quantum {job['quantum']} credit {credit(job)} {result_bytes(job)} B x {job['range']}"
                     for tag, job in jobs.items())


# WHAT THE PORT SHOWS


def port_results(result, port, nacks=False):
    """Result frames seen on the port, per reset segment, each with the cycle from which its
    round's done record has surely arrived. That is LATENCY_TARGET cycles after its admission,
    the point from which the back-to-back rule counts a frame as waiting. With nacks, NACKs
    whose tag names no job are included as frames of NACK_CLASS."""
    segments = []
    for model, segment in zip(result["models"], result["segments"]):
        matched, _, _ = pair_egress(model, segment)
        seen = []
        for frame, item in matched:
            fields = fr.parse_agg(frame["bytes"])
            nack = nacks and item["kind"] == "nack" and fields["job"] >= JOBS
            if frame["port"] != port or (item["kind"] != "result" and not nack):
                continue
            seen.append({"job": NACK_CLASS if nack else fields["job"], "seq": fields["seq"], "first": frame["first"],
                         "last": frame["last"], "bytes": len(frame["bytes"]), "trigger": item["trigger"],
                         "waits": admitted(item) + LATENCY_TARGET})
        segments.append(sorted(seen, key=lambda frame: frame["first"]))
    return segments


def backlog_runs(frames, tags):
    """Runs of cycles [start, end] in which every job of tags has more than STARTED_LIMIT frames
    whose done record has arrived and which are not yet wholly sent. Such a job has a frame
    that waits, so it is backlogged."""
    steps = Counter()
    for frame in frames:
        if frame["job"] in tags and frame["waits"] < frame["last"]:
            steps[(frame["waits"], frame["job"])] += 1
            steps[(frame["last"], frame["job"])] -= 1
    pending = Counter()
    runs = []
    start = None
    for cycle in sorted({cycle for cycle, _ in steps}):
        for tag in tags:
            pending[tag] += steps[(cycle, tag)]
        backlogged = all(pending[tag] > STARTED_LIMIT for tag in tags)
        if backlogged and start is None:
            start = cycle
        elif not backlogged and start is not None:
            runs.append((start, cycle - 1))
            start = None
    return runs


def share(frame, unit):
    """A frame's bytes in units of its job's credit. A job with credit zero starts one frame a
    turn, so each of its frames counts as one unit, and a frame longer than its credit (an older
    round's format after a commit) also counts as one, because it starts alone in its turn."""
    return min(frame["bytes"] / unit, 1.0) if unit else 1.0


def check_pair(checks, frames, credits, a, b, label):
    """The bytes that jobs a and b send, each divided by its credit, differ by at most
    3 + M / CA + M / CB over every interval that both spend backlogged, counted once the port
    has sent 20 frames since both became backlogged. Sent bytes are exact at frame ends, so
    every pair of frame ends in the run is compared. Returns the frames measured.

    A zero credit starts one frame a turn, so its frames count one unit each and its term of
    the bound is one frame."""
    longest = max(frame["bytes"] for frame in frames if frame["job"] in (a, b))
    bound = 3 + sum(longest / credits[tag] if credits[tag] else 1.0 for tag in (a, b))
    measured = 0
    for start, end in backlog_runs(frames, (a, b)):
        ends = sorted((frame for frame in frames if frame["last"] > start), key=lambda frame: frame["last"])
        if len(ends) < STARTED_LIMIT or ends[STARTED_LIMIT - 1]["last"] >= end:
            continue
        origin = ends[STARTED_LIMIT - 1]["last"]
        difference = 0.0
        low = high = (0.0, origin)
        sent = Counter()
        for frame in ends[STARTED_LIMIT:]:
            if frame["last"] > end:
                break
            if frame["job"] in (a, b):
                difference += share(frame, credits[frame["job"]]) * (1 if frame["job"] == a else -1)
                sent[frame["job"]] += 1
                measured += 1
                low = min(low, (difference, frame["last"]))
                high = max(high, (difference, frame["last"]))
        spread = high[0] - low[0]
        print(f"{label}: jobs {a} and {b} backlogged in cycles {start} to {end}, counted from {origin}: "
              f"{sent[a]} and {sent[b]} frames, widest difference {spread:.2f} credits, bound {bound:.2f}")
        first, last = sorted((low, high), key=lambda point: point[1])
        checks.check(spread <= bound,
                     f"{label}: jobs {a} (credit {credits[a]}) and {b} (credit {credits[b]}) both backlogged "
                     f"from cycle {start} to {end} on port {DRR_PORT}.\n"
                     f"  expected: sent bytes over credit differ by at most 3 + M/CA + M/CB = {bound:.2f} "
                     f"(M = {longest} bytes) between frame ends after cycle {origin}\n"
                     f"  seen: difference {first[0]:.2f} after cycle {first[1]} and {last[0]:.2f} after cycle "
                     f"{last[1]}, {spread:.2f} apart")
    return measured


def check_all_pairs(checks, result, jobs, label, minimum):
    """Applies the pair bound to every pair of the jobs, and fails a pair that the run kept
    backlogged together for fewer than minimum of their frames."""
    tags = sorted(jobs)
    credits = {tag: credit(job) for tag, job in jobs.items()}
    for frames in port_results(result, DRR_PORT):
        for index, a in enumerate(tags):
            for b in tags[index + 1:]:
                if not credits[a] and not credits[b]:
                    continue
                measured = check_pair(checks, frames, credits, a, b, label)
                checks.check(measured >= minimum, f"{label}: jobs {a} and {b} were backlogged together for "
                             f"{measured} of their frames, the test needs {minimum}")


def turn_changes(frames, since):
    """Back-to-back pairs of frames of two different jobs, and idle cycles of the port, from cycle
    since on while a frame waited (from its admission plus LATENCY_TARGET to its first beat).
    Returns the count of changes and the idle gaps as (first idle cycle, cycles, waiting frame,
    frame before, frame after)."""
    changes = 0
    gaps = []
    for before, after in zip(frames, frames[1:]):
        if after["first"] == before["last"] + 1:
            changes += before["last"] >= since and before["job"] != after["job"]
            continue
        idle = [cycle for cycle in range(max(before["last"] + 1, since), after["first"])
                if any(frame["waits"] <= cycle < frame["first"] for frame in frames)]
        if idle:
            waiting = min((frame for frame in frames if frame["waits"] <= idle[0] < frame["first"]),
                          key=lambda frame: frame["waits"])
            gaps.append((idle[0], len(idle), waiting, before, after))
    return changes, gaps


def idle_checks(checks, result, label, minimum_changes, nacks=False):
    """Idle cycles of the port while a frame waits, counted once every round has been admitted
    LATENCY_TARGET cycles ago, so the port is fed by the scheduler from its backlog alone. Idle
    cycles before then are printed but not failed here, because results that complete while
    others are built take the queued path, whose idle cycles other tests measure. With nacks,
    NACKs whose tag names no job count as waiting frames too."""
    for model, frames in zip(result["models"], port_results(result, DRR_PORT, nacks)):
        since = max(admitted(item) for item in model.egress if item["kind"] == "result") + LATENCY_TARGET
        _, before_drain = turn_changes(frames, 0)
        changes, gaps = turn_changes(frames, since)
        idle = sum(gap[1] for gap in gaps)
        print(f"{label}: from cycle {since} on, {changes} back-to-back changes of job and {idle} idle cycles while a "
              f"frame waited; over the whole run {sum(gap[1] for gap in before_drain)} idle cycles while a frame "
              "waited")
        checks.check(changes >= minimum_changes, f"{label}: only {changes} changes of job after cycle {since}")
        for first, cycles, waiting, before, after in gaps[:3]:
            checks.check(False, f"{label}: port {DRR_PORT} idle with tready high after cycle {since}.\n"
                         f"  expected: no idle cycle while a frame waits\n"
                         f"  seen: {cycles} idle cycles from cycle {first}, after job {before['job']} round "
                         f"{before['seq']} and before job {after['job']} round {after['seq']}, while job "
                         f"{waiting['job']} round {waiting['seq']} (admitted in cycle "
                         f"{waiting['waits'] - LATENCY_TARGET}) waited")
        checks.check(len(gaps) <= 3, f"{label}: {len(gaps) - 3} more idle gaps, {idle} idle cycles in all")


# TESTS


def hold_and_release(stim, hold_cycles):
    """Holds the port from the start of traffic for hold_cycles, then releases it. The short
    delay after the release lets the port start, so the drain waits for it to go quiet."""
    stim.hold(1 << DRR_PORT)
    stim.start()
    stim.delay(hold_cycles)
    stim.hold(0)
    stim.delay(200)


def finish(stim, watchdog):
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(watchdog=watchdog)


def test_drr_two_jobs(stim):
    """A quantum below the frame length against one of about a frame, built up behind a held
    port and then sent at full rate."""
    stim.configure_engine()
    specs = {3: (300, fr.TYPE_FP32, 200, 0, 0, 60), 9: (900, fr.TYPE_BF16, 300, 1, 0, 100)}
    jobs, workers = setup_jobs(stim, specs, {3: [1], 9: [2, 3]})
    hold_and_release(stim, 700)
    for tag, job in jobs.items():
        send_rounds(stim, tag, job, workers[tag], 0, job["range"])
    finish(stim, 20000)
    label = "drr two jobs"
    print(f"{label}: {describe_jobs(jobs)}")
    stim.post_checks.append(lambda checks, result: check_all_pairs(checks, result, jobs, label, 60))


def test_drr_two_jobs_random(stim):
    """Two quanta above the frame length, a 17-beat and a 2-beat frame, with random tready and no
    hold, so the backlog comes from ingress running ahead of the port."""
    stim.configure_engine()
    specs = {20: (6000, fr.TYPE_INT32, 512, 0, 0, 60), 21: (2500, fr.TYPE_FP16, 64, 0, 1, 240)}
    jobs, workers = setup_jobs(stim, specs, {20: [1], 21: [2, 3]})
    stim.start()
    for tag, job in jobs.items():
        send_rounds(stim, tag, job, workers[tag], 0, job["range"])
    stim.plusargs.update(bp=45)
    finish(stim, 30000)
    label = "drr two jobs random"
    print(f"{label}: {describe_jobs(jobs)}")
    stim.post_checks.append(lambda checks, result: check_all_pairs(checks, result, jobs, label, 60))


def test_drr_three_jobs(stim):
    """Two equal quanta on frames of 3 and 9 beats and a zero quantum, behind a held port that
    is then released with random tready."""
    stim.configure_engine()
    specs = {30: (1024, fr.TYPE_FP32, 64, 0, 0, 112), 31: (1024, fr.TYPE_BF16, 512, 1, 1, 44),
             32: (0, fr.TYPE_FP16, 300, 0, 0, 46)}
    jobs, workers = setup_jobs(stim, specs, {30: [1, 2], 31: [3], 32: [2]})
    hold_and_release(stim, 900)
    for tag, job in jobs.items():
        send_rounds(stim, tag, job, workers[tag], 0, job["range"])
    stim.plusargs.update(bp=30)
    finish(stim, 30000)
    label = "drr three jobs"
    print(f"{label}: {describe_jobs(jobs)}")
    stim.post_checks.append(lambda checks, result: check_all_pairs(checks, result, jobs, label, 20))


def test_drr_four_jobs(stim):
    """A tiny quantum, one of a third of a 17-beat frame, a large one and a zero one, on frames of
    1 to 17 beats in all four encapsulations, behind a held port."""
    stim.configure_engine()
    specs = {40: (64, fr.TYPE_BF16, 100, 0, 0, 40), 41: (700, fr.TYPE_FP32, 512, 0, 1, 40),
             42: (4096, fr.TYPE_INT32, 200, 1, 1, 112), 43: (0, fr.TYPE_FP16, 16, 1, 0, 40)}
    jobs, workers = setup_jobs(stim, specs, {40: [1], 41: [2], 42: [3, 1], 43: [2]})
    hold_and_release(stim, 1200)
    for tag, job in jobs.items():
        send_rounds(stim, tag, job, workers[tag], 0, job["range"])
    finish(stim, 30000)
    label = "drr four jobs"
    print(f"{label}: {describe_jobs(jobs)}")
    stim.post_checks.append(lambda checks, result: check_all_pairs(checks, result, jobs, label, 20))


def test_drr_deficit_reset(stim):
    """Job 50 has a quantum of 16 bytes, raised to a credit of 602 bytes for its 578-byte
    frames. Its one frame is sent behind a held port, after which it has nothing to send and
    loses the deficit. Twenty more frames then arrive while job 51 is still backlogged, and the
    first of them must start on job 50's next turn."""
    stim.configure_engine()
    specs = {50: (16, fr.TYPE_FP32, 128, 0, 0, 21), 51: (4096, fr.TYPE_FP32, 128, 0, 0, 200)}
    jobs, workers = setup_jobs(stim, specs, {50: [3], 51: [1, 2]})
    hold_and_release(stim, 600)
    send_rounds(stim, 50, jobs[50], workers[50], 0, 1)
    send_rounds(stim, 51, jobs[51], workers[51], 0, 200)
    # The held port keeps the phase start 600 cycles from the release, and 51 still has about
    # 150 frames to send when the rest of job 50 arrives.
    send_rounds(stim, 50, jobs[50], workers[50], 1, 20, not_before=850)
    finish(stim, 30000)
    label = "drr deficit reset"
    print(f"{label}: {describe_jobs(jobs)}")

    def post(checks, result):
        for frames in port_results(result, DRR_PORT):
            check_return(checks, frames, jobs, 50, 51, label)
        check_all_pairs(checks, result, jobs, label, 0)

    stim.post_checks.append(post)


def check_return(checks, frames, jobs, back, other, label):
    """Once job back is backlogged again, the other job gets at most the rest of its turn and
    then one turn (credit plus a frame) before job back starts, plus the 20 frames that the port
    may have started or picked before and the 20 that may overtake a started frame."""
    old = [frame for frame in frames if frame["job"] == back and frame["seq"] == 0]
    new = [frame for frame in frames if frame["job"] == back and frame["seq"] > 0]
    if not checks.check(len(old) == 1 and new, f"{label}: job {back} frames not all seen"):
        return
    came_back = min(frame["waits"] for frame in new)
    earliest = min(frame["trigger"] for frame in new)
    checks.check(old[0]["last"] < earliest, f"{label}: job {back} round 0 left in cycle {old[0]['last']}, not "
                 f"before its next round arrived in cycle {earliest}, so the job never stopped being backlogged")
    first = min(frame["first"] for frame in new)
    longest = max(frame["bytes"] for frame in frames)
    allowance = 2 * STARTED_LIMIT * longest + credit(jobs[other]) + longest
    ahead = [frame for frame in frames if frame["job"] == other and came_back < frame["first"] < first]
    left = sum(1 for frame in frames if frame["job"] == other and frame["last"] > first)
    sent = sum(frame["bytes"] for frame in ahead)
    print(f"{label}: job {back} backlogged again by cycle {came_back}, first frame in cycle {first}, after "
          f"{len(ahead)} frames ({sent} bytes) of job {other}, allowance {allowance} bytes")
    checks.check(left > STARTED_LIMIT, f"{label}: job {other} had only {left} frames left when job {back} "
                 "restarted, so it was not backlogged throughout")
    checks.check(sent <= allowance,
                 f"{label}: job {back} (quantum {jobs[back]['quantum']}) had an empty backlog after round 0 and "
                 f"was backlogged again from cycle {came_back}.\n"
                 f"  expected: at most {allowance} bytes of job {other} (credit {credit(jobs[other])}) before "
                 f"its first frame, as it starts with no deficit\n"
                 f"  seen: {sent} bytes in {len(ahead)} frames before it started in cycle {first}")


def test_drr_turns_idle(stim):
    """Four jobs on four ingress ports send to one port with tready always high, so turns change
    while frames wait, including turns of one frame for a zero quantum."""
    stim.own_timing = True
    stim.configure_engine()
    specs = {60: (2048, fr.TYPE_FP32, 512, 0, 0, 30), 61: (0, fr.TYPE_BF16, 512, 0, 0, 40),
             62: (1300, fr.TYPE_INT32, 300, 1, 0, 30), 63: (0xFFFF, fr.TYPE_FP16, 512, 0, 1, 40)}
    jobs, workers = setup_jobs(stim, specs, {60: [0], 61: [1], 62: [2], 63: [3]})
    stim.start()
    for tag, job in jobs.items():
        send_rounds(stim, tag, job, workers[tag], 0, job["range"])
    finish(stim, 30000)
    label = "drr turns idle"
    print(f"{label}: {describe_jobs(jobs)}")

    def post(checks, result):
        idle_checks(checks, result, label, 20)
        check_all_pairs(checks, result, jobs, label, 0)

    stim.post_checks.append(post)


def test_drr_small_quantum(stim):
    """Quanta of 1 and 64 bytes on frames of 98 and 322 bytes, raised to credits of 154 and 346
    bytes, so every turn starts a frame. They wait behind a job with a large quantum and are then
    left alone on the port, where their frames must still leave back to back."""
    stim.own_timing = True
    stim.configure_engine()
    specs = {14: (1, fr.TYPE_FP16, 16, 0, 0, 20), 15: (64, fr.TYPE_FP32, 64, 0, 0, 20),
             16: (2048, fr.TYPE_BF16, 512, 0, 0, 30)}
    jobs, workers = setup_jobs(stim, specs, {14: [0], 15: [1], 16: [2, 3]})
    stim.start()
    for tag, job in jobs.items():
        send_rounds(stim, tag, job, workers[tag], 0, job["range"])
    finish(stim, 30000)
    label = "drr small quantum"
    print(f"{label}: {describe_jobs(jobs)}")

    def post(checks, result):
        idle_checks(checks, result, label, 5)
        check_all_pairs(checks, result, jobs, label, 0)

    stim.post_checks.append(post)


def nack_requests(stim, worker, tags, first, count):
    """Requests for tags without a live job, each answered by a one-beat NO_JOB NACK on the
    egress port of the worker's ingress port. The delay lets the first NACK leave before the
    drain looks for a quiet port."""
    for index in range(first, first + count):
        tag = tags[index % len(tags)]
        data = fr.worker_frame(worker[index % len(worker)], ENGINE, 0, tag, 1, index, fr.TYPE_FP32, fr.OP_SUM,
                               [random_value(stim.random, fr.TYPE_FP32) for _ in range(4)])
        stim.frame(worker[index % len(worker)], data, not_before=10, job=tag, seq=index)
    stim.delay(150)


def test_drr_nack_tags(stim):
    """NO_JOB NACKs for a tag never created and for tags of JOBS and above, asked for back to back
    on port 0 with tready always high, so they wait for the port together and must leave it back
    to back. The harness applies the idle and latency rules."""
    stim.configure_engine()
    stim.start()
    askers = [stim.worker(rank, port=DRR_PORT) for rank in range(3)]
    nack_requests(stim, askers, (20, 64, 300), 0, 36)
    finish(stim, 20000)


def test_drr_nack_quantum(stim):
    """Job 0 is live with a quantum of 1 byte, and NO_JOB NACKs for tag 64 wait alone for port 0.
    The NACKs form the class of no job with a credit of 90 bytes, so they never spend job 0's
    deficit, and they must leave back to back."""
    stim.configure_engine()
    stim.create(0, drr_job(0, 0, 1, 1, fr.TYPE_FP32, 4))
    stim.start()
    nack_requests(stim, [stim.worker(0, port=DRR_PORT)], (64,), 0, 20)
    finish(stim, 20000)


def test_drr_tiny_quanta(stim):
    """Quanta of 1, 64 and 0 bytes on frames of 466, 486 and 670 bytes, all three backlogged on
    one port with tready always high. The first two start frames by their credits of 890 and
    490 bytes, and the zero quantum one frame a turn."""
    stim.own_timing = True
    stim.configure_engine()
    specs = {17: (1, fr.TYPE_FP16, 200, 0, 0, 150), 18: (64, fr.TYPE_FP32, 100, 1, 0, 80),
             19: (0, fr.TYPE_BF16, 300, 0, 1, 80)}
    jobs, workers = setup_jobs(stim, specs, {17: [0, 1], 18: [2, 3], 19: [3, 2]})
    stim.start()
    for tag, job in jobs.items():
        send_rounds(stim, tag, job, workers[tag], 0, job["range"])
    finish(stim, 30000)
    label = "drr tiny quanta"
    print(f"{label}: {describe_jobs(jobs)}")

    def post(checks, result):
        idle_checks(checks, result, label, 20)
        check_all_pairs(checks, result, jobs, label, 40)

    stim.post_checks.append(post)


def test_drr_nack_share(stim):
    """Jobs 0 (quantum 1) and 1 (quantum 1500) are backlogged on port 0 while NO_JOB NACKs for
    tags 64 and 128 arrive one every seven cycles. Both tags are 0 modulo JOBS. The NACKs take
    turns with a credit of 90 bytes of their own and spend nothing of job 0, so each pair of
    the three keeps the share bound and the port never idles while a frame waits. Fifty-six
    NACKs keep the reply pool below its 32 descriptors at the rate the NACKs get."""
    stim.own_timing = True
    stim.configure_engine()
    specs = {0: (1, fr.TYPE_FP32, 64, 0, 0, 100), 1: (1500, fr.TYPE_BF16, 256, 0, 0, 200)}
    jobs, workers = setup_jobs(stim, specs, {0: [1], 1: [2, 3]})
    stim.start()
    for tag, job in jobs.items():
        send_rounds(stim, tag, job, workers[tag], 0, job["range"])
    asker = stim.worker(0, port=DRR_PORT)
    for index in range(56):
        tag = (64, 128)[index % 2]
        data = fr.worker_frame(asker, ENGINE, 0, tag, 1, index, fr.TYPE_FP32, fr.OP_SUM,
                               [random_value(stim.random, fr.TYPE_FP32) for _ in range(4)])
        stim.frame(asker, data, not_before=450 + 7 * index, job=tag, seq=index)
    finish(stim, 30000)
    label = "drr nack share"
    print(f"{label}: {describe_jobs(jobs)}; NACKs of {HEADER_BYTES[(0, 0)]} B, credit {NACK_CREDIT}")

    def post(checks, result):
        idle_checks(checks, result, label, 20, nacks=True)
        credits = {tag: credit(job) for tag, job in jobs.items()}
        credits[NACK_CLASS] = NACK_CREDIT
        for frames in port_results(result, DRR_PORT, nacks=True):
            nacks = sum(1 for frame in frames if frame["job"] == NACK_CLASS)
            checks.check(nacks == 56, f"{label}: {nacks} of 56 NACKs seen on port {DRR_PORT}")
            for a, b, minimum in ((0, 1, 40), (0, NACK_CLASS, 10), (1, NACK_CLASS, 10)):
                measured = check_pair(checks, frames, credits, a, b, label)
                checks.check(measured >= minimum, f"{label}: {a} and {b} were backlogged together for "
                             f"{measured} of their frames, the test needs {minimum}")

    stim.post_checks.append(post)


# COMMITS WHILE RESULTS WAIT


def commit_while_held(stim, label, changes):
    """Job 24 fills the held port with 24 results first, and jobs 25 and 26 then complete their
    rounds behind it. Both are committed with epoch 2 and the fields of changes while the port
    is still held, and the port is released. Job 24's results waited for the port at least 150
    cycles before the others completed, so the frames that the port may start while it is held are
    job 24's, and every result of jobs 25 and 26 is still waiting at the commit. Four rounds of
    each job in the new epoch follow."""
    stim.configure_engine()
    specs = {24: (2048, fr.TYPE_FP32, 64, 0, 0, 24), 25: (2048, fr.TYPE_FP32, 100, 0, 0, 12),
             26: (2048, fr.TYPE_FP32, 48, 1, 1, 8)}
    jobs, workers = setup_jobs(stim, specs, {24: [1], 25: [2], 26: [3]})
    stim.hold(1 << DRR_PORT)
    stim.start()
    send_rounds(stim, 24, jobs[24], workers[24], 0, jobs[24]["range"])
    for tag in (25, 26):
        send_rounds(stim, tag, jobs[tag], workers[tag], 0, jobs[tag]["range"], not_before=300)
    stim.delay(700)
    after = {tag: dict(jobs[tag], epoch=2, **changes.get(tag, {})) for tag in (25, 26)}
    for tag, job in after.items():
        for name, value in rm.shadow_values(job).items():
            stim.write(name, value)
        stim.command(rm.CMD_MODIFY, tag)
    stim.delay(100)
    stim.hold(0)
    stim.delay(200)
    stim.drain()

    stim.start()
    for tag, job in after.items():
        send_rounds(stim, tag, job, workers[tag], job["range"], 4)
    finish(stim, 20000)
    print(f"{label}: {describe_jobs(jobs)}; committed {changes}")

    def post(checks, result):
        for tag in (25, 26):
            # A waiting result keeps its round's format, so only a new header changes its length.
            resized = HEADER_BYTES[(after[tag]["ipv6"], after[tag]["vlan"])] \
                != HEADER_BYTES[(jobs[tag]["ipv6"], jobs[tag]["vlan"])]
            seen = [fields for segment in result["segments"] for frame in segment["egress"]
                    for fields in [fr.parse_agg(frame["bytes"]) or {}]
                    if fields.get("job") == tag and fields.get("flags", 0) & fr.FLAG_RESULT]
            old = sorted(fields["seq"] for fields in seen if fields["epoch"] == 1)
            new = sum(1 for fields in seen if fields["epoch"] == 2)
            rounds = jobs[tag]["range"]
            discards = [data for _, data in reads_of(result, rm.job_counter(tag, "DISCARDS"))]
            results = [data for _, data in reads_of(result, rm.job_counter(tag, "RESULTS"))]
            print(f"{label}: job {tag} result {result_bytes(jobs[tag])} B, then {result_bytes(after[tag])} B: "
                  f"epoch 1 rounds seen {old}, {new} epoch 2 results, DISCARDS {discards}, RESULTS {results}")
            expected_old = [] if resized else list(range(rounds))
            change = "changed their header" if resized else f"committed {changes.get(tag) or 'only the epoch'}"
            checks.check(old == expected_old,
                         f"{label}: job {tag} had {rounds} results of {result_bytes(jobs[tag])} bytes waiting on "
                         f"held port {DRR_PORT} when a commit {change}.\n"
                         f"  expected: epoch 1 rounds sent {expected_old}\n"
                         f"  seen: {old}")
            checks.check(new == 4, f"{label}: job {tag} sent {new} of 4 results in epoch 2")
            expected = (rounds if resized else 0, 4 if resized else rounds + 4)
            checks.check(discards[-1:] == [expected[0]] and results[-1:] == [expected[1]],
                         f"{label}: job {tag} counters at the end.\n"
                         f"  expected: DISCARDS {expected[0]}, RESULTS {expected[1]}\n"
                         f"  seen: DISCARDS {discards[-1:]}, RESULTS {results[-1:]}")

    stim.post_checks.append(post)


def test_drr_commit_length(stim):
    """Job 25's COUNT goes from 100 to 120 and job 26's output type from FP32 to BF16. Every
    waiting result of both keeps its length and is sent in its round's format."""
    commit_while_held(stim, "drr commit length", {25: {"count": 120}, 26: {"out_type": fr.TYPE_BF16}})


def test_drr_commit_epoch(stim):
    """Jobs 25 and 26 change only their epoch, so their waiting results keep their length and are
    sent bit-exact."""
    commit_while_held(stim, "drr commit epoch", {})


TESTS = {
    "drr_two_jobs": test_drr_two_jobs,
    "drr_two_jobs_random": test_drr_two_jobs_random,
    "drr_three_jobs": test_drr_three_jobs,
    "drr_four_jobs": test_drr_four_jobs,
    "drr_deficit_reset": test_drr_deficit_reset,
    "drr_turns_idle": test_drr_turns_idle,
    "drr_small_quantum": test_drr_small_quantum,
    "drr_nack_tags": test_drr_nack_tags,
    "drr_nack_quantum": test_drr_nack_quantum,
    "drr_tiny_quanta": test_drr_tiny_quanta,
    "drr_nack_share": test_drr_nack_share,
    "drr_commit_length": test_drr_commit_length,
    "drr_commit_epoch": test_drr_commit_epoch,
}
