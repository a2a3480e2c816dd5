#!/usr/bin/env python3
import fcntl
import hashlib
import os
import random
import shutil
import struct
import subprocess
import sys
from collections import Counter

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import bbk_model as bm  # noqa: E402
import frames as fr  # noqa: E402
import regmap as rm  # noqa: E402

VERILATOR = os.environ.get("VERILATOR", "verilator")
DUT_LIST = os.environ.get("BBK_DUT_F", "rtl/bbk_sim.f")
BUILD_DIR = os.environ.get("BBK_TOP_BUILD", os.path.join(ROOT, "build", "top", "_build"))
LATENCY_TARGET = 64

ENGINE = {"mac": 0x02BB00000001, "ipv4": 0x0A000001, "ipv6": 0xFD0000000000000000000000000000E1,
          "udp_port": 4791}


# BUILD


def build():
    """Build the simulation once; concurrent runs wait on the lock."""
    os.makedirs(BUILD_DIR, exist_ok=True)
    sources = [os.path.join(ROOT, "dv", "top", "tb_top.sv"), os.path.join(ROOT, "dv", "sva", "bbk_top_sva.sv")]
    dut_list = os.path.join(ROOT, DUT_LIST)
    digest = hashlib.sha256()
    try:
        for path in sources + listed_files(dut_list):
            with open(path, "rb") as source:
                digest.update(path.encode() + source.read())
    except OSError as error:
        raise RuntimeError(f"design sources incomplete: {error}")
    stamp = os.path.join(BUILD_DIR, "stamp")
    binary = os.path.join(BUILD_DIR, "Vtb_top")
    with open(os.path.join(BUILD_DIR, "lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(binary) and os.path.exists(stamp) and open(stamp).read() == digest.hexdigest():
            return binary
        command = [VERILATOR, "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-WIDTH",
                   "--timescale", "1ns/1ps", "--x-assign", "unique", "--x-initial", "unique",
                   "+incdir+" + os.path.join(ROOT, "rtl"), "-f", dut_list] + sources + [
                   "--top-module", "tb_top", "-Mdir", BUILD_DIR, "-j", str(min(os.cpu_count() or 1, 8))]
        lint_waivers = os.path.join(ROOT, "rtl", "lint.vlt")
        if os.path.exists(lint_waivers) and DUT_LIST == "rtl/bbk_sim.f":
            command.insert(1, lint_waivers)
        with open(os.path.join(BUILD_DIR, "build.log"), "w") as log:
            status = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode
        if status != 0:
            raise RuntimeError(f"build failed, see {os.path.join(BUILD_DIR, 'build.log')}")
        with open(stamp, "w") as out:
            out.write(digest.hexdigest())
    return binary


def listed_files(path):
    files = []
    base = ROOT
    with open(path) as listing:
        for line in listing:
            line = line.split("//")[0].strip()
            if not line or line.startswith("+"):
                continue
            parts = line.split()
            if parts[0] in ("-f", "-F"):
                files += listed_files(os.path.join(base, parts[1]))
            elif not parts[0].startswith("-"):
                files.append(os.path.join(base, parts[0]))
    return files


# STIMULUS


class Stimulus:
    def __init__(self, seed):
        self.random = random.Random(seed)
        self.workers = []
        self.groups = []
        self.frames = []
        self.ops = []
        self.phase = 0
        self.plusargs = {}
        self.expect_unresolved = 0
        self.jobs_used = set()

    def worker(self, rank, port, ipv6=0, vlan=None):
        index = len(self.workers)
        tuser = 0x10 + index
        record = {"id": index, "rank": rank, "port": port, "tuser": tuser, "mac": 0x020000AA0000 + index,
                  "ip": (0xFD00 << 112 | 0x100 + index) if ipv6 else 0x0A010000 + index, "udp": 5000 + index,
                  "ipv6": ipv6, "vlan": vlan}
        self.workers.append(record)
        return record

    def write(self, name_or_addr, value, strb=0xF):
        addr = rm.GLOBAL_REGS[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        self.ops.append(("W", addr, value & 0xFFFFFFFF, strb))

    def read(self, name_or_addr):
        addr = rm.GLOBAL_REGS[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        self.ops.append(("R", addr, 0, 0))

    def command(self, opcode, job):
        self.write("CMD", opcode | job << 16)
        self.ops.append(("P", rm.GLOBAL_REGS["CMD_STATUS"], 0x80000000, 0))
        self.read("CMD_STATUS")

    def configure_engine(self, enable=True):
        for name, value in rm.engine_values(ENGINE).items():
            self.write(name, value)
        self.write("INT_ENABLE", 0x3F)
        if enable:
            self.write("CTRL", 1)

    def create(self, tag, job):
        for name, value in rm.shadow_values(job).items():
            self.write(name, value)
        self.command(rm.CMD_CREATE, tag)
        self.jobs_used.add(tag)

    def start(self):
        self.ops.append(("S", 0, 0, 0))
        self.phase += 1

    def reset(self, cycles):
        self.ops.append(("X", cycles, 0, 0))
        self.phase += 1

    def delay(self, cycles):
        self.ops.append(("D", cycles, 0, 0))

    def drain(self):
        self.ops.append(("Q", 0, 0, 0))

    def final_reads(self, ports=4):
        for name in ("ID", "PARAMS", "CTRL", "INT_STATUS", "JOB_LIVE_LO", "JOB_LIVE_HI", "REPLY_DROPS"):
            self.read(name)
        for port in range(ports):
            for reason in range(1, 11):
                self.read(rm.drop_counter(port, reason))
        for tag in sorted(self.jobs_used):
            for kind in rm.COUNTER_KINDS:
                self.read(rm.job_counter(tag, kind))
        self.ops.append(("E", 0, 0, 0))

    def frame(self, worker, data, not_before=0, gap=0, wait_seq=-1, job=0, seq=0, drop_mask=0, dup_delay=-1,
              retx_timeout=0, retx_max=0, beats=None):
        self.frames.append({"worker": worker["id"], "phase": self.phase, "not_before": not_before, "gap": gap,
                            "wait_seq": wait_seq, "job": job, "seq": seq, "drop_mask": drop_mask,
                            "dup_delay": dup_delay, "retx_timeout": retx_timeout, "retx_max": retx_max,
                            "beats": beats if beats is not None else fr.split_beats(data)})

    def write_files(self, outdir):
        with open(os.path.join(outdir, "workers.txt"), "w") as out:
            for worker in self.workers:
                out.write(f"W {worker['id']} {worker['port']} {worker['tuser']}\n")
            for group, worker in self.groups:
                out.write(f"G {group} {worker}\n")
        with open(os.path.join(outdir, "frames.txt"), "w") as out:
            for index, frame in enumerate(self.frames):
                out.write(f"F {index} {frame['worker']} {frame['phase']} {frame['not_before']} {frame['gap']} "
                          f"{frame['wait_seq']} {frame['job']} {frame['seq']} {frame['drop_mask']} "
                          f"{frame['dup_delay']} {frame['retx_timeout']} {frame['retx_max']} "
                          f"{len(frame['beats'])}\n")
                for data, keep in frame["beats"]:
                    out.write(f"{keep:032x} {int.from_bytes(data[::-1], 'big'):0256x}\n")
        with open(os.path.join(outdir, "regs.txt"), "w") as out:
            for op, a, b, c in self.ops:
                out.write(f"{op} {a:x} {b:x} {c:x}\n")


def random_fp32(rng, special=True):
    pick = rng.random()
    if special and pick < 0.02:
        return rng.choice([0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0x80000000, 0, 1, 0x807FFFFF,
                           0x7F7FFFFF, 0xFF7FFFFF])
    exponent = rng.randint(100, 154) if pick < 0.9 else rng.randint(0, 254)
    return rng.getrandbits(1) << 31 | exponent << 23 | rng.getrandbits(23)


def fp32_job(stim, tag, members, count, out_port, rng_range=8, **extra):
    job = {"members": (1 << members) - 1, "base": 16 * tag, "range": rng_range, "in_type": fr.TYPE_FP32,
           "op": fr.OP_SUM, "out_type": fr.TYPE_FP32, "count": count, "out_port": out_port, "epoch": 1,
           "group": 0x100 + tag, "quantum": 2048, "ttl": 64, "dscp": 12, "grp_mac": 0x01005E000000 + tag,
           "grp_ip": 0xEF000000 + tag, "grp_udp": 7000 + tag}
    job.update(extra)
    return job


def chunk_traffic(stim, tag, job, workers, chunks, values_of, start=200, retx=4000, drop_mask_of=None,
                  dup_of=None):
    """Every worker sends every chunk, waiting for the result of chunk s - range first."""
    for worker in workers:
        stim.groups.append((job["group"], worker["id"]))
    for seq in range(chunks):
        for worker in workers:
            data = fr.worker_frame(worker, ENGINE, 0, tag, job["epoch"], seq, job["in_type"], job["op"],
                                   values_of(worker, seq))
            wait = seq - job["range"] if seq >= job["range"] else -1
            stim.frame(worker, data, not_before=start, gap=stim.random.randint(0, 20), wait_seq=wait, job=tag,
                       seq=seq, drop_mask=drop_mask_of(worker, seq) if drop_mask_of else 0,
                       dup_delay=dup_of(worker, seq) if dup_of else -1, retx_timeout=retx, retx_max=3)


# TESTS


def test_fp32_single_port(stim, backpressure=False):
    rng = stim.random
    stim.configure_engine()
    tag = 5
    job = fp32_job(stim, tag, members=4, count=300, out_port=2)
    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=0) for rank in range(4)]
    chunk_traffic(stim, tag, job, workers, chunks=6 if backpressure else 4,
                  values_of=lambda worker, seq: [random_fp32(rng) for _ in range(job["count"])])
    stim.drain()
    stim.final_reads()
    if backpressure:
        stim.plusargs.update(bp=40, gap=20, beat_gap=10)


def test_fp32_backpressure(stim):
    test_fp32_single_port(stim, backpressure=True)


def test_reset_mid_traffic(stim):
    rng = stim.random
    stim.configure_engine()
    tag = 2
    job = fp32_job(stim, tag, members=3, count=512, out_port=1)
    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=rank) for rank in range(3)]
    chunk_traffic(stim, tag, job, workers, chunks=16,
                  values_of=lambda worker, seq: [random_fp32(rng) for _ in range(job["count"])], start=50)
    stim.delay(400)
    stim.reset(6)

    # first cycle after reset: a frame on port 3 and a read of ID
    probe = stim.worker(0, port=3)
    stim.frame(probe, fr.worker_frame(probe, ENGINE, 0, tag, 1, 0, 0, 0, [0] * 4), not_before=0)
    stim.read("ID")
    stim.configure_engine()
    stim.create(tag, job)
    stim.start()
    after = [stim.worker(rank, port=rank % 2) for rank in range(3)]
    chunk_traffic(stim, tag, job, after, chunks=4,
                  values_of=lambda worker, seq: [random_fp32(rng) for _ in range(job["count"])], start=50)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(gap=10)


def corrupt(frame, offset, value):
    data = bytearray(frame)
    data[offset] = value
    return bytes(data)


def test_bad_frames(stim):
    rng = stim.random
    stim.configure_engine(enable=False)
    tag = 9
    job = fp32_job(stim, tag, members=3, count=40, out_port=0)
    stim.create(tag, job)
    workers = [stim.worker(0, port=0), stim.worker(1, port=1, ipv6=1), stim.worker(2, port=1, vlan=0x3007)]
    bad_v4 = stim.worker(1, port=2)
    bad_v6 = stim.worker(2, port=3, ipv6=1, vlan=0x0011)

    def good(worker, seq=100, count=40, **extra):
        return fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(count)],
                               **extra)

    # disabled, then enabled traffic
    stim.frame(bad_v4, good(bad_v4), not_before=0)
    stim.start()
    stim.delay(100)
    stim.write("CTRL", 1)
    chunk_traffic(stim, tag, job, workers, chunks=6,
                  values_of=lambda worker, seq: [random_fp32(rng) for _ in range(job["count"])], start=300)

    def bad_set(worker, ip_offset):
        frames = []
        base = good(worker)
        beats = fr.split_beats(base)
        frames.append(("tkeep", None, [(beats[0][0], beats[0][1] & ~0x10)]))
        long_frame = base + bytes(128 * 3 - len(base))
        frames.append(("oversize", long_frame, None))
        ether = 16 if worker.get("vlan") is not None else 12
        frames.append(("eth", corrupt(base, ether, 0x88), None))
        frames.append(("eth short", base[:ether + 30], None))
        frames.append(("ip", corrupt(base, ip_offset, 0x55 if not worker.get("ipv6") else 0x45), None))
        if not worker.get("ipv6"):
            frames.append(("ip csum", corrupt(base, ip_offset + 10, base[ip_offset + 10] ^ 0x01), None))
        udp = ip_offset + (40 if worker.get("ipv6") else 20)
        frames.append(("udp port", corrupt(base, udp + 3, base[udp + 3] ^ 0x01), None))
        frames.append(("length", base + b"\x00\x00\x00\x00", None))
        frames.append(("header", fr.worker_frame(worker, ENGINE, 0, tag, 1, 100, 0, 7, [1] * 40), None))
        frames.append(("header", fr.worker_frame(dict(worker, rank=64), ENGINE, 0, tag, 1, 100, 0, 0, [1] * 40),
                       None))
        frames.append(("header", fr.worker_frame(worker, ENGINE, fr.FLAG_NACK, tag, 1, 100, 0, 0, [1] * 4), None))
        frames.append(("udp csum", corrupt(base, len(base) - 1, base[-1] ^ 0x80), None))
        return frames

    for worker, ip_offset in ((bad_v4, 14), (bad_v6, 18)):
        cases = bad_set(worker, ip_offset)
        rng.shuffle(cases)
        for _, data, beats in cases:
            stim.frame(worker, data, not_before=300, gap=rng.randint(0, 40), beats=beats)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(gap=15, bp=10)


def random_bf16(rng):
    return random_fp32(rng) >> 16


def test_bf16_four_ports(stim):
    rng = stim.random
    stim.configure_engine()
    tag = 12
    job = fp32_job(stim, tag, members=8, count=512, out_port=3, in_type=fr.TYPE_BF16, out_type=fr.TYPE_BF16,
                   rng_range=4, ipv6=1, vlan=1, tci=0x6064, grp_ip=0xFF0E0000000000000000000000000101)
    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=rank % 4, ipv6=rank % 2, vlan=0x0100 + rank if rank > 4 else None)
               for rank in range(8)]
    chunk_traffic(stim, tag, job, workers, chunks=8,
                  values_of=lambda worker, seq: [random_bf16(rng) for _ in range(job["count"])])
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(align=24)


def test_exact_saturation(stim):
    rng = stim.random
    stim.configure_engine()
    tag = 33
    job = fp32_job(stim, tag, members=3, count=128, out_port=0, op=fr.OP_EXACT, scale=12)

    def values(worker, seq):
        out = []
        for _ in range(job["count"]):
            pick = rng.random()
            if pick < 0.1:
                out.append(rng.choice([0x7F800000, 0xFF800000, 0x7FC00000, 0x4B000000, 0xCB000000]))
            elif pick < 0.2:
                out.append(rng.getrandbits(1) << 31 | rng.randint(140, 150) << 23 | rng.getrandbits(23))
            else:
                out.append(rng.getrandbits(1) << 31 | rng.randint(100, 138) << 23 | rng.getrandbits(23))
        return out

    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=rank) for rank in range(3)]
    chunk_traffic(stim, tag, job, workers, chunks=6, values_of=values)
    stim.drain()
    stim.final_reads()


def test_lossy_replay(stim):
    rng = stim.random
    stim.configure_engine()
    tag = 40
    job = fp32_job(stim, tag, members=5, count=200, out_port=1, rng_range=2)
    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=rank % 3) for rank in range(5)]
    chunk_traffic(stim, tag, job, workers, chunks=10, retx=1500,
                  values_of=lambda worker, seq: [random_fp32(rng) for _ in range(job["count"])],
                  drop_mask_of=lambda worker, seq: 1 if rng.random() < 0.15 else 0,
                  dup_of=lambda worker, seq: rng.choice([40, 300, 900]) if rng.random() < 0.15 else -1)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(result_drop=150, gap=10)


def test_teardown_late_frames(stim):
    rng = stim.random
    stim.configure_engine()
    tag = 20
    job = fp32_job(stim, tag, members=3, count=64, out_port=2)
    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=rank) for rank in range(3)]
    chunk_traffic(stim, tag, job, workers, chunks=3,
                  values_of=lambda worker, seq: [random_fp32(rng) for _ in range(job["count"])])
    stim.drain()
    stim.command(rm.CMD_TEARDOWN, tag)
    stim.read("JOB_LIVE_LO")
    stim.read("JOB_DOWN_LO")
    stim.start()

    # late frames of the old job, each answered by a NO_JOB NACK
    for worker in workers:
        for seq in (2, 3):
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(64)])
            stim.frame(worker, data, not_before=20, gap=rng.randint(0, 30), job=tag, seq=seq, retx_timeout=2000,
                       retx_max=2)
    stim.drain()
    stim.final_reads()


def test_rank_leaves(stim):
    rng = stim.random
    stim.configure_engine()
    tag = 7
    job = fp32_job(stim, tag, members=4, count=96, out_port=1)
    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=rank % 2) for rank in range(4)]
    chunk_traffic(stim, tag, job, workers, chunks=2,
                  values_of=lambda worker, seq: [random_fp32(rng) for _ in range(job["count"])])
    stim.drain()

    # rank 3 leaves by an epoch change between chunks
    smaller = dict(job, members=0b0111, epoch=2)
    for name, value in rm.shadow_values(smaller).items():
        stim.write(name, value)
    stim.command(rm.CMD_MODIFY, tag)
    stim.start()
    stim.groups = [(group, worker) for group, worker in stim.groups if worker != workers[3]["id"]]
    for seq in (2, 3):
        for worker in workers[:3]:
            data = fr.worker_frame(worker, ENGINE, 0, tag, 2, seq, 0, 0,
                                   [random_fp32(rng) for _ in range(job["count"])])
            stim.frame(worker, data, not_before=50, gap=rng.randint(0, 20), job=tag, seq=seq, retx_timeout=3000,
                       retx_max=2)
    # the old epoch: a replay of chunk 1 to rank 0, a STALE_EPOCH NACK to rank 3
    late = fr.worker_frame(workers[0], ENGINE, 0, tag, 1, 1, 0, 0, [0] * job["count"])
    stim.frame(workers[0], late, not_before=400, job=tag, seq=1)
    late = fr.worker_frame(workers[3], ENGINE, 0, tag, 1, 2, 0, 0, [0] * job["count"])
    stim.frame(workers[3], late, not_before=400, job=tag, seq=2)
    stim.drain()
    stim.final_reads()


TESTS = {
    "fp32_single_port": test_fp32_single_port,
    "fp32_backpressure": test_fp32_backpressure,
    "reset_mid_traffic": test_reset_mid_traffic,
    "bad_frames": test_bad_frames,
    "bf16_four_ports": test_bf16_four_ports,
    "exact_saturation": test_exact_saturation,
    "lossy_replay": test_lossy_replay,
    "teardown_late_frames": test_teardown_late_frames,
    "rank_leaves": test_rank_leaves,
}


# LOG AND COMPARISON


class Checks:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, message):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {message}")
        return ok


def read_log(path):
    """Split the log into reset segments of events."""
    segments = [{"events": [], "egress": [], "irq": [], "cut": False}]
    tail = {}
    with open(path) as log:
        for line in log:
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            current = segments[-1]
            if kind == "I":
                current["events"].append((int(parts[1]), 2, "frame", int(parts[2]), int(parts[3]), int(parts[4])))
            elif kind == "W":
                current["events"].append((int(parts[1]), 1, "write", int(parts[2], 16), int(parts[3], 16),
                                          int(parts[4], 16), int(parts[5])))
            elif kind in ("R", "P"):
                current["events"].append((int(parts[1]), 0, "read" if kind == "R" else "poll", int(parts[3], 16),
                                          int(parts[4], 16), int(parts[5])))
            elif kind == "E":
                current["egress"].append({"port": int(parts[1]), "first": int(parts[2]), "last": int(parts[3]),
                                          "tuser": int(parts[4]), "bytes": bytes.fromhex(parts[6])
                                          if len(parts) > 6 else b""})
            elif kind == "Q":
                current["irq"].append((int(parts[1]), int(parts[2])))
            elif kind == "X":
                current["cut"] = True
            elif kind == "Z":
                segments.append({"events": [], "egress": [], "irq": [], "cut": False})
            elif kind == "T":
                tail["unresolved"] = int(parts[1])
            elif kind == "U":
                tail.setdefault("unresolved_keys", []).append(parts[1:])
            elif kind == "C":
                tail.setdefault("tb_failures", []).append(" ".join(parts[2:]))
    # the log starts inside the power-up reset
    if segments and not segments[0]["events"] and not segments[0]["egress"]:
        segments = segments[1:]
    return segments, tail


def run_model(stim, segment, checks, label):
    model = bm.Model()
    for event in sorted(segment["events"], key=lambda item: (item[0], item[1], item[3] if item[2] == "frame" else 0)):
        cycle, _, kind = event[:3]
        if kind == "frame":
            port, frame_id, tuser = event[3:]
            model.frame(cycle, port, tuser, stim.frames[frame_id]["beats"])
        elif kind == "write":
            addr, data, strb, resp = event[3:]
            expected = model.write(cycle, addr, data, strb)
            checks.check(expected == resp, f"{label}: write 0x{addr:04x} at cycle {cycle} got resp {resp}, "
                         f"model {expected}")
        elif kind == "read":
            addr, data, resp = event[3:]
            low, high, expected = model.read_range(addr)
            ok = resp == expected and low <= data <= high
            checks.check(ok, f"{label}: read 0x{addr:04x} at cycle {cycle} got 0x{data:08x} resp {resp}, "
                         f"model 0x{low:08x}..0x{high:08x} resp {expected}")
        else:
            checks.check(event[5] == 0, f"{label}: poll of 0x{event[3]:04x} got resp {event[5]}")
    return model


def compare_egress(model, segment, checks, label, complete, latency_bound):
    expected = {}
    optional = Counter()
    for item in model.egress:
        key = bm.compare_key(item["port"], item["tuser"], item["bytes"])
        if item["optional"]:
            optional[key] += 1
        else:
            expected.setdefault(key, []).append(item)
    latencies = []
    extra = 0
    for seen in segment["egress"]:
        key = bm.compare_key(seen["port"], seen["tuser"], seen["bytes"])
        if expected.get(key):
            item = expected[key].pop(0)
            checks.check(True, "")
            if item["trigger"] is not None:
                latencies.append(seen["first"] - item["trigger"])
        elif optional[key]:
            optional[key] -= 1
        else:
            extra += 1
            checks.check(False, f"{label}: unexpected egress frame on port {seen['port']} tuser 0x{seen['tuser']:08x} "
                         f"({bm.describe(seen['bytes'])}), closest expected: {closest(model, seen)}")
    missing = [item for items in expected.values() for item in items]
    if complete:
        for item in missing:
            checks.check(False, f"{label}: missing {item['kind']} on port {item['port']} tuser 0x{item['tuser']:08x} "
                         f"({bm.describe(item['bytes'])})")
    if latencies:
        worst = max(latencies)
        print(f"{label}: latency from last contribution to first result beat: max {worst}, "
              f"mean {sum(latencies) / len(latencies):.1f} cycles over {len(latencies)} frames")
        if latency_bound:
            checks.check(worst <= LATENCY_TARGET, f"{label}: latency {worst} cycles exceeds {LATENCY_TARGET}")
    return extra, missing


def closest(model, seen):
    best = None
    for item in model.egress:
        if item["port"] != seen["port"] or len(item["bytes"]) != len(seen["bytes"]):
            continue
        diff = [i for i, (a, b) in enumerate(zip(item["bytes"], seen["bytes"])) if a != b]
        if best is None or len(diff) < best[0]:
            best = (len(diff), item, diff[:8])
    if best is None:
        return "none of that port and length"
    return f"{best[1]['kind']} differing in {best[0]} bytes, first at {best[2]}"


def tshark_check(frames_seen, outdir, checks):
    if shutil.which("tshark") is None:
        checks.check(False, "tshark is not installed, checksums not checked")
        return
    pcap = os.path.join(outdir, "egress.pcap")
    with open(pcap, "wb") as out:
        out.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, 1))
        for index, frame in enumerate(frames_seen):
            out.write(struct.pack("<IIII", index, 0, len(frame), len(frame)) + frame)
    result = subprocess.run(["tshark", "-r", pcap, "-o", "ip.check_checksum:TRUE", "-o", "udp.check_checksum:TRUE",
                             "-T", "fields", "-E", "separator=,", "-e", "frame.number", "-e", "ip.version",
                             "-e", "ip.checksum.status", "-e", "udp.checksum.status"],
                            capture_output=True, text=True)
    if not checks.check(result.returncode == 0, f"tshark failed: {result.stderr.strip()}"):
        return
    lines = [line for line in result.stdout.splitlines() if line.strip()]
    checks.check(len(lines) == len(frames_seen), f"tshark decoded {len(lines)} of {len(frames_seen)} frames")
    for line in lines:
        number, version, ip_status, udp_status = (line.split(",") + ["", "", "", ""])[:4]
        if version == "4":
            checks.check(ip_status == "1", f"egress frame {number}: IPv4 header checksum status {ip_status!r}")
        # status 1 is good; an IPv4 frame must not carry a zero UDP checksum either
        checks.check(udp_status == "1", f"egress frame {number}: UDP checksum status {udp_status!r}")


def selftest(outdir):
    """Model self-tests, then tshark on frames that the model builds."""
    os.makedirs(outdir, exist_ok=True)
    status = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "model", "test_model.py")]).returncode
    checks = Checks()
    checks.check(status == 0, "model self-tests failed")
    stim = Stimulus(1)
    model = bm.Model()
    for name, value in rm.engine_values(ENGINE).items():
        model.write(0, rm.GLOBAL_REGS[name], value, 0xF)
    model.write(0, rm.GLOBAL_REGS["CTRL"], 1, 0xF)
    job = fp32_job(stim, 3, members=2, count=33, out_port=1, ipv6=1, vlan=1, tci=0x2003,
                   grp_ip=0xFF0E0000000000000000000000000101)
    for name, value in rm.shadow_values(job).items():
        model.write(0, rm.GLOBAL_REGS[name], value, 0xF)
    model.write(1, rm.GLOBAL_REGS["CMD"], rm.CMD_CREATE | 3 << 16, 0xF)
    workers = [stim.worker(0, 0), stim.worker(1, 1, ipv6=1, vlan=0x0123)]
    for seq in range(3):
        for worker in workers:
            frame = fr.worker_frame(worker, ENGINE, 0, 3, 1, seq, 0, 0, [random_fp32(stim.random) for _ in range(33)])
            model.frame(10 * seq + worker["id"], worker["port"], worker["tuser"], fr.split_beats(frame))
    for worker in workers:
        frame = fr.worker_frame(worker, ENGINE, 0, 3, 0, 9, 0, 0, [0] * 33)
        model.frame(500, worker["port"], worker["tuser"], fr.split_beats(frame))
        frame = fr.worker_frame(worker, ENGINE, 0, 3, 1, 1, 0, 0, [0] * 33)
        model.frame(600, worker["port"], worker["tuser"], fr.split_beats(frame))
    kinds = Counter(item["kind"] for item in model.egress)
    checks.check(kinds == Counter(result=3, nack=2, replay=2), f"model built {dict(kinds)}")
    tshark_check([item["bytes"] for item in model.egress], outdir, checks)
    print(f"{checks.passed} passed, {checks.failed} failed")
    return 0 if checks.failed == 0 else 1


def main():
    if len(sys.argv) >= 2 and sys.argv[1] == "selftest":
        return selftest(sys.argv[2] if len(sys.argv) > 2 else os.path.join(ROOT, "build", "top", "selftest"))
    if len(sys.argv) < 4:
        print("usage: run.py <name> <seed> <outdir> [plusargs] | run.py selftest")
        return 2
    name, seed, outdir = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    extra_plusargs = sys.argv[4:]
    if name not in TESTS:
        print(f"unknown test {name}")
        print("0 passed, 1 failed")
        return 1
    os.makedirs(outdir, exist_ok=True)
    checks = Checks()

    registers, notes = rm.load_header()
    for note in notes:
        print(note)

    stim = Stimulus(seed)
    TESTS[name](stim)
    stim.write_files(outdir)

    try:
        binary = build()
    except RuntimeError as error:
        print(f"FAIL {error}")
        print("0 passed, 1 failed")
        return 1

    log_path = os.path.join(outdir, "sim.log")
    plusargs = {"watchdog": 200000}
    plusargs.update(stim.plusargs)
    command = [binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+2", f"+frames={outdir}/frames.txt",
               f"+regs={outdir}/regs.txt", f"+workers={outdir}/workers.txt", f"+log={log_path}"]
    command += [f"+{key}={value}" for key, value in plusargs.items()] + extra_plusargs
    with open(os.path.join(outdir, "sim.out"), "w") as out:
        try:
            status = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, timeout=600).returncode
        except subprocess.TimeoutExpired:
            status = "timeout"
    sim_text = open(os.path.join(outdir, "sim.out")).read()
    summary = [line for line in sim_text.splitlines() if line.endswith("failed") and " passed, " in line]
    checks.check(status == 0, f"simulation exited with {status}, see {outdir}/sim.out")
    if summary:
        tb_passed, tb_failed = (int(word) for word in summary[-1].replace(",", "").split()[0:4:2])
        checks.passed += tb_passed
        checks.failed += tb_failed
    else:
        checks.check(False, "simulation printed no summary line")
    for line in sim_text.splitlines():
        if "Assertion failed" in line or line.startswith("FAIL") or "%Error" in line:
            print(f"sim: {line}")
    if not os.path.exists(log_path):
        checks.check(False, "simulation wrote no log")
        print(f"{checks.passed} passed, {checks.failed} failed")
        return 1

    segments, tail = read_log(log_path)
    checks.check(tail.get("unresolved", -1) == stim.expect_unresolved,
                 f"{tail.get('unresolved', 'no count of')} worker chunks never got a result or NACK")
    for failure in tail.get("tb_failures", []):
        print(f"testbench: {failure}")
    checks.check(len(segments) > 0, "log holds no traffic after reset")
    latency_bound = plusargs.get("bp", 0) == 0
    seen_frames = []
    for index, segment in enumerate(segments):
        label = f"segment {index}"
        model = run_model(stim, segment, checks, label)
        for note in model.notes:
            print(f"{label}: model: {note}")
        complete = not segment["cut"]
        compare_egress(model, segment, checks, label, complete, latency_bound)
        seen_frames += [item["bytes"] for item in segment["egress"]]
        if complete:
            level = segment["irq"][-1][1] if segment["irq"] else 0
            checks.check(level == model.irq(), f"{label}: irq ends at {level}, model {model.irq()}")
            for port in range(4):
                counts = [model.drops[port][reason] for reason in range(1, 11)]
                if any(counts):
                    print(f"{label}: port {port} drops by reason 1..10: {counts}")
        print(f"{label}: {len(segment['events'])} events, {len(segment['egress'])} egress frames seen, "
              f"{len(model.egress)} predicted {dict(Counter(item['kind'] for item in model.egress))}")
    tshark_check(seen_frames, outdir, checks)

    print(f"{checks.passed} passed, {checks.failed} failed")
    return 0 if checks.failed == 0 and checks.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
