#!/usr/bin/env python3
import fcntl
import glob
import hashlib
import importlib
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
BUILD_JOBS = os.environ.get("BBK_BUILD_JOBS", str(min(os.cpu_count() or 1, 8)))
# With BBK_COVERAGE=1 the tests run on a build that counts lines, branches and cover
# points, so make coverage needs no build or run of its own.
COVERAGE = os.environ.get("BBK_COVERAGE", "0") != "0"
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", os.path.join(ROOT, "dv", "coverage", "coverage.vlt")] \
    if COVERAGE else []
# The model is compiled at -O1 with its long functions split, because g++ at the
# default -Os spent most of the build on a few functions of 20,000 lines.
COMPILE_FLAGS = ["--output-split", "5000", "--output-split-cfuncs", "1000",
                 "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0"]
# A reduced-size build names its sizes in BBK_TOP_SIZES ("PORTS=2 SLOTS=64 LANES=8").
# The model is told them, and workers and created jobs are folded into them. With
# BBK_GATE=1 the build is of a netlist, so the bound checkers are left out.
SIZES = {name: int(value) for name, value in (item.split("=") for item in os.environ.get("BBK_TOP_SIZES", "").split())}
SIZE_FLAGS = [f"-G{name}={value}" for name, value in SIZES.items()]
GATE = os.environ.get("BBK_GATE", "0") != "0"
GATE_FLAGS = ["+define+BBK_GATE"] if GATE else []
# The macro wrapper of the synthesis list has no array for the error injection backdoor.
GATE_FLAGS += ["+define+BBK_RAM_MACROS"] if DUT_LIST == "rtl/bbk_syn.f" else []
SIM_TIMEOUT = int(os.environ.get("BBK_SIM_TIMEOUT", "600"))
PORTS = SIZES.get("PORTS", 4)
LATENCY_TARGET = 64

ENGINE = {"mac": 0x02BB00000001, "ipv4": 0x0A000001, "ipv6": 0xFD0000000000000000000000000000E1,
          "udp_port": 4791}


# BUILD


def build():
    """Build the simulation once; concurrent runs wait on the lock."""
    os.makedirs(BUILD_DIR, exist_ok=True)
    # every bound checker of the units runs at the top as well
    sources = [os.path.join(ROOT, "dv", "top", "tb_top.sv")]
    if not GATE:
        sources += sorted(glob.glob(os.path.join(ROOT, "dv", "sva", "*.sv")))
    # The synthesis list names the register-file macros, which simulate from their models.
    if DUT_LIST == "rtl/bbk_syn.f":
        sources += sorted(glob.glob(os.path.join(ROOT, "rtl", "ram", "models", "*.v")))
    dut_list = os.path.join(ROOT, DUT_LIST)
    digest = hashlib.sha256(" ".join(COMPILE_FLAGS + COVERAGE_FLAGS + SIZE_FLAGS + GATE_FLAGS).encode())
    try:
        for path in sources + listed_files(dut_list):
            with open(path, "rb") as source:
                digest.update(path.encode() + source.read())
    except OSError as error:
        raise RuntimeError(f"design sources incomplete: {error}")
    stamp = os.path.join(BUILD_DIR, "stamp")
    failed = os.path.join(BUILD_DIR, "failed")
    binary = os.path.join(BUILD_DIR, "Vtb_top")
    log_path = os.path.join(BUILD_DIR, "build.log")
    with open(os.path.join(BUILD_DIR, "lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(binary) and os.path.exists(stamp) and open(stamp).read() == digest.hexdigest():
            return binary
        # A failed build of the same sources is not repeated by every test that waits
        # on the lock. make top-build removes the mark and tries again.
        if os.path.exists(failed) and open(failed).read() == digest.hexdigest():
            raise RuntimeError(f"build failed, see {log_path}")
        command = [VERILATOR, "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-WIDTH",
                   "--timescale", "1ns/1ps", "--x-assign", "unique", "--x-initial", "unique",
                   "+incdir+" + os.path.join(ROOT, "rtl"), "-f", dut_list] + sources + [
                   "--top-module", "tb_top", "-Mdir", BUILD_DIR, "-j", BUILD_JOBS] + COMPILE_FLAGS + COVERAGE_FLAGS
        command += SIZE_FLAGS + GATE_FLAGS
        lint_waivers = os.path.join(ROOT, "rtl", "lint.vlt")
        if os.path.exists(lint_waivers) and DUT_LIST in ("rtl/bbk_sim.f", "rtl/bbk_syn.f"):
            command.insert(1, lint_waivers)
        for path in (stamp, failed, binary):
            if os.path.exists(path):
                os.remove(path)
        # The flags of a calling make (a dry run, a job server) must not reach the model's make.
        environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
        with open(log_path, "w") as log:
            status = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, env=environment).returncode
        if status != 0 or not os.path.exists(binary):
            with open(failed, "w") as out:
                out.write(digest.hexdigest())
            raise RuntimeError(f"build failed, see {log_path}")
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
        self.post_checks = []
        self.baseline_ops = None
        self.own_timing = False  # the test applies the latency and idle rules itself

    def worker(self, rank, port, ipv6=0, vlan=None):
        index = len(self.workers)
        tuser = 0x10 + index
        record = {"id": index, "rank": rank, "port": port % PORTS, "tuser": tuser, "mac": 0x020000AA0000 + index,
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
        if SIZES:
            base = job["base"] % SIZES.get("SLOTS", 1024)
            job = dict(job, base=min(base, SIZES.get("SLOTS", 1024) - job["range"]), out_port=job["out_port"] % PORTS)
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

    def hold(self, ports):
        """Holds m_axis_tready low on the egress ports of the mask and releases the others."""
        self.ops.append(("K", ports, 0, 0))

    def final_reads(self, ports=PORTS):
        # A drain can end as the last frame's tlast is taken, so the counters get time to
        # count its decision and its reply time to leave.
        self.delay(bm.DECIDE_CYCLES + 100)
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
              retx_timeout=0, retx_max=0, beats=None, wait_partials=0):
        """wait_seq -1 sends without waiting. With wait_partials the worker plays a parent switch and
        waits until that many partials of wait_seq have reached it."""
        wait_kind = 0 if wait_seq == -1 else 2 if wait_partials else 1
        self.frames.append({"worker": worker["id"], "phase": self.phase, "not_before": not_before, "gap": gap,
                            "wait_kind": wait_kind, "wait_seq": wait_seq, "wait_count": wait_partials,
                            "job": job, "seq": seq, "drop_mask": drop_mask,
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
                          f"{frame['wait_kind']} {signed32(frame['wait_seq'])} {frame['wait_count']} "
                          f"{frame['job']} {signed32(frame['seq'])} {frame['drop_mask']} "
                          f"{frame['dup_delay']} {frame['retx_timeout']} {frame['retx_max']} "
                          f"{len(frame['beats'])}\n")
                for data, keep in frame["beats"]:
                    out.write(f"{keep:032x} {int.from_bytes(data[::-1], 'big'):0256x}\n")
        for name, ops in (("regs.txt", self.ops), ("regs_baseline.txt", self.baseline_ops)):
            if ops is None:
                continue
            with open(os.path.join(outdir, name), "w") as out:
                for op, a, b, c in ops:
                    out.write(f"{op} {a:x} {b:x} {c:x}\n")


def signed32(value):
    """A 32-bit sequence as the signed decimal that the testbench's %d reads."""
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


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
    stim.ops.append(("P", rm.GLOBAL_REGS["JOB_DOWN_LO"], 1 << tag, 0))
    stim.read("INT_STATUS")

    # late frames of the old job, each answered by a NO_JOB NACK
    for worker in workers:
        for seq in (2, 3):
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(64)])
            stim.frame(worker, data, not_before=20, gap=rng.randint(0, 30), job=tag, seq=seq, retx_timeout=2000,
                       retx_max=2)
    stim.drain()

    # the freed range serves a new job at once
    again = dict(job, epoch=4, group=0x1A0)
    stim.create(tag + 1, again)
    stim.start()
    chunk_traffic(stim, tag + 1, again, workers, chunks=2,
                  values_of=lambda worker, seq: [random_fp32(rng) for _ in range(64)], start=20)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        records = [record for model in result["models"] for record in model.teardowns]
        for record in records:
            print(f"teardown: job {record['job']} ended {record['done'] - record['command']} cycles after the "
                  f"command ({'seen' if record['seen'] else 'not seen'} in JOB_DOWN)")
        checks.check(len(records) == 1 and records[0]["seen"], "teardown: end of the teardown not seen")
        checks.check(all(record["done"] - record["command"] <= bm.TEARDOWN_CYCLES for record in records),
                     "teardown took more than 4,096 cycles")

    stim.post_checks.append(post)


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


# TARGET TESTS

CLOCK_HZ = 575e6
PORT_RATE = 400e9
PEAK_LIMIT_BEATS = 32
WIRE_EXTRA_BYTES = 20  # preamble, start delimiter and inter-frame gap of every frame


def wire_rate(frame_bytes, frames_per_cycle):
    """Gb/s of frames of frame_bytes at frames_per_cycle, counting preamble and gap."""
    return (frame_bytes + WIRE_EXTRA_BYTES) * 8 * frames_per_cycle * CLOCK_HZ / 1e9


def reads_of(result, addr):
    """(cycle, data) of every read of addr in the run."""
    out = []
    for segment in result["segments"]:
        for event in segment["events"]:
            if event[2] in ("read", "poll") and event[3] == addr:
                out.append((event[0], event[4]))
    return out


def answers_of(result, addr):
    """(cycle of the read data, data) of every read of addr in the run."""
    out = []
    for segment in result["segments"]:
        for event in segment["events"]:
            if event[2] in ("read", "poll") and event[3] == addr:
                out.append((event[6], event[4]))
    return out


def frame_bytes(stim, index):
    beats = stim.frames[index]["beats"]
    return 128 * (len(beats) - 1) + beats[-1][1].bit_length()


def check_no_drops(checks, result, label):
    for model in result["models"]:
        for port in range(4):
            checks.check(not any(model.drops[port]), f"{label}: port {port} dropped frames "
                         f"{model.drops[port][1:]}")
        for job in range(model.jobs):
            drops = model.counters[job][rm.COUNTER_KINDS.index("DROPS")][1]
            checks.check(drops == 0, f"{label}: job {job} counted {drops} decision drops")


def check_port_rate(checks, stim, result, label, ports=range(4)):
    """Offered and carried rate per port from the tlast times of its frames."""
    for port in ports:
        times = []
        for segment in result["segments"]:
            for event in segment["events"]:
                if event[2] == "frame" and event[3] == port:
                    times.append((event[0], frame_bytes(stim, event[4])))
        if not checks.check(len(times) > 1, f"{label}: port {port} carried no traffic"):
            continue
        span = times[-1][0] - times[0][0]
        bits = 8 * sum(size for _, size in times[1:])
        rate = bits * CLOCK_HZ / span
        print(f"{label}: port {port} carried {rate / 1e9:.1f} Gb/s over {span} cycles ({len(times)} frames)")
        checks.check(rate >= PORT_RATE, f"{label}: port {port} carried {rate / 1e9:.1f} Gb/s, below 400 Gb/s")


def check_payload_peaks(checks, result, label):
    for port in range(4):
        peaks = reads_of(result, rm.DROP_BASE + rm.DROP_PORT_STRIDE * port + rm.PAYLOAD_PEAK)
        if not checks.check(bool(peaks), f"{label}: PAYLOAD_PEAK of port {port} was not read"):
            continue
        peak = peaks[-1][1]
        print(f"{label}: port {port} payload buffer peak {peak} beats ({peak * 128} bytes)")
        checks.check(peak < PEAK_LIMIT_BEATS, f"{label}: port {port} payload peak {peak} beats, "
                     f"not under {PEAK_LIMIT_BEATS} (4 KB)")


def bf16_job(tag, members, base, rng_range, out_port):
    job = fp32_job(None, tag, members=members, count=512, out_port=out_port, in_type=fr.TYPE_BF16,
                   out_type=fr.TYPE_BF16, rng_range=rng_range)
    job["base"] = base
    return job


def test_throughput_bf16(stim, aligned=False):
    """Every port offers 512-element BF16 frames at 400 Gb/s to 16-member groups."""
    rng = stim.random
    stim.configure_engine()
    jobs = []
    for tag in range(8):
        job = bf16_job(tag, 16, 32 * tag, 16, tag % 4)
        stim.create(tag, job)
        jobs.append((tag, job))
    for port in range(4):
        stim.write(rm.DROP_BASE + rm.DROP_PORT_STRIDE * port + rm.PAYLOAD_PEAK, 0)
    stim.start()
    workers = [stim.worker(rank, port=rank % 4) for rank in range(16)]
    for tag, job in jobs:
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))

    chunks = 24
    rounds = [(tag, seq) for seq in range(chunks) for tag in range(8)]
    # Each port works through the rounds two at a time. In a shared block every port sends the same
    # ranks in the same order, so four frames of one round reach one line in one cycle; otherwise
    # each port shuffles its own eight frames.
    plan = {port: [] for port in range(4)}
    for start in range(0, len(rounds), 2):
        block = rounds[start:start + 2]
        shared = aligned or rng.random() < 0.4
        order = [(round_index, slot) for round_index in range(len(block)) for slot in range(4)]
        if shared:
            rng.shuffle(order)
        for port in range(4):
            local = list(order)
            if not shared:
                rng.shuffle(local)
            for round_index, slot in local:
                tag, seq = block[round_index]
                plan[port].append((tag, seq, workers[port + 4 * slot]))

    pace = stim.plusargs.setdefault("pace", 1253)
    timed = []
    for port in range(4):
        for index, (tag, seq, worker) in enumerate(plan[port]):
            timed.append((index * pace // 100, port, tag, seq, worker))
    timed.sort(key=lambda item: (item[0], item[1]))
    for start, port, tag, seq, worker in timed:
        job = dict(jobs)[tag]
        data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, fr.TYPE_BF16, fr.OP_SUM,
                               [random_bf16(rng) for _ in range(512)])
        stim.frame(worker, data, not_before=max(start - 20, 0), job=tag, seq=seq,
                   wait_seq=seq - job["range"] if seq >= job["range"] else -1)
    stim.drain()
    for port in range(4):
        stim.read(rm.DROP_BASE + rm.DROP_PORT_STRIDE * port + rm.PAYLOAD_PEAK)
    stim.final_reads()
    if aligned:
        stim.plusargs.update(offset0=0, offset1=6, offset2=0, offset3=6)
    label = "throughput aligned" if aligned else "throughput"

    def post(checks, result):
        check_no_drops(checks, result, label)
        check_payload_peaks(checks, result, label)
        check_port_rate(checks, stim, result, label)
        results = sum(1 for model in result["models"] for item in model.egress if item["kind"] == "result")
        checks.check(results == len(rounds), f"{label}: model completed {results} of {len(rounds)} rounds")
        groups = sum(model.four_port_groups for model in result["models"])
        print(f"{label}: {groups} groups took one frame from each of the four ports")
        if not aligned:
            checks.check(groups > 0, f"{label}: no window saw all four ports on one line")
        stalls = sum(figures["stall"] for figures in result["tail"].get("ports", {}).values())
        print(f"{label}: {stalls} ingress stall cycles over all ports")

    stim.post_checks.append(post)


def test_throughput_bf16_aligned(stim):
    test_throughput_bf16(stim, aligned=True)


def test_latency_four_ports(stim):
    """Four rounds complete in one cycle, each sending its result on its own port."""
    rng = stim.random
    stim.configure_engine()
    jobs = {}
    for tag in range(4):
        jobs[tag] = fp32_job(stim, tag, members=4, count=512, out_port=tag, rng_range=4)
        stim.create(tag, jobs[tag])
    stim.start()
    workers = [stim.worker(rank, port=rank) for rank in range(4)]
    for tag in range(4):
        for worker in workers:
            stim.groups.append((jobs[tag]["group"], worker["id"]))
    batches = 8
    for seq in range(batches):
        for worker in workers:
            port = worker["port"]
            # each port's last frame of a batch completes the job that sends on that port
            for step in range(1, 5):
                tag = (port + step) % 4
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(512)])
                stim.frame(worker, data, not_before=300 * seq + 24 * step, job=tag, seq=seq)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(align=24)

    def post(checks, result):
        latencies = result["latencies"]
        checks.check(len(latencies) == 4 * batches, f"latency: {len(latencies)} of {4 * batches} results timed")
        triggers = Counter(item["trigger"] for model in result["models"] for item in model.egress
                           if item["kind"] == "result")
        together = sum(1 for count in triggers.values() if count == 4)
        print(f"latency: {together} of {batches} batches completed four rounds in one cycle, "
              f"worst latency {max(latencies) if latencies else 'none'} cycles")
        checks.check(together == batches, f"latency: only {together} of {batches} batches completed together")

    stim.post_checks.append(post)


def test_retransmit_after_completion(stim):
    """Retransmissions after completion get REPLAY, stale ones are dropped."""
    rng = stim.random
    stim.configure_engine()
    tag = 3
    job = fp32_job(stim, tag, members=4, count=100, out_port=1, rng_range=2)
    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(0, port=0), stim.worker(1, port=1, ipv6=1, vlan=0x2005), stim.worker(2, port=2),
               stim.worker(3, port=0, vlan=0x0042)]
    values = {}

    def value_of(worker, seq):
        values[(worker["id"], seq)] = [random_fp32(rng) for _ in range(job["count"])]
        return values[(worker["id"], seq)]

    chunk_traffic(stim, tag, job, workers, chunks=6, values_of=value_of)
    stim.drain()

    def again(worker, seq, not_before):
        data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, values[(worker["id"], seq)])
        stim.frame(worker, data, not_before=not_before, job=tag, seq=seq)

    # replays of both held rounds, then a retransmission of a round whose slot has moved on
    stim.start()
    again(workers[1], 5, 10)
    again(workers[2], 4, 40)
    again(workers[0], 3, 80)
    stim.drain()

    # a replay of chunk 4 while chunk 6 accumulates in the same slot
    stim.start()
    for worker in workers[:3]:
        data = fr.worker_frame(worker, ENGINE, 0, tag, 1, 6, 0, 0, [random_fp32(rng) for _ in range(job["count"])])
        stim.frame(worker, data, not_before=10 + 10 * worker["id"], job=tag, seq=6, retx_timeout=3000, retx_max=1)
    again(workers[3], 4, 100)
    data = fr.worker_frame(workers[3], ENGINE, 0, tag, 1, 6, 0, 0, [random_fp32(rng) for _ in range(job["count"])])
    stim.frame(workers[3], data, not_before=200, job=tag, seq=6)
    again(workers[1], 5, 300)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        kinds = Counter(item["kind"] for model in result["models"] for item in model.egress)
        checks.check(kinds["replay"] == 4, f"retransmit: model predicted {kinds['replay']} replays, expected 4")
        replays = [seen for segment in result["segments"] for seen in segment["egress"]
                   if (fr.parse_agg(seen["bytes"]) or {}).get("flags", 0) & fr.FLAG_REPLAY]
        checks.check(len(replays) == 4, f"retransmit: {len(replays)} REPLAY frames seen, expected 4")

    stim.post_checks.append(post)


def test_inner_parent_lost(stim):
    """The parent's first result is lost. A member's retransmission makes the engine resend the
    partial up, and the parent's answer to it goes down to the group once."""
    rng = stim.random
    stim.configure_engine()
    tag = 6
    workers = [stim.worker(0, port=0), stim.worker(1, port=1), stim.worker(2, port=3, ipv6=1)]
    parent = stim.worker(9, port=2)
    job = fp32_job(stim, tag, members=3, count=64, out_port=2, rng_range=4, inner=1, parent_tag=tag,
                   parent_rank=9, parent_port=parent["tuser"], parent_epoch=3, par_mac=0x02CC00000009,
                   par_ip=0x0A0000FE, par_udp=7400)
    stim.create(tag, job)
    stim.start()
    for worker in workers:
        stim.groups.append((job["group"], worker["id"]))
    chunks = 4
    for seq in range(chunks):
        for worker in workers:
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(64)])
            # only rank 0 retransmits chunk 0, so exactly one resend-up is due
            retx = 900 if seq == 0 and worker["rank"] == 0 else 0
            stim.frame(worker, data, not_before=100 + 200 * seq, gap=rng.randint(0, 10), job=tag, seq=seq,
                       retx_timeout=retx, retx_max=2 if retx else 0)
        # the parent answers the first partial, except for chunk 0 where that answer is lost
        answer = fr.worker_frame(parent, ENGINE, fr.FLAG_RESULT, tag, 3, seq, 0, 0,
                                 [random_fp32(rng) for _ in range(64)])
        stim.frame(parent, answer, not_before=0, job=tag, seq=seq, wait_seq=seq,
                   wait_partials=2 if seq == 0 else 1)
    stim.drain()
    stim.final_reads()

    def post(checks, result):
        seen = Counter()
        for segment in result["segments"]:
            for frame in segment["egress"]:
                fields = fr.parse_agg(frame["bytes"]) or {}
                if fields.get("flags", 0) & fr.FLAG_PARTIAL:
                    seen[("up", fields["seq"])] += 1
                elif fields.get("flags", 0) & fr.FLAG_RESULT and frame["tuser"] >> 24 & 1:
                    seen[("down", fields["seq"])] += 1
        print(f"inner node: partials up {[seen[('up', seq)] for seq in range(chunks)]}, "
              f"results down {[seen[('down', seq)] for seq in range(chunks)]} by chunk")
        checks.check(seen[("up", 0)] == 2, f"inner node: chunk 0 went up {seen[('up', 0)]} times, expected 2")
        for seq in range(chunks):
            checks.check(seen[("down", seq)] == 1, f"inner node: chunk {seq} went down {seen[('down', seq)]} times")

    stim.post_checks.append(post)


def test_sequence_wrap(stim):
    """A range-12 job runs from sequence 2^32 - 12 across the wrap over a lossy link."""
    rng = stim.random
    stim.configure_engine()
    tag = 11
    job = fp32_job(stim, tag, members=3, count=32, out_port=3, rng_range=12, base=100)
    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=rank) for rank in range(3)]
    for worker in workers:
        stim.groups.append((job["group"], worker["id"]))
    first = (1 << 32) - 12
    sequences = [(first + k) & 0xFFFFFFFF for k in range(36)]
    for index, seq in enumerate(sequences):
        # wait for the previous round of the same slot; sequence 0 waits for the last one before the wrap
        earlier = [s for s in sequences[:index] if s % 12 == seq % 12]
        wait = 0xFFFFFFFF if seq == 0 else earlier[-1] if earlier else -1
        for worker in workers:
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(32)])
            stim.frame(worker, data, not_before=100, gap=rng.randint(0, 20), wait_seq=wait, job=tag, seq=seq,
                       retx_timeout=1500, retx_max=3, drop_mask=1 if rng.random() < 0.05 else 0)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(result_drop=60)

    def post(checks, result):
        done = {fr.parse_agg(item["bytes"])["seq"] for model in result["models"]
                for item in model.egress if item["kind"] == "result"}
        missing = [seq for seq in sequences if seq not in done]
        checks.check(not missing, f"wrap: no result for sequences {missing[:6]}")

    stim.post_checks.append(post)


def test_reconfig_live(stim, commits=200):
    """Random commits on other jobs while eight jobs run. The same traffic runs a second time
    without the commits, and the two runs' ingress stall cycles are compared."""
    rng = stim.random
    stim.configure_engine()
    running = {}
    for tag in range(8):
        running[tag] = fp32_job(stim, tag, members=16, count=32, out_port=tag % 4, rng_range=8, base=16 * tag)
        stim.create(tag, running[tag])
    setup = list(stim.ops)
    stim.start()
    workers = [stim.worker(rank, port=rank % 4) for rank in range(16)]
    for tag, job in running.items():
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))

    # Every port sends the same round in the same cycle, so each frame is a same-line update.
    # Two-beat frames every 13 cycles on each port keep the ingress busy without holding the
    # ports off for long.
    pace = 1300
    frames_per_port = 1300
    for index in range(frames_per_port):
        tag, seq = index // 4 % 8, index // 32
        job = running[tag]
        for port in range(4):
            worker = workers[port + 4 * (index % 4)]
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, 0, 0, [random_fp32(rng) for _ in range(32)])
            stim.frame(worker, data, not_before=max(index * pace // 100 - 20, 0), job=tag, seq=seq,
                       wait_seq=seq - job["range"] if seq >= job["range"] else -1)
    stim.plusargs.update(pace=pace, axil_delay=0, watchdog=400000)
    traffic_start = len(stim.ops)

    # COMMITS ON OTHER JOBS
    # Other jobs carry the largest TIMEOUT, so slots released by a MODIFY stay pending for the
    # whole run and every PENDING or OVERLAP outcome is decided without a race against the release.
    shadow = {name: None for name in rm.SHADOW_NAMES}
    live = {}
    pending = {}
    owned_running = set(range(0, 128))
    next_tag = [8]
    teardowns = []

    def write_shadow(entry):
        for name, value in rm.shadow_values(entry).items():
            if shadow[name] != value:
                stim.write(name, value)
                shadow[name] = value

    def owned(exclude):
        slots = set(owned_running)
        for tag, entry in live.items():
            if tag != exclude:
                slots |= set(range(entry["base"], entry["base"] + entry["range"]))
        for tag, slots_pending in pending.items():
            if tag != exclude:
                slots |= slots_pending
        return slots

    def other_entry(base, size, epoch):
        return dict(fp32_job(stim, 0, members=rng.randint(1, 6), count=rng.choice([16, 64, 512]),
                             out_port=rng.randint(0, 3), rng_range=size), base=base, epoch=epoch,
                    timeout=0xFFFF, group=0x300 + rng.randint(0, 255))

    def create(tag, base, size):
        entry = other_entry(base, size, 1)
        write_shadow(entry)
        stim.command(rm.CMD_CREATE, tag)
        span = set(range(base, base + size))
        if tag not in live and base + size <= 1024 and not owned(tag) & span:
            live[tag] = entry
            pending.pop(tag, None)

    made = 0
    while made < commits:
        pick = rng.random()
        free_tags = [tag for tag in range(8, 64) if tag not in live]
        if pick < 0.35 or not live:
            tag = rng.choice(free_tags) if rng.random() < 0.9 or not live else rng.choice(list(live))
            if rng.random() < 0.2:
                base = rng.randint(0, 120)  # overlaps a running job
            else:
                base = rng.randint(128, 1000)
            size = rng.choice([1, 2, 4, 8, 16, 24])
            if rng.random() < 0.05:
                size = 1030 - base  # past the last slot
            create(tag, base, size)
        elif pick < 0.6:
            tag = rng.choice(list(live))
            entry = dict(live[tag])
            newer = rng.random() < 0.85
            entry["epoch"] = (entry["epoch"] + (1 if newer else 0)) & 0xFFFF
            entry["members"] = rng.randint(1, 0xFF)
            move = rng.random() < 0.4
            if move:
                entry["base"] = rng.randint(0, 1000)
                entry["range"] = rng.choice([1, 4, 8])
            write_shadow(entry)
            stim.command(rm.CMD_MODIFY, tag)
            old = live[tag]
            span = set(range(entry["base"], entry["base"] + entry["range"]))
            changed = (entry["base"], entry["range"]) != (old["base"], old["range"])
            ok = newer and entry["base"] + entry["range"] <= 1024 and not (changed and pending.get(tag)) \
                and not owned(tag) & span
            if ok:
                left = set(range(old["base"], old["base"] + old["range"])) - span
                if left:
                    pending[tag] = pending.get(tag, set()) | left
                live[tag] = entry
        elif pick < 0.8:
            tag = rng.choice(list(live)) if rng.random() < 0.9 else rng.choice(free_tags)
            stim.command(rm.CMD_TEARDOWN, tag)
            if tag in live:
                entry = live.pop(tag)
                pending.pop(tag, None)
                bit = 1 << (tag % 32)
                name = "JOB_DOWN_LO" if tag < 32 else "JOB_DOWN_HI"
                stim.ops.append(("P", rm.GLOBAL_REGS[name], bit, 0))
                stim.read("INT_STATUS")
                stim.write("INT_STATUS", rm.INT_TEARDOWN_DONE)
                teardowns.append(tag)
                # the freed range is taken again at once
                made += 1
                if made < commits:
                    create(rng.choice([t for t in range(8, 64) if t not in live]), entry["base"], entry["range"])
        elif pick < 0.9:
            # LOAD and unknown commands come on top of the counted commits
            made -= 1
            tag = rng.choice(list(live)) if rng.random() < 0.85 else rng.randint(8, 63)
            stim.write("CMD", rm.CMD_LOAD | tag << 16)
            stim.ops.append(("P", rm.GLOBAL_REGS["CMD_STATUS"], 0x80000000, 0))
            stim.read("CMD_STATUS")
            if tag in live:
                for name, value in rm.shadow_values(live[tag]).items():
                    shadow[name] = value
            else:
                # what LOAD of a free job leaves in the shadow is not specified, so write it all again
                shadow = dict.fromkeys(shadow)
        else:
            made -= 1
            stim.write("CMD", rng.choice([0, 5, 6, 7]) | rng.randint(8, 63) << 16)
            stim.ops.append(("P", rm.GLOBAL_REGS["CMD_STATUS"], 0x80000000, 0))
            stim.read("CMD_STATUS")
        made += 1
    commit_ops = stim.ops[traffic_start:]
    stim.drain()
    stim.final_reads()
    tail = stim.ops[traffic_start + len(commit_ops):]
    stim.baseline_ops = setup + [("S", 0, 0, 0)] + tail

    def post(checks, result):
        for run, outcome in (("commits", result), ("baseline", result["baseline"])):
            results = sum(1 for model in outcome["models"] for item in model.egress
                          if item["kind"] == "result" and (fr.parse_agg(item["bytes"]) or {}).get("job", 99) < 8)
            checks.check(results == frames_per_port // 4, f"reconfig {run}: {results} of {frames_per_port // 4} rounds "
                         "of the running jobs completed in the model")
            check_no_drops(checks, outcome, f"reconfig {run}")
        outcomes = Counter(code for model in result["models"] for _, opcode, job, code in model.cmd_results
                           if job >= 8 and opcode in (1, 2, 3))
        names = ["OK", "EXISTS", "NO_JOB", "OVERLAP", "CONFIG", "EPOCH", "PENDING", "BAD_CMD"]
        decided = sum(outcomes.values())
        checks.check(decided == commits, f"reconfig: {decided} commits decided, {commits} intended")
        last_commit = max(cycle for model in result["models"] for cycle, opcode, _, _ in model.cmd_results
                          if opcode in (1, 2, 3))
        last_frame = max(event[0] for segment in result["segments"] for event in segment["events"]
                         if event[2] == "frame")
        print(f"reconfig: last commit at cycle {last_commit}, last frame at cycle {last_frame}")
        checks.check(last_frame > last_commit, "reconfig: traffic ended before the commits")
        print("reconfig: commit outcomes " + ", ".join(f"{names[code]} {count}"
                                                       for code, count in sorted(outcomes.items())))
        for code in (0, 1, 2, 3, 4, 5, 6):
            checks.check(outcomes[code] > 0, f"reconfig: no commit ended {names[code]}")
        stalls = sum(figures["stall"] for figures in result["tail"].get("ports", {}).values())
        base = sum(figures["stall"] for figures in result["baseline"]["tail"].get("ports", {}).values())
        print(f"reconfig: ingress stall cycles {stalls} with commits, {base} without")
        checks.check(stalls <= base, f"reconfig: commits added {stalls - base} ingress stall cycles")
        records = [record for model in result["models"] for record in model.teardowns]
        checks.check(len(records) == len(teardowns), f"reconfig: {len(records)} teardowns, {len(teardowns)} sent")
        worst = 0
        for record in records:
            checks.check(record["seen"], f"reconfig: teardown of job {record['job']} not seen to end in "
                         f"{bm.TEARDOWN_CYCLES} cycles")
            if record["done"] is not None:
                worst = max(worst, record["done"] - record["command"])
        print(f"reconfig: {len(records)} teardowns ended within {worst} cycles of the command")
        checks.check(worst <= bm.TEARDOWN_CYCLES, f"reconfig: a teardown took {worst} cycles")

    stim.post_checks.append(post)


def test_round_timeout(stim):
    """A round with a missing member is reported once, and a job with TIMEOUT 0 never is."""
    rng = stim.random
    stim.configure_engine()
    aged = fp32_job(stim, 21, members=3, count=16, out_port=0, rng_range=4, timeout=1)
    quiet = fp32_job(stim, 22, members=2, count=16, out_port=1, rng_range=4)
    stim.create(21, aged)
    stim.create(22, quiet)
    stim.start()
    workers = [stim.worker(rank, port=rank) for rank in range(3)]
    for tag, job, senders in ((21, aged, workers[:2]), (22, quiet, workers[:1])):
        for worker in workers[:len(senders) + 1]:
            stim.groups.append((job["group"], worker["id"]))
        for worker in senders:
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, 0, 0, 0, [random_fp32(rng) for _ in range(16)])
            stim.frame(worker, data, not_before=10, job=tag, seq=0)
    # a round of the aged job that completes in time is not reported
    for worker in workers:
        data = fr.worker_frame(worker, ENGINE, 0, 21, 1, 1, 0, 0, [random_fp32(rng) for _ in range(16)])
        stim.frame(worker, data, not_before=40, job=21, seq=1)

    # past the whole window of the first report, then long enough for a second one
    stim.delay(11000)
    stim.read("TIMEOUT_EVENT")
    stim.read("INT_STATUS")
    stim.read(rm.job_counter(21, "TIMEOUTS"))
    stim.write("TIMEOUT_POP", 1)
    stim.read("TIMEOUT_EVENT")
    stim.write("INT_STATUS", rm.INT_TIMEOUT)
    stim.delay(11000)
    stim.read("TIMEOUT_EVENT")
    stim.read("INT_STATUS")
    stim.read("TIMEOUT_LOST")
    stim.read(rm.job_counter(21, "TIMEOUTS"))
    stim.read(rm.job_counter(22, "TIMEOUTS"))

    # the missing members arrive and both rounds complete
    stim.start()
    data = fr.worker_frame(workers[2], ENGINE, 0, 21, 1, 0, 0, 0, [random_fp32(rng) for _ in range(16)])
    stim.frame(workers[2], data, not_before=10, job=21, seq=0)
    data = fr.worker_frame(workers[1], ENGINE, 0, 22, 1, 0, 0, 0, [random_fp32(rng) for _ in range(16)])
    stim.frame(workers[1], data, not_before=10, job=22, seq=0)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(watchdog=60000)

    def post(checks, result):
        events = reads_of(result, rm.GLOBAL_REGS["TIMEOUT_EVENT"])
        status = reads_of(result, rm.GLOBAL_REGS["INT_STATUS"])
        counts = reads_of(result, rm.job_counter(21, "TIMEOUTS"))
        print(f"timeout: TIMEOUT_EVENT reads {[hex(data) for _, data in events]}, TIMEOUTS of job 21 "
              f"{[data for _, data in counts]}")
        expected = 1 << 31 | 21 << 16 | aged["base"]
        checks.check(len(events) == 3 and events[0][1] == expected and events[1][1] == 0 and events[2][1] == 0,
                     f"timeout: event queue read {[hex(data) for _, data in events]}, expected "
                     f"{hex(expected)} once")
        checks.check(len(status) >= 2 and status[0][1] & rm.INT_TIMEOUT and not status[1][1] & rm.INT_TIMEOUT,
                     "timeout: INT_STATUS.TIMEOUT not set once")
        checks.check([data for _, data in counts][:2] == [1, 1], "timeout: TIMEOUTS of job 21 not exactly 1")

    stim.post_checks.append(post)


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
    "throughput_bf16": test_throughput_bf16,
    "throughput_bf16_aligned": test_throughput_bf16_aligned,
    "latency_four_ports": test_latency_four_ports,
    "reconfig_live": test_reconfig_live,
    "retransmit_after_completion": test_retransmit_after_completion,
    "inner_parent_lost": test_inner_parent_lost,
    "sequence_wrap": test_sequence_wrap,
    "round_timeout": test_round_timeout,
}


def feature_tests():
    """Tests of each feature area live in dv/top/tests_<area>.py, each with a TESTS table of its own."""
    tests = {}
    for path in sorted(glob.glob(os.path.join(os.path.dirname(os.path.abspath(__file__)), "tests_*.py"))):
        module = importlib.import_module(os.path.splitext(os.path.basename(path))[0])
        clashes = set(module.TESTS) & (set(TESTS) | set(tests))
        if clashes:
            raise RuntimeError(f"{path} defines tests that already exist: {sorted(clashes)}")
        tests.update(module.TESTS)
    return tests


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


def new_segment():
    """The events of one reset segment, empty."""
    return {"events": [], "egress": [], "cut_frames": [], "irq": [], "gaps": {}, "cut": False, "cut_at": None,
            "holds": []}


def read_log(path):
    """Split the log into reset segments of events."""
    segments = [new_segment()]
    tail = {}
    # a hold of m_axis_tready outlasts a reset
    hold_mask = 0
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
                # a write is seen by a read accepted in the cycle in which the write takes effect
                current["events"].append((int(parts[1]), -1, "write", int(parts[2], 16), int(parts[3], 16),
                                          int(parts[4], 16), int(parts[5])))
            elif kind in ("R", "P"):
                current["events"].append((int(parts[1]), 0, "read" if kind == "R" else "poll", int(parts[3], 16),
                                          int(parts[4], 16), int(parts[5]), int(parts[2])))
            elif kind == "E":
                current["egress"].append({"port": int(parts[1]), "first": int(parts[2]), "last": int(parts[3]),
                                          "tuser": int(parts[4]), "bytes": bytes.fromhex(parts[6])
                                          if len(parts) > 6 else b""})
            elif kind == "V":
                current["cut_frames"].append({"port": int(parts[1]), "first": int(parts[2]), "last": int(parts[3])})
            elif kind == "Q":
                current["irq"].append((int(parts[1]), int(parts[2])))
            elif kind == "H":
                current["gaps"].setdefault(int(parts[1]), set()).add(int(parts[2]))
            elif kind == "J":
                current["events"].append((int(parts[1]), 3, "inject", int(parts[2]), int(parts[3]),
                                          [int(bit) for bit in parts[4:6] if int(bit) >= 0]))
            elif kind == "X":
                current["cut"] = True
                current["cut_at"] = int(parts[1])
            elif kind == "K":
                hold_mask = int(parts[2])
                current["holds"].append((int(parts[1]), hold_mask))
            elif kind == "Z":
                segments.append(new_segment())
                segments[-1]["holds"].append((0, hold_mask))
            elif kind == "T":
                tail["unresolved"] = int(parts[1])
            elif kind == "B":
                tail.setdefault("ports", {})[int(parts[1])] = {"stall": int(parts[2]), "beats": int(parts[3]),
                                                              "frames": int(parts[4]), "ready_low": int(parts[5])}
            elif kind == "U":
                tail.setdefault("unresolved_keys", []).append(parts[1:])
            elif kind == "C":
                tail.setdefault("tb_failures", []).append(" ".join(parts[2:]))
    # the log starts inside the power-up reset
    if segments and not segments[0]["events"] and not segments[0]["egress"]:
        segments = segments[1:]
    return segments, tail


def run_model(stim, segment, checks, label):
    model = bm.Model(**{name.lower(): value for name, value in SIZES.items()})
    model.egress_held = getattr(stim, "egress_held", False)
    model.holds = [(0, 0)] + segment.get("holds", [])
    for seen in segment["egress"] + segment["cut_frames"]:
        model.egress_spans.setdefault(seen["port"], []).append((seen["first"], seen["last"]))
    for seen in segment["egress"]:
        key = bm.compare_key(seen["port"], seen["tuser"], seen["bytes"])
        model.egress_starts.setdefault(key, []).append(seen["first"])
        fields = fr.parse_agg(seen["bytes"]) or {}
        if fields.get("flags", 0) & fr.FLAG_PARTIAL:
            model.partial_starts.setdefault((fields["job"], fields["seq"]), []).append(seen["first"])
    events = sorted(segment["events"], key=lambda item: (item[0], item[1], item[3] if item[2] == "frame" else 0))
    for tag in getattr(stim, "commit_by_nacks", ()):
        events = place_create(stim, segment, events, tag)
    for event in events:
        cycle, _, kind = event[:3]
        model.advance(cycle)
        if kind == "frame":
            port, frame_id, tuser = event[3:]
            model.frame(cycle, port, tuser, stim.frames[frame_id]["beats"])
        elif kind == "inject":
            model.inject(cycle, *event[3:])
        elif kind == "write":
            addr, data, strb, resp = event[3:]
            expected = model.write(cycle, addr, data, strb)
            checks.check(expected == resp, f"{label}: write 0x{addr:04x} at cycle {cycle} got resp {resp}, "
                         f"model {expected}")
        elif kind == "read":
            addr, data, resp = event[3:6]
            low, high, expected = model.read_range(addr)
            free = model.uncertain(addr)
            choices = model.read_choices(addr)
            if choices is not None and not free:
                ok = resp == expected and data in choices
                allowed = " or ".join(f"0x{value:08x}" for value in sorted(choices))
            else:
                ok = resp == expected and (low & ~free) <= (data & ~free) <= (high & ~free)
                allowed = f"0x{low:08x}..0x{high:08x}"
            checks.check(ok, f"{label}: read 0x{addr:04x} at cycle {cycle} got 0x{data:08x} resp {resp}, "
                         f"model {allowed} resp {expected}")
            model.observe(cycle, addr, data)
        else:
            checks.check(event[5] == 0, f"{label}: poll of 0x{event[3]:04x} got resp {event[5]}")
            model.observe(cycle, event[3], event[4])
    return model


def place_create(stim, segment, events, tag):
    """A CREATE written while frames of its job arrive takes effect at one point of the decision
    order, and the NO_JOB NACKs seen at egress tell which. The write moves to just ahead of the
    first frame of the job that got none, but never past a read, because a read after the command
    sees it done."""
    nacked = set()
    for seen in segment["egress"]:
        fields = fr.parse_agg(seen["bytes"]) or {}
        if fields.get("flags", 0) & fr.FLAG_NACK and fields["reason"] == fr.NACK_NO_JOB and fields["job"] == tag:
            nacked.add((seen["tuser"] & 0xFF, fields["rank"], fields["seq"]))
    create = rm.CMD_CREATE | tag << 16
    command = [index for index, event in enumerate(events) if event[2] == "write"
               and event[3] == rm.GLOBAL_REGS["CMD"] and event[4] & 0x3F0007 == create]
    if not command:
        return events
    write = command[0]
    earliest = max([index for index in range(write) if events[index][2] == "write"], default=-1) + 1
    reads = [index for index in range(write + 1, len(events)) if events[index][2] == "read"]
    latest = reads[0] if reads else len(events)
    place = latest
    for index in range(earliest, latest):
        event = events[index]
        if event[2] != "frame" or stim.frames[event[4]]["job"] != tag:
            continue
        record = stim.frames[event[4]]
        worker = stim.workers[record["worker"]]
        if (worker["tuser"] & 0xFF, worker["rank"], record["seq"]) not in nacked:
            place = index
            break
    moved = list(events)
    event = moved.pop(write)
    if place > write:
        place -= 1
    cycle = moved[place][0] if place < len(moved) and place != write else event[0]
    moved.insert(place, (cycle,) + tuple(event[1:]))
    return moved


def compare_egress(model, segment, checks, label, complete, latency_bound):
    """Match the seen frames to the model's and apply the egress timing rules.

    Returns (extra frames, missing frames, latencies). A latency leaves out the
    cycles in which the port carried beats of other frames.
    """
    matched, unmatched, missing = pair_egress(model, segment)
    extra = len(unmatched)
    checks.passed += sum(1 for _, item in matched if not item["optional"])
    for seen in unmatched:
        checks.check(False, f"{label}: unexpected egress frame on port {seen['port']} tuser 0x{seen['tuser']:08x} "
                     f"({bm.describe(seen['bytes'])}), closest expected: {closest(model, seen)}")
    if complete:
        for item in missing:
            checks.check(False, f"{label}: missing {item['kind']} on port {item['port']} tuser 0x{item['tuser']:08x} "
                         f"({bm.describe(item['bytes'])})")
    timing = egress_timing(segment, checks, label, latency_bound)
    latencies = []
    raw = []
    from_admission = []
    for seen, item in matched:
        if item["kind"] in ("result", "partial") and item["trigger"] is not None:
            start = latency_start(item)
            raw.append(seen["first"] - start)
            latencies.append(raw[-1] - timing.other_beats(seen, start))
            from_admission.append(seen["first"] - admitted(item) - timing.other_beats(seen, admitted(item)))
    if latencies:
        worst = max(latencies)
        print(f"{label}: latency from the trigger's tlast to first beat of a result or partial: max {worst}, "
              f"mean {sum(latencies) / len(latencies):.1f} cycles over {len(latencies)} frames, not counting "
              f"beats of other frames (max {max(raw)} counting them, max {max(from_admission)} from the "
              "admission cycle)")
        if latency_bound:
            checks.check(worst <= LATENCY_TARGET, f"{label}: latency {worst} cycles exceeds {LATENCY_TARGET}")
    if latency_bound:
        waiting = [(seen["port"], admitted(item), seen["first"]) for seen, item in matched
                   if item["trigger"] is not None]
        if segment["cut"]:
            end = segment["cut_at"]
            waiting += [(item["port"], admitted(item), end) for item in missing
                        if item["trigger"] is not None and end is not None]
        idle = timing.idle_while_waiting(waiting)
        print(f"{label}: {len(idle)} idle egress cycles while a frame waited {LATENCY_TARGET} cycles or more")
        for port, cycle, trigger in idle[:5]:
            checks.check(False, f"{label}: port {port} idle in cycle {cycle} while a frame triggered in cycle "
                         f"{trigger} had not started")
        if len(idle) > 5:
            checks.check(False, f"{label}: {len(idle) - 5} more idle egress cycles")
    else:
        print(f"{label}: egress backpressure, a held port or the test's own timing checks, so the latency and "
              "idle-cycle rules are not applied here")
    return extra, missing, latencies


def latency_start(item):
    """The cycle from which the latency rule counts: the cycle in which the trigger's tlast was
    accepted, which is the last contribution's, or the parent's result frame's for a result
    sent down. Time spent waiting for admission is part of the latency."""
    return item["trigger"]


def admitted(item):
    """The cycle from which the back-to-back rule counts a frame's wait, which is the trigger's
    tlast unless frames offered above one a cycle hold its admission back."""
    return item.get("admitted", item["trigger"])


def pair_egress(model, segment):
    """Pair each seen frame with a predicted one of the same content.

    Frames of one content (a requester's replays of one round, say) cannot be
    told apart, so each seen frame is paired with a prediction whose trigger
    came before its first beat: the oldest required one, else the newest
    optional one. This is the pairing that leaves the fewest old frames
    waiting, so an idle cycle that the timing rules then find is one in which
    a frame certainly waited. A prediction may list alternate contents, of
    which the frame may carry any one.

    Returns (pairs of seen frame and prediction, unmatched seen frames,
    required predictions never seen).
    """
    candidates = {}
    for item in model.egress:
        for frame in [item["bytes"]] + item.get("alternates", []):
            key = bm.compare_key(item["port"], item["tuser"], frame)
            # by identity, because two predictions can be equal and both be sent
            if all(other is not item for other in candidates.setdefault(key, [])):
                candidates[key].append(item)
    taken = set()
    matched = []
    unmatched = []
    for seen in sorted(segment["egress"], key=lambda frame: frame["first"]):
        key = bm.compare_key(seen["port"], seen["tuser"], seen["bytes"])
        free = [item for item in candidates.get(key, []) if id(item) not in taken]
        before = [item for item in free if item["trigger"] is None or item["trigger"] < seen["first"]]
        required = [item for item in before if not item["optional"]]
        optional = [item for item in before if item["optional"]]
        if required:
            pick = min(required, key=lambda item: item["trigger"] or 0)
        elif optional:
            pick = max(optional, key=lambda item: item["trigger"] or 0)
        elif free:
            # a frame ahead of its trigger still pairs, and the timing rules see it as late
            pick = min(free, key=lambda item: (item["optional"], item["trigger"] or 0))
        else:
            unmatched.append(seen)
            continue
        taken.add(id(pick))
        matched.append((seen, pick))
    missing = [item for item in model.egress if not item["optional"] and id(item) not in taken]
    return matched, unmatched, missing


class EgressTiming:
    """Cycles in which each egress port transferred a beat, and of which frame. A frame
    that a reset cut has a negative index, because it was never seen whole."""

    def __init__(self, segment):
        self.beat_owner = {}
        frames = list(enumerate(segment["egress"]))
        frames += [(-1 - index, cut) for index, cut in enumerate(segment["cut_frames"])]
        for index, seen in frames:
            gaps = segment["gaps"].get(seen["port"], set())
            owner = self.beat_owner.setdefault(seen["port"], {})
            for cycle in range(seen["first"], seen["last"] + 1):
                if cycle not in gaps:
                    owner[cycle] = index
        self.index = {id(seen): index for index, seen in enumerate(segment["egress"])}

    def other_beats(self, seen, trigger):
        owner = self.beat_owner.get(seen["port"], {})
        mine = self.index[id(seen)]
        return sum(1 for cycle in range(trigger + 1, seen["first"]) if owner.get(cycle, mine) != mine)

    def idle_while_waiting(self, waiting):
        idle = {}
        for port, trigger, first in waiting:
            owner = self.beat_owner.get(port, {})
            for cycle in range(trigger + LATENCY_TARGET, first):
                if cycle not in owner and (port, cycle) not in idle:
                    idle[(port, cycle)] = trigger
        return sorted((port, cycle, trigger) for (port, cycle), trigger in idle.items())


def egress_timing(segment, checks, label, latency_bound):
    """Beat timing per port. Without backpressure every beat of a frame is
    accounted for, which checks that the log's gap records are complete."""
    timing = EgressTiming(segment)
    if latency_bound:
        for seen in segment["egress"]:
            beats = -(-len(seen["bytes"]) // fr.BEAT_BYTES)
            gaps = segment["gaps"].get(seen["port"], set())
            cycles = sum(1 for cycle in range(seen["first"], seen["last"] + 1) if cycle not in gaps)
            checks.check(cycles == beats, f"{label}: frame on port {seen['port']} from cycle {seen['first']} took "
                         f"{cycles} beat cycles for {beats} beats")
    return timing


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


def simulate(binary, stim, seed, outdir, name, regs, plusargs, extra_plusargs, checks):
    """One simulation, checked against the model. Returns the segments and models, or None."""
    log_path = os.path.join(outdir, f"{name}.log")
    command = [binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+2", f"+frames={outdir}/frames.txt",
               f"+regs={outdir}/{regs}", f"+workers={outdir}/workers.txt", f"+log={log_path}"]
    command += [f"+{key}={value}" for key, value in plusargs.items()] + extra_plusargs
    if COVERAGE:
        coverage_file = os.path.join(outdir, f"{name}.dat")
        if os.path.exists(coverage_file):
            os.remove(coverage_file)
        command.append(f"+verilator+coverage+file+{coverage_file}")
    with open(os.path.join(outdir, f"{name}.out"), "w") as out:
        try:
            status = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, timeout=SIM_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            status = "timeout"
    sim_text = open(os.path.join(outdir, f"{name}.out")).read()
    summary = [line for line in sim_text.splitlines() if line.endswith("failed") and " passed, " in line]
    checks.check(status == 0, f"{name}: simulation exited with {status}, see {outdir}/{name}.out")
    if summary:
        tb_passed, tb_failed = (int(word) for word in summary[-1].replace(",", "").split()[0:4:2])
        checks.passed += tb_passed
        checks.failed += tb_failed
    else:
        checks.check(False, f"{name}: simulation printed no summary line")
    for line in sim_text.splitlines():
        if "Assertion failed" in line or line.startswith("FAIL") or "%Error" in line:
            print(f"{name}: sim: {line}")
    # an assertion fails the run even where a run-time error limit let the simulation go on
    failed_assertions = sum(1 for line in sim_text.splitlines() if "Assertion failed" in line)
    checks.check(failed_assertions == 0, f"{name}: {failed_assertions} assertion failures")
    if not os.path.exists(log_path):
        checks.check(False, f"{name}: simulation wrote no log")
        return None

    segments, tail = read_log(log_path)
    checks.check(tail.get("unresolved", -1) == stim.expect_unresolved,
                 f"{name}: {tail.get('unresolved', 'no count of')} worker chunks never got a result or NACK")
    for failure in tail.get("tb_failures", []):
        print(f"{name}: testbench: {failure}")
    checks.check(len(segments) > 0, f"{name}: log holds no traffic after reset")
    checks.check(len(tail.get("ports", {})) == PORTS, f"{name}: log holds no port statistics")
    for port, figures in sorted(tail.get("ports", {}).items()):
        print(f"{name}: port {port}: {figures['frames']} frames, {figures['beats']} beats accepted, "
              f"{figures['stall']} cycles with tvalid high and tready low, {figures['ready_low']} with tready low")
    latency_bound = plusargs.get("bp", 0) == 0 and not any(op[0] == "K" for op in stim.ops) \
        and not stim.own_timing
    seen_frames = []
    models = []
    latencies = []
    for index, segment in enumerate(segments):
        label = f"{name} segment {index}"
        model = run_model(stim, segment, checks, label)
        models.append(model)
        for note in model.notes:
            print(f"{label}: model: {note}")
        for problem in model.problems:
            checks.check(False, f"{label}: outcome not predictable: {problem}")
        complete = not segment["cut"]
        latencies += compare_egress(model, segment, checks, label, complete, latency_bound)[2]
        seen_frames += [item["bytes"] for item in segment["egress"]]
        if complete:
            level = segment["irq"][-1][1] if segment["irq"] else 0
            checks.check(level == model.irq(), f"{label}: irq ends at {level}, model {model.irq()}")
            for port in range(model.ports):
                counts = [model.drops[port][reason] for reason in range(1, 11)]
                if any(counts):
                    print(f"{label}: port {port} drops by reason 1..10: {counts}")
        for record in model.teardowns:
            how = "seen in JOB_DOWN" if record["seen"] else "not seen, bound assumed"
            if record["done"] is not None:
                print(f"{label}: teardown of job {record['job']} at cycle {record['command']} ended by cycle "
                      f"{record['done']} ({record['done'] - record['command']} cycles, {how})")
        print(f"{label}: {len(segment['events'])} events, {len(segment['egress'])} egress frames seen, "
              f"{len(model.egress)} predicted {dict(Counter(item['kind'] for item in model.egress))}")
    return {"segments": segments, "models": models, "tail": tail, "frames": seen_frames, "latencies": latencies}


def main():
    if len(sys.argv) == 2 and sys.argv[1] == "build":
        try:
            print(f"built {build()}")
        except RuntimeError as error:
            print(f"FAIL {error}")
            return 1
        return 0
    if len(sys.argv) >= 2 and sys.argv[1] == "selftest":
        return selftest(sys.argv[2] if len(sys.argv) > 2 else os.path.join(ROOT, "build", "top", "selftest"))
    if len(sys.argv) < 4:
        print("usage: run.py <name> <seed> <outdir> [plusargs] | run.py build | run.py selftest")
        return 2
    name, seed, outdir = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    extra_plusargs = sys.argv[4:]
    if name == "model_selftest":
        return selftest(outdir)
    TESTS.update(feature_tests())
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

    plusargs = {"watchdog": 200000}
    plusargs.update(stim.plusargs)
    result = simulate(binary, stim, seed, outdir, "sim", "regs.txt", plusargs, extra_plusargs, checks)
    if result is None:
        print(f"{checks.passed} passed, {checks.failed} failed")
        return 1
    if stim.baseline_ops is not None:
        baseline = simulate(binary, stim, seed, outdir, "baseline", "regs_baseline.txt", plusargs, extra_plusargs,
                            checks)
        if baseline is None:
            print(f"{checks.passed} passed, {checks.failed} failed")
            return 1
        result["baseline"] = baseline
    for post_check in stim.post_checks:
        post_check(checks, result)
    seen_frames = result["frames"] + (result["baseline"]["frames"] if "baseline" in result else [])
    tshark_check(seen_frames, outdir, checks)

    print(f"{checks.passed} passed, {checks.failed} failed")
    return 0 if checks.failed == 0 and checks.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
