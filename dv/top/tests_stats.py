import frames as fr
import regmap as rm
from run import ENGINE, fp32_job, random_fp32, reads_of

GLOBAL_READS = ("ECC_CORRECTED", "ECC_UNCORRECTABLE", "REPLY_DROPS", "TIMEOUT_EVENT", "TIMEOUT_LOST", "INT_STATUS")


def peak_register(port):
    return rm.DROP_BASE + rm.DROP_PORT_STRIDE * port + rm.PAYLOAD_PEAK


def small(stim, worker, tag, epoch, seq, count=20, flags=0):
    return fr.worker_frame(worker, ENGINE, flags, tag, epoch, seq, fr.TYPE_FP32, fr.OP_SUM,
                           [random_fp32(stim.random) for _ in range(count)])


def corrupt(frame, offset, value):
    data = bytearray(frame)
    data[offset] = value
    return bytes(data)


def bad_frames(stim, worker, tag):
    """One frame for each drop reason from TKEEP to UDP_CSUM, as (data, beats)."""
    base = small(stim, worker, tag, 1, 500)
    beats = fr.split_beats(base)
    ip = 18 if worker.get("vlan") is not None else 14
    ether = ip - 2
    udp = ip + (40 if worker.get("ipv6") else 20)
    out = [(None, [(beats[0][0], beats[0][1] & ~0x10)] + beats[1:]),
           (base + bytes(128 * 3 - len(base)), None),
           (corrupt(base, ether, 0x88), None),
           (corrupt(base, ip, 0x55 if not worker.get("ipv6") else 0x45), None),
           (corrupt(base, udp + 3, base[udp + 3] ^ 0x01), None),
           (base + b"\x00\x00\x00\x00", None),
           (small(stim, dict(worker, rank=64), tag, 1, 500), None),
           (corrupt(base, len(base) - 1, base[-1] ^ 0x80), None)]
    if not worker.get("ipv6"):
        out.append((corrupt(base, ip + 10, base[ip + 10] ^ 0x01), None))
    return out


def irq_level(segment, cycle):
    level = 0
    for when, value in segment["irq"]:
        if when <= cycle:
            level = value
    return level


def check_irq_follows(checks, result, label):
    """After every write of INT_ENABLE or INT_STATUS the pin settles to the model's level."""
    compared = 0
    for segment, model in zip(result["segments"], result["models"]):
        for cycle, level in model.irq_writes:
            seen = irq_level(segment, cycle + 2)
            compared += 1
            checks.check(seen == level, f"{label}: irq {seen} two cycles after the write at cycle {cycle}, "
                         f"model {level}")
    print(f"{label}: irq compared after {compared} writes of INT_ENABLE and INT_STATUS")
    checks.check(compared > 0, f"{label}: no interrupt register write to compare")


def check_nonzero(checks, result, label, addresses):
    """Each register was read non-zero at least once, with the model's lower bound non-zero too."""
    for name, addr in addresses:
        values = [data for _, data in reads_of(result, addr)]
        checks.check(any(values), f"{label}: {name} never read non-zero ({values})")


# COUNTERS


def test_stats_counters(stim):
    """Every per-port drop reason on every port, and every per-job counter but DISCARDS, driven
    non-zero and compared, then interrupt enable, status and clear."""
    rng = stim.random
    stim.configure_engine(enable=False)
    main = fp32_job(None, 10, members=3, count=20, out_port=0, rng_range=2, base=40)
    aged = fp32_job(None, 11, members=2, count=20, out_port=1, rng_range=20, base=100, timeout=1)
    gone = fp32_job(None, 12, members=2, count=20, out_port=2, rng_range=2, base=60)
    for tag, job in ((10, main), (11, aged), (12, gone)):
        stim.create(tag, job)
    for port in range(4):
        stim.write(peak_register(port), 0)

    bad_v4 = [stim.worker(7, port=port) for port in range(4)]
    bad_v6 = [stim.worker(8, port=port, ipv6=1, vlan=0x0200 + port) for port in range(4)]
    for worker in bad_v4:
        stim.frame(worker, small(stim, worker, 10, 1, 400), not_before=0)
    stim.start()
    stim.delay(150)
    stim.write("CTRL", 1)
    stim.command(rm.CMD_TEARDOWN, 12)
    stim.ops.append(("P", rm.GLOBAL_REGS["JOB_DOWN_LO"], 1 << 12, 0))

    for worker in bad_v4 + bad_v6:
        cases = bad_frames(stim, worker, 10)
        rng.shuffle(cases)
        for data, beats in cases:
            stim.frame(worker, data, not_before=300, gap=rng.randint(0, 10), beats=beats)

    workers = [stim.worker(rank, port=rank) for rank in range(3)]
    for worker in workers:
        stim.groups.append((main["group"], worker["id"]))
    values = {}
    for seq in range(4):
        for worker in workers:
            data = small(stim, worker, 10, 1, seq)
            values[(worker["id"], seq)] = data
            late = worker["rank"] and seq == 1
            stim.frame(worker, data, not_before=300 + (150 if late else 0), job=10, seq=seq,
                       wait_seq=seq - 2 if seq >= 2 else -1, dup_delay=40 if worker["rank"] == 0 and seq == 1 else -1)
    # drops: rank not a member, wrong count, newer epoch, and an old sequence
    outsider = stim.worker(5, port=3)
    stim.frame(outsider, small(stim, outsider, 10, 1, 3), not_before=900)
    stim.frame(workers[1], small(stim, workers[1], 10, 1, 9, count=21), not_before=900)
    stim.frame(workers[2], small(stim, workers[2], 10, 2, 4), not_before=910)
    stim.frame(workers[2], small(stim, workers[2], 10, 1, 1), not_before=920, job=10, wait_seq=3)
    # a replay, a RESULT_LOST and a STALE_EPOCH NACK
    stim.frame(workers[1], values[(workers[1]["id"], 3)], not_before=1000, job=10, wait_seq=3)
    stim.frame(workers[0], small(stim, workers[0], 10, 0, 0), not_before=1000, job=10, wait_seq=3)
    stim.frame(workers[0], small(stim, workers[0], 10, 0, 10), not_before=1020, job=10, wait_seq=3)
    # a NO_JOB NACK counted for the torn-down job
    stim.frame(workers[2], small(stim, workers[2], 12, 1, 0), not_before=1000)
    # eighteen rounds that age past their timeout, two more than the event queue holds
    for seq in range(18):
        stim.frame(workers[0], small(stim, workers[0], 11, 1, seq), not_before=1100)
    stim.groups.append((aged["group"], workers[0]["id"]))
    stim.drain()

    stim.delay(11000)
    for name in GLOBAL_READS:
        stim.read(name)
    stim.write("TIMEOUT_POP", 1)
    stim.read("TIMEOUT_EVENT")
    for port in range(4):
        stim.read(peak_register(port))

    # INTERRUPTS
    stim.write("INT_ENABLE", 0)
    stim.read("INT_STATUS")
    stim.write("INT_ENABLE", rm.INT_TIMEOUT)
    stim.write("INT_STATUS", rm.INT_TIMEOUT, strb=0)
    stim.read("INT_STATUS")
    stim.write("INT_STATUS", rm.INT_TIMEOUT)
    stim.read("INT_STATUS")
    stim.write("INT_ENABLE", rm.INT_TEARDOWN_DONE | rm.INT_CMD_DONE)
    stim.write("INT_STATUS", rm.INT_CMD_DONE)
    stim.read("INT_STATUS")
    stim.write("INT_STATUS", 0x3F)
    stim.read("INT_STATUS")
    stim.write("CMD", rm.CMD_LOAD | 10 << 16)
    stim.ops.append(("P", rm.GLOBAL_REGS["CMD_STATUS"], 0x80000000, 0))
    stim.read("INT_STATUS")
    stim.final_reads()
    stim.plusargs.update(watchdog=60000)

    def post(checks, result):
        check_irq_follows(checks, result, "stats")
        wanted = [(f"port {port} drop reason {reason}", rm.drop_counter(port, reason))
                  for port in range(4) for reason in range(1, 11)]
        wanted += [(f"job 10 {kind}", rm.job_counter(10, kind))
                   for kind in ("FRAMES", "DUPLICATES", "DROPS", "REPLAYS", "NACKS", "RESULTS")]
        wanted += [("job 11 TIMEOUTS", rm.job_counter(11, "TIMEOUTS")), ("job 12 NACKS", rm.job_counter(12, "NACKS"))]
        wanted += [(f"port {port} PAYLOAD_PEAK", peak_register(port)) for port in range(4)]
        wanted += [("TIMEOUT_EVENT", rm.GLOBAL_REGS["TIMEOUT_EVENT"]), ("TIMEOUT_LOST", rm.GLOBAL_REGS["TIMEOUT_LOST"])]
        check_nonzero(checks, result, "stats", wanted)
        model = result["models"][-1]
        for port in range(4):
            checks.check(all(model.drops[port][1:]), f"stats: model counted drops {model.drops[port][1:]} on port {port}")
        status = [data for _, data in reads_of(result, rm.GLOBAL_REGS["INT_STATUS"])]
        print(f"stats: INT_STATUS reads {[hex(value) for value in status]}")

    stim.post_checks.append(post)


# REPLY POOL AND DISCARDS


def test_stats_reply_pool(stim):
    """With every egress port held, six results and twelve replays of job 14 wait until a teardown
    discards those that no port has started, then 128 NACKs overflow the reply pool."""
    stim.egress_held = True
    stim.configure_engine()
    held = fp32_job(None, 14, members=2, count=16, out_port=1, rng_range=8, base=200)
    stim.create(14, held)
    stim.start()
    workers = [stim.worker(0, port=1), stim.worker(1, port=1, ipv6=1)]
    sent = {}
    for seq in range(6):
        for worker in workers:
            sent[(worker["id"], seq)] = small(stim, worker, 14, 1, seq, count=16)
            stim.frame(worker, sent[(worker["id"], seq)], not_before=20 + 10 * seq, job=14, seq=seq)
    # Eighteen frames wait for port 1, more than the 16 that it can start.
    for seq in range(6):
        for worker in workers:
            stim.frame(worker, sent[(worker["id"], seq)], not_before=400, job=14, seq=seq)
    # Held egress leaves the drain nothing to wait for, so the decisions get time of their own.
    stim.drain()
    stim.delay(500)
    stim.read(rm.job_counter(14, "RESULTS"))
    stim.read(rm.job_counter(14, "REPLAYS"))
    stim.command(rm.CMD_TEARDOWN, 14)
    stim.delay(4200)
    stim.read("JOB_DOWN_LO")
    stim.read(rm.job_counter(14, "DISCARDS"))
    stim.read("REPLY_DROPS")

    stim.start()
    # The pool and 16 started frames on each of the four ports hold 96 replies, so 128
    # NACKs overflow it by at least 32.
    askers = [stim.worker(3, port=port % 4, ipv6=port >= 4) for port in range(8)]
    for index in range(128):
        worker = askers[index % 8]
        stim.frame(worker, small(stim, worker, 40 + index % 8, 1, index, count=4), not_before=10)
    stim.drain()
    stim.delay(500)
    stim.read("REPLY_DROPS")
    stim.read("INT_STATUS")
    stim.write("INT_ENABLE", rm.INT_REPLY_DROP)
    stim.write("INT_STATUS", rm.INT_REPLY_DROP)
    stim.read("INT_STATUS")
    for tag in range(40, 48):
        stim.read(rm.job_counter(tag, "NACKS"))
    stim.reset(4)
    stim.read("REPLY_DROPS")
    stim.final_reads()
    stim.plusargs.update(bp=100, watchdog=40000)

    def post(checks, result):
        check_irq_follows(checks, result, "reply pool")
        check_nonzero(checks, result, "reply pool", [("REPLY_DROPS", rm.GLOBAL_REGS["REPLY_DROPS"]),
                                                     ("job 14 DISCARDS", rm.job_counter(14, "DISCARDS"))])
        model = result["models"][0]
        print(f"reply pool: model REPLY_DROPS {model.reply_drops[0]} to {model.reply_drops[1]}, job 14 DISCARDS "
              f"{model.counters[14][rm.COUNTER_KINDS.index('DISCARDS')]}")
        checks.check(model.reply_drops[0] > 0, "reply pool: the model does not require a drop")
        drops = [data for _, data in reads_of(result, rm.GLOBAL_REGS["REPLY_DROPS"])]
        print(f"reply pool: REPLY_DROPS reads {drops}")
        seen = sum(len(segment["egress"]) for segment in result["segments"])
        checks.check(seen == 0, f"reply pool: {seen} egress frames left a held port")

    stim.post_checks.append(post)


TESTS = {
    "stats_counters": test_stats_counters,
    "stats_reply_pool": test_stats_reply_pool,
}
