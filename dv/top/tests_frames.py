from collections import Counter

from run import ENGINE, answers_of, check_no_drops, fp32_job, random_fp32
import frames as fr
import regmap as rm
from tests_arith import emit, float_element, int_element, send_rounds

ENCAPSULATIONS = [(0, None), (0, 0x2005), (1, None), (1, 0x6011)]  # (IPv6, 802.1Q TCI)
OFFSETS = {66, 70, 86, 90}


def payload_offset(frame):
    offsets = fr.header_offsets(frame)
    return None if offsets is None else offsets[2] + fr.AGG_BYTES


def random_elements(rng, job):
    if job["in_type"] == fr.TYPE_INT32:
        return [int_element(rng, None) for _ in range(job["count"])]
    if job["in_type"] == fr.TYPE_FP32:
        return [random_fp32(rng) for _ in range(job["count"])]
    return [float_element(rng, job["in_type"], job["out_type"], None) for _ in range(job["count"])]


def offsets_post(label, stim, contributions_needed=OFFSETS):
    """Post check: contributions and every kind of result used the payload offsets."""

    def post(checks, result):
        sent = Counter(payload_offset(stim.frames[event[4]]["beats"][0][0]) for segment in result["segments"]
                       for event in segment["events"] if event[2] == "frame")
        out = Counter()
        sizes = []
        for segment in result["segments"]:
            for frame in segment["egress"]:
                fields = fr.parse_agg(frame["bytes"]) or {}
                kind = "nack" if fields.get("flags", 0) & fr.FLAG_NACK else \
                    "replay" if fields.get("flags", 0) & fr.FLAG_REPLAY else "result"
                out[(kind, payload_offset(frame["bytes"]))] += 1
                sizes.append(len(frame["bytes"]))
        print(f"{label}: contributions by payload offset {dict(sorted(sent.items()))}")
        print(f"{label}: egress frames by kind and payload offset {dict(sorted(out.items()))}")
        if sizes:
            print(f"{label}: egress frames of {min(sizes)} to {max(sizes)} bytes")
        checks.check(contributions_needed <= set(sent), f"{label}: contributions missed offsets "
                     f"{sorted(contributions_needed - set(sent))}")
        for kind in ("result", "replay"):
            used = {offset for (seen_kind, offset) in out if seen_kind == kind}
            checks.check(OFFSETS <= used, f"{label}: {kind} frames missed offsets {sorted(OFFSETS - used)}")

    return post


def test_frames_encap(stim):
    """IPv4 and IPv6, each with and without 802.1Q, for contributions, results, replays
    and NACKs, with element counts that are not a multiple of the lane count."""
    rng = stim.random
    stim.configure_engine()
    workers = [stim.worker(rank, port=rank, ipv6=ipv6, vlan=tci) for rank, (ipv6, tci) in enumerate(ENCAPSULATIONS)]
    kinds = [(fr.TYPE_FP32, 37), (fr.TYPE_BF16, 100), (fr.TYPE_FP16, 77), (fr.TYPE_INT32, 150)]
    jobs = []
    for index, ((ipv6, tci), (elem_type, count)) in enumerate(zip(ENCAPSULATIONS, kinds)):
        tag = 1 + index
        extra = {"grp_ip": 0xFF0E0000000000000000000000000100 + tag} if ipv6 else {}
        job = fp32_job(stim, tag, members=4, count=count, out_port=(index + 1) % 4, rng_range=4, in_type=elem_type,
                       out_type=elem_type, ipv6=ipv6, vlan=int(tci is not None), tci=tci or 0, dscp=index * 9,
                       ttl=32 + index, **extra)
        stim.create(tag, job)
        jobs.append((tag, job))
    stim.start()
    values = {}
    schedule = []
    for tag, job in jobs:
        def value_of(worker, seq, tag=tag, job=job):
            values[(tag, worker["id"], seq)] = random_elements(rng, job)
            return values[(tag, worker["id"], seq)]
        send_rounds(stim, tag, job, workers, 3, value_of, start=30 + 10 * tag, spacing=250, schedule=schedule)
    emit(stim, schedule)
    stim.drain()

    # a replay of a held round to every encapsulation, and a NACK for a tag with no job
    stim.start()
    for index, worker in enumerate(workers):
        for step in range(2):
            tag, job = jobs[(index + step) % 4]
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, 2, job["in_type"], job["op"],
                                   values[(tag, worker["id"], 2)])
            stim.frame(worker, data, not_before=20 + 40 * step, job=tag, seq=2)
        data = fr.worker_frame(worker, ENGINE, 0, 60, 1, 9, fr.TYPE_FP32, fr.OP_SUM, [0] * 5)
        stim.frame(worker, data, not_before=120, job=60, seq=9)
    stim.drain()
    stim.final_reads()
    stim.post_checks.append(offsets_post("encapsulation", stim))

    def post(checks, result):
        kinds_seen = Counter(item["kind"] for model in result["models"] for item in model.egress)
        checks.check(kinds_seen == Counter(result=12, replay=8, nack=4),
                     f"encapsulation: model predicted {dict(kinds_seen)}")

    stim.post_checks.append(post)


def test_frames_sizes(stim):
    """Element counts around the lane count and the beat, the smallest frame (one BF16
    element over IPv4) and the largest (512 FP32 elements over IPv6 with 802.1Q)."""
    rng = stim.random
    stim.configure_engine()
    workers = [stim.worker(index % 3, port=(index + index // 4) % 4, ipv6=ipv6, vlan=tci)
               for index, (ipv6, tci) in enumerate(ENCAPSULATIONS * 3)]
    # (type, count, encapsulation of the job and of its workers)
    plan = [(fr.TYPE_BF16, 1, 0), (fr.TYPE_FP16, 1, 3), (fr.TYPE_FP32, 512, 3), (fr.TYPE_INT32, 512, 0),
            (fr.TYPE_BF16, 511, 1), (fr.TYPE_FP32, 63, 2), (fr.TYPE_FP32, 65, 1), (fr.TYPE_FP16, 129, 0),
            (fr.TYPE_BF16, 95, 0), (fr.TYPE_FP32, 16, 0), (fr.TYPE_BF16, 257, 2), (fr.TYPE_INT32, 255, 3),
            (fr.TYPE_FP16, 2, 1), (fr.TYPE_FP32, 1, 2)]
    jobs = []
    for index, (elem_type, count, encap) in enumerate(plan):
        tag = 30 + index
        ipv6, tci = ENCAPSULATIONS[encap]
        extra = {"grp_ip": 0xFF0E0000000000000000000000000200 + tag} if ipv6 else {}
        job = fp32_job(stim, tag, members=3, count=count, out_port=index % 4, rng_range=2, in_type=elem_type,
                       out_type=elem_type, ipv6=ipv6, vlan=int(tci is not None), tci=tci or 0, **extra)
        stim.create(tag, job)
        members = [worker for worker in workers if (worker["ipv6"], worker["vlan"]) == (ipv6, tci)]
        jobs.append((tag, job, members))
    stim.start()
    schedule = []
    for tag, job, members in jobs:
        send_rounds(stim, tag, job, members, 2, lambda worker, seq, job=job: random_elements(rng, job),
                    start=30 + 60 * (tag - 30), spacing=1000, schedule=schedule)
    emit(stim, schedule)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        sizes_in = sorted(len(b"".join(data for data, _ in stim.frames[event[4]]["beats"][:-1]))
                          + stim.frames[event[4]]["beats"][-1][1].bit_length()
                          for segment in result["segments"] for event in segment["events"] if event[2] == "frame")
        sizes_out = sorted(len(frame["bytes"]) for segment in result["segments"] for frame in segment["egress"])
        beats_in = Counter(len(stim.frames[event[4]]["beats"]) for segment in result["segments"]
                           for event in segment["events"] if event[2] == "frame")
        print(f"sizes: contributions of {sizes_in[0]} to {sizes_in[-1]} bytes, beats {dict(sorted(beats_in.items()))}")
        print(f"sizes: results of {sizes_out[0] if sizes_out else 0} to {sizes_out[-1] if sizes_out else 0} bytes")
        checks.check(sizes_in[0] == 68 and sizes_in[-1] == 2138, "sizes: smallest or largest contribution not sent")
        checks.check(bool(sizes_out) and sizes_out[0] == 68 and sizes_out[-1] == 2138,
                     "sizes: smallest or largest result not seen")
        results = sum(1 for model in result["models"] for item in model.egress if item["kind"] == "result")
        checks.check(results == 2 * len(jobs), f"sizes: model completed {results} of {2 * len(jobs)} rounds")

    stim.post_checks.append(post)


ADMISSION_TARGET = 1.0  # frames a cycle over all ports, from the specification's Performance section


def test_frames_admission_rate(stim):
    """Sixty-four ranks, sixteen on each port, send two-beat frames to one line of one
    slot. Each round's frames wait at the ports at once, so the ports offer two frames a
    cycle. The ports' buffers take a whole round in, so the admitted rate is measured from
    the job's FRAMES counter, read back to back while the rounds run. A counter read may be
    sampled in any cycle from its address to its data, and a read whose data comes late is
    sampled late, so the samples are timed by their data cycles."""
    rng = stim.random
    stim.configure_engine()
    tag = 0
    job = fp32_job(stim, tag, members=64, count=40, out_port=0, rng_range=1)
    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=rank % 4) for rank in range(64)]
    rounds = 4
    for worker in workers:
        stim.groups.append((job["group"], worker["id"]))
    for seq in range(rounds):
        for worker in workers:
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, fr.TYPE_FP32, fr.OP_SUM,
                                   [random_fp32(rng) for _ in range(job["count"])])
            stim.frame(worker, data, not_before=100, wait_seq=seq - 1 if seq else -1, job=tag, seq=seq)

    # The samples are polls that end at once, because a counter read while frames are
    # still being decided has no single expected value.
    frames_counter = rm.job_counter(tag, "FRAMES")
    samples = 400
    stim.delay(60)
    stim.ops.append(("T", samples, 0, 0))
    stim.ops += [("P", frames_counter, 0, 0)] * samples
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(gap=0, beat_gap=0)

    def post(checks, result):
        check_no_drops(checks, result, "admission")
        checks.check(all(len(stim.frames[index]["beats"]) == 2 for index in range(len(stim.frames))),
                     "admission: frames are not all two beats")
        times = {}
        for segment in result["segments"]:
            for event in segment["events"]:
                if event[2] == "frame":
                    times.setdefault(stim.frames[event[4]]["seq"], []).append(event[0])
        accepted = []
        for seq in range(rounds):
            seen = sorted(times.get(seq, []))
            checks.check(len(seen) == 64, f"admission: round {seq} had {len(seen)} frames accepted")
            if len(seen) > 1 and seen[-1] > seen[0]:
                accepted.append((len(seen) - 1) / (seen[-1] - seen[0]))
        print(f"admission: the ports took each round in at {', '.join(f'{rate:.2f}' for rate in accepted)} "
              "frames a cycle")

        # decided frames from the counter samples taken inside each round
        polls = answers_of(result, frames_counter)
        waits = Counter(event[6] - event[0] for segment in result["segments"] for event in segment["events"]
                        if event[2] == "poll" and event[3] == frames_counter)
        print(f"admission: cycles from address to data of the FRAMES polls {dict(sorted(waits.items()))}")
        frames_total = cycles_total = 0
        figures = []
        for seq in range(rounds):
            inside = [(cycle, data) for cycle, data in polls if 64 * seq < data < 64 * (seq + 1)]
            if not checks.check(len(inside) >= 2, f"admission: round {seq} was sampled {len(inside)} times"):
                continue
            (first_cycle, first), (last_cycle, last) = inside[0], inside[-1]
            if last_cycle == first_cycle:
                continue
            frames_total += last - first
            cycles_total += last_cycle - first_cycle
            figures.append(f"{(last - first) / (last_cycle - first_cycle):.2f}")
        rate = frames_total / cycles_total if cycles_total else 0.0
        stalls = sum(figures_port["stall"] for figures_port in result["tail"].get("ports", {}).values())
        print(f"admission: rounds decided at {', '.join(figures)} frames a cycle")
        print(f"admission: measured {rate:.3f} frames a cycle over all ports for two-beat frames from four ports "
              f"to one line (target {ADMISSION_TARGET:.1f}), {stalls} ingress stall cycles")
        checks.check(rate >= ADMISSION_TARGET, f"admission: {rate:.3f} frames a cycle, below the "
                     f"{ADMISSION_TARGET:.1f} that the specification gives")
        results = sum(1 for model in result["models"] for item in model.egress if item["kind"] == "result")
        checks.check(results == rounds, f"admission: model completed {results} of {rounds} rounds")

    stim.post_checks.append(post)


TESTS = {
    "frames_encap": test_frames_encap,
    "frames_sizes": test_frames_sizes,
    "frames_admission_rate": test_frames_admission_rate,
}
