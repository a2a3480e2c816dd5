from collections import Counter

import frames as fr
import regmap as rm
from run import ENGINE, fp32_job, random_fp32, reads_of


def last_read(result, addr):
    reads = reads_of(result, addr)
    return reads[-1][1] if reads else None


def seen_frames(result, tag):
    """Aggregation fields of every frame of tag seen at egress."""
    return [fields for segment in result["segments"] for frame in segment["egress"]
            for fields in [fr.parse_agg(frame["bytes"]) or {}] if fields.get("job") == tag]


def modify(stim, tag, job):
    for name, value in rm.shadow_values(job).items():
        stim.write(name, value)
    stim.command(rm.CMD_MODIFY, tag)


# SLOT REUSE AFTER A QUOTA CHANGE


def test_epoch_slot_reuse(stim):
    """Egress port 0 is held from reset. Job 3 fills it with 20 results, 16 of which start, and
    job 1's result of slot 1 waits unstarted. A MODIFY gives job 1 one slot, slot 1 is released,
    and job 2 is created on it and completes a round there. The teardown of job 1 must discard
    job 1's waiting result alone, and job 2's result is sent once the port runs."""
    stim.egress_held = True
    stim.hold(1)
    stim.configure_engine()
    filler = fp32_job(None, 3, members=1, count=1, out_port=0, rng_range=24, base=8)
    shrunk = fp32_job(None, 1, members=1, count=8, out_port=0, rng_range=2, base=0, timeout=1)
    reuser = fp32_job(None, 2, members=1, count=8, out_port=0, rng_range=1, base=1)
    worker = stim.worker(0, port=1)
    rng = stim.random
    for job in (filler, shrunk, reuser):
        stim.groups.append((job["group"], worker["id"]))

    def chunk(tag, job, seq, not_before):
        data = fr.worker_frame(worker, ENGINE, 0, tag, job["epoch"], seq, fr.TYPE_FP32, fr.OP_SUM,
                               [random_fp32(rng) for _ in range(job["count"])])
        stim.frame(worker, data, not_before=not_before, job=tag, seq=seq)

    stim.create(3, filler)
    stim.start()
    for seq in range(20):
        chunk(3, filler, seq, 20 + 10 * seq)
    stim.drain()

    stim.create(1, shrunk)
    stim.start()
    chunk(1, shrunk, 1, 20)
    stim.drain()

    # slot 1 leaves job 1 and is released one to two units after the commit
    modify(stim, 1, dict(shrunk, range=1, epoch=2))
    stim.delay(3 * 4096 + 500)

    stim.create(2, reuser)
    stim.start()
    chunk(2, reuser, 0, 20)
    # Held egress leaves the drain nothing to wait for, so the round gets time to complete.
    stim.drain()
    stim.delay(500)

    stim.command(rm.CMD_TEARDOWN, 1)
    stim.ops.append(("P", rm.GLOBAL_REGS["INT_STATUS"], rm.INT_TEARDOWN_DONE, rm.INT_TEARDOWN_DONE))
    stim.hold(0)
    stim.delay(2000)
    stim.final_reads()
    stim.plusargs.update(watchdog=60000)

    def post(checks, result):
        results = {tag: sorted(fields["seq"] for fields in seen_frames(result, tag)
                               if fields["flags"] & fr.FLAG_RESULT) for tag in (1, 2, 3)}
        counters = {(tag, kind): last_read(result, rm.job_counter(tag, kind)) for tag in (1, 2, 3)
                    for kind in ("RESULTS", "DISCARDS")}
        print(f"slot reuse: results seen by job {results}, counters {counters}")
        checks.check(results[3] == list(range(20)), f"slot reuse: job 3 sent results {results[3]}, not 0 to 19")
        checks.check(results[2] == [0] and results[1] == [],
                     "slot reuse: job 1's result of slot 1 waited when the slot went to job 2, which completed "
                     "its round there, and job 1 was then torn down.\n"
                     "  expected: job 2's result of sequence 0 sent, job 1's discarded\n"
                     f"  seen: job 2 results {results[2]}, job 1 results {results[1]}")
        checks.check(counters[(1, "DISCARDS")] == 1 and counters[(2, "DISCARDS")] == 0
                     and counters[(2, "RESULTS")] == 1 and counters[(3, "RESULTS")] == 20,
                     "slot reuse: counters at the end.\n"
                     "  expected: job 1 DISCARDS 1, job 2 DISCARDS 0 and RESULTS 1, job 3 RESULTS 20\n"
                     f"  seen: job 1 DISCARDS {counters[(1, 'DISCARDS')]}, job 2 DISCARDS "
                     f"{counters[(2, 'DISCARDS')]} and RESULTS {counters[(2, 'RESULTS')]}, job 3 RESULTS "
                     f"{counters[(3, 'RESULTS')]}")

    stim.post_checks.append(post)


# REPLAYS OF THE PREVIOUS EPOCH


def replay_test(stim, changes, label):
    """Job 1 completes chunks 0 to 3 of eight FP32 elements, and a MODIFY to epoch 2 changes the
    fields of changes. Chunks 2 and 3 are asked again in epoch 1, around two rounds of epoch 2,
    and each replay must carry the held round as its members received it."""
    stim.configure_engine()
    job = fp32_job(None, 1, members=1, count=8, out_port=0, rng_range=4, base=0)
    worker = stim.worker(0, port=0)
    stim.groups.append((job["group"], worker["id"]))
    rng = stim.random
    stim.create(1, job)
    stim.start()
    sent = {}
    for seq in range(4):
        # no NaN, so the held round holds the member's own bits
        sent[seq] = fr.worker_frame(worker, ENGINE, 0, 1, 1, seq, fr.TYPE_FP32, fr.OP_SUM,
                                    [random_fp32(rng, special=False) for _ in range(8)])
        stim.frame(worker, sent[seq], not_before=20 + 100 * seq, job=1, seq=seq)
    stim.drain()

    after = dict(job, epoch=2, **changes)
    modify(stim, 1, after)
    stim.start()
    stim.frame(worker, sent[2], not_before=20, job=1, seq=2)
    for seq in (4, 5):
        data = fr.worker_frame(worker, ENGINE, 0, 1, 2, seq, fr.TYPE_FP32, fr.OP_SUM,
                               [random_fp32(rng) for _ in range(after["count"])])
        stim.frame(worker, data, not_before=200 + 100 * seq, job=1, seq=seq)
    stim.frame(worker, sent[3], not_before=900, job=1, seq=3)
    stim.drain()
    stim.read("ECC_CORRECTED")
    stim.read("ECC_UNCORRECTABLE")
    stim.final_reads()

    def post(checks, result):
        replays = [fields for fields in seen_frames(result, 1) if fields["flags"] & fr.FLAG_REPLAY]
        print(f"{label}: replays seen " + ", ".join(f"sequence {fields['seq']} count {fields['count']} type "
                                                   f"{fields['type']} flags 0x{fields['flags']:02x}"
                                                   for fields in replays))
        checks.check(sorted(fields["seq"] for fields in replays) == [2, 3],
                     f"{label}: replays of sequences {sorted(fields['seq'] for fields in replays)}, not 2 and 3")
        for fields in replays:
            original = fr.parse_agg(sent[fields["seq"]])
            checks.check(fields["count"] == 8 and fields["type"] == fr.TYPE_FP32
                         and not fields["flags"] & fr.FLAG_ERROR and fields["payload"] == original["payload"],
                         f"{label}: replay of epoch 1 sequence {fields['seq']} after a MODIFY to {changes}.\n"
                         f"  expected: count 8, type FP32, no ERROR, the round's 8 elements\n"
                         f"  seen: count {fields['count']}, type {fields['type']}, flags 0x{fields['flags']:02x}, "
                         f"{len(fields['payload'])} payload bytes"
                         f"{'' if fields['payload'][:32] == original['payload'] else ', other elements'}")
        ecc = [last_read(result, rm.GLOBAL_REGS[name]) for name in ("ECC_CORRECTED", "ECC_UNCORRECTABLE")]
        checks.check(ecc == [0, 0], f"{label}: ECC_CORRECTED and ECC_UNCORRECTABLE read {ecc}, expected 0 and 0")

    stim.post_checks.append(post)


def test_epoch_replay_smaller(stim):
    replay_test(stim, {"count": 4}, "replay smaller count")


def test_epoch_replay_larger(stim):
    replay_test(stim, {"count": 200}, "replay larger count")


def test_epoch_replay_out_type(stim):
    replay_test(stim, {"out_type": fr.TYPE_BF16}, "replay output type")


# NO_JOB NACKS AROUND A CREATE


def test_epoch_create_nacks(stim):
    """Eight members of job 20 on the four ingress ports each send a one-beat contribution every
    four cycles for 160 cycles, and the CREATE of job 20 is written about halfway. Frames decided
    before the commit get NO_JOB NACKs and the later ones accumulate. The CREATE's clear removes
    every NACK count, so NACKS of job 20 reads 0 once CMD_DONE is seen."""
    tag = 20
    stim.configure_engine()
    job = fp32_job(None, tag, members=8, count=8, out_port=3, rng_range=64, base=640)
    for name, value in rm.shadow_values(job).items():
        stim.write(name, value)
    workers = [stim.worker(rank, port=rank % 4) for rank in range(8)]
    for worker in workers:
        stim.groups.append((job["group"], worker["id"]))
    rng = stim.random
    stim.start()
    for seq in range(40):
        for worker in workers:
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, fr.TYPE_FP32, fr.OP_SUM,
                                   [random_fp32(rng) for _ in range(8)])
            stim.frame(worker, data, not_before=4 * seq, job=tag, seq=seq)
    stim.delay(76)
    stim.command(rm.CMD_CREATE, tag)
    stim.jobs_used.add(tag)
    stim.read(rm.job_counter(tag, "NACKS"))
    stim.delay(100)
    stim.read(rm.job_counter(tag, "NACKS"))
    stim.drain()
    stim.final_reads()
    stim.commit_by_nacks = {tag}
    stim.plusargs.update(axil_delay=0)
    # Eight contributions to one line every four cycles are more than the line adds, so results
    # wait on the adds. The rate tests hold the latency and idle rules for that case.
    stim.own_timing = True

    def post(checks, result):
        kinds = Counter()
        for fields in seen_frames(result, tag):
            kinds["nack" if fields["flags"] & fr.FLAG_NACK else "result"] += 1
        reads = [data for _, data in reads_of(result, rm.job_counter(tag, "NACKS"))]
        print(f"create nacks: {kinds['nack']} NO_JOB NACKs and {kinds['result']} results seen, NACKS of job "
              f"{tag} read {reads}")
        checks.check(kinds["nack"] > 0 and kinds["result"] > 0,
                     "create nacks: the commit did not fall inside the traffic")
        checks.check(reads and all(value == 0 for value in reads),
                     f"create nacks: {kinds['nack']} frames of job {tag} got NO_JOB NACKs, decided before the "
                     "CREATE's commit.\n"
                     "  expected: NACKS of the job reads 0 after CMD_DONE\n"
                     f"  seen: {reads}")

    stim.post_checks.append(post)


TESTS = {
    "epoch_slot_reuse": test_epoch_slot_reuse,
    "epoch_replay_smaller": test_epoch_replay_smaller,
    "epoch_replay_larger": test_epoch_replay_larger,
    "epoch_replay_out_type": test_epoch_replay_out_type,
    "epoch_create_nacks": test_epoch_create_nacks,
}
