import struct
from collections import Counter

import frames as fr
from run import ENGINE, fp32_job
from tests_arith import float_bits

# Frames of one round start in the same cycle on their ports, and rounds of one job
# are far apart, so every round is one group of FIX32 and floating-point members.
ALIGN = 30
SPACING = 240

# The issue case of Exact mode at SCALE 0: FIX32 partial and float contribution
CASE_FIXED = [0x11223344, 0xFFFFFFFE, 0x00000005, 0x80000001]
CASE_FLOATS = [1.0, 2.0, 3.0, 4.0]
CASE_SUM = [0x11223345, 0x00000000, 0x00000008, 0x80000005]
# A float member that saturates in its conversion beside a FIX32 member
SAT_FIXED = [0x00000100, 0xFFFFFFFE, 0x00000005, 0x7FFFFF00]

INF_BITS = {fr.TYPE_FP32: (0x7F800000, 0xFF800000), fr.TYPE_FP16: (0x7C00, 0xFC00)}
NAN_BITS = {fr.TYPE_FP32: 0x7FC00001, fr.TYPE_FP16: 0x7E01}


class Members:
    """Workers by rank and ingress port, made when first needed."""

    def __init__(self, stim, job):
        self.stim = stim
        self.job = job
        self.workers = {}

    def on(self, rank, port):
        if (rank, port) not in self.workers:
            worker = self.stim.worker(rank, port=port)
            self.workers[(rank, port)] = worker
            self.stim.groups.append((self.job["group"], worker["id"]))
        return self.workers[(rank, port)]


def send(stim, members, tag, seq, rank, port, elem_type, elements, not_before):
    worker = members.on(rank, port)
    data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, elem_type, fr.OP_EXACT, elements)
    stim.frame(worker, data, not_before=not_before, job=tag, seq=seq)


def saturating_floats(in_type):
    """A float member that saturates at SCALE 0: a large value (FP32 only), infinities and a NaN."""
    high, low = INF_BITS[in_type]
    first = float_bits(1.0e9, in_type) if in_type == fr.TYPE_FP32 else high
    return [first, low, NAN_BITS[in_type], float_bits(1.0, in_type)]


def random_float(rng, in_type, scale, saturate):
    """A float whose converted value is well inside 26 bits, or past them when saturate."""
    limit = 2.0 ** (25 - scale)
    if saturate and rng.random() < 0.3:
        magnitude = limit * rng.uniform(1.0, 1.9) if in_type == fr.TYPE_FP32 else 65504.0
        return float_bits(rng.choice([1, -1]) * magnitude, in_type)
    return float_bits(rng.uniform(-limit / 4, limit / 4), in_type)


def issue_job(in_type):
    return fp32_job(None, 0, members=2, count=4, out_port=0, rng_range=4, base=0, in_type=in_type,
                    op=fr.OP_EXACT, out_type=fr.TYPE_FIX32, scale=0)


def mixed_test(stim, in_type, label, long_frames):
    rng = stim.random
    stim.configure_engine()
    jobs = {0: issue_job(in_type)}
    # three members, two of them FIX32, converted to a float output at a scale of 12
    jobs[1] = fp32_job(None, 1, members=3, count=15, out_port=1, rng_range=6, base=16, in_type=in_type,
                       op=fr.OP_EXACT, out_type=in_type, scale=12)
    if long_frames:
        # four-beat frames of both types
        jobs[2] = fp32_job(None, 2, members=2, count=100, out_port=2, rng_range=2, base=32, in_type=in_type,
                           op=fr.OP_EXACT, out_type=fr.TYPE_FIX32, scale=4)
    for tag, job in jobs.items():
        stim.create(tag, job)
    stim.start()
    members = {tag: Members(stim, job) for tag, job in jobs.items()}

    # ISSUE CASE AND SATURATION, BOTH PORT ORDERS
    # rank 0 sends FIX32 and rank 1 floats; order 0 has the FIX32 frame on port 0
    floats = [float_bits(value, in_type) for value in CASE_FLOATS]
    cases = [(CASE_FIXED, floats), (CASE_FIXED, floats), (SAT_FIXED, saturating_floats(in_type)),
             (SAT_FIXED, saturating_floats(in_type))]
    for seq, (fixed, float_values) in enumerate(cases):
        fixed_port = seq % 2
        start = 100 + SPACING * seq
        send(stim, members[0], 0, seq, 0, fixed_port, fr.TYPE_FIX32, fixed, start)
        send(stim, members[0], 0, seq, 1, 1 - fixed_port, in_type, float_values, start)

    # THREE MEMBERS, EVERY PLACE OF THE FLOAT MEMBER
    job = jobs[1]
    for seq in range(6):
        ports = [(seq + rank) % 3 for rank in range(3)]
        float_rank = seq % 3
        start = 130 + SPACING * seq
        for rank in range(3):
            if rank == float_rank:
                elements = [random_float(rng, in_type, job["scale"], seq >= 3) for _ in range(job["count"])]
                send(stim, members[1], 1, seq, rank, ports[rank], in_type, elements, start)
            else:
                elements = [rng.randint(-(1 << 27), 1 << 27) & 0xFFFFFFFF for _ in range(job["count"])]
                send(stim, members[1], 1, seq, rank, ports[rank], fr.TYPE_FIX32, elements, start)

    if long_frames:
        job = jobs[2]
        for seq in range(2):
            start = 160 + SPACING * seq
            fixed = [rng.randint(-(1 << 28), 1 << 28) & 0xFFFFFFFF for _ in range(job["count"])]
            elements = [random_float(rng, in_type, job["scale"], True) for _ in range(job["count"])]
            send(stim, members[2], 2, seq, 0, 2 + seq % 2, fr.TYPE_FIX32, fixed, start)
            send(stim, members[2], 2, seq, 1, 3 - seq % 2, in_type, elements, start)

    stim.drain()
    stim.final_reads()
    stim.plusargs.update(align=ALIGN)

    def post(checks, result):
        model = result["models"][0]
        # every round must have formed one group, or the test does not test mixed groups
        for tag, job in jobs.items():
            for slot in range(job["base"], job["base"] + job["range"]):
                state = model.slot[slot]
                acc = state["acc"] if state is not None else None
                if acc is None:
                    continue
                shapes = [sorted(group["members"]) for group in acc["groups"]]
                checks.check(len(shapes) == 1, f"{label}: job {tag} sequence {acc['seq']} formed groups of ports "
                             f"{shapes}, not one group")
        results = Counter(fr.parse_agg(item["bytes"])["job"] for item in model.egress if item["kind"] == "result")
        print(f"{label}: results predicted by job {dict(sorted(results.items()))}")

        # the issue case against its own expected sum, in both port orders
        seen = {}
        for segment in result["segments"]:
            for frame in segment["egress"]:
                fields = fr.parse_agg(frame["bytes"]) or {}
                if fields.get("job") == 0 and fields.get("flags", 0) & fr.FLAG_RESULT:
                    seen[fields["seq"]] = fields
        for seq in (0, 1):
            order = "FIX32 on port 0" if seq == 0 else "FIX32 on port 1"
            fields = seen.get(seq)
            if not checks.check(fields is not None, f"{label}: no result of job 0 sequence {seq} ({order})"):
                continue
            elements = list(struct.unpack("<4I", fields["payload"][:16]))
            checks.check(elements == CASE_SUM and not fields["flags"] & fr.FLAG_SAT,
                         f"{label}: FIX32 {[hex(value) for value in CASE_FIXED]} and floats {CASE_FLOATS} in one "
                         f"group ({order}).\n"
                         f"  expected: {[hex(value) for value in CASE_SUM]} without SAT\n"
                         f"  seen: {[hex(value) for value in elements]} flags 0x{fields['flags']:02x}")
        for seq in (2, 3):
            fields = seen.get(seq)
            if checks.check(fields is not None, f"{label}: no result of job 0 sequence {seq}"):
                checks.check(fields["flags"] & fr.FLAG_SAT, f"{label}: saturating round {seq} has no SAT")

    stim.post_checks.append(post)


def test_exact_mixed_fp32(stim):
    """FIX32 and FP32 members of one EXACT group, in both port orders, with saturating conversions."""
    mixed_test(stim, fr.TYPE_FP32, "exact mixed fp32", long_frames=True)


def test_exact_mixed_fp16(stim):
    """FIX32 and FP16 members of one EXACT group, in both port orders, with saturating conversions."""
    mixed_test(stim, fr.TYPE_FP16, "exact mixed fp16", long_frames=False)


TESTS = {
    "exact_mixed_fp32": test_exact_mixed_fp32,
    "exact_mixed_fp16": test_exact_mixed_fp16,
}
