from collections import Counter

import bbk_model as bm
import frames as fr
import regmap as rm
from run import ENGINE, fp32_job, random_fp32
from tests_stats import check_irq_follows
from tests_burst import parent_answer, typed_job, values

NAMES = ["OK", "EXISTS", "NO_JOB", "OVERLAP", "CONFIG", "EPOCH", "PENDING", "BAD_CMD"]


def modify(stim, tag, job):
    for name, value in rm.shadow_values(job).items():
        stim.write(name, value)
    stim.command(rm.CMD_MODIFY, tag)


def create_plain(stim, tag, job):
    for name, value in rm.shadow_values(job).items():
        stim.write(name, value)
    stim.command(rm.CMD_CREATE, tag)


def bump_epoch(stim, tag, epoch, parent_epoch=0):
    """LOAD the job, change only its epoch and commit it, which keeps the shadow writes short."""
    stim.write("CMD", rm.CMD_LOAD | tag << 16)
    stim.ops.append(("P", rm.GLOBAL_REGS["CMD_STATUS"], 0x80000000, 0))
    stim.write("SH_EPOCH", epoch | parent_epoch << 16)
    stim.command(rm.CMD_MODIFY, tag)


def late(stim, worker, tag, epoch, seq, not_before, count=24, wait_seq=-1):
    data = fr.worker_frame(worker, ENGINE, 0, tag, epoch, seq, 0, 0, [random_fp32(stim.random) for _ in range(count)])
    stim.frame(worker, data, not_before=not_before, job=tag, seq=seq, wait_seq=wait_seq)
    return len(stim.frames) - 1


def chunks(stim, tag, job, workers, epoch, sequences, not_before, gap=90):
    for seq in sequences:
        for worker in workers:
            data = fr.worker_frame(worker, ENGINE, 0, tag, epoch, seq, job["in_type"], job["op"],
                                   values(stim.random, job))
            stim.frame(worker, data, not_before=not_before, gap=stim.random.randint(max(gap - 10, 0), gap), job=tag, seq=seq,
                       wait_seq=seq - job["range"] if seq >= job["range"] else -1)


def reply_kinds(result):
    """(kind, NACK reason or 0, sequence, epoch) of every reply the model predicted."""
    out = Counter()
    for model in result["models"]:
        for item in model.egress:
            if item["kind"] in ("nack", "replay"):
                fields = fr.parse_agg(item["bytes"])
                out[(item["kind"], fields["reason"], fields["seq"], fields["epoch"])] += 1
    return out


def command_codes(result):
    return [(opcode, job, code) for model in result["models"] for _, opcode, job, code in model.cmd_results
            if opcode != rm.CMD_LOAD]


# QUOTA CHANGE


def test_reconfig_quota(stim):
    """Job 4 grows from four to eight slots and shrinks to two while job 5 runs beside it. Late
    retransmissions of the old epochs are replayed from the previous mapping, get RESULT_LOST,
    or after the leaving slots are released get STALE_EPOCH."""
    stim.configure_engine()
    quota = fp32_job(None, 4, members=3, count=24, out_port=1, rng_range=4, base=100, timeout=1)
    neighbor = fp32_job(None, 5, members=2, count=40, out_port=3, rng_range=4, base=96)
    stim.create(4, quota)
    stim.create(5, neighbor)
    # overlaps job 5 at slots 98 and 99
    create_plain(stim, 30, fp32_job(None, 30, members=2, count=8, out_port=0, rng_range=4, base=94))
    stim.start()
    workers = [stim.worker(0, port=0), stim.worker(1, port=1, ipv6=1), stim.worker(2, port=3, vlan=0x0123)]
    side = [stim.worker(0, port=2), stim.worker(1, port=1)]
    for worker in workers:
        stim.groups.append((quota["group"], worker["id"]))
    for worker in side:
        stim.groups.append((neighbor["group"], worker["id"]))
    chunks(stim, 4, quota, workers, 1, range(8), 20)
    chunks(stim, 5, neighbor, side, 1, range(4), 20)
    stim.drain()

    # GROW
    grown = dict(quota, epoch=2, range=8)
    modify(stim, 4, grown)
    stim.start()
    late(stim, workers[0], 4, 1, 6, 10)
    late(stim, workers[1], 4, 1, 7, 20)
    late(stim, workers[2], 4, 1, 2, 30)
    chunks(stim, 4, grown, workers, 2, range(8, 24), 200)
    chunks(stim, 5, neighbor, side, 1, range(4, 12), 200)
    # after the new epoch has reused slot 102 the old chunk 6 is gone
    late(stim, workers[0], 4, 1, 6, 0, wait_seq=23)
    stim.drain()

    # SHRINK
    shrunk = dict(grown, epoch=3, range=2)
    modify(stim, 4, shrunk)
    stim.start()
    lates = [late(stim, workers[1], 4, 2, 22, 1500), late(stim, workers[2], 4, 2, 23, 3600),
             late(stim, workers[0], 4, 2, 21, 8700)]
    chunks(stim, 4, shrunk, workers, 3, range(24, 28), 500)
    chunks(stim, 5, neighbor, side, 1, range(12, 16), 500)
    stim.delay(2000)
    # the leaving slots 102 to 107 are still owned by job 4
    create_plain(stim, 30, fp32_job(None, 30, members=2, count=8, out_port=0, rng_range=6, base=102))
    modify(stim, 4, dict(shrunk, epoch=4, range=3))
    stim.delay(6500)
    stim.drain()
    released = fp32_job(None, 30, members=2, count=8, out_port=0, rng_range=6, base=102)
    create_plain(stim, 30, released)
    stim.start()
    newcomers = [stim.worker(0, port=2), stim.worker(1, port=0, ipv6=1)]
    for worker in newcomers:
        stim.groups.append((released["group"], worker["id"]))
    chunks(stim, 30, released, newcomers, 1, range(6), 20)
    chunks(stim, 4, shrunk, workers, 3, range(28, 30), 20)
    stim.drain()
    for _ in range(3):
        stim.read("TIMEOUT_EVENT")
        stim.write("TIMEOUT_POP", 1)
    stim.final_reads()
    stim.plusargs.update(watchdog=120000)

    def post(checks, result):
        codes = command_codes(result)
        expected = [(1, 4, 0), (1, 5, 0), (1, 30, rm.RES_OVERLAP), (2, 4, 0), (2, 4, 0), (1, 30, rm.RES_OVERLAP),
                    (2, 4, rm.RES_PENDING), (1, 30, 0)]
        print("reconfig quota: command results " + ", ".join(f"{opcode}/{job} {NAMES[code]}"
                                                               for opcode, job, code in codes))
        checks.check(codes == expected, f"reconfig quota: model decided {codes}, intended {expected}")
        replies = reply_kinds(result)
        print(f"reconfig quota: replies {sorted(replies.items())}")
        for key, what in ((("replay", 0, 6, 1), "replay of epoch 1 chunk 6 from the previous mapping"),
                          (("replay", 0, 7, 1), "replay of epoch 1 chunk 7"),
                          (("nack", fr.NACK_RESULT_LOST, 2, 1), "RESULT_LOST for epoch 1 chunk 2"),
                          (("nack", fr.NACK_RESULT_LOST, 6, 1), "RESULT_LOST for epoch 1 chunk 6 after reuse"),
                          (("replay", 0, 22, 2), "replay from a leaving slot after 1,500 cycles"),
                          (("replay", 0, 23, 2), "replay from a leaving slot after 3,600 cycles"),
                          (("nack", fr.NACK_STALE_EPOCH, 21, 3), "STALE_EPOCH after the release")):
            checks.check(replies[key] == 1, f"reconfig quota: model predicted no {what}")
        commits = [cycle for model in result["models"] for cycle, opcode, job, code in model.cmd_results
                   if opcode == rm.CMD_MODIFY and code == 0]
        shrink = commits[-1]
        times = [event[0] - shrink for segment in result["segments"] for event in segment["events"]
                 if event[2] == "frame" and event[4] in lates]
        print(f"reconfig quota: late epoch 2 frames at {times} cycles after the shrink")
        unit = bm.UNIT_CYCLES
        checks.check(len(times) == 3 and all(t < unit - 200 or t > 2 * unit + 200 for t in times),
                     "reconfig quota: a late frame fell inside the release window")
        creates = [cycle - shrink for model in result["models"] for cycle, opcode, job, code in model.cmd_results
                   if opcode == rm.CMD_CREATE and job == 30 and cycle > shrink]
        print(f"reconfig quota: CREATE of job 30 at {creates} cycles after the shrink")
        checks.check(len(creates) == 2 and creates[0] < unit - 200 and creates[1] > 2 * unit + 200,
                     "reconfig quota: a CREATE fell inside the release window")

    stim.post_checks.append(post)


# COMMIT WITH FRAMES IN FLIGHT


def test_reconfig_commit_in_flight(stim):
    """Job 8's epoch changes while its results queue on port 2, and inner-node job 9's epoch
    changes while the parent's results for it arrive."""
    stim.configure_engine()
    parent = stim.worker(30, port=1)
    root = typed_job(8, fr.TYPE_BF16, fr.OP_SUM, fr.TYPE_FP32, 512, 2, base=300)
    root.update(members=0xF, range=16)
    inner = typed_job(9, fr.TYPE_FP32, fr.OP_SUM, fr.TYPE_FP32, 200, 3, inner=1, parent=parent, base=340)
    inner.update(range=4)
    stim.create(8, root)
    stim.create(9, inner)
    stim.start()
    workers = [stim.worker(rank, port=rank) for rank in range(4)]
    pair = [stim.worker(0, port=0, ipv6=1), stim.worker(1, port=3)]
    for worker in workers:
        stim.groups.append((root["group"], worker["id"]))
    for worker in pair:
        stim.groups.append((inner["group"], worker["id"]))
    chunks(stim, 9, inner, pair, 1, range(4), 20, gap=0)
    first = len(stim.frames)
    chunks(stim, 8, root, workers, 1, range(16), 50, gap=0)
    epoch_one = range(first, len(stim.frames))
    for seq in range(4):
        parent_answer(stim, parent, 9, inner, seq)
        stim.frames[-1]["not_before"] = 320
    stim.delay(230)
    bump_epoch(stim, 8, 2)
    bump_epoch(stim, 9, 2, inner["parent_epoch"])
    stim.drain()

    stim.start()
    late(stim, workers[3], 8, 1, 15, 10)
    chunks(stim, 8, dict(root, epoch=2), workers, 2, range(16, 20), 40)
    chunks(stim, 9, dict(inner, epoch=2), pair, 2, range(4, 8), 40)
    for seq in range(4, 8):
        parent_answer(stim, parent, 9, inner, seq)
    late_inner = fr.worker_frame(pair[1], ENGINE, 0, 9, 1, 3, 0, 0, [random_fp32(stim.random) for _ in range(200)])
    stim.frame(pair[1], late_inner, not_before=60, job=9, seq=3)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        segment = result["segments"][0]
        commits = {job: cycle for model in result["models"] for cycle, opcode, job, code in model.cmd_results
                   if opcode == rm.CMD_MODIFY and code == 0}
        checks.check(set(commits) == {8, 9}, f"commit in flight: commits decided {commits}")
        if set(commits) != {8, 9}:
            return
        old = [event[0] for event in segment["events"] if event[2] == "frame" and event[4] in epoch_one]
        results = [frame for frame in segment["egress"] if frame["port"] == 2
                   and (fr.parse_agg(frame["bytes"]) or {}).get("job") == 8
                   and (fr.parse_agg(frame["bytes"]) or {}).get("flags", 0) & fr.FLAG_RESULT
                   and fr.parse_agg(frame["bytes"])["seq"] < 16]
        after = [frame for frame in results if frame["last"] > commits[8]]
        print(f"commit in flight: job 8 last epoch 1 contribution at cycle {max(old)}, commit at {commits[8]}, "
              f"{len(after)} of {len(results)} epoch 1 results still on port 2 after it")
        checks.check(commits[8] - max(old) >= 30, "commit in flight: commit too close to the last contribution "
                     "for a fixed outcome")
        checks.check(len(after) > 0, "commit in flight: no job 8 result in flight at the commit")
        answers = [event[0] for event in segment["events"] if event[2] == "frame" and stim.frames[event[4]]["job"] == 9
                   and stim.frames[event[4]]["worker"] == parent["id"]]
        print(f"commit in flight: parent results for job 9 at cycles {answers}, commit at {commits[9]}")
        checks.check(min(answers) <= commits[9] + 20 and max(answers) >= commits[9] - 20,
                     "commit in flight: parent results did not arrive around the commit")
        replies = reply_kinds(result)
        print(f"commit in flight: replies {sorted(replies.items())}")
        checks.check(replies[("replay", 0, 15, 1)] == 1 and replies[("replay", 0, 3, 1)] == 1,
                     "commit in flight: model predicted no replays of the epoch 1 chunks")

    stim.post_checks.append(post)


# ADMISSION REFUSED ON OVERLAP


def test_reconfig_overlap(stim):
    """CREATE and MODIFY commands whose ranges overlap a live job or a job's pending slots are
    refused with OVERLAP, or with an earlier code when another check fails too, while job 3 runs
    in the contested slots. A refused job stays free and its frames get NO_JOB."""
    stim.configure_engine()
    owner = fp32_job(None, 3, members=3, count=48, out_port=2, rng_range=8, base=100)
    shrinking = fp32_job(None, 6, members=2, count=16, out_port=0, rng_range=8, base=200, timeout=0xFFFF)
    stim.create(3, owner)
    stim.create(6, shrinking)
    stim.write("INT_STATUS", 0x3F)
    stim.write("INT_ENABLE", rm.INT_CMD_DONE)
    stim.start()
    workers = [stim.worker(0, port=0), stim.worker(1, port=1, ipv6=1), stim.worker(2, port=3, vlan=0x0456)]
    for worker in workers:
        stim.groups.append((owner["group"], worker["id"]))
    chunks(stim, 3, owner, workers, 1, range(24), 20, gap=60)

    # (tag, command, entry, intended result code)
    plan = [
        (4, rm.CMD_CREATE, dict(owner, base=104, range=8), rm.RES_OVERLAP),
        (4, rm.CMD_CREATE, dict(owner, base=96, range=5), rm.RES_OVERLAP),
        (4, rm.CMD_CREATE, dict(owner, base=90, range=30), rm.RES_OVERLAP),
        (4, rm.CMD_CREATE, dict(owner, base=107, range=1), rm.RES_OVERLAP),
        (4, rm.CMD_CREATE, dict(owner, base=104, range=8, count=0), rm.RES_CONFIG),
        (4, rm.CMD_CREATE, dict(owner, base=108, range=4, group=0x1F4), rm.RES_OK),
        (4, rm.CMD_MODIFY, dict(owner, base=106, range=4, epoch=2, group=0x1F4), rm.RES_OVERLAP),
        (4, rm.CMD_MODIFY, dict(owner, base=100, range=1, epoch=1, group=0x1F4), rm.RES_EPOCH),
        (7, rm.CMD_CREATE, dict(owner, base=102, range=2, group=0x1F7), rm.RES_OVERLAP),
        (4, rm.CMD_MODIFY, dict(owner, base=112, range=4, epoch=2, group=0x1F4), rm.RES_OK),
        (6, rm.CMD_MODIFY, dict(shrinking, range=4, epoch=2), rm.RES_OK),
        (5, rm.CMD_CREATE, dict(owner, base=204, range=2, group=0x1F5), rm.RES_OVERLAP),
        (5, rm.CMD_CREATE, dict(owner, base=207, range=1, group=0x1F5), rm.RES_OVERLAP),
        (6, rm.CMD_MODIFY, dict(shrinking, range=2, epoch=3), rm.RES_PENDING),
        (5, rm.CMD_CREATE, dict(owner, base=208, range=2, group=0x1F5), rm.RES_OK),
    ]
    stim.delay(300)
    for tag, opcode, entry, _ in plan:
        for name, value in rm.shadow_values(entry).items():
            stim.write(name, value)
        stim.command(opcode, tag)
        stim.read("INT_STATUS")
        stim.write("INT_STATUS", rm.INT_CMD_DONE)
        stim.read("JOB_LIVE_LO")
    stim.drain()

    # the refused job 7 is still free, so its frames get a NO_JOB NACK
    stim.start()
    probe = stim.worker(0, port=2)
    data = fr.worker_frame(probe, ENGINE, 0, 7, 1, 0, 0, 0, [random_fp32(stim.random) for _ in range(48)])
    stim.frame(probe, data, not_before=10, job=7, seq=0)
    stim.drain()
    # the drain can end as the frame's tlast is taken, before its decision
    stim.delay(200)
    stim.read(rm.job_counter(7, "NACKS"))
    stim.final_reads()
    stim.plusargs.update(watchdog=100000)

    def reads(result, addr):
        return [event[4] for segment in result["segments"] for event in segment["events"]
                if event[2] == "read" and event[3] == addr]

    def post(checks, result):
        check_irq_follows(checks, result, "reconfig overlap")
        codes = command_codes(result)[2:]
        intended = [(opcode, tag, code) for tag, opcode, _, code in plan]
        print("reconfig overlap: command results " + ", ".join(f"{opcode}/{job} {NAMES[code]}"
                                                                 for opcode, job, code in codes))
        checks.check(codes == intended, f"reconfig overlap: model decided {codes}, intended {intended}")
        status = reads(result, rm.GLOBAL_REGS["CMD_STATUS"])[2:]
        seen = [(data >> 16 & 0x3F, data & 0x7) for data in status]
        checks.check(seen == [(tag, code) for tag, _, _, code in plan],
                     f"reconfig overlap: CMD_STATUS read {seen}")
        live = reads(result, rm.GLOBAL_REGS["JOB_LIVE_LO"])
        checks.check(all(not value >> 4 & 1 for value in live[:5]) and live[5] >> 4 & 1
                     and not any(value >> 7 & 1 for value in live),
                     f"reconfig overlap: JOB_LIVE_LO read {[hex(value) for value in live]}")
        checks.check(all(value >> 3 & 1 for value in live), "reconfig overlap: job 3 left the live set")
        flags = [data & rm.INT_CMD_DONE for data in reads(result, rm.GLOBAL_REGS["INT_STATUS"])]
        checks.check(len(flags) >= len(plan) and all(flags[:len(plan)]),
                     "reconfig overlap: CMD_DONE not set after every command")
        replies = reply_kinds(result)
        checks.check(replies[("nack", fr.NACK_NO_JOB, 0, 1)] == 1,
                     "reconfig overlap: no NO_JOB NACK for the refused job")
        nacks = reads(result, rm.job_counter(7, "NACKS"))
        checks.check(nacks[:1] == [1], f"reconfig overlap: NACKS of job 7 read {nacks}")
        results = sum(1 for model in result["models"] for item in model.egress
                      if item["kind"] == "result" and fr.parse_agg(item["bytes"])["job"] == 3)
        checks.check(results == 24, f"reconfig overlap: job 3 completed {results} of 24 rounds in the model")

    stim.post_checks.append(post)


# PARENT EPOCH CHANGE


def test_inner_parent_nack(stim):
    """The parent switch answers some partials of inner-node job 6 with a STALE_EPOCH NACK. The
    engine stores the NACK's epoch, sends the partial up again with it, and carries it in later
    partials. A NACK decided before its round is result-ready only stores the epoch. NACKs for a
    sequence that the slot does not hold partial-sent are dropped."""
    rng = stim.random
    stim.configure_engine()
    tag = 6
    leaves = [stim.worker(0, port=0), stim.worker(1, port=3, ipv6=1)]
    parent = stim.worker(9, port=2)
    job = fp32_job(None, tag, members=2, count=64, out_port=1, rng_range=4, inner=1, parent_tag=tag,
                   parent_rank=9, parent_port=parent["tuser"], parent_epoch=3, par_mac=0x02CC00000009,
                   par_ip=0x0A0000FE, par_udp=7400)
    stim.create(tag, job)
    stim.start()
    for worker in leaves:
        stim.groups.append((job["group"], worker["id"]))

    def answer(seq, epoch, partials):
        data = fr.worker_frame(parent, ENGINE, fr.FLAG_RESULT, tag, epoch, seq, 0, 0,
                               [random_fp32(rng) for _ in range(64)])
        stim.frame(parent, data, not_before=0, job=tag, seq=seq, wait_seq=seq, wait_partials=partials)

    def nack(seq, epoch, not_before, partials=0):
        data = fr.worker_frame(parent, ENGINE, fr.FLAG_NACK, tag, epoch, seq, 0, 0, [], reason=fr.NACK_STALE_EPOCH)
        stim.frame(parent, data, not_before=not_before, job=tag, seq=seq,
                   wait_seq=seq if partials else -1, wait_partials=partials)

    # a NACK for a sequence that no slot holds is dropped
    nack(9, 4, 20)
    epochs = {0: 4, 2: 5}
    for seq in range(4):
        start = 100 + 500 * seq
        for worker in leaves:
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(64)])
            stim.frame(worker, data, not_before=start, gap=rng.randint(0, 10), job=tag, seq=seq)
        if seq in epochs:
            # well after the round completes, so that it is result-ready
            nack(seq, epochs[seq], start + 200, partials=1)
            answer(seq, epochs[seq], 2)
        else:
            answer(seq, 3, 1)
        if seq == 0:
            # after the overwrite the round is done, so a late NACK is dropped
            nack(0, 4, start + 400)
    stim.drain()

    # The NACK's one beat ends in the cycle of the completing three-beat contribution, on a
    # higher port, so it is decided right after the round completes and before it can be
    # result-ready. It only stores the epoch, and the partial goes up once, with it.
    stim.start()
    early = fr.worker_frame(leaves[1], ENGINE, 0, tag, 1, 4, 0, 0, [random_fp32(rng) for _ in range(64)])
    stim.frame(leaves[1], early, not_before=10, job=tag, seq=4)
    last = fr.worker_frame(leaves[0], ENGINE, 0, tag, 1, 4, 0, 0, [random_fp32(rng) for _ in range(64)])
    stim.frame(leaves[0], last, not_before=100, job=tag, seq=4)
    completing = len(stim.frames) - 1
    nack(4, 6, 102)
    racing = len(stim.frames) - 1
    answer(4, 6, 1)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        seen = Counter()
        for segment in result["segments"]:
            for frame in segment["egress"]:
                fields = fr.parse_agg(frame["bytes"]) or {}
                if fields.get("flags", 0) & fr.FLAG_PARTIAL:
                    seen[("up", fields["seq"], fields["epoch"])] += 1
                elif fields.get("flags", 0) & fr.FLAG_RESULT:
                    seen[("down", fields["seq"], fields["epoch"])] += 1
        print(f"parent nack: frames by direction, sequence and epoch {dict(sorted(seen.items()))}")
        intended = {("up", 0, 3): 1, ("up", 0, 4): 1, ("down", 0, 1): 1, ("up", 1, 4): 1, ("down", 1, 1): 1,
                    ("up", 2, 4): 1, ("up", 2, 5): 1, ("down", 2, 1): 1, ("up", 3, 5): 1, ("down", 3, 1): 1,
                    ("up", 4, 6): 1, ("down", 4, 1): 1}
        checks.check(dict(seen) == intended, f"parent nack: frames {dict(seen)}, intended {intended}")
        ends = {event[4]: (event[0], event[3]) for segment in result["segments"] for event in segment["events"]
                if event[2] == "frame" and event[4] in (completing, racing)}
        print(f"parent nack: completing contribution and racing NACK ended at (cycle, port) "
              f"{ends.get(completing)} and {ends.get(racing)}")
        checks.check(len(ends) == 2 and ends[completing][0] == ends[racing][0]
                     and ends[completing][1] < ends[racing][1],
                     "parent nack: the racing NACK did not end in the completing cycle on a higher port")
        counts = result["models"][0].counters[tag]
        replays, drops = counts[rm.COUNTER_KINDS.index("REPLAYS")], counts[rm.COUNTER_KINDS.index("DROPS")]
        checks.check(replays == [2, 2] and drops == [3, 3],
                     f"parent nack: model counts REPLAYS {replays} and DROPS {drops}, intended 2 and 3")

    stim.post_checks.append(post)


TESTS = {
    "reconfig_quota": test_reconfig_quota,
    "reconfig_commit_in_flight": test_reconfig_commit_in_flight,
    "reconfig_overlap": test_reconfig_overlap,
    "inner_parent_nack": test_inner_parent_nack,
}
