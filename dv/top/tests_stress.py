from collections import Counter

import frames as fr
import regmap as rm
from run import ENGINE, answers_of, fp32_job, frame_bytes, random_fp32, wire_rate
from tests_burst import parent_answer, typed_job, values
from tests_soak import random_format
from tests_stats import bad_frames

ALL_PORTS = range(4)
OP_CYCLES = 4  # register operation with no channel delays, estimated


# HELPERS


def random_members(rng, size):
    """A bitmap of size ranks drawn from all 64, so the upper word is used as well."""
    members = 0
    for rank in rng.sample(range(64), size):
        members |= 1 << rank
    return members


def ranks_of(members):
    return [rank for rank in range(64) if members >> rank & 1]


def random_job(stim, tag, base, parents=None, inner_share=0.0):
    rng = stim.random
    in_type, op, out_type = random_format(rng)
    inner = parents is not None and rng.random() < inner_share
    parent = None
    if inner:
        parent = parents[tag] = stim.worker(60, port=rng.randint(0, 3))
    count = rng.choice([1, 7, 32, 63, 64, 65, 200, 511, 512])
    job = typed_job(tag, in_type, op, out_type, count, rng.randint(0, 3), inner=inner, parent=parent, base=base)
    job.update(range=rng.randint(1, 6), members=random_members(rng, rng.randint(2, 9)),
               scale=rng.randint(-4, 10) if op == fr.OP_EXACT else 0)
    return job


def counter_reads(stim, tags, count):
    """Reads of job counters, drop counters and global status spread over the traffic."""
    rng = stim.random
    for _ in range(count):
        stim.delay(rng.randint(20, 400))
        pick = rng.random()
        if pick < 0.6:
            stim.read(rm.job_counter(rng.choice(tags), rng.choice(rm.COUNTER_KINDS)))
        elif pick < 0.8:
            stim.read(rm.drop_counter(rng.randint(0, 3), rng.randint(1, 10)))
        else:
            stim.read(rng.choice(["INT_STATUS", "REPLY_DROPS", "JOB_LIVE_LO", "JOB_LIVE_HI", "CMD_STATUS",
                                  "TIMEOUT_EVENT", "ECC_CORRECTED"]))


def results_by_job(result):
    done = Counter()
    for model in result["models"]:
        for item in model.egress:
            if item["kind"] == "result":
                done[fr.parse_agg(item["bytes"])["job"]] += 1
    return done


def model_kinds(result, optional_only=False):
    """The model's egress frames by kind, or only those it marks optional."""
    return Counter(item["kind"] for model in result["models"] for item in model.egress
                   if item["optional"] or not optional_only)


def check_rounds(checks, result, label, expected):
    done = results_by_job(result)
    for tag, rounds in sorted(expected.items()):
        checks.check(done[tag] == rounds, f"{label}: job {tag} completed {done[tag]} of {rounds} rounds in the model")


# RANDOM MIX AT FULL RATE


def test_stress_mix(stim):
    """Twelve jobs of random type, operation, count, members, range and role share all four
    ports at full rate. Slot ranges are packed with no gap, every egress port sees
    backpressure, and duplicates, losses and retransmissions land close to completions."""
    rng = stim.random
    stim.configure_engine()
    jobs = {}
    parents = {}
    base = 0
    tags = rng.sample(range(64), 12)
    for tag in tags:
        job = jobs[tag] = random_job(stim, tag, base, parents, inner_share=0.25)
        # a zero quantum starts one frame a turn, and a tiny one leaves the deficit negative for long
        job["quantum"] = rng.choice([0, 1, 64, 700, 4096, 0xFFFF])
        base += job["range"]
        stim.create(tag, job)
    stim.start()

    chunks = {}
    for tag, job in jobs.items():
        workers = [stim.worker(rank, port=rng.randint(0, 3), ipv6=rng.random() < 0.3,
                               vlan=0x0600 + tag if rng.random() < 0.2 else None) for rank in ranks_of(job["members"])]
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))
        chunks[tag] = rng.randint(6, 10)
        for seq in range(chunks[tag]):
            for worker in workers:
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, job["in_type"], job["op"], values(rng, job))
                stim.frame(worker, data, not_before=rng.randint(0, 60), gap=rng.randint(0, 6),
                           wait_seq=seq - job["range"] if seq >= job["range"] else -1, job=tag, seq=seq,
                           drop_mask=1 if rng.random() < 0.06 else 0,
                           dup_delay=rng.choice([0, 1, 2, 5, 20, 60, 70, 300]) if rng.random() < 0.15 else -1,
                           retx_timeout=2500, retx_max=6)
            if job.get("inner"):
                parent_answer(stim, parents[tag], tag, job, seq)
    counter_reads(stim, tags, 40)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=30, result_drop=30, watchdog=400000)

    def post(checks, result):
        for tag, job in jobs.items():
            print(f"stress mix: job {tag} {'inner' if job.get('inner') else 'root'} type {job['in_type']} "
                  f"op {job['op']} out {job['out_type']} count {job['count']} quantum {job['quantum']} "
                  f"members {len(ranks_of(job['members']))} range {job['range']}")
        check_rounds(checks, result, "stress mix", chunks)
        kinds = model_kinds(result)
        print(f"stress mix: model frames {dict(kinds)}")

    stim.post_checks.append(post)


# DUPLICATES AROUND COMPLETION


def test_stress_duplicates(stim):
    """Single-slot and two-slot jobs on all four ports where most contributions arrive twice,
    some are lost, and members retransmit soon after lost results, so late copies of round N
    meet round N + range as it accumulates, completes and becomes result-ready."""
    rng = stim.random
    stim.configure_engine()
    jobs = {}
    base = 500
    for index, tag in enumerate((1, 17, 33, 63)):
        in_type, op, out_type = random_format(rng)
        job = typed_job(tag, in_type, op, out_type, rng.choice([16, 64, 128, 300]), index, base=base)
        job.update(range=1 if index % 2 == 0 else 2, members=random_members(rng, rng.randint(3, 8)),
                   scale=4 if op == fr.OP_EXACT else 0)
        base += job["range"]
        jobs[tag] = job
        stim.create(tag, job)
    stim.start()

    chunks = 14
    for tag, job in jobs.items():
        ranks = ranks_of(job["members"])
        workers = [stim.worker(rank, port=(position + tag) % 4) for position, rank in enumerate(ranks)]
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))
        for seq in range(chunks):
            for worker in workers:
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, job["in_type"], job["op"], values(rng, job))
                stim.frame(worker, data, not_before=rng.randint(0, 30), gap=rng.randint(0, 12),
                           wait_seq=seq - job["range"] if seq >= job["range"] else -1, job=tag, seq=seq,
                           drop_mask=1 if rng.random() < 0.08 else 0,
                           dup_delay=rng.randint(0, 120) if rng.random() < 0.6 else -1,
                           retx_timeout=rng.choice([200, 400, 900]), retx_max=8)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=20, result_drop=120, watchdog=400000)

    def post(checks, result):
        check_rounds(checks, result, "stress duplicates", {tag: chunks for tag in jobs})
        kinds = model_kinds(result)
        print(f"stress duplicates: model frames {dict(kinds)}")
        checks.check(kinds["replay"] > 0, "stress duplicates: no replay predicted")

    stim.post_checks.append(post)


# SLOT MAPPING OF LARGE SEQUENCES


def test_stress_sequence_map(stim):
    """Jobs with ranges that are not powers of two, packed side by side, start at random
    32-bit sequences (one across the wrap) and keep every slot of their range busy, so a
    wrong slot index lands in a neighbour's range or on a busy slot of its own."""
    rng = stim.random
    stim.configure_engine()
    sizes = {2: 1, 5: 3, 12: 7, 19: 13, 26: 100, 40: 251, 41: 5}
    jobs = {}
    starts = {}
    base = 1024 - sum(sizes.values())
    for tag, size in sizes.items():
        job = fp32_job(None, tag, members=3, count=8, out_port=tag % 4, rng_range=size, base=base)
        base += size
        jobs[tag] = job
        starts[tag] = rng.getrandbits(32)
        stim.create(tag, job)
    starts[19] = (1 << 32) - 20
    starts[41] = (1 << 31) - 7
    stim.start()

    sequences = {}
    for tag, job in jobs.items():
        size = job["range"]
        workers = [stim.worker(rank, port=(rank + tag) % 4) for rank in range(3)]
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))
        rounds = 2 * size if size < 100 else size + 20
        sequences[tag] = [(starts[tag] + k) & 0xFFFFFFFF for k in range(rounds)]
        for index, seq in enumerate(sequences[tag]):
            wait = sequences[tag][index - size] if index >= size else -1
            if seq == 0 and index > 0:
                wait = 0xFFFFFFFF
            for worker in workers:
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(8)])
                stim.frame(worker, data, not_before=10, gap=rng.randint(0, 3), wait_seq=wait, job=tag, seq=seq,
                           retx_timeout=6000, retx_max=3)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=10, watchdog=400000)

    def post(checks, result):
        for tag in jobs:
            print(f"sequence map: job {tag} range {jobs[tag]['range']} from 0x{starts[tag]:08x}, "
                  f"{len(sequences[tag])} rounds")
        done = {}
        for model in result["models"]:
            for item in model.egress:
                if item["kind"] == "result":
                    fields = fr.parse_agg(item["bytes"])
                    done.setdefault(fields["job"], set()).add(fields["seq"])
        for tag, seqs in sequences.items():
            missing = [seq for seq in seqs if seq not in done.get(tag, set())]
            checks.check(not missing, f"sequence map: job {tag} has no result for {len(missing)} sequences, "
                         f"first {[hex(seq) for seq in missing[:4]]}")

    stim.post_checks.append(post)


# RECONFIGURATION OF JOBS THAT CARRY TRAFFIC


def command_entry(stim, entry, opcode, tag):
    for name, value in rm.shadow_values(entry).items():
        stim.write(name, value)
    stim.command(opcode, tag)


def test_stress_reconfig_running(stim):
    """Six jobs run at full rate on all four ports while two other jobs that also carry
    traffic change members, grow and shrink their slot share, move, and are torn down and
    created again. Every round of the six must complete bit-exact and on time."""
    rng = stim.random
    stim.configure_engine()
    steady = {}
    for tag in range(6):
        in_type, op, out_type = random_format(rng)
        job = typed_job(tag, in_type, op, out_type, rng.choice([32, 128, 512]), tag % 4, base=8 * tag)
        job.update(range=4, members=random_members(rng, 8), scale=3 if op == fr.OP_EXACT else 0)
        steady[tag] = job
        stim.create(tag, job)
    churn = {}
    for index, tag in enumerate((40, 41)):
        job = typed_job(tag, fr.TYPE_FP32, fr.OP_SUM, fr.TYPE_FP32, 64, 3 - index, base=100 + 100 * index)
        job.update(range=4, members=0b1111 << (30 + 2 * index), timeout=1)
        churn[tag] = job
        stim.create(tag, job)
    stim.start()

    # STEADY TRAFFIC
    period = 9000
    steps = 5
    span = period * steps
    steady_chunks = {}
    for tag, job in steady.items():
        workers = [stim.worker(rank, port=(rank + tag) % 4) for rank in ranks_of(job["members"])]
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))
        chunks = steady_chunks[tag] = 80
        for seq in range(chunks):
            for worker in workers:
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, job["in_type"], job["op"], values(rng, job))
                stim.frame(worker, data, not_before=seq * span // chunks, gap=rng.randint(0, 4),
                           wait_seq=seq - job["range"] if seq >= job["range"] else -1, job=tag, seq=seq,
                           retx_timeout=5000, retx_max=3)

    # CHURN SCHEDULE
    # Each step commits one change at its start and then runs four rounds of the changed
    # job from fresh worker records, inside the step, so old-epoch chunks are resolved
    # before the next commit.
    sequence = {tag: 0 for tag in churn}
    kinds = []
    stim.delay(200)
    for step in range(steps):
        step_start = len(stim.ops)
        for tag in churn:
            entry = dict(churn[tag])
            kind = rng.choice(["members", "grow", "shrink", "move", "recreate"])
            if step == 0:
                kind = "recreate" if tag == 40 else "grow"
            kinds.append((step, tag, kind))
            entry["epoch"] = (entry["epoch"] + 1) & 0xFFFF
            if kind == "members":
                entry["members"] = random_members(rng, rng.randint(2, 6))
            elif kind == "grow":
                entry["range"] = min(entry["range"] + rng.randint(1, 8), 32)
            elif kind == "shrink":
                entry["range"] = max(entry["range"] // 2, 1)
            elif kind == "move":
                entry["base"] = 300 + 100 * (tag - 40) + 40 * (step % 2)
            if kind == "recreate":
                stim.command(rm.CMD_TEARDOWN, tag)
                name = "JOB_DOWN_LO" if tag < 32 else "JOB_DOWN_HI"
                stim.ops.append(("P", rm.GLOBAL_REGS[name], 1 << tag % 32, 0))
                entry["base"] = 100 + 100 * (tag - 40) + 40 * (step % 2)
                entry["members"] = random_members(rng, rng.randint(2, 6))
                command_entry(stim, entry, rm.CMD_CREATE, tag)
                sequence[tag] = rng.choice([0, 1000, 0xFFFFFFF0])
            else:
                command_entry(stim, entry, rm.CMD_MODIFY, tag)
            churn[tag] = entry
            workers = [stim.worker(rank, port=rng.randint(0, 3)) for rank in ranks_of(entry["members"])]
            for worker in workers:
                stim.groups.append((entry["group"], worker["id"]))
            for round_index in range(4):
                seq = sequence[tag]
                sequence[tag] = (seq + 1) & 0xFFFFFFFF
                for worker in workers:
                    data = fr.worker_frame(worker, ENGINE, 0, tag, entry["epoch"], seq, fr.TYPE_FP32, fr.OP_SUM,
                                           [random_fp32(rng) for _ in range(64)])
                    stim.frame(worker, data, not_before=step * period + 2000 + 300 * round_index,
                               gap=rng.randint(0, 10), job=tag, seq=seq, retx_timeout=1200, retx_max=2)
        for _ in range(4):
            stim.read(rm.job_counter(rng.choice(list(steady) + list(churn)), rng.choice(rm.COUNTER_KINDS)))
        stim.delay(max(period - (len(stim.ops) - step_start) * OP_CYCLES, 0))
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(axil_delay=0, watchdog=400000)

    def post(checks, result):
        print("stress reconfig: changes " + ", ".join(f"{step}:{tag}:{kind}" for step, tag, kind in kinds))
        check_rounds(checks, result, "stress reconfig", steady_chunks)
        outcomes = Counter(code for model in result["models"] for _, opcode, job, code in model.cmd_results
                           if job in churn)
        print(f"stress reconfig: command results {dict(sorted(outcomes.items()))}")
        done = results_by_job(result)
        print(f"stress reconfig: churn results {[done[tag] for tag in churn]}")

    stim.post_checks.append(post)


# RESETS UNDER TRAFFIC


def test_stress_resets(stim):
    """Four resets at random points of four-port traffic with egress backpressure, one while
    a teardown is in progress, each followed in its first cycle by a register access and a
    frame on every port, then new jobs of other formats. The last segment runs to the end."""
    rng = stim.random
    segments = 5
    expected = {}
    for segment in range(segments):
        last = segment == segments - 1
        if segment:
            for port in ALL_PORTS:
                probe = stim.worker(0, port=port)
                stim.frame(probe, fr.worker_frame(probe, ENGINE, 0, 0, 1, 0, 0, 0, [0] * 4), not_before=0)
            stim.read("CMD_STATUS")
        stim.configure_engine()
        jobs = {}
        tags = rng.sample(range(64), 4)
        base = rng.randint(0, 900)
        for tag in tags:
            job = jobs[tag] = random_job(stim, tag, base)
            base += job["range"]
            stim.create(tag, job)
        stim.start()
        for tag, job in jobs.items():
            workers = [stim.worker(rank, port=rng.randint(0, 3)) for rank in ranks_of(job["members"])]
            for worker in workers:
                stim.groups.append((job["group"], worker["id"]))
            chunks = rng.randint(10, 16)
            if last:
                expected[tag] = chunks
            for seq in range(chunks):
                for worker in workers:
                    data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, job["in_type"], job["op"],
                                           values(rng, job))
                    stim.frame(worker, data, not_before=rng.randint(0, 40), gap=rng.randint(0, 8),
                               wait_seq=seq - job["range"] if seq >= job["range"] else -1, job=tag, seq=seq,
                               retx_timeout=3000 if last else 0, retx_max=3)
        if last:
            break
        stim.delay(rng.randint(50, 700))
        if segment == 1:
            stim.write("CMD", rm.CMD_TEARDOWN | tags[0] << 16)
            stim.delay(rng.randint(0, 6))
        stim.reset(rng.randint(1, 8))
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=25, watchdog=400000)

    def post(checks, result):
        checks.check(len(result["segments"]) == segments, f"stress resets: {len(result['segments'])} segments "
                     f"seen, {segments} intended")
        for index, segment in enumerate(result["segments"][:-1]):
            frames = [event[0] for event in segment["events"] if event[2] == "frame"]
            busy = bool(frames) and segment["cut_at"] is not None and segment["cut_at"] - frames[-1] < 100
            checks.check(busy, f"stress resets: segment {index} was not cut in the middle of traffic")
        done = Counter()
        for item in result["models"][-1].egress:
            if item["kind"] == "result":
                done[fr.parse_agg(item["bytes"])["job"]] += 1
        for tag, rounds in expected.items():
            checks.check(done[tag] == rounds, f"stress resets: job {tag} completed {done[tag]} of {rounds} rounds "
                         "after the last reset")

    stim.post_checks.append(post)


# HELD COPIES REUSED UNDER BACKPRESSURE


def test_stress_replay_reuse(stim):
    """Single-slot jobs of 512 FP32 elements whose members send every contribution twice, the
    copy up to 600 cycles late, under heavy egress backpressure. Late copies ask for replays
    of a held round whose copy is freed and written by the round after next while the
    replay waits or is being sent."""
    rng = stim.random
    stim.configure_engine()
    jobs = {}
    for index, tag in enumerate((3, 14, 29, 47)):
        job = fp32_job(None, tag, members=3, count=512, out_port=index, rng_range=1, base=700 + index)
        job["members"] = random_members(rng, 2 + index % 2)
        jobs[tag] = job
        stim.create(tag, job)
    stim.start()
    chunks = 10
    for tag, job in jobs.items():
        workers = [stim.worker(rank, port=(position + tag) % 4) for position, rank in enumerate(ranks_of(job["members"]))]
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))
        for seq in range(chunks):
            for worker in workers:
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(512)])
                stim.frame(worker, data, not_before=rng.randint(0, 20), gap=rng.randint(0, 5),
                           wait_seq=seq - 1 if seq else -1, job=tag, seq=seq,
                           dup_delay=rng.randint(30, 600), retx_timeout=20000, retx_max=2)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=80, watchdog=600000)

    def post(checks, result):
        check_rounds(checks, result, "replay reuse", {tag: chunks for tag in jobs})
        kinds = model_kinds(result)
        optional = sum(1 for model in result["models"] for item in model.egress if item["optional"])
        replays = sum(1 for segment in result["segments"] for seen in segment["egress"]
                      if (fr.parse_agg(seen["bytes"]) or {}).get("flags", 0) & fr.FLAG_REPLAY)
        print(f"replay reuse: model frames {dict(kinds)}, {optional} optional, {replays} replays seen")
        checks.check(replays > 0, "replay reuse: no replay seen")

    stim.post_checks.append(post)


def test_stress_overwrite_race(stim):
    """Inner-node jobs whose members send late copies, so resend-ups of a partial-sent round
    are requested and built under heavy egress backpressure while the parent's result for
    the same round arrives and overwrites the held copy."""
    rng = stim.random
    stim.configure_engine()
    jobs = {}
    parents = {}
    for index, tag in enumerate((5, 18, 37, 60)):
        parent = parents[tag] = stim.worker(61, port=(index + 2) % 4)
        in_type, op, out_type = random_format(rng)
        job = typed_job(tag, in_type, op, out_type, rng.choice([64, 256, 512]), index, inner=1, parent=parent,
                        base=760 + 2 * index)
        job.update(range=rng.choice([1, 2]), members=random_members(rng, 3), scale=2 if op == fr.OP_EXACT else 0)
        jobs[tag] = job
        stim.create(tag, job)
    stim.start()
    chunks = 8
    for tag, job in jobs.items():
        workers = [stim.worker(rank, port=(position + tag) % 4) for position, rank in enumerate(ranks_of(job["members"]))]
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))
        for seq in range(chunks):
            for worker in workers:
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, job["in_type"], job["op"], values(rng, job))
                stim.frame(worker, data, not_before=rng.randint(0, 20), gap=rng.randint(0, 5),
                           wait_seq=seq - job["range"] if seq >= job["range"] else -1, job=tag, seq=seq,
                           dup_delay=rng.randint(40, 900) if rng.random() < 0.8 else -1,
                           retx_timeout=20000, retx_max=2)
            parent_answer(stim, parents[tag], tag, job, seq)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=70, watchdog=600000)

    def post(checks, result):
        check_rounds(checks, result, "overwrite race", {tag: chunks for tag in jobs})
        kinds = model_kinds(result)
        optional = model_kinds(result, optional_only=True)
        print(f"overwrite race: model frames {dict(kinds)}, optional {dict(optional)}")
        checks.check(kinds["resend-up"] > 0, "overwrite race: no resend-up predicted")

    stim.post_checks.append(post)


def test_stress_teardown_reuse(stim):
    """A job's results queue on a backpressured port, the job is torn down, and a new job
    takes its slots at once and writes them while those results may still be sent. This
    repeats four times with the same slots, beside a steady job on the same port."""
    rng = stim.random
    stim.configure_engine()
    steady = fp32_job(None, 2, members=2, count=256, out_port=0, rng_range=16, base=0)
    stim.create(2, steady)
    steady_workers = [stim.worker(rank, port=rank + 1) for rank in range(2)]
    for worker in steady_workers:
        stim.groups.append((steady["group"], worker["id"]))
    tags = (20, 21, 22, 23, 24)
    epoch = 1
    for index, tag in enumerate(tags):
        job = fp32_job(None, tag, members=3, count=512, out_port=0, rng_range=4, base=400, epoch=epoch)
        job["group"] = 0x500 + tag
        if index == 0:
            stim.create(tag, job)
        else:
            stim.command(rm.CMD_TEARDOWN, tags[index - 1])
            name = "JOB_DOWN_LO" if tags[index - 1] < 32 else "JOB_DOWN_HI"
            stim.ops.append(("P", rm.GLOBAL_REGS[name], 1 << tags[index - 1] % 32, 0))
            stim.create(tag, job)
        stim.start()
        workers = [stim.worker(rank, port=(rank + index) % 4) for rank in range(3)]
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))
        for seq in range(4):
            for worker in workers:
                data = fr.worker_frame(worker, ENGINE, 0, tag, epoch, seq, 0, 0,
                                       [random_fp32(rng) for _ in range(512)])
                stim.frame(worker, data, not_before=rng.randint(0, 10), gap=rng.randint(0, 3), job=tag, seq=seq)
        for seq in range(3):
            for worker in steady_workers:
                data = fr.worker_frame(worker, ENGINE, 0, 2, 1, 3 * index + seq, 0, 0,
                                       [random_fp32(rng) for _ in range(256)])
                stim.frame(worker, data, not_before=rng.randint(0, 100), job=2, seq=3 * index + seq)
        epoch += 1
        stim.delay(rng.randint(200, 400))
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=90, watchdog=600000)

    def post(checks, result):
        kinds = model_kinds(result)
        optional = sum(1 for model in result["models"] for item in model.egress if item["optional"])
        seen = Counter(fr.parse_agg(frame["bytes"])["job"] for segment in result["segments"]
                       for frame in segment["egress"] if fr.parse_agg(frame["bytes"]))
        print(f"teardown reuse: model frames {dict(kinds)}, {optional} optional, seen by job {dict(sorted(seen.items()))}")
        check_rounds(checks, result, "teardown reuse", {2: 15})

    stim.post_checks.append(post)


# SAME-CYCLE ARRIVALS


def cancelling_fp32(rng):
    """Large terms of both signs beside small ones, so the sum depends on the order of adds."""
    pick = rng.random()
    sign = rng.getrandbits(1) << 31
    if pick < 0.4:
        return sign | rng.randint(150, 152) << 23 | rng.getrandbits(23)
    if pick < 0.8:
        return sign | rng.randint(120, 127) << 23 | rng.getrandbits(23)
    return sign | rng.randint(1, 20) << 23 | rng.getrandbits(23)


def saturating_fix32(rng):
    pick = rng.random()
    sign = -1 if rng.random() < 0.5 else 1
    if pick < 0.5:
        return (sign * rng.randint(0x30000000, 0x7FFFFFFF)) & 0xFFFFFFFF
    return (sign * rng.randint(0, 0x10000)) & 0xFFFFFFFF


def group_order_values(job, rng):
    """Element type and values of one contribution to a job of the group order tests."""
    if job["op"] == fr.OP_EXACT:
        return fr.TYPE_FIX32, [saturating_fix32(rng) for _ in range(job["count"])]
    if job["in_type"] == fr.TYPE_BF16:
        return fr.TYPE_BF16, [cancelling_fp32(rng) >> 16 for _ in range(job["count"])]
    return fr.TYPE_FP32, [cancelling_fp32(rng) for _ in range(job["count"])]


def test_stress_same_cycle(stim):
    """Every port starts its frames in the same cycle, so tlast beats meet in one cycle. A rank
    sends one chunk from two ports at once with different values, so only the lower port's
    copy may count, and the last contribution of a round often arrives beside its own
    duplicate and beside frames of the next round of other jobs."""
    rng = stim.random
    stim.configure_engine()
    jobs = {
        9: fp32_job(None, 9, members=4, count=64, out_port=0, rng_range=2, base=40),
        10: dict(fp32_job(None, 10, members=4, count=64, out_port=1, rng_range=2, base=42), op=fr.OP_EXACT,
                 scale=0),
        11: dict(fp32_job(None, 11, members=4, count=128, out_port=2, rng_range=2, base=44), in_type=fr.TYPE_BF16),
        12: dict(fp32_job(None, 12, members=4, count=64, out_port=3, rng_range=2, base=46), in_type=fr.TYPE_INT32,
                 op=fr.OP_MAX, out_type=fr.TYPE_INT32),
    }
    for tag, job in jobs.items():
        stim.create(tag, job)
    stim.start()
    # one worker record per rank and port, all in the job's group
    workers = {(tag, rank, port): stim.worker(rank, port=port) for tag in jobs for rank in range(4)
               for port in ALL_PORTS}
    for (tag, _, _), worker in workers.items():
        stim.groups.append((jobs[tag]["group"], worker["id"]))

    def payload(job):
        if job["op"] == fr.OP_EXACT:
            return fr.TYPE_FIX32, [saturating_fix32(rng) for _ in range(job["count"])]
        if job["in_type"] == fr.TYPE_BF16:
            return fr.TYPE_BF16, [cancelling_fp32(rng) >> 16 for _ in range(job["count"])]
        if job["in_type"] == fr.TYPE_INT32:
            return fr.TYPE_INT32, [rng.getrandbits(32) for _ in range(job["count"])]
        return fr.TYPE_FP32, [cancelling_fp32(rng) for _ in range(job["count"])]

    chunks = 12
    slot_time = 0
    for seq in range(chunks):
        for tag, job in jobs.items():
            # two start slots per round with two ranks each, and every port carries a frame in each
            ranks = list(range(4))
            rng.shuffle(ranks)
            for pair in (ranks[:2], ranks[2:]):
                ports = list(ALL_PORTS)
                rng.shuffle(ports)
                senders = [(pair[0], ports[0]), (pair[0], ports[1]), (pair[1], ports[2]), (pair[1], ports[3])]
                if rng.random() < 0.3:
                    senders[1] = (pair[1], ports[1])
                for rank, port in senders:
                    elem_type, data = payload(job)
                    frame = fr.worker_frame(workers[(tag, rank, port)], ENGINE, 0, tag, 1, seq, elem_type, job["op"],
                                            data)
                    stim.frame(workers[(tag, rank, port)], frame, not_before=slot_time, job=tag, seq=seq,
                               wait_seq=seq - 2 if seq >= 2 else -1, retx_timeout=20000,
                               retx_max=1)
                slot_time += 24
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(align=24, watchdog=400000)

    def post(checks, result):
        check_rounds(checks, result, "same cycle", {tag: chunks for tag in jobs})
        together = Counter()
        for segment in result["segments"]:
            cycles = Counter(event[0] for event in segment["events"] if event[2] == "frame")
            together.update(cycles.values())
        print(f"same cycle: tlast beats per cycle {dict(sorted(together.items()))}")
        checks.check(together[4] > 0, "same cycle: no cycle took a tlast on all four ports")

    stim.post_checks.append(post)


# GROUP FORMATION UNDER RANDOM TIMING


def test_stress_group_order(stim):
    """Sixteen ranks, four on each port, send short frames at random cycles to FP32 and BF16
    sum jobs with cancelling terms and to an exact job fed FIX32 terms that saturate, so every
    round's result depends on how its contributions fall into windows and groups."""
    rng = stim.random
    stim.configure_engine()
    jobs = {
        50: fp32_job(None, 50, members=16, count=8, out_port=0, rng_range=3, base=900),
        51: dict(fp32_job(None, 51, members=16, count=40, out_port=1, rng_range=3, base=903),
                 in_type=fr.TYPE_BF16, out_type=fr.TYPE_BF16),
        52: dict(fp32_job(None, 52, members=16, count=16, out_port=2, rng_range=3, base=906), op=fr.OP_EXACT,
                 scale=-3, out_type=fr.TYPE_FIX32),
        53: dict(fp32_job(None, 53, members=16, count=100, out_port=3, rng_range=3, base=909)),
    }
    for tag, job in jobs.items():
        stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=rank % 4) for rank in range(16)]
    for tag, job in jobs.items():
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))
    chunks = 10
    for seq in range(chunks):
        for tag, job in jobs.items():
            for worker in workers:
                elem_type, data = group_order_values(job, rng)
                frame = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, elem_type, job["op"], data)
                stim.frame(worker, frame, not_before=rng.randint(0, 25), gap=rng.randint(0, 9), job=tag, seq=seq,
                           wait_seq=seq - 3 if seq >= 3 else -1)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(beat_gap=10, watchdog=400000)

    def post(checks, result):
        check_rounds(checks, result, "group order", {tag: chunks for tag in jobs})
        sizes = Counter()
        for model in result["models"]:
            for state in model.slot:
                if state and state.get("acc"):
                    sizes.update(len(group["members"]) for group in state["acc"]["groups"])
        print(f"group order: group sizes of the last rounds {dict(sorted(sizes.items()))}, "
              f"four-port groups {sum(model.four_port_groups for model in result['models'])}")

    stim.post_checks.append(post)


# INGRESS MIX


def test_stress_ingress_mix(stim):
    """All four ports offer frames back to back in every encapsulation and size, with beat
    gaps inside frames, bad frames of every drop reason between good ones and more frames
    than admission takes, so payload buffers and descriptor queues fill and wrap."""
    rng = stim.random
    stim.configure_engine()
    jobs = {}
    base = 200
    for tag in range(24, 32):
        in_type, op, out_type = random_format(rng)
        job = typed_job(tag, in_type, op, out_type, rng.choice([1, 2, 31, 32, 33, 95, 96, 97, 250, 511, 512]),
                        tag % 4, base=base)
        job.update(range=8, members=random_members(rng, 4), scale=5 if op == fr.OP_EXACT else 0)
        base += 8
        jobs[tag] = job
        stim.create(tag, job)
    stim.start()
    chunks = 8
    senders = []
    for tag, job in jobs.items():
        workers = [stim.worker(rank, port=rng.randint(0, 3), ipv6=rng.random() < 0.5,
                               vlan=0x0700 + tag if rng.random() < 0.5 else None) for rank in ranks_of(job["members"])]
        senders += workers
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))
        for seq in range(chunks):
            for worker in workers:
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, job["in_type"], job["op"], values(rng, job))
                stim.frame(worker, data, not_before=0, job=tag, seq=seq, retx_timeout=30000, retx_max=1)
    for worker in rng.sample(senders, 8):
        for data, beats in bad_frames(stim, worker, 24):
            stim.frame(worker, data if data is not None else b"", not_before=rng.randint(0, 300), beats=beats)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(beat_gap=8, bp=15, watchdog=400000)

    def post(checks, result):
        check_rounds(checks, result, "ingress mix", {tag: chunks for tag in jobs})
        stalls = {port: figures["stall"] for port, figures in result["tail"].get("ports", {}).items()}
        drops = [sum(model.drops[port][1:]) for model in result["models"] for port in ALL_PORTS]
        print(f"ingress mix: ingress stall cycles by port {stalls}, drops by port {drops}")

    stim.post_checks.append(post)


# ONE LINE AT ADMISSION RATE


def test_stress_line_pace(stim):
    """Sixteen ranks, four on each port, send one-beat frames back to back to one job whose
    range lets 48 rounds be in flight, so every port offers a frame each cycle and admission
    alone sets the pace. The ports' tlast beats must keep one frame a cycle."""
    rng = stim.random
    stim.configure_engine()
    tag = 50
    chunks = 48
    job = fp32_job(None, tag, members=16, count=8, out_port=2, rng_range=chunks, base=800)
    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=rank % 4) for rank in range(16)]
    for worker in workers:
        stim.groups.append((job["group"], worker["id"]))
    for seq in range(chunks):
        for worker in workers:
            frame = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(8)])
            stim.frame(worker, frame, not_before=0, job=tag, seq=seq)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        check_rounds(checks, result, "line pace", {tag: chunks})
        times = sorted(event[0] for segment in result["segments"] for event in segment["events"]
                       if event[2] == "frame")
        # the buffers are full after the first 200 frames, and the last 100 drain them
        first, last = times[200], times[-100]
        rate = (len(times) - 300) / max(last - first, 1)
        print(f"line pace: {rate:.2f} frames a cycle from cycle {first} to {last}")
        checks.check(rate >= 0.95, f"line pace: tlast beats taken at {rate:.2f} frames a cycle, not one")

    stim.post_checks.append(post)


# REGISTER TRAFFIC BESIDE FRAMES


def test_stress_csr_traffic(stim):
    """Six jobs run on all four ports while software turns the engine off and on, restarts
    payload peaks, clears and masks interrupt causes, loads running jobs into the shadow
    entry and reads it back, writes with partial strobes and reads every kind of counter.
    Frames dropped while the engine is off are sent again by their workers."""
    rng = stim.random
    stim.configure_engine()
    jobs = {}
    base = 300
    tags = rng.sample(range(64), 6)
    for tag in tags:
        job = jobs[tag] = random_job(stim, tag, base)
        base += job["range"]
        stim.create(tag, job)
    stim.start()
    chunks = {}
    for tag, job in jobs.items():
        workers = [stim.worker(rank, port=rng.randint(0, 3), ipv6=rng.random() < 0.3) for rank in ranks_of(job["members"])]
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))
        chunks[tag] = rng.randint(8, 14)
        for seq in range(chunks[tag]):
            for worker in workers:
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, job["in_type"], job["op"], values(rng, job))
                stim.frame(worker, data, not_before=rng.randint(0, 100), gap=rng.randint(0, 30),
                           wait_seq=seq - job["range"] if seq >= job["range"] else -1, job=tag, seq=seq,
                           retx_timeout=1500, retx_max=12)

    for _ in range(60):
        stim.delay(rng.randint(0, 120))
        pick = rng.random()
        if pick < 0.15:
            stim.write("CTRL", 0)
            stim.delay(rng.randint(5, 200))
            stim.write("CTRL", 1)
        elif pick < 0.25:
            port = rng.randint(0, 3)
            stim.write(rm.DROP_BASE + rm.DROP_PORT_STRIDE * port + rm.PAYLOAD_PEAK, 0)
            stim.delay(rng.randint(0, 60))
            stim.read(rm.DROP_BASE + rm.DROP_PORT_STRIDE * port + rm.PAYLOAD_PEAK)
        elif pick < 0.4:
            stim.read("INT_STATUS")
            stim.write("INT_STATUS", rng.getrandbits(6))
            stim.read("INT_STATUS")
        elif pick < 0.5:
            stim.write("INT_ENABLE", rng.getrandbits(6))
        elif pick < 0.65:
            tag = rng.choice(tags)
            stim.write("CMD", rm.CMD_LOAD | tag << 16)
            stim.ops.append(("P", rm.GLOBAL_REGS["CMD_STATUS"], 0x80000000, 0))
            stim.read("CMD_STATUS")
            for name in rng.sample(rm.SHADOW_NAMES, 6):
                stim.read(name)
        elif pick < 0.75:
            # strobes that leave ENABLE alone, then ones that set it again
            stim.write("CTRL", 0, strb=rng.choice([0x0, 0x2, 0x4, 0x8]))
            stim.write("CTRL", 1, strb=0x1)
            stim.write("UDP_PORT", 0, strb=0xC)
        else:
            for _ in range(4):
                stim.read(rm.job_counter(rng.choice(tags), rng.choice(rm.COUNTER_KINDS)))
            stim.read(rm.drop_counter(rng.randint(0, 3), 1))
    stim.write("CTRL", 1)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=10, watchdog=500000)

    def post(checks, result):
        check_rounds(checks, result, "csr traffic", chunks)
        disabled = sum(model.drops[port][1] for model in result["models"] for port in ALL_PORTS)
        print(f"csr traffic: {disabled} frames dropped while the engine was off")
        checks.check(disabled > 0, "csr traffic: no frame met the engine switched off")

    stim.post_checks.append(post)


# TIMEOUT EVENTS BESIDE TRAFFIC


def test_stress_timeouts(stim):
    """Twenty jobs with a TIMEOUT of one unit leave two rounds each open, more than the event
    queue holds, while four other jobs keep traffic on every port. Events are read and popped
    and the interrupt cleared while the traffic runs, then the missing members complete the
    rounds and a second wave of rounds ages out."""
    rng = stim.random
    stim.configure_engine()
    busy = {}
    for tag in range(4):
        in_type, op, out_type = random_format(rng)
        job = typed_job(tag, in_type, op, out_type, rng.choice([16, 128]), tag, base=4 * tag)
        job.update(range=4, members=random_members(rng, 4), scale=2 if op == fr.OP_EXACT else 0)
        busy[tag] = job
        stim.create(tag, job)
    aged = {}
    for index, tag in enumerate(range(40, 60)):
        job = fp32_job(None, tag, members=2, count=4, out_port=index % 4, rng_range=2, base=100 + 2 * index,
                       timeout=1)
        aged[tag] = job
        stim.create(tag, job)
    stim.start()

    busy_chunks = 80
    for tag, job in busy.items():
        workers = [stim.worker(rank, port=(rank + tag) % 4) for rank in ranks_of(job["members"])]
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))
        for seq in range(busy_chunks):
            for worker in workers:
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, job["in_type"], job["op"], values(rng, job))
                stim.frame(worker, data, not_before=seq * 300, gap=rng.randint(0, 20),
                           wait_seq=seq - job["range"] if seq >= job["range"] else -1, job=tag, seq=seq)
    first = stim.worker(0, port=0)
    second = stim.worker(1, port=1)
    # A worker sends its frames in the order given, so every first contribution is queued ahead
    # of the frames that wait. The second member completes both rounds late, and the next two
    # rounds age out again.
    for worker, seqs, not_before in ((first, (0, 1), 50), (second, (0, 1), 15000), (first, (2, 3), 15200)):
        for tag, job in aged.items():
            for seq in seqs:
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(4)])
                stim.frame(worker, data, not_before=not_before, job=tag, seq=seq, wait_seq=seq - 2 if seq > 1 else -1)
    for job in aged.values():
        stim.groups += [(job["group"], first["id"]), (job["group"], second["id"])]
    print(f"timeouts: the aged rounds' {len(data)}-byte frames offer {wire_rate(len(data), 1.0):.0f} Gb/s "
          f"on ports 0 and 1 in runs of {2 * len(aged)} back to back")

    # reports of the first wave fall between 4,096 and about 12,300 cycles
    stim.delay(13000)
    for _ in range(6):
        stim.read("TIMEOUT_EVENT")
        stim.write("TIMEOUT_POP", 0)
    stim.read("TIMEOUT_LOST")
    stim.read("INT_STATUS")
    stim.write("INT_STATUS", rm.INT_TIMEOUT)
    for tag in rng.sample(list(aged), 4):
        stim.read(rm.job_counter(tag, "TIMEOUTS"))
    # second wave, after the late members, while the first wave's queue still holds ten
    stim.delay(14000)
    for _ in range(20):
        stim.read("TIMEOUT_EVENT")
        stim.write("TIMEOUT_POP", 0)
    stim.read("TIMEOUT_LOST")
    stim.read("INT_STATUS")
    for tag in aged:
        stim.read(rm.job_counter(tag, "TIMEOUTS"))
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(watchdog=500000)
    stim.expect_unresolved = 0

    def post(checks, result):
        expected = {tag: busy_chunks for tag in busy}
        expected.update({tag: 2 for tag in aged})
        check_rounds(checks, result, "timeouts", expected)
        lost = [data for _, data in answers_of(result, rm.GLOBAL_REGS["TIMEOUT_LOST"])]
        events = [hex(data) for _, data in answers_of(result, rm.GLOBAL_REGS["TIMEOUT_EVENT"])]
        print(f"timeouts: TIMEOUT_LOST reads {lost}, first events {events[:8]}")
        checks.check(bool(lost) and lost[0] > 0, "timeouts: no event was lost to a full queue")

    stim.post_checks.append(post)


# ENABLE AT THE TLAST CYCLE


def test_stress_enable_edge(stim):
    """Four single-member jobs, one on each port, take a one-beat frame on every port in every
    cycle the ports are ready, so some tlast is accepted in the very cycle in which each write
    of CTRL.ENABLE takes effect. That frame must see the new value."""
    rng = stim.random
    stim.configure_engine()
    jobs = {}
    for port in ALL_PORTS:
        tag = 4 + port
        jobs[tag] = fp32_job(None, tag, members=1, count=1, out_port=port, rng_range=256, base=256 * port)
        stim.create(tag, jobs[tag])
    stim.start()
    for port in ALL_PORTS:
        tag = 4 + port
        worker = stim.worker(0, port=port)
        stim.groups.append((jobs[tag]["group"], worker["id"]))
        for seq in range(240):
            frame = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng)])
            stim.frame(worker, frame, not_before=0, job=tag, seq=seq)
    print(f"enable edge: {len(frame)}-byte frames back to back offer {wire_rate(len(frame), 1.0):.0f} Gb/s a port")
    stim.delay(60)
    stim.write("CTRL", 0)
    stim.delay(20)
    stim.write("CTRL", 1)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(axil_delay=0)

    def post(checks, result):
        segment = result["segments"][0]
        tlasts = {event[0] for event in segment["events"] if event[2] == "frame"}
        edges = [event[0] for event in segment["events"] if event[2] == "write" and event[3] == 0x8
                 and event[0] > 100]
        print(f"enable edge: writes take effect in cycles {edges}, tlast in those cycles "
              f"{[cycle in tlasts for cycle in edges]}")
        checks.check(all(cycle in tlasts for cycle in edges), "enable edge: a write met no tlast in its cycle")

    stim.post_checks.append(post)


# ROUNDS THAT COMPLETE AT ADMISSION RATE


def test_stress_round_rate(stim):
    """A single-member job on port 0 takes 240 one-beat frames back to back, so every admitted
    frame completes a round and one result is due on egress port 0 in every cycle."""
    rng = stim.random
    stim.configure_engine()
    tag = 4
    job = fp32_job(None, tag, members=1, count=1, out_port=0, rng_range=256, base=0)
    stim.create(tag, job)
    stim.start()
    worker = stim.worker(0, port=0)
    stim.groups.append((job["group"], worker["id"]))
    frames = 240
    for seq in range(frames):
        frame = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng)])
        stim.frame(worker, frame, not_before=0, job=tag, seq=seq)
    print(f"round rate: {len(frame)}-byte frames back to back offer {wire_rate(len(frame), 1.0):.0f} Gb/s on port 0")
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        check_rounds(checks, result, "round rate", {tag: frames})
        starts = sorted(seen["first"] for segment in result["segments"] for seen in segment["egress"]
                        if (fr.parse_agg(seen["bytes"]) or {}).get("flags", 0) & fr.FLAG_RESULT)
        if starts:
            print(f"round rate: {len(starts)} results from cycle {starts[0]} to {starts[-1]}, "
                  f"{len(starts) / max(starts[-1] - starts[0], 1):.2f} a cycle")

    stim.post_checks.append(post)


# LATE FRAMES OF THE PREVIOUS EPOCH


def test_stress_epoch_late(stim):
    """Job 12 changes epoch and slot range between two bursts of traffic while job 13 runs
    beside it. Copies of job 12's old-epoch contributions then arrive late, from the same
    ranks and ports, before the released slots are freed and after, so they meet held rounds
    of the previous mapping, newer rounds of the new one and freed slots."""
    rng = stim.random
    stim.configure_engine()
    changing = fp32_job(None, 12, members=4, count=64, out_port=1, rng_range=4, base=600, timeout=1)
    steady = fp32_job(None, 13, members=4, count=128, out_port=1, rng_range=4, base=620)
    stim.create(12, changing)
    stim.create(13, steady)
    stim.start()
    workers = {tag: [stim.worker(rank, port=rank) for rank in range(4)] for tag in (12, 13)}
    for tag, job in ((12, changing), (13, steady)):
        for worker in workers[tag]:
            stim.groups.append((job["group"], worker["id"]))
    old_frames = []

    def burst(tag, job, seqs, epoch):
        for seq in seqs:
            for worker in workers[tag]:
                data = fr.worker_frame(worker, ENGINE, 0, tag, epoch, seq, 0, 0,
                                       [random_fp32(rng) for _ in range(job["count"])])
                if tag == 12 and epoch == 1:
                    old_frames.append((worker["rank"], worker["port"], seq, data))
                stim.frame(worker, data, not_before=rng.randint(0, 40), gap=rng.randint(0, 10), job=tag, seq=seq,
                           wait_seq=seq - job["range"] if seq - job["range"] in seqs else -1)

    burst(12, changing, range(8), 1)
    burst(13, steady, range(8), 1)
    stim.drain()

    # the new range keeps clear of job 13, and the leaving slots stay pending for one unit
    moved = dict(changing, epoch=2, range=rng.choice([2, 3, 6, 8]), base=rng.choice([600, 602]))
    for name, value in rm.shadow_values(moved).items():
        stim.write(name, value)
    stim.command(rm.CMD_MODIFY, 12)
    stim.start()
    burst(12, moved, range(8, 16), 2)
    burst(13, steady, range(8, 16), 1)
    # Late copies stay out of the window from one to two units after the commit, in which the
    # release of the pending slots may take effect.
    ghosts = {}
    for rank, port, seq, data in rng.sample(old_frames, 20):
        ghost = ghosts.setdefault(rank, stim.worker(rank, port=port))
        late = fr.worker_frame(ghost, ENGINE, 0, 12, 1, seq, 0, 0, fr.unpack_elements(0, data[-256:], 64))
        not_before = rng.choice([rng.randint(100, 3500), rng.randint(8800, 11000)])
        stim.frame(ghost, late, not_before=not_before, job=12, seq=seq)
    for ghost in ghosts.values():
        ghost_frames = [frame for frame in stim.frames if frame["worker"] == ghost["id"]]
        ghost_frames.sort(key=lambda frame: frame["not_before"])
        for frame in ghost_frames:
            stim.frames.remove(frame)
        stim.frames += ghost_frames
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=15, watchdog=400000)

    def post(checks, result):
        check_rounds(checks, result, "epoch late", {12: 16, 13: 16})
        replies = Counter()
        for model in result["models"]:
            for item in model.egress:
                fields = fr.parse_agg(item["bytes"]) or {}
                if item["kind"] == "nack":
                    replies[f"nack {fields.get('reason')}"] += 1
                elif item["kind"] == "replay":
                    replies["replay"] += 1
        print(f"epoch late: range {moved['range']} base {moved['base']}, replies to late copies {dict(replies)}")
        checks.check(len(replies) >= 2, "epoch late: the late copies met only one kind of answer")

    stim.post_checks.append(post)


# RESULT BACKLOG CUT BY A TEARDOWN OR A RESET


def backlog_traffic(stim, tags, frames, epoch=1):
    """Single-member jobs, one per port, each taking one-beat frames back to back, so their
    results queue up behind the egress ports."""
    rng = stim.random
    jobs = {}
    for index, tag in enumerate(tags):
        jobs[tag] = fp32_job(None, tag, members=1, count=2, out_port=index, rng_range=256, base=256 * index,
                             epoch=epoch, group=0x200 + tag)
        stim.create(tag, jobs[tag])
    stim.start()
    for index, tag in enumerate(tags):
        worker = stim.worker(0, port=index)
        stim.groups.append((jobs[tag]["group"], worker["id"]))
        for seq in range(frames):
            frame = fr.worker_frame(worker, ENGINE, 0, tag, epoch, seq, 0, 0, [random_fp32(rng) for _ in range(2)])
            stim.frame(worker, frame, not_before=0, job=tag, seq=seq)
    return jobs


def test_stress_teardown_backlog(stim):
    """Two single-member jobs build a backlog of results on ports 0 and 1, which heavy egress
    backpressure holds. After their last frame has been decided, and while dozens of their
    results still wait, both are torn down and new jobs take the same slots and ports at once."""
    stim.configure_engine()
    backlog_traffic(stim, (20, 21), 200)
    # Two ports at one frame a cycle in total take about 400 cycles, and the last decision may
    # come 64 cycles after the admission of the last frame.
    stim.delay(600)
    for tag in (20, 21):
        stim.command(rm.CMD_TEARDOWN, tag)
    stim.ops.append(("P", rm.GLOBAL_REGS["JOB_DOWN_LO"], 3 << 20, 0))
    backlog_traffic(stim, (22, 23), 120, epoch=7)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=80, watchdog=300000)

    def post(checks, result):
        seen = Counter(fr.parse_agg(frame["bytes"])["job"] for segment in result["segments"]
                       for frame in segment["egress"] if fr.parse_agg(frame["bytes"]))
        discarded = sum(1 for model in result["models"] for item in model.egress
                        if item["optional"] and fr.parse_agg(item["bytes"])["job"] in (20, 21))
        print(f"teardown backlog: results seen by job {dict(sorted(seen.items()))}, {discarded} of the old jobs "
              "optional")
        check_rounds(checks, result, "teardown backlog", {22: 120, 23: 120})
        checks.check(seen[20] + seen[21] < 400, "teardown backlog: the teardown met no waiting result")

    stim.post_checks.append(post)


def test_stress_reset_backlog(stim):
    """Two single-member jobs build a backlog of results on ports 0 and 1, and a reset cuts
    it. The same jobs are then created again on the same slots with new data."""
    stim.configure_engine()
    backlog_traffic(stim, (20, 21), 200)
    stim.delay(330)
    stim.reset(3)
    stim.read("CMD_STATUS")
    stim.configure_engine()
    backlog_traffic(stim, (20, 21), 120)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=5, watchdog=300000)

    def post(checks, result):
        checks.check(len(result["segments"]) == 2, f"reset backlog: {len(result['segments'])} segments")
        first = result["segments"][0]
        print(f"reset backlog: {len(first['egress'])} results before the reset, "
              f"{len(result['segments'][-1]['egress'])} after")
        checks.check(len(first["egress"]) < 400, "reset backlog: the reset met no waiting result")
        done = Counter(fr.parse_agg(item["bytes"])["job"] for item in result["models"][-1].egress
                       if item["kind"] == "result")
        checks.check(done[20] == 120 and done[21] == 120, f"reset backlog: {dict(done)} rounds after the reset")

    stim.post_checks.append(post)


# FORMAT CHANGE UNDER HELD ROUNDS


def test_stress_format_change(stim):
    """Two jobs change count, output type, scale and operation with a new epoch while rounds
    of the old epoch are held. Late copies of old-epoch contributions then ask for replays of
    those rounds, and new-epoch rounds run in the other copies of the same slots."""
    rng = stim.random
    stim.configure_engine()
    before = {
        14: fp32_job(None, 14, members=3, count=64, out_port=2, rng_range=4, base=640, op=fr.OP_EXACT, scale=4),
        15: fp32_job(None, 15, members=3, count=100, out_port=3, rng_range=4, base=644),
    }
    after = {
        14: dict(before[14], epoch=2, count=32, out_type=fr.TYPE_BF16, scale=9),
        15: dict(before[15], epoch=2, op=fr.OP_MAX, out_type=fr.TYPE_FP16),
    }
    for tag, job in before.items():
        stim.create(tag, job)
    stim.start()
    workers = {tag: [stim.worker(rank, port=(rank + tag) % 4) for rank in range(3)] for tag in before}
    ghosts = {tag: [stim.worker(rank, port=(rank + tag + 1) % 4) for rank in range(3)] for tag in before}
    for tag, job in before.items():
        for worker in workers[tag] + ghosts[tag]:
            stim.groups.append((job["group"], worker["id"]))
    sent = {}
    for tag, job in before.items():
        for seq in range(4):
            for worker in workers[tag]:
                data = [random_fp32(rng) for _ in range(job["count"])]
                sent[(tag, seq, worker["rank"])] = data
                stim.frame(worker, fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, job["op"], data),
                           not_before=rng.randint(0, 30), gap=rng.randint(0, 10), job=tag, seq=seq)
    stim.drain()

    for tag, job in after.items():
        for name, value in rm.shadow_values(job).items():
            stim.write(name, value)
        stim.command(rm.CMD_MODIFY, tag)
    stim.start()
    for tag, job in after.items():
        for seq in range(4, 8):
            for worker in workers[tag]:
                data = fr.worker_frame(worker, ENGINE, 0, tag, 2, seq, 0, job["op"],
                                       [random_fp32(rng) for _ in range(job["count"])])
                stim.frame(worker, data, not_before=rng.randint(200, 260), gap=rng.randint(0, 10), job=tag, seq=seq)
        # late copies of old rounds, before and after the new rounds complete
        for ghost in ghosts[tag]:
            for seq in rng.sample(range(4), 3):
                data = fr.worker_frame(ghost, ENGINE, 0, tag, 1, seq, 0, before[tag]["op"],
                                       sent[(tag, seq, ghost["rank"])])
                stim.frame(ghost, data, not_before=rng.choice([20, 60, 400, 900]), job=tag, seq=seq)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=10)

    def post(checks, result):
        check_rounds(checks, result, "format change", {14: 8, 15: 8})
        replays = [fr.parse_agg(seen["bytes"]) for segment in result["segments"] for seen in segment["egress"]
                   if (fr.parse_agg(seen["bytes"]) or {}).get("flags", 0) & fr.FLAG_REPLAY]
        print(f"format change: replays seen (job, seq, type, op, count) "
              f"{sorted((item['job'], item['seq'], item['type'], item['op'], item['count']) for item in replays)}")
        checks.check(bool(replays), "format change: no replay seen")

    stim.post_checks.append(post)


# REPLAYS BESIDE A RESULT BACKLOG


def test_stress_backlog_replays(stim):
    """Single-member jobs on all four ports complete a round with every frame, so results
    queue behind the ports, and most frames arrive twice within 80 cycles. The copies meet
    their rounds before and after result-ready, while the result waits, and after the
    next round of the slot has freed the copy."""
    rng = stim.random
    stim.configure_engine()
    jobs = {}
    for index, tag in enumerate((30, 31, 32, 33)):
        in_type, op, out_type = random_format(rng)
        jobs[tag] = typed_job(tag, in_type, op, out_type, rng.choice([1, 8, 30]), index, base=16 * index)
        jobs[tag].update(range=16, members=1 << rng.randint(0, 63), scale=3 if op == fr.OP_EXACT else 0)
        stim.create(tag, jobs[tag])
    stim.start()
    chunks = 60
    for index, (tag, job) in enumerate(jobs.items()):
        worker = stim.worker(ranks_of(job["members"])[0], port=index)
        stim.groups.append((job["group"], worker["id"]))
        for seq in range(chunks):
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, job["in_type"], job["op"], values(rng, job))
            stim.frame(worker, data, not_before=0, job=tag, seq=seq, wait_seq=seq - 16 if seq >= 16 else -1,
                       dup_delay=rng.randint(0, 80) if rng.random() < 0.7 else -1)
    stim.drain()
    stim.final_reads()
    # Light backpressure turns off the latency rules, whose failure on this kind of traffic
    # stress_round_rate shows.
    stim.plusargs.update(bp=5, watchdog=300000)

    def post(checks, result):
        check_rounds(checks, result, "backlog replays", {tag: chunks for tag in jobs})
        kinds = model_kinds(result)
        optional = model_kinds(result, optional_only=True)
        print(f"backlog replays: model frames {dict(kinds)}, optional {dict(optional)}")
        checks.check(kinds["replay"] > 0, "backlog replays: no replay predicted")

    stim.post_checks.append(post)


# UDP_PORT AT THE TLAST CYCLE


def test_stress_udp_port_edge(stim):
    """Four two-member jobs, one on each port, take the first member's one-beat frames back
    to back while UDP_PORT is changed and changed back, so some tlast meets the effect cycle
    of each write. The second members then complete every round whose first frame was taken,
    after UDP_PORT is restored, so no result is built while the port differs."""
    rng = stim.random
    stim.configure_engine()
    jobs = {}
    for port in ALL_PORTS:
        tag = 24 + port
        jobs[tag] = fp32_job(None, tag, members=2, count=1, out_port=port, rng_range=256, base=256 * port)
        stim.create(tag, jobs[tag])
    stim.start()
    frames = 160
    second = {}
    for port in ALL_PORTS:
        tag = 24 + port
        first = stim.worker(0, port=port)
        second[tag] = stim.worker(1, port=port)
        stim.groups += [(jobs[tag]["group"], first["id"]), (jobs[tag]["group"], second[tag]["id"])]
        for seq in range(frames):
            stim.frame(first, fr.worker_frame(first, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng)]),
                       not_before=0, job=tag, seq=seq)
    size = frame_bytes(stim, len(stim.frames) - 1)
    print(f"udp port edge: {size}-byte frames back to back offer {wire_rate(size, 1.0):.0f} Gb/s a port")
    stim.delay(60)
    stim.write("UDP_PORT", ENGINE["udp_port"] + 1)
    stim.delay(20)
    stim.write("UDP_PORT", ENGINE["udp_port"])
    stim.drain()
    stim.start()
    for tag in jobs:
        for seq in range(frames):
            stim.frame(second[tag], fr.worker_frame(second[tag], ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng)]),
                       not_before=0, job=tag, seq=seq)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(axil_delay=0)

    def post(checks, result):
        segment = result["segments"][0]
        tlasts = {event[0] for event in segment["events"] if event[2] == "frame"}
        edges = [event[0] for event in segment["events"] if event[2] == "write" and event[3] == 0xC
                 and event[0] > 100]
        print(f"udp port edge: writes take effect in cycles {edges}, tlast in those cycles "
              f"{[cycle in tlasts for cycle in edges]}")
        checks.check(len(edges) == 2 and all(cycle in tlasts for cycle in edges),
                     "udp port edge: a write met no tlast in its cycle")

    stim.post_checks.append(post)


# OVERSIZE FRAMES AT FULL RATE


def test_stress_oversize(stim):
    """Every port carries frames far longer than 17 beats, with good or broken headers, between
    the contributions of two jobs. An oversize frame is taken at full rate and never blocks its
    port, so with buffers that never fill no port may hold tready low at all."""
    rng = stim.random
    stim.configure_engine()
    jobs = {tag: fp32_job(None, tag, members=4, count=96, out_port=tag % 4, rng_range=4, base=8 * tag)
            for tag in (34, 35)}
    for tag, job in jobs.items():
        stim.create(tag, job)
    stim.start()
    long_beats = 0
    for port in ALL_PORTS:
        workers = {tag: stim.worker(port, port=port, ipv6=port % 2) for tag in jobs}
        spoiler = stim.worker(port, port=port, vlan=0x0800 + port)
        for tag, job in jobs.items():
            stim.groups.append((job["group"], workers[tag]["id"]))
        for seq in range(6):
            for tag in jobs:
                data = fr.worker_frame(workers[tag], ENGINE, 0, tag, 1, seq, 0, 0,
                                       [random_fp32(rng) for _ in range(96)])
                stim.frame(workers[tag], data, not_before=400 * seq + rng.randint(0, 40), job=tag, seq=seq)
            good = fr.worker_frame(spoiler, ENGINE, 0, 34, 1, 900 + seq, 0, 0, [random_fp32(rng) for _ in range(8)])
            beats = rng.choice([18, 30, 64, 65, 200])
            long_beats += beats
            body = good if rng.random() < 0.6 else good[:16] + b"\x88\xb5" + good[18:]
            stim.frame(spoiler, body + bytes(rng.getrandbits(8) for _ in range(128 * beats - len(body) - rng.randint(0, 100))),
                       not_before=400 * seq + 100 + rng.randint(0, 100))
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        check_rounds(checks, result, "oversize", {tag: 6 for tag in jobs})
        stalls = {port: figures["ready_low"] for port, figures in result["tail"].get("ports", {}).items()}
        oversize = [model.drops[port][3] for model in result["models"] for port in ALL_PORTS]
        print(f"oversize: {long_beats} beats of long frames, OVERSIZE drops by port {oversize}, "
              f"cycles with tready low by port {stalls}")
        checks.check(sum(oversize) == 24, f"oversize: {sum(oversize)} of 24 long frames counted OVERSIZE")
        checks.check(not any(stalls.values()), f"oversize: tready fell on ports {stalls}")

    stim.post_checks.append(post)


def test_stress_oversize_short(stim):
    """A two-member job on ports 0 and 1 sends three chunks, and between the first two port 0
    takes one 32-beat frame whose headers are good but whose count needs one beat. It is
    dropped as OVERSIZE, and the later rounds must stay bit-exact."""
    rng = stim.random
    stim.configure_engine()
    tag = 34
    job = fp32_job(None, tag, members=2, count=96, out_port=0, rng_range=4, base=0)
    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=rank) for rank in range(2)]
    spoiler = stim.worker(0, port=0)
    for worker in workers:
        stim.groups.append((job["group"], worker["id"]))
    for seq in range(3):
        for worker in workers:
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(96)])
            stim.frame(worker, data, not_before=400 * seq, job=tag, seq=seq)
    good = fr.worker_frame(spoiler, ENGINE, 0, tag, 1, 900, 0, 0, [random_fp32(rng) for _ in range(8)])
    stim.frame(spoiler, good + bytes(rng.getrandbits(8) for _ in range(128 * 32 - len(good))), not_before=200)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        check_rounds(checks, result, "oversize short", {tag: 3})

    stim.post_checks.append(post)


def test_stress_long_drops(stim):
    """Long frames with good headers dropped for the reasons checked ahead of OVERSIZE: a
    40-beat frame on port 1 while the engine is off (DISABLED), then a 40-beat frame on port
    0 with a tkeep hole in beat 3 (TKEEP). Rounds of a job on both ports follow."""
    rng = stim.random
    stim.configure_engine()
    tag = 36
    job = fp32_job(None, tag, members=2, count=96, out_port=2, rng_range=4, base=40)
    stim.create(tag, job)
    workers = [stim.worker(rank, port=rank) for rank in range(2)]
    spoilers = [stim.worker(rank, port=rank) for rank in range(2)]
    for worker in workers:
        stim.groups.append((job["group"], worker["id"]))

    def chunks(seqs):
        for seq in seqs:
            for worker in workers:
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(96)])
                stim.frame(worker, data, not_before=300 * (seq % 2), job=tag, seq=seq)

    def long_frame(spoiler, hole):
        good = fr.worker_frame(spoiler, ENGINE, 0, tag, 1, 900, 0, 0, [random_fp32(rng) for _ in range(8)])
        beats = fr.split_beats(good + bytes(rng.getrandbits(8) for _ in range(128 * 40 - len(good))))
        if hole:
            beats[3] = (beats[3][0], beats[3][1] & ~0x10)
        stim.frame(spoiler, b"", not_before=10, beats=beats)

    stim.start()
    chunks([0])
    stim.drain()
    stim.write("CTRL", 0)
    stim.start()
    long_frame(spoilers[1], hole=False)
    stim.drain()
    stim.write("CTRL", 1)
    stim.start()
    long_frame(spoilers[0], hole=True)
    stim.drain()
    stim.start()
    chunks([1, 2])
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        check_rounds(checks, result, "long drops", {tag: 3})
        model = result["models"][-1]
        print(f"long drops: TKEEP on port 0 {model.drops[0][2]}, DISABLED on port 1 {model.drops[1][1]}")

    stim.post_checks.append(post)


# BAD FRAMES OF EVERY REASON BETWEEN CONTRIBUTIONS


def bad_variant(rng, data):
    """A broken copy of a good frame as a list of beats, no longer than 31 beats."""
    ip, udp, agg, ipv6, _ = fr.header_offsets(data)
    frame = bytearray(data)
    pick = rng.randrange(10)
    if pick == 0:
        return fr.split_beats(bytes(frame[:rng.randint(20, len(frame) - 1)]))
    if pick == 1:
        return fr.split_beats(bytes(frame) + bytes(rng.getrandbits(8) for _ in range(rng.randint(1, 1500))))
    if pick == 2:
        beats = fr.split_beats(bytes(frame))
        index = rng.randrange(len(beats))
        data_beat, keep = beats[index]
        beats[index] = (data_beat, keep & ~(1 << rng.randrange(max(keep.bit_length() - 1, 1))))
        return beats
    if pick == 3 and not ipv6:
        frame[ip + 10] ^= 0x40
    elif pick == 4:
        frame[udp + 3] ^= 0x02
    elif pick == 5:
        frame[agg + rng.choice([0, 6, 7])] = rng.choice([0x02, 0x77, 0x99, 0xFF])
    elif pick == 6:
        frame[-1] ^= 0x10
    elif pick == 7:
        frame += bytes(128 * rng.randint(18, 31) - len(frame))
    elif pick == 8:
        beats = fr.split_beats(bytes(frame))
        beats[-1] = (beats[-1][0], 0)
        return beats
    else:
        frame[ip if ipv6 else ip + 9] ^= 0x20
    return fr.split_beats(bytes(frame))


def test_stress_bad_mix(stim):
    """Three jobs with one member on each port run while every port also takes broken frames
    of every drop reason and of 1 to 31 beats, with beat gaps inside frames, so each drop path
    releases its buffer space between good frames."""
    rng = stim.random
    stim.configure_engine()
    formats = {37: (fr.TYPE_FP32, fr.OP_SUM, fr.TYPE_FP32, rng.choice([33, 100, 512])),
               38: (fr.TYPE_BF16, fr.OP_SUM, fr.TYPE_BF16, 512),
               39: (fr.TYPE_INT32, fr.OP_MAX, fr.TYPE_INT32, 33)}
    jobs = {}
    for index, (tag, (in_type, op, out_type, count)) in enumerate(formats.items()):
        jobs[tag] = typed_job(tag, in_type, op, out_type, count, index, base=60 + 8 * index)
        jobs[tag].update(range=4, members=0b1111)
        stim.create(tag, jobs[tag])
    stim.start()
    chunks = 10
    for port in ALL_PORTS:
        workers = {tag: stim.worker(port, port=port, ipv6=rng.random() < 0.4,
                                    vlan=0x0900 + port if rng.random() < 0.4 else None) for tag in jobs}
        breaker = stim.worker(port, port=port, ipv6=port % 2, vlan=0x0A00 if port > 1 else None)
        for tag, job in jobs.items():
            stim.groups.append((job["group"], workers[tag]["id"]))
            for seq in range(chunks):
                data = fr.worker_frame(workers[tag], ENGINE, 0, tag, 1, seq, job["in_type"], job["op"],
                                       values(rng, job))
                stim.frame(workers[tag], data, not_before=rng.randint(0, 100), gap=rng.randint(0, 60), job=tag,
                           seq=seq, wait_seq=seq - 4 if seq >= 4 else -1, retx_timeout=3000, retx_max=3)
        for _ in range(40):
            tag = rng.choice(list(jobs))
            good = fr.worker_frame(breaker, ENGINE, 0, tag, 1, rng.randint(0, chunks), jobs[tag]["in_type"],
                                   jobs[tag]["op"], values(rng, jobs[tag]))
            stim.frame(breaker, b"", not_before=rng.randint(0, 200), gap=rng.randint(0, 40),
                       beats=bad_variant(rng, good))
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(beat_gap=5, bp=10, watchdog=400000)

    def post(checks, result):
        check_rounds(checks, result, "bad mix", {tag: chunks for tag in jobs})
        for model in result["models"]:
            print("bad mix: drops by port and reason " + "; ".join(
                f"port {port} {model.drops[port][1:]}" for port in ALL_PORTS))

    stim.post_checks.append(post)


TESTS = {
    "stress_mix_1": test_stress_mix,
    "stress_mix_2": test_stress_mix,
    "stress_duplicates": test_stress_duplicates,
    "stress_sequence_map": test_stress_sequence_map,
    "stress_reconfig_running": test_stress_reconfig_running,
    "stress_resets": test_stress_resets,
    "stress_replay_reuse": test_stress_replay_reuse,
    "stress_overwrite_race": test_stress_overwrite_race,
    "stress_teardown_reuse": test_stress_teardown_reuse,
    "stress_same_cycle": test_stress_same_cycle,
    "stress_group_order": test_stress_group_order,
    "stress_ingress_mix": test_stress_ingress_mix,
    "stress_line_pace": test_stress_line_pace,
    "stress_csr_traffic": test_stress_csr_traffic,
    "stress_timeouts": test_stress_timeouts,
    "stress_enable_edge": test_stress_enable_edge,
    "stress_round_rate": test_stress_round_rate,
    "stress_epoch_late": test_stress_epoch_late,
    "stress_teardown_backlog": test_stress_teardown_backlog,
    "stress_reset_backlog": test_stress_reset_backlog,
    "stress_format_change": test_stress_format_change,
    "stress_backlog_replays": test_stress_backlog_replays,
    "stress_udp_port_edge": test_stress_udp_port_edge,
    "stress_oversize": test_stress_oversize,
    "stress_oversize_short": test_stress_oversize_short,
    "stress_long_drops": test_stress_long_drops,
    "stress_bad_mix": test_stress_bad_mix,
}
