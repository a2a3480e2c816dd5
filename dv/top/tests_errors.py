from collections import Counter

from run import ENGINE, fp32_job, random_fp32, reads_of
import frames as fr
import regmap as rm
from tests_arith import send_rounds

LANES = 64
BANKS = 4
LINES = 512 // LANES
NO_BIT = 0xFFFFFFFF


# ERROR INJECTION


def inject(stim, slot, line, first, second=NO_BIT):
    """Flip one or two bits of a line in both copies of a slot, in one cycle."""
    for copy in (0, 1):
        address = (2 * slot + copy) * LINES + line
        stim.ops.append(("J", (address % BANKS) << 16 | address // BANKS, first, second))


def irq_post(label):
    """Post check: irq rose and fell in the order that the model predicts."""

    def post(checks, result):
        for index, (segment, model) in enumerate(zip(result["segments"], result["models"])):
            seen = [level for _, level in segment["irq"]]
            expected = [level for _, level in model.irq_history[1:]]
            print(f"{label}: irq levels seen {seen}, model {expected}")
            checks.check(seen == expected, f"{label} segment {index}: irq went {seen}, model {expected}")

    return post


def ecc_post(label, corrected, uncorrectable, errors_seen):
    def post(checks, result):
        for model in result["models"]:
            for problem in model.ecc_problems:
                checks.check(False, f"{label}: injection not predictable: {problem}")
            checks.check(len(model.unpaired) == 0, f"{label}: {len(model.unpaired)} injections hit one copy only")
            print(f"{label}: {len(model.injections)} rows written with errors, model counts "
                  f"ECC_CORRECTED {model.regs['ECC_CORRECTED']} ECC_UNCORRECTABLE {model.regs['ECC_UNCORRECTABLE']}")
            checks.check((model.regs["ECC_CORRECTED"], model.regs["ECC_UNCORRECTABLE"]) == (corrected, uncorrectable),
                         f"{label}: model counted {model.regs['ECC_CORRECTED']} and {model.regs['ECC_UNCORRECTABLE']}"
                         f" errors, the test intends {corrected} and {uncorrectable}")
        for name in ("ECC_CORRECTED", "ECC_UNCORRECTABLE"):
            print(f"{label}: {name} read {[data for _, data in reads_of(result, rm.GLOBAL_REGS[name])]}")
        flagged = Counter()
        for segment in result["segments"]:
            for frame in segment["egress"]:
                fields = fr.parse_agg(frame["bytes"]) or {}
                if fields.get("flags", 0) & fr.FLAG_ERROR:
                    kind = "replay" if fields["flags"] & fr.FLAG_REPLAY else "result"
                    flagged[(kind, fields["seq"])] += 1
        print(f"{label}: frames with ERROR by kind and sequence {dict(flagged)}")
        checks.check(dict(flagged) == errors_seen, f"{label}: ERROR frames {dict(flagged)}, expected {errors_seen}")

    return post


def clear_interrupts(stim, enable):
    stim.write("INT_STATUS", 0x3F)
    stim.write("INT_ENABLE", enable)


def test_errors_secded_summing(stim):
    """Single-bit and double-bit errors written into lines of rounds still being summed.
    A later group reads them: single-bit errors are corrected, a double-bit error poisons
    its round, and a line that a round's first group writes carries no error. The
    interrupt is masked while the errors happen and is then enabled and cleared cause by
    cause."""
    rng = stim.random
    stim.configure_engine()
    tag = 4
    job = fp32_job(stim, tag, members=4, count=512, out_port=1, rng_range=4)
    fresh_tag = 5
    fresh = fp32_job(stim, fresh_tag, members=4, count=300, out_port=2, rng_range=1)
    stim.create(tag, job)
    stim.create(fresh_tag, fresh)
    clear_interrupts(stim, 0)
    stim.start()
    workers = [stim.worker(rank, port=rank) for rank in range(4)]
    for worker in workers:
        stim.groups.append((job["group"], worker["id"]))
        stim.groups.append((fresh["group"], worker["id"]))

    # ranks 0 and 1 open four rounds, each in a group of its own
    for seq in range(4):
        for worker in workers:
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, fr.TYPE_FP32, fr.OP_SUM,
                                   [random_fp32(rng) for _ in range(job["count"])])
            early = worker["rank"] < 2
            start = (50 if early else 1200) + 40 * seq + 15 * (worker["rank"] % 2)
            stim.frame(worker, data, not_before=start, job=tag, seq=seq)
    base = job["base"]
    stim.delay(700)
    inject(stim, base + 0, 0, 5)
    inject(stim, base + 0, 5, 1500)
    inject(stim, base + 1, 2, 7, 40)
    inject(stim, base + 2, 7, 2000)
    # the job with one slot has not started: its first group writes over the errors
    inject(stim, fresh["base"], 1, 12, 13)
    inject(stim, fresh["base"], 3, 900)
    for seq in range(2):
        for worker in workers:
            data = fr.worker_frame(worker, ENGINE, 0, fresh_tag, 1, seq, fr.TYPE_FP32, fr.OP_SUM,
                                   [random_fp32(rng) for _ in range(fresh["count"])])
            stim.frame(worker, data, not_before=1600 + 15 * worker["rank"], gap=10, job=fresh_tag, seq=seq,
                       wait_seq=seq - 1 if seq else -1)
    stim.drain()
    for name in ("ECC_CORRECTED", "ECC_UNCORRECTABLE", "INT_STATUS"):
        stim.read(name)

    # enable, then clear, one cause at a time
    stim.write("INT_ENABLE", rm.INT_ECC_CORRECTED)
    stim.read("INT_STATUS")
    stim.write("INT_STATUS", rm.INT_ECC_CORRECTED)
    stim.write("INT_ENABLE", rm.INT_ECC_CORRECTED | rm.INT_ECC_UNCORRECTABLE)
    stim.read("INT_STATUS")
    stim.write("INT_STATUS", rm.INT_ECC_UNCORRECTABLE)
    stim.read("INT_STATUS")
    stim.final_reads()
    stim.plusargs.update(axil_delay=0)
    stim.post_checks.append(ecc_post("summing", 3, 1, {("result", 1): 1}))
    stim.post_checks.append(irq_post("summing"))


def test_errors_secded_held(stim):
    """Single-bit and double-bit errors written into held copies. Replays read them: the
    single-bit error is corrected and counted again at each read, and a replay that reads
    the double-bit error carries ERROR. The next rounds in the slots write over the errors."""
    rng = stim.random
    stim.configure_engine()
    tag = 9
    job = fp32_job(stim, tag, members=3, count=200, out_port=3, rng_range=2, vlan=1, tci=0x0123)
    stim.create(tag, job)
    clear_interrupts(stim, 0x3F)
    stim.start()
    workers = [stim.worker(0, port=0), stim.worker(1, port=1, ipv6=1), stim.worker(2, port=2, vlan=0x0777)]
    values = {}

    def value_of(worker, seq):
        values[(worker["id"], seq)] = [random_fp32(rng) for _ in range(job["count"])]
        return values[(worker["id"], seq)]

    send_rounds(stim, tag, job, workers, 2, value_of, start=40, gap=10)
    stim.drain()
    base = job["base"]
    inject(stim, base, 1, 3)
    inject(stim, base + 1, 3, 10, 11)

    def again(worker, seq, not_before):
        data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, fr.TYPE_FP32, fr.OP_SUM, values[(worker["id"], seq)])
        stim.frame(worker, data, not_before=not_before, job=tag, seq=seq)

    stim.start()
    again(workers[0], 0, 20)
    again(workers[1], 0, 300)
    again(workers[2], 1, 600)
    again(workers[0], 1, 900)
    stim.drain()
    for name in ("ECC_CORRECTED", "ECC_UNCORRECTABLE", "INT_STATUS"):
        stim.read(name)
    stim.write("INT_STATUS", rm.INT_ECC_CORRECTED | rm.INT_ECC_UNCORRECTABLE)
    stim.read("INT_STATUS")

    # rounds 2 to 5 take both copies of both slots again, and their replays read clean lines
    stim.start()
    for seq in range(2, 6):
        for worker in workers:
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, fr.TYPE_FP32, fr.OP_SUM, value_of(worker, seq))
            stim.frame(worker, data, not_before=20, gap=rng.randint(0, 10), job=tag, seq=seq,
                       wait_seq=seq - 2, retx_timeout=4000, retx_max=2)
    stim.drain()
    stim.start()
    again(workers[1], 4, 20)
    again(workers[2], 5, 300)
    stim.drain()
    for name in ("ECC_CORRECTED", "ECC_UNCORRECTABLE", "INT_STATUS"):
        stim.read(name)
    stim.final_reads()
    stim.plusargs.update(axil_delay=0)
    stim.post_checks.append(ecc_post("held", 2, 2, {("replay", 1): 2}))
    stim.post_checks.append(irq_post("held"))


def test_axil_orders(stim):
    """Unmapped addresses, partial strobes, address before data and data before address,
    reads while a write waits, and runs of back-to-back accesses, beside live traffic."""
    rng = stim.random
    stim.configure_engine()
    tag = 2
    job = fp32_job(stim, tag, members=2, count=40, out_port=0, rng_range=4)
    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=rank + 1) for rank in range(2)]
    send_rounds(stim, tag, job, workers, 12, lambda worker, seq: [random_fp32(rng) for _ in range(40)],
                start=20, spacing=150, gap=40)

    # unmapped addresses: SLVERR, zero, and no effect
    unmapped = [0x001C, 0x0038, 0x003C, 0x0058, 0x007C, 0x00DC, 0x0200, 0x0400, 0x042C, 0x0500, 0x1020, 0x103C,
                0x2000, 0xFFFC]
    for addr in unmapped:
        stim.write(addr, 0xDEADBEEF)
        stim.read(addr)

    # partial strobes, on registers that the running job does not use
    mac_lo = rm.GLOBAL_REGS["SH_GRP_MAC_LO"]
    stim.write(mac_lo, 0xFFFFFFFF)
    for data, strb in ((0x11223344, 0x1), (0x55667788, 0x6), (0x99AABBCC, 0x8), (0x01020304, 0x0), (0x0A0B0C0D, 0x9)):
        stim.write(mac_lo, data, strb)
        stim.read(mac_lo)
    stim.write("UDP_PORT", 0xABCD0000 | ENGINE["udp_port"])
    stim.read("UDP_PORT")
    stim.write("SH_SLOTS", 0xFFFFFFFF)
    stim.write("SH_SLOTS", 0x00120000, 0x4)
    stim.read("SH_SLOTS")
    stim.write("SH_FORMAT", 0xFFFFFFFF, 0xC)
    stim.read("SH_FORMAT")

    # write-one-to-clear and command registers under partial strobes
    stim.read("INT_STATUS")
    stim.write("INT_STATUS", rm.INT_CMD_DONE, 0x2)
    stim.read("INT_STATUS")
    stim.write("INT_STATUS", rm.INT_CMD_DONE, 0x1)
    stim.read("INT_STATUS")
    stim.write("CMD", rm.CMD_LOAD | tag << 16, 0x0)
    stim.ops.append(("P", rm.GLOBAL_REGS["CMD_STATUS"], 0x80000000, 0))
    stim.read("CMD_STATUS")
    stim.read("SH_SLOTS")
    stim.write("TIMEOUT_POP", 1, 0x0)

    # read-only, write-only and the two low address bits
    stim.write("ID", 0x12345678)
    stim.read("ID")
    stim.read("CMD")
    stim.read("TIMEOUT_POP")
    stim.read(0x0003)
    stim.write(rm.GLOBAL_REGS["SH_PAR_MAC_HI"] | 0x2, 0x00001234)
    stim.read(rm.GLOBAL_REGS["SH_PAR_MAC_HI"] | 0x1)

    # channel orders: (address delay, data delay, read delay or 255 for none)
    orders = [(0, 6, 255), (6, 0, 255), (0, 10, 3), (8, 0, 2), (0, 0, 0), (0, 0, 1), (0, 0, 2), (3, 3, 0),
              (12, 2, 6), (2, 12, 6)]
    for index, (aw, w, ar) in enumerate(orders):
        stim.ops.append(("M", mac_lo, 0x5A000000 | index << 8 | rng.getrandbits(8), 0xF | aw << 8 | w << 16 | ar << 24))
        stim.read(mac_lo)
    stim.ops.append(("M", rm.GLOBAL_REGS["INT_ENABLE"], 0x15, 0x1 | 0 << 8 | 4 << 16 | 1 << 24))
    stim.ops.append(("M", 0x0038, 0x77, 0xF | 2 << 8 | 0 << 16 | 0 << 24))

    # back-to-back runs
    run = [("W", rm.GLOBAL_REGS["SH_GRP_UDP"], 1, 0xF), ("R", rm.GLOBAL_REGS["SH_GRP_UDP"], 0, 0),
           ("W", rm.GLOBAL_REGS["SH_GRP_UDP"], 2, 0xF), ("R", rm.GLOBAL_REGS["SH_GRP_UDP"], 0, 0),
           ("W", rm.GLOBAL_REGS["SH_PAR_UDP"], 3, 0xF), ("W", rm.GLOBAL_REGS["SH_PAR_UDP"], 4, 0xF),
           ("R", rm.GLOBAL_REGS["SH_PAR_UDP"], 0, 0), ("R", rm.GLOBAL_REGS["ID"], 0, 0),
           ("R", rm.GLOBAL_REGS["PARAMS"], 0, 0), ("W", 0x001C, 5, 0xF), ("R", 0x001C, 0, 0),
           ("W", rm.GLOBAL_REGS["INT_ENABLE"], 0x3F, 0xF), ("R", rm.GLOBAL_REGS["INT_ENABLE"], 0, 0),
           ("R", rm.GLOBAL_REGS["SH_EPOCH"], 0, 0), ("W", mac_lo, 0x00C0FFEE, 0xF),
           ("R", mac_lo, 0, 0), ("W", rm.GLOBAL_REGS["SH_PAR_MAC_HI"], 0x4321, 0xF),
           ("R", rm.GLOBAL_REGS["CTRL"], 0, 0)]
    for _ in range(2):
        stim.ops.append(("T", len(run), 0, 0))
        stim.ops += run
    stim.write("UDP_PORT", ENGINE["udp_port"])
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(axil_delay=2)

    def post(checks, result):
        responses = Counter()
        for segment in result["segments"]:
            for event in segment["events"]:
                if event[2] == "write":
                    responses[("write", event[6])] += 1
                elif event[2] == "read":
                    responses[("read", event[5])] += 1
        print(f"axil: responses by kind and code {dict(sorted(responses.items()))}")
        checks.check(responses[("write", 2)] >= len(unmapped) and responses[("read", 2)] >= len(unmapped),
                     "axil: fewer SLVERR responses than unmapped accesses")
        print(f"axil: {sum(responses.values())} register accesses checked against the model")

    stim.post_checks.append(post)


TESTS = {
    "errors_secded_summing": test_errors_secded_summing,
    "errors_secded_held": test_errors_secded_held,
    "axil_orders": test_axil_orders,
}
