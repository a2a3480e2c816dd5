import struct

import frames as fr
import regmap as rm
from run import ENGINE, fp32_job, random_bf16, random_fp32
from tests_epoch import last_read, modify, seen_frames


def model_frames(result, kind, tag):
    """Aggregation fields of the model's frames of kind for tag."""
    return [fr.parse_agg(item["bytes"]) for model in result["models"] for item in model.egress
            if item["kind"] == kind and fr.parse_agg(item["bytes"])["job"] == tag]


def describe_fields(fields):
    return (f"epoch {fields['epoch']} seq {fields['seq']} type {fields['type']} op {fields['op']} "
            f"count {fields['count']} flags 0x{fields['flags']:02x}, {len(fields['payload'])} payload bytes")


def check_frames(checks, label, seen, expected, payloads):
    """Every frame seen must carry the expected header fields and its payload in payloads."""
    checks.check(len(seen) == len(expected),
                 f"{label}: {len(expected)} frames expected, {len(seen)} seen.\n"
                 f"  expected: {', '.join(str(fields) for fields in expected)}\n"
                 f"  seen: {', '.join(describe_fields(fields) for fields in seen) or 'none'}")
    for fields, want in zip(seen, expected):
        header_ok = all(fields[name] == value for name, value in want.items())
        checks.check(header_ok and fields["payload"] in payloads,
                     f"{label}: frame fields or payload.\n"
                     f"  expected: {want}, the round's elements\n"
                     f"  seen: {describe_fields(fields)}"
                     f"{'' if fields['payload'] in payloads else ', other elements'}")


def check_counters(checks, result, label, tag, expected):
    seen = {kind: last_read(result, rm.job_counter(tag, kind)) for kind in expected}
    print(f"{label}: counters of job {tag} {seen}")
    checks.check(seen == expected, f"{label}: counters of job {tag} at the end.\n"
                 f"  expected: {expected}\n  seen: {seen}")


def fp32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def eighths(rng, count):
    """FP32 values that are whole multiples of 1/8, so SCALE 3 converts them exactly."""
    return [fp32_bits(rng.randint(-(1 << 20), 1 << 20) / 8) for _ in range(count)]


# LATE REPLAY TWO EPOCHS ON


def late_replay_test(stim, first_changes, label):
    """Job 1 completes chunks 0 to 3 of eight FP32 elements from ranks 0 and 1. Two MODIFYs
    follow, the first with first_changes, then rank 1 asks for chunk 2 again in epoch 1. The
    held round matches (row 5) and must be replayed as the result of chunk 2 was sent."""
    rng = stim.random
    stim.configure_engine()
    job = fp32_job(None, 1, members=2, count=8, out_port=0, rng_range=4, base=0)
    ranks = [stim.worker(0, port=0), stim.worker(1, port=1)]
    for worker in ranks:
        stim.groups.append((job["group"], worker["id"]))
    stim.create(1, job)
    stim.start()
    sent = {}
    for seq in range(4):
        for worker in ranks:
            sent[(seq, worker["rank"])] = fr.worker_frame(
                worker, ENGINE, 0, 1, 1, seq, fr.TYPE_FP32, fr.OP_SUM,
                [random_fp32(rng, special=False) for _ in range(8)])
            stim.frame(worker, sent[(seq, worker["rank"])], not_before=20 + 100 * seq, gap=rng.randint(0, 10),
                       job=1, seq=seq)
    stim.drain()

    second = dict(job, epoch=2, quantum=100, **first_changes)
    modify(stim, 1, second)
    modify(stim, 1, dict(second, epoch=3, quantum=200))
    stim.start()
    stim.frame(ranks[1], sent[(2, 1)], not_before=20, job=1, seq=2)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        frames = seen_frames(result, 1)
        replays = [fields for fields in frames if fields["flags"] & fr.FLAG_REPLAY]
        results = [fields["payload"] for fields in frames
                   if fields["flags"] & fr.FLAG_RESULT and not fields["flags"] & fr.FLAG_REPLAY and fields["seq"] == 2]
        print(f"{label}: replays seen {[describe_fields(fields) for fields in replays]}")
        check_frames(checks, f"{label}: replay of epoch 1 chunk 2 after MODIFYs to epoch 2 {first_changes} and 3",
                     replays, [{"epoch": 1, "seq": 2, "rank": 1, "type": fr.TYPE_FP32, "op": fr.OP_SUM, "count": 8,
                                "flags": fr.FLAG_RESULT | fr.FLAG_REPLAY}], results)
        check_counters(checks, result, label, 1, {"FRAMES": 8, "REPLAYS": 1, "RESULTS": 4, "DISCARDS": 0})

    stim.post_checks.append(post)


def test_format_replay_two_back(stim):
    late_replay_test(stim, {}, "replay two back")


def test_format_replay_two_back_out_type(stim):
    late_replay_test(stim, {"out_type": fr.TYPE_BF16}, "replay two back output type")


def test_format_replay_two_back_count(stim):
    late_replay_test(stim, {"count": 200}, "replay two back count")


# WAITING RESULT TWO EPOCHS ON


def waiting_result_test(stim, first_changes, label):
    """Egress port 0 is held from reset. Job 3 fills it with 24 results, so the port has started
    all it can, and then the epoch 1 round of job 1 completes and its result waits unstarted.
    Two MODIFYs land, the first with first_changes, and the port then runs. The result must
    leave in the round's format."""
    rng = stim.random
    stim.hold(1)
    stim.configure_engine()
    filler = fp32_job(None, 3, members=1, count=1, out_port=0, rng_range=24, base=8)
    job = fp32_job(None, 1, members=2, count=8, out_port=0, rng_range=4, base=0)
    feeder = stim.worker(0, port=3)
    ranks = [stim.worker(0, port=1), stim.worker(1, port=2)]
    stim.groups.append((filler["group"], feeder["id"]))
    for worker in ranks:
        stim.groups.append((job["group"], worker["id"]))
    stim.create(3, filler)
    stim.create(1, job)
    stim.start()
    for seq in range(24):
        data = fr.worker_frame(feeder, ENGINE, 0, 3, 1, seq, fr.TYPE_FP32, fr.OP_SUM, [random_fp32(rng)])
        stim.frame(feeder, data, not_before=20 + 10 * seq, job=3, seq=seq)
    # Held egress leaves the drains nothing to wait for, so each round gets time to complete.
    stim.drain()
    stim.delay(500)

    stim.start()
    for worker in ranks:
        data = fr.worker_frame(worker, ENGINE, 0, 1, 1, 0, fr.TYPE_FP32, fr.OP_SUM,
                               [random_fp32(rng, special=False) for _ in range(8)])
        stim.frame(worker, data, not_before=20, gap=rng.randint(0, 10), job=1, seq=0)
    stim.drain()
    stim.delay(500)

    second = dict(job, epoch=2, quantum=100, **first_changes)
    modify(stim, 1, second)
    modify(stim, 1, dict(second, epoch=3, quantum=200))
    stim.hold(0)
    stim.delay(1000)
    stim.final_reads()

    def post(checks, result):
        results = [fields for fields in seen_frames(result, 1) if fields["flags"] & fr.FLAG_RESULT]
        print(f"{label}: results seen {[describe_fields(fields) for fields in results]}")
        check_frames(checks, f"{label}: result of epoch 1 chunk 0 that waited through MODIFYs to epoch 2 "
                     f"{first_changes} and 3", results,
                     [{"epoch": 1, "seq": 0, "rank": 0, "type": fr.TYPE_FP32, "op": fr.OP_SUM, "count": 8,
                       "flags": fr.FLAG_RESULT}],
                     [fields["payload"] for fields in model_frames(result, "result", 1)])
        check_counters(checks, result, label, 1, {"FRAMES": 2, "RESULTS": 1, "DISCARDS": 0})
        check_counters(checks, result, label, 3, {"FRAMES": 24, "RESULTS": 24, "DISCARDS": 0})

    stim.post_checks.append(post)


def test_format_waiting_two_back(stim):
    waiting_result_test(stim, {}, "waiting two back")


def test_format_waiting_count(stim):
    waiting_result_test(stim, {"count": 200}, "waiting count")


# PARENT RESULT FOR A ROUND OF THE PREVIOUS EPOCH


def inner_job(tag, parent, count, **extra):
    return fp32_job(None, tag, members=2, count=count, out_port=2, rng_range=4, base=0, inner=1, parent_tag=tag,
                    parent_rank=9, parent_port=parent["tuser"], par_mac=0x02CC00000009, par_ip=0x0A0000FE,
                    par_udp=7400, **extra)


def overwrite_test(stim, job, changes, member_values, parent_type, parent_values, label):
    """Ranks 0 and 1 of inner-node job 7 complete chunk 0 and its partial goes up. A MODIFY
    to epoch 5 makes changes, and the parent's RESULT for chunk 0 then arrives in parent_type.
    Row 2 must take it, because its count is the round's, and send it down in the round's
    format."""
    rng = stim.random
    stim.configure_engine()
    parent = stim.worker(9, port=2)
    job = inner_job(7, parent, 12, **job)
    ranks = [stim.worker(0, port=0), stim.worker(1, port=1)]
    for worker in ranks:
        stim.groups.append((job["group"], worker["id"]))
    stim.create(7, job)
    stim.start()
    for worker in ranks:
        data = fr.worker_frame(worker, ENGINE, 0, 7, job["epoch"], 0, job["in_type"], job["op"], member_values(rng))
        stim.frame(worker, data, not_before=20, gap=rng.randint(0, 10), job=7, seq=0)
    stim.drain()

    modify(stim, 7, dict(job, epoch=job["epoch"] + 1, **changes))
    stim.start()
    values = parent_values(rng)
    answer = fr.worker_frame(parent, ENGINE, fr.FLAG_RESULT, 7, job["parent_epoch"] + 1, 0, parent_type, job["op"],
                             values)
    stim.frame(parent, answer, not_before=20, job=7, seq=0)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        down = [fields for fields in seen_frames(result, 7)
                if fields["flags"] & fr.FLAG_RESULT and not fields["flags"] & fr.FLAG_PARTIAL]
        print(f"{label}: results down {[describe_fields(fields) for fields in down]}")
        # The parent's elements are exact in the round's type and SCALE, so the result carries them unchanged.
        check_frames(checks, f"{label}: parent RESULT of {len(values)} elements after a MODIFY to {changes}", down,
                     [{"epoch": job["epoch"], "seq": 0, "type": job["out_type"], "op": job["op"],
                       "count": job["count"], "flags": fr.FLAG_RESULT}],
                     [fr.parse_agg(answer)["payload"]])
        check_counters(checks, result, label, 7, {"FRAMES": 3, "RESULTS": 2, "DROPS": 0, "DISCARDS": 0})

    stim.post_checks.append(post)


def test_format_overwrite_count(stim):
    overwrite_test(stim, {"in_type": fr.TYPE_BF16, "out_type": fr.TYPE_BF16, "epoch": 4, "parent_epoch": 40},
                   {"count": 6}, lambda rng: [random_bf16(rng) for _ in range(12)], fr.TYPE_BF16,
                   lambda rng: [random_fp32(rng, special=False) >> 16 for _ in range(12)], "overwrite count")


def test_format_overwrite_scale(stim):
    overwrite_test(stim, {"op": fr.OP_EXACT, "scale": 3, "epoch": 4, "parent_epoch": 40},
                   {"scale": 0}, lambda rng: eighths(rng, 12), fr.TYPE_FP32,
                   lambda rng: eighths(rng, 12), "overwrite scale")


# RESEND-UP TWO EPOCHS ON


def test_format_resend_two_back(stim):
    """Inner-node job 6 sends the partial of chunk 0 up in epoch 1, and two MODIFYs change only
    QUANTUM. The parent's STALE_EPOCH NACK (row 1) and then rank 0's copy of chunk 0 in epoch 1
    (row 5) must each resend the partial up in the round's format, and the parent's answer
    must then go down."""
    rng = stim.random
    stim.configure_engine()
    parent = stim.worker(9, port=2)
    job = inner_job(6, parent, 8, parent_epoch=3)
    ranks = [stim.worker(0, port=0), stim.worker(1, port=1)]
    for worker in ranks:
        stim.groups.append((job["group"], worker["id"]))
    stim.create(6, job)
    stim.start()
    sent = {}
    for worker in ranks:
        sent[worker["rank"]] = fr.worker_frame(worker, ENGINE, 0, 6, 1, 0, fr.TYPE_FP32, fr.OP_SUM,
                                               [random_fp32(rng, special=False) for _ in range(8)])
        stim.frame(worker, sent[worker["rank"]], not_before=20, gap=rng.randint(0, 10), job=6, seq=0)
    stim.drain()

    modify(stim, 6, dict(job, epoch=2, quantum=100))
    modify(stim, 6, dict(job, epoch=3, quantum=200))
    stim.start()
    nack = fr.worker_frame(parent, ENGINE, fr.FLAG_NACK, 6, 4, 0, fr.TYPE_FP32, fr.OP_SUM, [],
                           reason=fr.NACK_STALE_EPOCH)
    stim.frame(parent, nack, not_before=20, job=6, seq=0)
    # A drain ends once the port has been quiet for a while, which it already is here, so the
    # delay gives each resend-up time to leave before the parent's answer overwrites the round.
    stim.drain()
    stim.delay(500)

    stim.start()
    stim.frame(ranks[0], sent[0], not_before=20, job=6, seq=0)
    stim.drain()
    stim.delay(500)

    stim.start()
    answer = fr.worker_frame(parent, ENGINE, fr.FLAG_RESULT, 6, 4, 0, fr.TYPE_FP32, fr.OP_SUM,
                             [random_fp32(rng, special=False) for _ in range(8)])
    stim.frame(parent, answer, not_before=20, job=6, seq=0)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        frames = seen_frames(result, 6)
        up = [fields for fields in frames if fields["flags"] & fr.FLAG_PARTIAL]
        down = [fields for fields in frames if fields["flags"] & fr.FLAG_RESULT]
        print(f"resend two back: partials up {[describe_fields(fields) for fields in up]}, results down "
              f"{[describe_fields(fields) for fields in down]}")
        partial = {"seq": 0, "rank": 9, "type": fr.TYPE_FP32, "op": fr.OP_SUM, "count": 8, "flags": fr.FLAG_PARTIAL}
        check_frames(checks, "resend two back: partial, then resend-ups for the parent's NACK and rank 0's copy, "
                     "of an epoch 1 round after MODIFYs to epochs 2 and 3", up,
                     [dict(partial, epoch=3), dict(partial, epoch=4), dict(partial, epoch=4)],
                     [fields["payload"] for fields in model_frames(result, "partial", 6)])
        check_frames(checks, "resend two back: parent's answer sent down", down,
                     [{"epoch": 1, "seq": 0, "type": fr.TYPE_FP32, "op": fr.OP_SUM, "count": 8,
                       "flags": fr.FLAG_RESULT}], [fr.parse_agg(answer)["payload"]])
        check_counters(checks, result, "resend two back", 6,
                       {"FRAMES": 3, "REPLAYS": 2, "RESULTS": 2, "DROPS": 0, "DISCARDS": 0})

    stim.post_checks.append(post)


TESTS = {
    "format_replay_two_back": test_format_replay_two_back,
    "format_replay_two_back_out_type": test_format_replay_two_back_out_type,
    "format_replay_two_back_count": test_format_replay_two_back_count,
    "format_waiting_two_back": test_format_waiting_two_back,
    "format_waiting_count": test_format_waiting_count,
    "format_overwrite_count": test_format_overwrite_count,
    "format_overwrite_scale": test_format_overwrite_scale,
    "format_resend_two_back": test_format_resend_two_back,
}
