from collections import Counter

import frames as fr
import regmap as rm
from run import ENGINE, fp32_job
from tests_burst import parent_answer, typed_job, values

FLOATS = (fr.TYPE_FP32, fr.TYPE_BF16, fr.TYPE_FP16)
TRAFFIC_JOBS = 10
OTHER_TAGS = range(20, 44)


def random_format(rng):
    """(input type, operation, output type) of a valid entry."""
    op = rng.choice([fr.OP_SUM, fr.OP_MIN, fr.OP_MAX, fr.OP_EXACT])
    if op != fr.OP_EXACT and rng.random() < 0.2:
        return fr.TYPE_INT32, op, fr.TYPE_INT32
    in_type = rng.choice(FLOATS)
    out = FLOATS + ((fr.TYPE_FIX32,) if op == fr.OP_EXACT else ())
    return in_type, op, rng.choice(out)


def random_commits(stim, count):
    """Commits, loads and bad commands on jobs that carry no traffic, with slots above 600."""
    rng = stim.random
    live = {}
    for _ in range(count):
        stim.delay(rng.randint(0, 150))
        pick = rng.random()
        free = [tag for tag in OTHER_TAGS if tag not in live]
        if pick < 0.35 or not live:
            tag = rng.choice(free) if rng.random() < 0.9 or not live else rng.choice(list(live))
            size = rng.choice([1, 2, 4, 8, 16])
            base = rng.randint(600, 1030 - size) if rng.random() < 0.95 else rng.randint(0, 100)
            entry = fp32_job(None, tag, members=rng.randint(1, 8), count=rng.choice([16, 128, 512]),
                             out_port=rng.randint(0, 3), rng_range=size, base=base, timeout=rng.choice([0, 1, 0xFFFF]),
                             group=0x400 + tag)
            for name, value in rm.shadow_values(entry).items():
                stim.write(name, value)
            stim.command(rm.CMD_CREATE, tag)
            live.setdefault(tag, entry)
        elif pick < 0.6:
            tag = rng.choice(list(live))
            entry = dict(live[tag], epoch=(live[tag]["epoch"] + rng.choice([1, 1, 1, 0])) & 0xFFFF,
                         members=rng.randint(1, 0xFF))
            if rng.random() < 0.4:
                entry.update(base=rng.randint(600, 1000), range=rng.choice([1, 4, 8]))
            for name, value in rm.shadow_values(entry).items():
                stim.write(name, value)
            stim.command(rm.CMD_MODIFY, tag)
            live[tag] = entry
        elif pick < 0.8:
            tag = rng.choice(list(live))
            stim.command(rm.CMD_TEARDOWN, tag)
            name = "JOB_DOWN_LO" if tag < 32 else "JOB_DOWN_HI"
            stim.ops.append(("P", rm.GLOBAL_REGS[name], 1 << tag % 32, 0))
            live.pop(tag)
        elif pick < 0.9:
            stim.command(rm.CMD_LOAD, rng.choice(list(OTHER_TAGS)))
        else:
            stim.write("CMD", rng.choice([0, 5, 7]) | rng.choice(list(OTHER_TAGS)) << 16)
            stim.ops.append(("P", rm.GLOBAL_REGS["CMD_STATUS"], 0x80000000, 0))


def test_soak(stim):
    """Ten jobs of random format, size and role on all four ports over lossy links, with egress
    backpressure and random commits on other jobs."""
    rng = stim.random
    stim.configure_engine()
    jobs = {}
    base = 0
    parents = {}
    for tag in range(TRAFFIC_JOBS):
        in_type, op, out_type = random_format(rng)
        inner = rng.random() < 0.3
        parent = None
        if inner:
            parent = parents[tag] = stim.worker(50 + tag, port=rng.randint(0, 3))
        job = typed_job(tag, in_type, op, out_type, rng.choice([8, 32, 100, 256, 512]), rng.randint(0, 3),
                        inner=inner, parent=parent, base=base)
        job.update(range=rng.randint(2, 6), members=(1 << rng.randint(2, 5)) - 1,
                   scale=rng.randint(0, 8) if op == fr.OP_EXACT else 0)
        base += job["range"] + rng.randint(0, 20)
        jobs[tag] = job
        stim.create(tag, job)
    stim.start()

    chunk_counts = {}
    for tag, job in jobs.items():
        ranks = [rank for rank in range(64) if job["members"] >> rank & 1]
        workers = [stim.worker(rank, port=rng.randint(0, 3), ipv6=rng.random() < 0.3,
                               vlan=0x0500 + tag if rng.random() < 0.2 else None) for rank in ranks]
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))
        chunks = chunk_counts[tag] = rng.randint(5, 9)
        for seq in range(chunks):
            for worker in workers:
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, job["in_type"], job["op"], values(rng, job))
                stim.frame(worker, data, not_before=rng.randint(20, 400), gap=rng.randint(0, 40),
                           wait_seq=seq - job["range"] if seq >= job["range"] else -1, job=tag, seq=seq,
                           drop_mask=1 if rng.random() < 0.08 else 0,
                           dup_delay=rng.choice([5, 60, 400]) if rng.random() < 0.08 else -1,
                           retx_timeout=2500, retx_max=5)
            if job.get("inner"):
                parent_answer(stim, parents[tag], tag, job, seq)
    random_commits(stim, 40)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(bp=25, result_drop=40, gap=10, watchdog=300000)

    def post(checks, result):
        done = Counter()
        for model in result["models"]:
            for item in model.egress:
                if item["kind"] == "result":
                    done[fr.parse_agg(item["bytes"])["job"]] += 1
        for tag, job in jobs.items():
            kind = "inner" if job.get("inner") else "root"
            print(f"soak: job {tag} {kind} type {job['in_type']} op {job['op']} out {job['out_type']} "
                  f"count {job['count']} members {bin(job['members']).count('1')} range {job['range']}: "
                  f"{done[tag]} of {chunk_counts[tag]} rounds")
            checks.check(done[tag] == chunk_counts[tag], f"soak: job {tag} completed {done[tag]} of "
                         f"{chunk_counts[tag]} rounds in the model")
        kinds = Counter(item["kind"] for model in result["models"] for item in model.egress)
        print(f"soak: model frames {dict(kinds)}")
        codes = Counter(code for model in result["models"] for _, opcode, job, code in model.cmd_results
                        if job in OTHER_TAGS)
        print(f"soak: command results {dict(sorted(codes.items()))}")
        checks.check(kinds["replay"] > 0, "soak: no replay")
        checks.check(len({job["out_port"] for job in jobs.values()}) == 4 or
                     len({worker["port"] for worker in stim.workers}) == 4, "soak: not every port used")

    stim.post_checks.append(post)


TESTS = {"soak_1": test_soak, "soak_2": test_soak, "soak_3": test_soak}
