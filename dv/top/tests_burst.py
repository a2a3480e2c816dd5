from collections import Counter

import frames as fr
from run import ENGINE, fp32_job, random_fp32

BURST_PORT = 2
BURSTS = 4
BURST_SPACING = 700
BURST_SPREAD = 40
NACKED_INNER = 12

# tag: input type, operation, output type, count, inner node
BURST_JOBS = {
    0: (fr.TYPE_FP32, fr.OP_SUM, fr.TYPE_FP32, 512, 0),
    1: (fr.TYPE_BF16, fr.OP_SUM, fr.TYPE_BF16, 512, 0),
    2: (fr.TYPE_FP16, fr.OP_SUM, fr.TYPE_FP16, 200, 0),
    3: (fr.TYPE_INT32, fr.OP_SUM, fr.TYPE_INT32, 64, 0),
    4: (fr.TYPE_INT32, fr.OP_MIN, fr.TYPE_INT32, 30, 0),
    5: (fr.TYPE_INT32, fr.OP_MAX, fr.TYPE_INT32, 100, 0),
    6: (fr.TYPE_FP32, fr.OP_MIN, fr.TYPE_FP32, 16, 0),
    7: (fr.TYPE_FP32, fr.OP_MAX, fr.TYPE_FP32, 250, 0),
    8: (fr.TYPE_FP32, fr.OP_EXACT, fr.TYPE_FIX32, 128, 0),
    9: (fr.TYPE_BF16, fr.OP_EXACT, fr.TYPE_FP32, 300, 0),
    10: (fr.TYPE_FP16, fr.OP_EXACT, fr.TYPE_FP16, 64, 0),
    11: (fr.TYPE_BF16, fr.OP_SUM, fr.TYPE_FP32, 8, 0),
    12: (fr.TYPE_FP32, fr.OP_SUM, fr.TYPE_BF16, 400, 1),
    13: (fr.TYPE_FP16, fr.OP_MAX, fr.TYPE_FP16, 48, 1),
}

# ingress port of the completing contribution, largest frames first on each port
COMPLETER_PORT = {0: 0, 1: 1, 7: 3, 12: 2, 9: 1, 2: 3, 5: 0, 8: 2, 3: 3, 10: 1, 13: 0, 4: 3, 6: 1, 11: 0}


# VALUES


def random_value(rng, elem_type, op=fr.OP_SUM):
    if elem_type == fr.TYPE_FP32:
        if op == fr.OP_EXACT:
            return rng.getrandbits(1) << 31 | rng.randint(110, 138) << 23 | rng.getrandbits(23)
        return random_fp32(rng)
    if elem_type == fr.TYPE_BF16:
        if op == fr.OP_EXACT:
            return rng.getrandbits(1) << 15 | rng.randint(110, 138) << 7 | rng.getrandbits(7)
        return random_fp32(rng) >> 16
    if elem_type == fr.TYPE_FP16:
        if rng.random() < 0.02 and op != fr.OP_EXACT:
            return rng.choice([0x7C00, 0xFC00, 0x7E00, 0x8000, 0x0001, 0x7BFF])
        return rng.getrandbits(1) << 15 | rng.randint(1, 22 if op == fr.OP_EXACT else 30) << 10 | rng.getrandbits(10)
    return rng.getrandbits(32)


def values(rng, job, count=None):
    return [random_value(rng, job["in_type"], job["op"]) for _ in range(count or job["count"])]


def typed_job(tag, in_type, op, out_type, count, out_port, inner=0, parent=None, **extra):
    job = fp32_job(None, tag, members=2, count=count, out_port=out_port, rng_range=2, in_type=in_type, op=op,
                   out_type=out_type, scale=6 if op == fr.OP_EXACT else 0, ipv6=tag % 3 == 1, vlan=tag % 4 == 2,
                   tci=0x2000 + tag, quantum=512 + 256 * (tag % 5))
    if job["ipv6"]:
        job["grp_ip"] = 0xFF0E0000000000000000000000000100 + tag
    if inner:
        job.update(inner=1, parent_tag=tag, parent_rank=20 + tag, parent_port=parent["tuser"], parent_epoch=5,
                   par_mac=0x02CC00000000 + tag, par_ip=0x0A0000F0 + tag, par_udp=7400 + tag)
    job.update(extra)
    return job


def parent_answer(stim, parent, tag, job, seq, partials=1):
    """The parent switch answers the partial of seq with a result in the job's output type, once
    that many partials and resend-ups of seq have reached it."""
    out_type = fr.TYPE_FIX32 if job["op"] == fr.OP_EXACT else job["out_type"]
    data = [random_value(stim.random, out_type) for _ in range(job["count"])]
    answer = fr.worker_frame(parent, ENGINE, fr.FLAG_RESULT, tag, job["parent_epoch"], seq, out_type, job["op"], data)
    stim.frame(parent, answer, not_before=0, job=tag, seq=seq, wait_seq=seq, wait_partials=partials)


# BURST


def burst_stimulus(stim):
    """Fourteen jobs of mixed types complete together in each burst, all sending on one port.
    Replays, resend-ups and NACKs for that port are requested in the same cycles."""
    rng = stim.random
    stim.configure_engine()
    parents = {tag: stim.worker(20 + tag, port=0) for tag, spec in BURST_JOBS.items() if spec[4]}
    nacker = stim.worker(40, port=0)
    jobs = {}
    for tag, (in_type, op, out_type, count, inner) in BURST_JOBS.items():
        jobs[tag] = typed_job(tag, in_type, op, out_type, count, BURST_PORT, inner, parents.get(tag))
        stim.create(tag, jobs[tag])
    stale = fp32_job(None, 20, members=3, count=4, out_port=1, rng_range=2, epoch=7)
    stim.create(20, stale)
    stim.start()

    first = {tag: stim.worker(0, port=BURST_PORT, ipv6=tag % 2, vlan=0x0300 + tag if tag % 5 == 0 else None)
             for tag in jobs}
    last = {tag: stim.worker(1, port=COMPLETER_PORT[tag], ipv6=tag % 3 == 0) for tag in jobs}
    stranger = stim.worker(2, port=BURST_PORT, vlan=0x0044)
    stranger_v6 = stim.worker(1, port=BURST_PORT, ipv6=1)
    for tag, job in jobs.items():
        stim.groups += [(job["group"], first[tag]["id"]), (job["group"], last[tag]["id"])]

    # The parents answer a partial only after its resend-up, so each inner round stays
    # partial-sent until the next burst asks for it again.
    def resend_up(tag, seq, not_before):
        if tag == NACKED_INNER:
            data = fr.worker_frame(nacker, ENGINE, fr.FLAG_NACK, tag, jobs[tag]["parent_epoch"], seq, 0, 0, [],
                                   reason=fr.NACK_STALE_EPOCH)
            stim.frame(nacker, data, not_before=not_before, job=tag, seq=seq)
        else:
            stim.frame(first[tag], sent[(first[tag]["id"], seq)], not_before=not_before, job=tag, seq=seq)

    sent = {}
    order = sorted(jobs, key=lambda tag: list(COMPLETER_PORT).index(tag))
    for burst in range(BURSTS):
        start = 200 + BURST_SPACING * burst
        for tag in order:
            job = jobs[tag]
            wait = burst - job["range"] if burst >= job["range"] else -1
            for worker, not_before in ((first[tag], start - 150), (last[tag], start)):
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, burst, job["in_type"], job["op"], values(rng, job))
                sent[(worker["id"], burst)] = data
                stim.frame(worker, data, not_before=not_before, job=tag, seq=burst, wait_seq=wait)
            if job.get("inner"):
                parent_answer(stim, parents[tag], tag, job, burst, partials=2)

        # replays of the small jobs' previous rounds, resend-ups of the inner jobs' previous
        # partials, and NACKs, all answered on the burst port
        if burst > 0:
            for tag in (3, 4, 6, 11):
                stim.frame(first[tag], sent[(first[tag]["id"], burst - 1)], not_before=start + 2, job=tag,
                           seq=burst - 1)
            for tag in parents:
                resend_up(tag, burst - 1, start + 2)
        for index in range(4):
            who = stranger if index % 2 else stranger_v6
            data = fr.worker_frame(who, ENGINE, 0, 50 + index, 1, 9, fr.TYPE_FP32, fr.OP_SUM,
                                   [random_fp32(rng) for _ in range(4)])
            stim.frame(who, data, not_before=start + 4, job=50 + index, seq=9)
        data = fr.worker_frame(stranger, ENGINE, 0, 20, 6, 100 + burst, fr.TYPE_FP32, fr.OP_SUM,
                               [random_fp32(rng) for _ in range(4)])
        stim.frame(stranger, data, not_before=start + 6, job=20, seq=100 + burst)

    # release the last partials, away from any burst
    for tag in parents:
        resend_up(tag, BURSTS - 1, 200 + BURST_SPACING * (BURSTS - 1) + 400)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(watchdog=80000)
    return jobs


def round_completions(result):
    """Completion cycles of the rounds that send a result or partial on the burst port, which
    leaves out the results sent down, because their trigger is the parent's answer."""
    completions = []
    for model in result["models"]:
        for item in model.egress:
            if item["port"] != BURST_PORT or item["kind"] not in ("result", "partial"):
                continue
            tag = fr.parse_agg(item["bytes"])["job"]
            if item["kind"] == "result" and BURST_JOBS.get(tag, (0, 0, 0, 0, 0))[4]:
                continue
            completions.append(item["trigger"])
    return completions


def burst_checks(stim, label, backpressure):
    def post(checks, result):
        predicted = Counter(item["kind"] for model in result["models"] for item in model.egress
                            if item["port"] == BURST_PORT and not item["optional"])
        optional = Counter(item["kind"] for model in result["models"] for item in model.egress
                           if item["port"] == BURST_PORT and item["optional"])
        print(f"{label}: model frames on port {BURST_PORT}: {dict(predicted)}, optional {dict(optional)}")
        inner = sum(1 for spec in BURST_JOBS.values() if spec[4])
        expected = {"result": BURSTS * len(BURST_JOBS), "partial": BURSTS * inner,
                    "resend-up": BURSTS * inner, "replay": 4 * (BURSTS - 1), "nack": 5 * BURSTS}
        # A parent answer makes the partial and resend-ups of its round optional in the model, but
        # the parents here answer only once both have reached them.
        for kind, count in expected.items():
            total = predicted[kind] + (optional[kind] if kind in ("partial", "resend-up") else 0)
            checks.check(total == count, f"{label}: {total} {kind} frames predicted, {count} intended")

        # every burst completes at least twelve rounds of several types within a few cycles
        completions = round_completions(result)
        clusters = []
        for cycle in sorted(completions):
            if clusters and cycle - clusters[-1][-1] < 100:
                clusters[-1].append(cycle)
            else:
                clusters.append([cycle])
        for index, cluster in enumerate(clusters):
            print(f"{label}: burst {index}: {len(cluster)} rounds completed within {cluster[-1] - cluster[0]} "
                  f"cycles")
        full = [cluster for cluster in clusters if len(cluster) >= 12 and cluster[-1] - cluster[0] <= BURST_SPREAD]
        checks.check(len(full) == BURSTS, f"{label}: {len(full)} of {BURSTS} bursts completed twelve or more "
                     f"rounds within {BURST_SPREAD} cycles")

        # every frame on the burst port delivered, bit-exact
        seen = Counter()
        for segment in result["segments"]:
            for frame in segment["egress"]:
                if frame["port"] != BURST_PORT:
                    continue
                flags = (fr.parse_agg(frame["bytes"]) or {}).get("flags", 0)
                seen["nack" if flags & fr.FLAG_NACK else "replay" if flags & fr.FLAG_REPLAY else
                     "partial" if flags & fr.FLAG_PARTIAL else "result"] += 1
        ups = sum(predicted[kind] + optional[kind] for kind in ("partial", "resend-up"))
        print(f"{label}: seen on port {BURST_PORT}: {dict(seen)}")
        checks.check(seen["partial"] == ups, f"{label}: {seen['partial']} partials and resend-ups seen, {ups} "
                     "predicted")
        for kind in ("result", "replay", "nack"):
            low, high = predicted[kind], predicted[kind] + optional[kind]
            checks.check(low <= seen[kind] <= high, f"{label}: {seen[kind]} {kind} frames seen, model {low} to "
                         f"{high}")

        # idle cycles of the burst port while frames of a burst wait
        if not backpressure:
            for index, cluster in enumerate(clusters):
                frames = sorted((frame["first"], frame["last"]) for segment in result["segments"]
                                for frame in segment["egress"] if frame["port"] == BURST_PORT
                                and cluster[0] <= frame["first"] < cluster[0] + BURST_SPACING // 2)
                gaps = sum(max(0, nxt[0] - cur[1] - 1) for cur, nxt in zip(frames, frames[1:]))
                print(f"{label}: burst {index}: {len(frames)} frames from cycle {frames[0][0] if frames else '-'} "
                      f"to {frames[-1][1] if frames else '-'}, {gaps} idle cycles between them")

    return post


def test_egress_burst(stim):
    burst_stimulus(stim)
    stim.post_checks.append(burst_checks(stim, "burst", backpressure=False))


def test_egress_burst_backpressure(stim):
    burst_stimulus(stim)
    stim.plusargs.update(bp=35)
    stim.post_checks.append(burst_checks(stim, "burst backpressure", backpressure=True))


TESTS = {
    "egress_burst": test_egress_burst,
    "egress_burst_backpressure": test_egress_burst_backpressure,
}
