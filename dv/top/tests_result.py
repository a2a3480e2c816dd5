from collections import Counter

import frames as fr
import regmap as rm
from run import ENGINE, LATENCY_TARGET, EgressTiming, fp32_job, latency_start, reads_of
from tests_burst import values


def send(stim, worker, tag, job, seq, not_before, epoch=1, wait=True):
    data = fr.worker_frame(worker, ENGINE, 0, tag, epoch, seq, job["in_type"], job["op"], values(stim.random, job))
    wait_seq = seq - job["range"] if wait and seq >= job["range"] else -1
    stim.frame(worker, data, not_before=not_before, job=tag, seq=seq, wait_seq=wait_seq)
    return data


def beats_of(data):
    return len(fr.split_beats(data))


def kind_of(frame):
    flags = (fr.parse_agg(frame["bytes"]) or {}).get("flags", 0)
    if flags & fr.FLAG_NACK:
        return "nack"
    if flags & fr.FLAG_REPLAY:
        return "replay"
    return "partial" if flags & fr.FLAG_PARTIAL else "result"


def last_read(result, addr):
    reads = reads_of(result, addr)
    return reads[-1][1] if reads else None


# PURGE


def test_result_purge(stim):
    """Job 30 is torn down while its results queue on port 3 beside those of job 31. Results
    already started finish whole and the rest are discarded. Late frames of job 30 get NO_JOB,
    and a new job takes the freed range at once."""
    stim.configure_engine()
    rounds = 32
    purged = fp32_job(None, 30, members=2, count=512, out_port=3, rng_range=rounds, base=448,
                      in_type=fr.TYPE_BF16, out_type=fr.TYPE_FP32)
    neighbour = dict(purged, base=480, group=0x11F, grp_ip=0xEF00001F, grp_udp=7031, quantum=1024)
    stim.create(30, purged)
    stim.create(31, neighbour)
    stim.start()

    members = {30: [stim.worker(0, port=0), stim.worker(1, port=1)],
               31: [stim.worker(0, port=2, ipv6=1), stim.worker(1, port=3, vlan=0x0031)]}
    for tag, job in ((30, purged), (31, neighbour)):
        stim.groups += [(job["group"], worker["id"]) for worker in members[tag]]
        for seq in range(rounds):
            for worker in members[tag]:
                send(stim, worker, tag, job, seq, not_before=20)

    # Nine-beat contributions make 17-beat results, so port 3 needs about 1,100 cycles for the
    # 64 results. The command comes some 90 cycles after the last contribution of job 30, with
    # more frames waiting than a port may have started.
    stim.delay(400)
    stim.command(rm.CMD_TEARDOWN, 30)
    stim.ops.append(("P", rm.GLOBAL_REGS["JOB_DOWN_LO"], 1 << 30, 0))
    stim.read("INT_STATUS")
    stim.drain()

    stim.start()
    for seq in (rounds, rounds + 1):
        for worker in members[30]:
            send(stim, worker, 30, purged, seq, not_before=10, wait=False)
    stim.drain()

    again = dict(purged, group=0x1C0, in_type=fr.TYPE_FP16, out_type=fr.TYPE_FP16, count=300)
    stim.create(32, again)
    stim.start()
    stim.groups += [(again["group"], worker["id"]) for worker in members[30]]
    for seq in range(4):
        for worker in members[30]:
            send(stim, worker, 32, again, seq, not_before=10 + 40 * seq, wait=False)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        model = result["models"][0]
        segment = result["segments"][0]
        command = model.teardowns[0]["command"] if model.teardowns else None
        if not checks.check(command is not None, "purge: teardown not decided"):
            return
        mine = [item for item in model.egress if item.get("job") == 30 and item["kind"] == "result"]
        seen = [frame for frame in segment["egress"] if (fr.parse_agg(frame["bytes"]) or {}).get("job") == 30
                and kind_of(frame) == "result"]
        completed = sum(1 for item in mine if item["trigger"] < command)
        done = sum(1 for frame in segment["egress"] if frame["port"] == 3 and frame["last"] < command)
        waiting = sum(1 for item in model.egress if item["port"] == 3 and item["trigger"] < command) - done
        unsent = completed - sum(1 for frame in seen if frame["last"] < command)
        # a port has at most 16 frames started and not wholly sent, so the rest of job 30's must go
        least = max(0, unsent - 16)
        print(f"purge: teardown decided at cycle {command}, {waiting} frames waited on port 3, {unsent} of "
              f"job 30, of which at least {least} not started; {len(seen)} results of job 30 sent in all")
        checks.check(completed == rounds, f"purge: {completed} of {rounds} rounds of job 30 complete at the "
                     "command")
        checks.check(least > 0, "purge: too few results of job 30 waited at the command")
        sent = last_read(result, rm.job_counter(30, "RESULTS"))
        dropped = last_read(result, rm.job_counter(30, "DISCARDS"))
        print(f"purge: job 30 RESULTS {sent}, DISCARDS {dropped}")
        checks.check(sent == len(seen), f"purge: RESULTS of job 30 reads {sent}, {len(seen)} results seen")
        checks.check(sent is not None and dropped is not None and sent + dropped == rounds,
                     f"purge: RESULTS {sent} and DISCARDS {dropped} of job 30 do not add up to {rounds} rounds")
        checks.check(dropped is not None and dropped >= least,
                     f"purge: DISCARDS of job 30 reads {dropped}, at least {least} frames had not started")
        others = sum(1 for segment in result["segments"] for frame in segment["egress"]
                     if (fr.parse_agg(frame["bytes"]) or {}).get("job") == 31)
        checks.check(others == rounds, f"purge: {others} of {rounds} results of job 31 seen")
        nacks = Counter(fr.parse_agg(item["bytes"])["reason"] for model in result["models"] for item in model.egress
                        if item["kind"] == "nack")
        checks.check(nacks[fr.NACK_NO_JOB] == 4, f"purge: {nacks[fr.NACK_NO_JOB]} NO_JOB NACKs predicted, 4 sent")

    stim.post_checks.append(post)


# RESET IN MID-BUILD


def test_result_reset(stim):
    """Single-member BF16 jobs complete a round with every frame, and their FP32 results are
    twice as long, so frames queue on every egress port when the block is reset. In the first
    cycle after reset a register is written and read and a frame arrives on every port."""
    stim.configure_engine()
    jobs = {}
    for port in range(4):
        tag = 40 + port
        jobs[tag] = fp32_job(None, tag, members=1, count=512, out_port=(port + 1) % 4, rng_range=16,
                             base=600 + 16 * port, in_type=fr.TYPE_BF16, out_type=fr.TYPE_FP32)
        stim.create(tag, jobs[tag])
    stim.start()
    workers = [stim.worker(0, port=port, ipv6=port % 2) for port in range(4)]
    for port, worker in enumerate(workers):
        stim.groups.append((jobs[40 + port]["group"], worker["id"]))
        for seq in range(16):
            send(stim, worker, 40 + port, jobs[40 + port], seq, not_before=20)
    stim.delay(170)
    stim.reset(6)

    # First cycle after reset. The probes are workers of their own, because a worker keeps its
    # pacing across a reset and the workers above may not be ready again for hundreds of cycles.
    stim.ops.append(("M", rm.GLOBAL_REGS["MAC_LO"], ENGINE["mac"] & 0xFFFFFFFF, 0xF))
    for port in range(4):
        probe = stim.worker(0, port=port)
        data = fr.worker_frame(probe, ENGINE, 0, 40 + port, 1, 0, fr.TYPE_BF16, fr.OP_SUM, [port] * 8)
        stim.frame(probe, data, not_before=0, job=40 + port, seq=0)
    stim.read("MAC_LO")

    stim.configure_engine()
    for tag, job in jobs.items():
        stim.create(tag, dict(job, epoch=2))
    stim.start()
    for port, worker in enumerate(workers):
        for seq in range(4):
            send(stim, worker, 40 + port, jobs[40 + port], seq, not_before=20 + 30 * seq, epoch=2, wait=False)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        segments = result["segments"]
        if not checks.check(len(segments) == 2 and segments[0]["cut"], f"reset: {len(segments)} segments"):
            return
        cut = segments[0]["cut_at"]
        model = result["models"][0]
        started = Counter(frame["port"] for frame in segments[0]["egress"])
        due = Counter(item["port"] for item in model.egress if item["trigger"] is not None and item["trigger"] < cut)
        print(f"reset: at cycle {cut}, results due by port {[due[port] for port in range(4)]}, wholly sent "
              f"{[started[port] for port in range(4)]}")
        for port in range(4):
            checks.check(due[port] > started[port] + 1, f"reset: port {port} had no frames waiting at the reset")
        events = segments[1]["events"]
        first_frames = sorted(event[3] for event in events if event[2] == "frame" and event[0] == 0)
        checks.check(first_frames == [0, 1, 2, 3], f"reset: tlast in cycle 0 on ports {first_frames}")
        first_access = [event for event in events if event[2] in ("write", "read") and event[3] ==
                        rm.GLOBAL_REGS["MAC_LO"]]
        print(f"reset: first MAC_LO accesses {[(event[2], event[0]) for event in first_access[:2]]}")
        checks.check(any(event[2] == "read" and event[0] == 0 for event in first_access),
                     "reset: no read accepted in cycle 0")
        drops = [result["models"][1].drops[port][1] for port in range(4)]
        checks.check(drops == [1, 1, 1, 1], f"reset: DISABLED drops by port {drops}, expected one each")

    stim.post_checks.append(post)


# BACKPRESSURE ON EVERY PORT


def test_result_backpressure(stim):
    """Results, replays and NACKs on all four egress ports under random backpressure, which
    starts and stops inside frames."""
    stim.configure_engine()
    jobs = {}
    kinds = [(fr.TYPE_FP32, fr.OP_SUM, fr.TYPE_FP32, 512), (fr.TYPE_BF16, fr.OP_MAX, fr.TYPE_BF16, 480),
             (fr.TYPE_FP16, fr.OP_EXACT, fr.TYPE_FP32, 256), (fr.TYPE_INT32, fr.OP_SUM, fr.TYPE_INT32, 300)]
    for port, (in_type, op, out_type, count) in enumerate(kinds):
        tag = 44 + port
        jobs[tag] = fp32_job(None, tag, members=2, count=count, out_port=port, rng_range=4, base=700 + 8 * port,
                             in_type=in_type, op=op, out_type=out_type, scale=4 if op == fr.OP_EXACT else 0)
        stim.create(tag, jobs[tag])
    stim.start()

    members = {tag: [stim.worker(0, port=tag - 44), stim.worker(1, port=(tag - 43) % 4, ipv6=1)] for tag in jobs}
    strangers = [stim.worker(5, port=port, vlan=0x0500 + port) for port in range(4)]
    sent = {}
    chunks = 8
    for tag, job in jobs.items():
        stim.groups += [(job["group"], worker["id"]) for worker in members[tag]]
        for seq in range(chunks):
            for worker in members[tag]:
                sent[(worker["id"], seq)] = send(stim, worker, tag, job, seq, not_before=20 + 60 * seq)
    # replays to rank 1 of every job, each on the port after the job's own
    for tag in jobs:
        worker = members[tag][1]
        for seq in (chunks - 3, chunks - 2):
            stim.frame(worker, sent[(worker["id"], seq)], not_before=20 + 60 * chunks + 200, job=tag, seq=seq)
    for index in range(12):
        worker = strangers[index % 4]
        data = fr.worker_frame(worker, ENGINE, 0, 60, 1, index, fr.TYPE_FP32, fr.OP_SUM, [index] * 8)
        stim.frame(worker, data, not_before=100 + 40 * index, job=60, seq=index)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=45)

    def post(checks, result):
        segment = result["segments"][0]
        stalled = Counter()
        per_port = Counter()
        by_kind = Counter()
        for frame in segment["egress"]:
            beats = -(-len(frame["bytes"]) // fr.BEAT_BYTES)
            per_port[frame["port"]] += 1
            by_kind[(frame["port"], kind_of(frame))] += 1
            if frame["last"] - frame["first"] + 1 > beats:
                stalled[frame["port"]] += 1
        print(f"backpressure: frames by port {[per_port[port] for port in range(4)]}, with a stall inside "
              f"{[stalled[port] for port in range(4)]}")
        print(f"backpressure: kinds by port {dict(sorted(by_kind.items()))}")
        for port in range(4):
            checks.check(stalled[port] >= 4, f"backpressure: port {port} stalled inside only {stalled[port]} frames")
            for kind in ("result", "replay", "nack"):
                checks.check(by_kind[(port, kind)] > 0, f"backpressure: no {kind} on port {port}")
        predicted = sum(1 for item in result["models"][0].egress if not item["optional"])
        checks.check(len(segment["egress"]) >= predicted, f"backpressure: {len(segment['egress'])} frames seen, "
                     f"{predicted} predicted")

    stim.post_checks.append(post)


# REPLAY AGAINST THE NEXT ROUND


RACE_OFFSETS = [-64, -48, -40, -36, -32, -28, -24, -20, -16, -12, -8, -4, -2, -1, 0, 0, 1, 2, 4, 8]


def test_result_replay_race(stim):
    """A late copy of round N reaches the slot in the cycles in which round N + 4 completes in
    the other copy. Decided first, it is replayed from the held copy or discarded. Decided after,
    it is dropped. A replay that is sent carries round N."""
    stim.configure_engine()
    tag = 50
    job = fp32_job(None, tag, members=4, count=512, out_port=1, rng_range=4, base=900)
    stim.create(tag, job)
    stim.start()
    members = [stim.worker(rank, port=rank, ipv6=rank == 2) for rank in range(4)]
    echoes = [stim.worker(rank, port=rank, vlan=0x0700 + rank) for rank in range(4)]
    stim.groups += [(job["group"], worker["id"]) for worker in members]

    sent = {}
    for seq in range(4):
        for worker in members:
            sent[(worker["rank"], seq)] = send(stim, worker, tag, job, seq, not_before=20 + 10 * seq)
    races = []
    for index, offset in enumerate(RACE_OFFSETS):
        seq = 4 + index
        at = 600 + 200 * index
        closer = index % 4
        echo_rank = (closer + 1 + index // 4) % 4
        if echo_rank == closer:
            echo_rank = (echo_rank + 1) % 4
        # the other members arrive 20 cycles apart, so the copy of round N + 4 is written in four groups
        others = [worker for worker in members if worker["rank"] != closer]
        for step, worker in enumerate(others):
            sent[(worker["rank"], seq)] = send(stim, worker, tag, job, seq, not_before=at - 77 + 20 * step)
        data = send(stim, members[closer], tag, job, seq, not_before=at - 17)
        sent[(closer, seq)] = data
        echo = echoes[echo_rank]
        copy = sent[(echo_rank, seq - 4)]
        stim.frame(echo, copy, not_before=at - beats_of(copy) + offset, job=tag, seq=seq - 4)
        races.append((seq, closer, echo_rank, offset, len(stim.frames) - 1))
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        model = result["models"][0]
        segment = result["segments"][0]
        tlast = {event[4]: (event[0], event[3]) for event in segment["events"] if event[2] == "frame"}
        completions = {fr.parse_agg(item["bytes"])["seq"]: item["trigger"] for item in model.egress
                       if item["kind"] == "result"}
        before = after = 0
        offsets = {}
        for seq, closer, echo_rank, offset, frame in races:
            if frame not in tlast or seq not in completions:
                checks.check(False, f"race: round {seq} or its echo never arrived")
                continue
            cycle, port = tlast[frame]
            done = completions[seq]
            first = cycle < done or (cycle == done and port < closer)
            before += first
            after += not first
            offsets[seq - 4] = cycle - done
        replays = [frame for frame in segment["egress"] if kind_of(frame) == "replay"]
        replayed = sorted(offsets.get(fr.parse_agg(frame["bytes"])["seq"]) for frame in replays)
        decided = last_read(result, rm.job_counter(tag, "REPLAYS"))
        discarded = last_read(result, rm.job_counter(tag, "DISCARDS"))
        print(f"race: {before} echoes decided before the round they race completed, {after} after; "
              f"{len(replays)} replays sent, REPLAYS {decided}, DISCARDS {discarded}")
        print(f"race: echo tlast minus completion {sorted(offsets.values())}, of those replayed {replayed}")
        checks.check(before >= 4 and after >= 4, "race: echoes did not fall on both sides of the completion")
        # The replays are free to be discarded, but a run without a sent one shows nothing about the
        # held copy read beside the next round's writes, so the offsets must then move.
        checks.check(any(offset is not None and -64 <= offset < 0 for offset in replayed),
                     "race: no replay sent from an echo decided within 64 cycles before the completion")
        checks.check(decided == before, f"race: REPLAYS reads {decided}, {before} echoes decided first")
        checks.check(decided is not None and discarded is not None and len(replays) + discarded == decided,
                     f"race: {len(replays)} replays sent and {discarded} discarded, {decided} decided")

    stim.post_checks.append(post)


# FOUR TYPES IN ONE CYCLE


# tag: input type, operation, output type, count
MIXED_JOBS = {
    0: (fr.TYPE_FP32, fr.OP_SUM, fr.TYPE_FP32, 512),
    1: (fr.TYPE_BF16, fr.OP_SUM, fr.TYPE_BF16, 512),
    2: (fr.TYPE_FP16, fr.OP_MAX, fr.TYPE_FP16, 300),
    3: (fr.TYPE_INT32, fr.OP_SUM, fr.TYPE_INT32, 256),
    4: (fr.TYPE_BF16, fr.OP_EXACT, fr.TYPE_FP32, 400),
    5: (fr.TYPE_FP32, fr.OP_MIN, fr.TYPE_BF16, 128),
    6: (fr.TYPE_FP16, fr.OP_SUM, fr.TYPE_FP32, 64),
    7: (fr.TYPE_INT32, fr.OP_MAX, fr.TYPE_INT32, 32),
}


def test_result_four_types(stim):
    """In every batch four jobs of different types complete with tlast in one cycle on the four
    ingress ports, and each sends its result on its own egress port."""
    stim.configure_engine()
    jobs = {}
    for tag, (in_type, op, out_type, count) in MIXED_JOBS.items():
        jobs[tag] = fp32_job(None, tag, members=4, count=count, out_port=tag % 4, rng_range=4, base=8 * tag,
                             in_type=in_type, op=op, out_type=out_type, scale=5 if op == fr.OP_EXACT else 0,
                             ipv6=tag % 2, vlan=tag % 3 == 0, tci=0x4000 + tag)
        if jobs[tag]["ipv6"]:
            jobs[tag]["grp_ip"] = 0xFF0E0000000000000000000000000200 + tag
        stim.create(tag, jobs[tag])
    stim.start()
    workers = [stim.worker(rank, port=rank) for rank in range(4)]
    for job in jobs.values():
        stim.groups += [(job["group"], worker["id"]) for worker in workers]

    batches = 8
    for batch in range(batches):
        at = 300 + 300 * batch
        seq = batch // 2
        tags = [tag for tag in MIXED_JOBS if tag // 4 == batch % 2]
        closer = {tag: (index + batch) % 4 for index, tag in enumerate(tags)}
        for worker in workers:
            for tag in tags:
                if closer[tag] != worker["rank"]:
                    send(stim, worker, tag, jobs[tag], seq, not_before=at - 200)
        for tag in tags:
            worker = workers[closer[tag]]
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, jobs[tag]["in_type"], jobs[tag]["op"],
                                   values(stim.random, jobs[tag]))
            stim.frame(worker, data, not_before=at - beats_of(data), job=tag, seq=seq)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        items = [item for model in result["models"] for item in model.egress if item["kind"] == "result"]
        together = Counter(item["trigger"] for item in items)
        full = [cycle for cycle, count in together.items() if count == 4]
        ports = all(sorted(item["port"] for item in items if item["trigger"] == cycle) == [0, 1, 2, 3]
                    for cycle in full)
        print(f"four types: {len(full)} of {batches} batches completed four rounds with tlast in one cycle, "
              f"worst latency {max(result['latencies']) if result['latencies'] else 'none'} cycles")
        checks.check(len(full) == batches and ports,
                     f"four types: {len(full)} of {batches} batches completed together on four ports")
        checks.check(len(result["latencies"]) == 4 * batches,
                     f"four types: {len(result['latencies'])} of {4 * batches} results timed")

    stim.post_checks.append(post)


# QUEUED ROUND BEHIND TWO ONE-LINE ROUNDS


QUEUED_PORT = 1
QUEUED_REPEATS = 4


def test_result_queued_round(stim):
    """Two one-line rounds complete two cycles and one cycle before a BF16 round of eight lines,
    all three sending on one port. Both build contexts of the port are then held by the one-line
    rounds, so the BF16 round is queued and re-read after its round done record."""
    stim.configure_engine()
    short = {tag: fp32_job(None, tag, members=2, count=8, out_port=QUEUED_PORT, rng_range=QUEUED_REPEATS,
                           base=200 + 8 * (tag - 52)) for tag in (52, 53)}
    long_tag = 54
    long_job = fp32_job(None, long_tag, members=2, count=512, out_port=QUEUED_PORT, rng_range=QUEUED_REPEATS,
                        base=216, in_type=fr.TYPE_BF16, out_type=fr.TYPE_BF16)
    jobs = {**short, long_tag: long_job}
    for tag, job in jobs.items():
        stim.create(tag, job)
    stim.start()

    openers = {tag: stim.worker(0, port=QUEUED_PORT) for tag in jobs}
    closers = {tag: [stim.worker(1, port=port) for port in range(4)] for tag in jobs}
    for tag, job in jobs.items():
        stim.groups += [(job["group"], worker["id"]) for worker in [openers[tag]] + closers[tag]]

    # the one-line rounds' completing frames end two cycles and one cycle ahead
    lead = {52: 2, 53: 1, long_tag: 0}
    for seq in range(QUEUED_REPEATS):
        at = 400 + 400 * seq
        for tag, job in jobs.items():
            send(stim, openers[tag], tag, job, seq, not_before=at - 250)
        for index, tag in enumerate(jobs):
            worker = closers[tag][(seq + index) % 4]
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, jobs[tag]["in_type"], jobs[tag]["op"],
                                   values(stim.random, jobs[tag]))
            stim.frame(worker, data, not_before=at - beats_of(data) - lead[tag], job=tag, seq=seq)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        model = result["models"][0]
        segment = result["segments"][0]
        timing = EgressTiming(segment)
        items = {}
        for item in model.egress:
            fields = fr.parse_agg(item["bytes"]) or {}
            if item["kind"] == "result":
                items[(fields["job"], fields["seq"])] = item
        seen = {}
        for frame in segment["egress"]:
            fields = fr.parse_agg(frame["bytes"]) or {}
            if kind_of(frame) == "result":
                seen[(fields["job"], fields["seq"])] = frame
        for seq in range(QUEUED_REPEATS):
            keys = [(tag, seq) for tag in jobs]
            if not checks.check(all(key in items and key in seen for key in keys),
                                f"queued round: a result of round {seq} was not predicted or not seen"):
                continue
            trigger = items[(long_tag, seq)]["trigger"]
            leads = [trigger - items[(tag, seq)]["trigger"] for tag in short]
            checks.check(leads == [2, 1], f"queued round: round {seq} of the one-line jobs completed {leads} "
                         "cycles before the BF16 round, not 2 and 1")
            frame = seen[(long_tag, seq)]
            start = latency_start(items[(long_tag, seq)])
            others = timing.other_beats(frame, start)
            latency = frame["first"] - start - others
            ahead = [seen[(tag, seq)]["first"] - start for tag in short]
            print(f"queued round: round {seq}: BF16 result's first beat {latency} cycles after its last tlast "
                  f"({others} beats of other frames left out), one-line results started {ahead} cycles after it")
            checks.check(latency <= LATENCY_TARGET, f"queued round: round {seq} latency {latency} cycles exceeds "
                         f"{LATENCY_TARGET}")

    stim.post_checks.append(post)


# REPLAYS ONE A CYCLE


REPLAY_PORT = 2
REPLAY_REQUESTS = 24


def test_result_replay_rate(stim):
    """A requester on one port asks for replays of eight held one-line rounds, one request a
    cycle. Every replay and resend-up sends a copy hint and a build-start check on the port's
    one check channel, so the port builds one replay in two cycles and no fewer."""
    stim.configure_engine()
    tag = 56
    rounds = 8
    job = fp32_job(None, tag, members=2, count=8, out_port=0, rng_range=rounds, base=300)
    stim.create(tag, job)
    stim.start()
    members = [stim.worker(0, port=REPLAY_PORT), stim.worker(1, port=3, ipv6=1)]
    stim.groups += [(job["group"], worker["id"]) for worker in members]
    sent = {}
    for seq in range(rounds):
        for worker in members:
            sent[(worker["rank"], seq)] = send(stim, worker, tag, job, seq, not_before=20 + 10 * seq)
    stim.drain()

    stim.start()
    echo = stim.worker(0, port=REPLAY_PORT)
    for index in range(REPLAY_REQUESTS):
        seq = index % rounds
        stim.frame(echo, sent[(0, seq)], not_before=50, job=tag, seq=seq)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        segment = result["segments"][0]
        echo_frames = set(range(len(stim.frames) - REPLAY_REQUESTS, len(stim.frames)))
        requests = sorted(event[0] for event in segment["events"]
                          if event[2] == "frame" and event[4] in echo_frames)
        if not checks.check(len(requests) == REPLAY_REQUESTS, f"replay rate: {len(requests)} of {REPLAY_REQUESTS} "
                            "requests accepted"):
            return
        checks.check(requests[-1] - requests[0] == REPLAY_REQUESTS - 1, f"replay rate: requests took their tlast "
                     f"from cycle {requests[0]} to {requests[-1]}, not one a cycle")
        predicted = [item for model in result["models"] for item in model.egress if item["kind"] == "replay"]
        checks.check(len(predicted) == REPLAY_REQUESTS and not any(item["optional"] for item in predicted),
                     f"replay rate: model predicted {len(predicted)} replays, expected {REPLAY_REQUESTS} required")
        starts = sorted(frame["first"] for frame in segment["egress"]
                        if frame["port"] == REPLAY_PORT and kind_of(frame) == "replay")
        if not checks.check(len(starts) == REPLAY_REQUESTS, f"replay rate: {len(starts)} replays seen on port "
                            f"{REPLAY_PORT}, {REPLAY_REQUESTS} requested"):
            return
        span = starts[-1] - starts[0]
        gaps = Counter(later - earlier for earlier, later in zip(starts, starts[1:]))
        print(f"replay rate: {REPLAY_REQUESTS} replays started over {span} cycles, first {starts[0] - requests[0]} "
              f"cycles after the first request, gaps between starts {dict(sorted(gaps.items()))}")
        # one replay in two cycles, with one cycle of slack for where the run of starts begins
        bound = 2 * (REPLAY_REQUESTS - 1) + 1
        checks.check(span <= bound, f"replay rate: {REPLAY_REQUESTS} replays took {span} cycles from first to last "
                     f"start, more than {bound} at one in two cycles")
        drops = last_read(result, rm.GLOBAL_REGS["REPLY_DROPS"])
        replays = last_read(result, rm.job_counter(tag, "REPLAYS"))
        checks.check(drops == 0 and replays == REPLAY_REQUESTS, f"replay rate: REPLY_DROPS {drops}, REPLAYS "
                     f"{replays}, expected 0 and {REPLAY_REQUESTS}")

    stim.post_checks.append(post)


TESTS = {
    "result_purge": test_result_purge,
    "result_reset": test_result_reset,
    "result_backpressure": test_result_backpressure,
    "result_replay_race": test_result_replay_race,
    "result_four_types": test_result_four_types,
    "result_queued_round": test_result_queued_round,
    "result_replay_rate": test_result_replay_rate,
}
