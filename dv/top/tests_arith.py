import math
from collections import Counter

import ml_dtypes
import numpy as np

from run import ENGINE, fp32_job
import bbk_model as bm
import frames as fr
import lane_ref as ref

TYPE_NAMES = {fr.TYPE_FP32: "FP32", fr.TYPE_BF16: "BF16", fr.TYPE_FP16: "FP16", fr.TYPE_INT32: "INT32",
              fr.TYPE_FIX32: "FIX32"}
OP_NAMES = {fr.OP_SUM: "SUM", fr.OP_MIN: "MIN", fr.OP_MAX: "MAX", fr.OP_EXACT: "EXACT"}


# ELEMENT BITS


def float_bits(value, elem_type):
    """Bits of a Python float rounded to the element type."""
    with np.errstate(over="ignore", under="ignore"):
        single = np.array([value], dtype=np.float32)
        if elem_type == fr.TYPE_FP32:
            return int(single.view(np.uint32)[0])
        if elem_type == fr.TYPE_BF16:
            return int(single.astype(ml_dtypes.bfloat16).view(np.uint16)[0])
        return int(np.array([value], dtype=np.float64).astype(np.float16).view(np.uint16)[0])


NAN_BITS = {fr.TYPE_FP32: [0x7F800001, 0xFFC12345, 0x7FBFFFFF, 0xFFFFFFFF],
            fr.TYPE_BF16: [0x7F81, 0xFFC1, 0x7FFF], fr.TYPE_FP16: [0x7C01, 0xFE01, 0x7FFF]}
INF_BITS = {fr.TYPE_FP32: (0x7F800000, 0xFF800000), fr.TYPE_BF16: (0x7F80, 0xFF80),
            fr.TYPE_FP16: (0x7C00, 0xFC00)}
LARGEST = {fr.TYPE_FP32: 3.4e38, fr.TYPE_BF16: 3.38e38, fr.TYPE_FP16: 65504.0}
SMALLEST = {fr.TYPE_FP32: 2.0 ** -149, fr.TYPE_BF16: 2.0 ** -133, fr.TYPE_FP16: 2.0 ** -24}
TIE_STEP = {fr.TYPE_FP32: (-24, 24), fr.TYPE_BF16: (-6, 8), fr.TYPE_FP16: (-14, 11)}


def float_element(rng, in_type, out_type, shared):
    """One input element that exercises the output type's rounding and range."""
    pick = rng.random()
    sign = -1.0 if rng.random() < 0.5 else 1.0
    narrow = out_type if LARGEST[out_type] < LARGEST[in_type] else in_type
    if pick < 0.3 and shared is not None:
        return shared
    if pick < 0.5:
        return float_bits(sign * math.ldexp(1.0 + rng.random(), rng.randint(-6, 6)), in_type)
    if pick < 0.7:
        # small multiples of a power of two, so sums land on rounding ties
        low, bits = TIE_STEP[in_type]
        step = rng.randint(low, low + 8)
        return float_bits(sign * rng.randint(0, (1 << min(bits, 12)) - 1) * 2.0 ** step, in_type)
    if pick < 0.8:
        return float_bits(sign * LARGEST[narrow] * rng.uniform(0.3, 1.0), in_type)
    if pick < 0.9:
        tiny = max(SMALLEST[in_type], SMALLEST[out_type])
        return float_bits(sign * tiny * rng.randint(1, 1 << 10), in_type)
    if pick < 0.96:
        return float_bits(sign * 0.0, in_type)
    return rng.choice(NAN_BITS[in_type] + list(INF_BITS[in_type]))


def int_element(rng, shared):
    pick = rng.random()
    if pick < 0.2 and shared is not None:
        return shared
    if pick < 0.4:
        return rng.randint(-1000, 1000) & 0xFFFFFFFF
    if pick < 0.6:
        return rng.getrandbits(32)
    if pick < 0.8:
        return rng.choice([0x7FFFFFFF - rng.randint(0, 255), 0x80000000 + rng.randint(0, 255)])
    if pick < 0.9:
        return rng.choice([0, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF])
    return (rng.choice([1, -1]) << 30) + rng.randint(-99, 99) & 0xFFFFFFFF


def make_values(rng, job, count):
    """Element lists per rank; about a third of the elements share one value across ranks."""
    in_type, out_type = job["in_type"], job["out_type"]
    shared = []
    for _ in range(count):
        if in_type == fr.TYPE_INT32:
            shared.append(int_element(rng, None))
        else:
            shared.append(float_element(rng, in_type, out_type, None))

    def values(rank):
        if in_type == fr.TYPE_INT32:
            return [int_element(rng, shared[i]) for i in range(count)]
        return [float_element(rng, in_type, out_type, shared[i]) for i in range(count)]
    return values


# TRAFFIC


def send_rounds(stim, tag, job, workers, chunks, values_of, start=100, spacing=None, gap=8,
                elem_type=None, schedule=None):
    """Every worker sends every chunk. Chunks start spacing cycles apart when it is given,
    otherwise each waits for the result of chunk s - range. With a schedule list, timed
    frames are collected there for emit()."""
    rng = stim.random
    for worker in workers:
        stim.groups.append((job["group"], worker["id"]))
    kind = job["in_type"] if elem_type is None else elem_type
    for seq in range(chunks):
        for worker in workers:
            data = fr.worker_frame(worker, ENGINE, 0, tag, job["epoch"], seq, kind, job["op"],
                                   values_of(worker, seq))
            if spacing is None:
                wait = seq - job["range"] if seq >= job["range"] else -1
                stim.frame(worker, data, not_before=start, gap=rng.randint(0, gap), wait_seq=wait, job=tag,
                           seq=seq, retx_timeout=4000, retx_max=3)
            elif schedule is not None:
                schedule.append((start + spacing * seq + rng.randint(0, gap), worker, data, tag, seq))
            else:
                stim.frame(worker, data, not_before=start + spacing * seq, gap=rng.randint(0, gap), job=tag,
                           seq=seq)


def emit(stim, schedule):
    """Hand timed frames to the workers in time order. A worker sends its frames in the
    order it was given them, so one late frame would hold back every frame behind it."""
    for not_before, worker, data, tag, seq in sorted(schedule, key=lambda item: item[0]):
        stim.frame(worker, data, not_before=not_before, gap=0, job=tag, seq=seq)


def result_summary(label, expected_kinds):
    """Post check: every round's result was predicted and the flags seen are listed."""

    def post(checks, result):
        kinds = Counter(item["kind"] for model in result["models"] for item in model.egress)
        for kind, count in expected_kinds.items():
            checks.check(kinds[kind] == count, f"{label}: model predicted {kinds[kind]} {kind} frames, "
                         f"expected {count}")
        flags = Counter()
        for segment in result["segments"]:
            for frame in segment["egress"]:
                fields = fr.parse_agg(frame["bytes"]) or {}
                if fields.get("flags", 0) & fr.FLAG_SAT:
                    flags["SAT"] += 1
                if fields.get("flags", 0) & fr.FLAG_ERROR:
                    flags["ERROR"] += 1
        print(f"{label}: predicted {dict(kinds)}, flags seen {dict(flags)}")

    return post


# TESTS


def test_arith_types(stim):
    """Sum on every element type, minimum and maximum on every type, and every output
    type that suits each input, from four ports with two ranks sharing a port."""
    rng = stim.random
    stim.configure_engine()
    combos = [
        (fr.TYPE_FP32, fr.OP_SUM, fr.TYPE_FP32), (fr.TYPE_FP32, fr.OP_SUM, fr.TYPE_BF16),
        (fr.TYPE_FP32, fr.OP_SUM, fr.TYPE_FP16), (fr.TYPE_FP32, fr.OP_MIN, fr.TYPE_FP32),
        (fr.TYPE_FP32, fr.OP_MAX, fr.TYPE_FP16),
        (fr.TYPE_BF16, fr.OP_SUM, fr.TYPE_BF16), (fr.TYPE_BF16, fr.OP_SUM, fr.TYPE_FP32),
        (fr.TYPE_BF16, fr.OP_SUM, fr.TYPE_FP16), (fr.TYPE_BF16, fr.OP_MIN, fr.TYPE_BF16),
        (fr.TYPE_BF16, fr.OP_MAX, fr.TYPE_BF16),
        (fr.TYPE_FP16, fr.OP_SUM, fr.TYPE_FP16), (fr.TYPE_FP16, fr.OP_SUM, fr.TYPE_FP32),
        (fr.TYPE_FP16, fr.OP_SUM, fr.TYPE_BF16), (fr.TYPE_FP16, fr.OP_MIN, fr.TYPE_FP16),
        (fr.TYPE_FP16, fr.OP_MAX, fr.TYPE_FP32),
        (fr.TYPE_INT32, fr.OP_SUM, fr.TYPE_INT32), (fr.TYPE_INT32, fr.OP_MIN, fr.TYPE_INT32),
        (fr.TYPE_INT32, fr.OP_MAX, fr.TYPE_INT32),
    ]
    counts = [96, 33, 130, 64, 200, 77]
    workers = [stim.worker(rank, port=port) for rank, port in enumerate([0, 1, 2, 3, 0, 2])]
    jobs = []
    for index, (in_type, op, out_type) in enumerate(combos):
        tag = 20 + index
        job = fp32_job(stim, tag, members=len(workers), count=counts[index % len(counts)], out_port=index % 4,
                       rng_range=2, in_type=in_type, op=op, out_type=out_type)
        stim.create(tag, job)
        jobs.append((tag, job))
    stim.start()
    chunks = 2
    schedule = []
    for tag, job in jobs:
        tables = {seq: make_values(rng, job, job["count"]) for seq in range(chunks)}
        # rounds on one result port complete apart, so results never queue behind each other
        send_rounds(stim, tag, job, workers, chunks, lambda worker, seq, t=tables: t[seq](worker["rank"]),
                    start=50 + 60 * (tag - 20) + 5 * rng.randint(0, 2), spacing=1200, schedule=schedule)
    emit(stim, schedule)
    stim.drain()
    stim.final_reads()
    stim.post_checks.append(result_summary("types", {"result": len(jobs) * chunks}))

    def post(checks, result):
        for tag, job in jobs:
            print(f"types: job {tag} {TYPE_NAMES[job['in_type']]} {OP_NAMES[job['op']]} to "
                  f"{TYPE_NAMES[job['out_type']]}, {job['count']} elements")

    stim.post_checks.append(post)


# Element patterns for four ranks, as FP32 bits. The ranks take them in a shuffled
# order, so a NaN or an infinity meets the others in every position of the tree.
QNAN = 0x7FC00000
PINF, NINF = 0x7F800000, 0xFF800000
PZERO, NZERO = 0x00000000, 0x80000000
ONE, MINUS_ONE = 0x3F800000, 0xBF800000
SPECIAL_PATTERNS = [
    (0x7F800001, ONE, 0x40000000, 0x40400000),  # signalling NaN
    (0xFFC12345, ONE, MINUS_ONE, PZERO),  # negative quiet NaN with a payload
    (0x7FFFFFFF, PINF, NINF, ONE),
    (QNAN, PINF, PINF, PINF),
    (PINF, PINF, ONE, ONE),
    (NINF, NINF, PZERO, NZERO),
    (PINF, NINF, ONE, 0x40000000),  # infinity minus infinity
    (PINF, ONE, NINF, MINUS_ONE),
    (0x7F7FFFFF, 0x7F7FFFFF, PZERO, PZERO),  # overflow to infinity
    (0xFF7FFFFF, 0xFF7FFFFF, 0xFF7FFFFF, PZERO),
    (NZERO, NZERO, NZERO, NZERO),
    (PZERO, NZERO, NZERO, NZERO),
    (0x3FC00000, 0xBFC00000, NZERO, NZERO),  # x + (-x) is +0
    (0x3FC00000, 0xBFC00000, 0x40A00000, 0xC0A00000),
    (0x00000001, 0x00000001, 0x00000001, 0x00000001),  # subnormal inputs
    (0x007FFFFF, 0x00000001, PZERO, NZERO),  # subnormal to normal
    (0x00800000, 0x80000001, NZERO, NZERO),  # normal to subnormal
    (0x80000003, 0x00000001, 0x80400000, 0x00400000),
    (0x00800001, 0x80800000, PZERO, PZERO),  # smallest subnormal result
    (ONE, 0x33800000, 0x33800000, PZERO),  # halves of an ulp
    (0x4B7FFFFF, ONE, 0x3F000000, PZERO),
    (0x00000005, 0x80000005, PZERO, PZERO),
]


def special_values(rng, count):
    table = []
    for index in range(count):
        if index % 3 == 2:
            table.append(tuple(rng.getrandbits(1) << 31 | rng.randint(0, 254) << 23 | rng.getrandbits(23)
                               for _ in range(4)))
        else:
            pattern = list(SPECIAL_PATTERNS[(index // 3 * 2 + index % 3) % len(SPECIAL_PATTERNS)])
            rng.shuffle(pattern)
            table.append(tuple(pattern))
    return table


def test_arith_fp32_specials(stim):
    """NaN payloads, infinities, infinity minus infinity, signed zeros and subnormals
    through FP32 sum, minimum and maximum, and through narrow output types. Single-member
    jobs of each float type return the canonical NaN for any NaN input."""
    rng = stim.random
    stim.configure_engine()
    workers = [stim.worker(rank, port=rank) for rank in range(4)]
    jobs = []
    for index, (op, out_type) in enumerate([(fr.OP_SUM, fr.TYPE_FP32), (fr.OP_SUM, fr.TYPE_FP16),
                                            (fr.OP_SUM, fr.TYPE_BF16), (fr.OP_MIN, fr.TYPE_FP32),
                                            (fr.OP_MAX, fr.TYPE_FP32), (fr.OP_MIN, fr.TYPE_BF16)]):
        tag = 40 + index
        job = fp32_job(stim, tag, members=4, count=150 if index else 512, out_port=index % 4, rng_range=2,
                       op=op, out_type=out_type)
        stim.create(tag, job)
        jobs.append((tag, job))
    singles = []
    for index, elem_type in enumerate((fr.TYPE_FP32, fr.TYPE_BF16, fr.TYPE_FP16)):
        tag = 50 + index
        job = fp32_job(stim, tag, members=1, count=16, out_port=3, rng_range=1, in_type=elem_type,
                       out_type=elem_type)
        stim.create(tag, job)
        singles.append((tag, job))
    stim.start()
    chunks = 3
    for tag, job in jobs:
        tables = {seq: special_values(rng, job["count"]) for seq in range(chunks)}
        # tight gaps put several ports into one group, wide ones give a group each
        send_rounds(stim, tag, job, workers, chunks,
                    lambda worker, seq, t=tables: [row[worker["rank"]] for row in t[seq]],
                    start=40 + 11 * tag, gap=3 if tag % 2 else 30)

    lone = stim.worker(0, port=1, ipv6=1)
    for index, (tag, job) in enumerate(singles):
        elem_type = job["in_type"]
        specials = NAN_BITS[elem_type] + list(INF_BITS[elem_type]) + [0, 1 << (8 * fr.ELEMENT_BYTES[elem_type] - 1)]
        values = (specials * 4)[:16]
        send_rounds(stim, tag, job, [lone], 1, lambda worker, seq, v=values: v, start=300 + 20 * index)
    stim.drain()
    stim.final_reads()
    stim.post_checks.append(result_summary("specials", {"result": len(jobs) * chunks + len(singles)}))

    def post(checks, result):
        # the single-member results hold only canonical NaNs, infinities and zeros
        canonical = {fr.TYPE_FP32: ref.FP32_QNAN, fr.TYPE_BF16: ref.BF16_QNAN, fr.TYPE_FP16: ref.FP16_QNAN}
        for segment in result["segments"]:
            for frame in segment["egress"]:
                fields = fr.parse_agg(frame["bytes"]) or {}
                if fields.get("job") not in dict(singles):
                    continue
                values = fr.unpack_elements(fields["type"], fields["payload"], fields["count"])
                nans = [value for value in values[:len(NAN_BITS[fields["type"]])]]
                checks.check(all(value == canonical[fields["type"]] for value in nans),
                             f"specials: job {fields['job']} returned NaNs {[hex(value) for value in nans]}")

    stim.post_checks.append(post)


# EXACT MODE


def exact_element(rng, elem_type, scale, category):
    """An element whose scaled value lands in the chosen range of the 26-bit field."""
    sign = -1.0 if rng.random() < 0.5 else 1.0
    if category == "tie":
        value = (rng.randint(0, 1 << 10) + 0.5) * 2.0 ** -scale
    elif category == "fraction":
        value = rng.random() * 2.0 ** (-scale - rng.randint(0, 3))
    elif category == "inside":
        value = rng.random() * 2.0 ** (25 - scale - rng.randint(0, 12))
    elif category == "edge":
        value = (2 ** 25 - rng.randint(0, 3) + rng.choice([0.0, 0.5])) * 2.0 ** -scale
    elif category == "saturate":
        value = 2.0 ** (25 - scale) * rng.uniform(1.0, 4.0)
    else:
        return rng.choice(NAN_BITS[elem_type] + list(INF_BITS[elem_type]))
    bits = float_bits(sign * value, elem_type)
    # a value past the type's range became infinity, which the saturation round wants anyway
    return bits


def exact_values(rng, job, seq):
    """Chunk 0 stays inside the range, chunk 1 saturates some elements, chunk 2 adds
    infinities and NaNs."""
    inside = ["tie", "fraction", "inside", "edge"]
    if seq % 3 == 0:
        weights = inside
    elif seq % 3 == 1:
        weights = inside + ["saturate"]
    else:
        weights = inside + ["special"]
    elem_type, scale = job["in_type"], job["scale"]

    def values(worker):
        out = []
        for _ in range(job["count"]):
            category = rng.choice(weights) if seq % 3 == 0 or rng.random() < 0.2 else "inside"
            value = exact_element(rng, elem_type, scale, category)
            if seq % 3 == 0:
                # an inside chunk keeps every element inside the range
                converted, sat = ref.cvt_in(elem_type, True, scale, value)
                if sat:
                    value = 0
            out.append(value)
        return out
    return values


def test_arith_exact_scales(stim):
    """Exact mode with FP32, BF16 and FP16 inputs at scales from -128 to 127, rounding
    ties, values at the ends of the range, saturation at conversion, infinities and
    NaNs, with every output type."""
    rng = stim.random
    stim.configure_engine()
    workers = [stim.worker(rank, port=rank % 4) for rank in range(5)]
    settings = [
        (fr.TYPE_FP32, 0, fr.TYPE_FP32), (fr.TYPE_FP32, 20, fr.TYPE_FP16), (fr.TYPE_FP32, -20, fr.TYPE_BF16),
        (fr.TYPE_FP32, 127, fr.TYPE_FIX32), (fr.TYPE_FP32, -128, fr.TYPE_FP32),
        (fr.TYPE_BF16, -8, fr.TYPE_BF16), (fr.TYPE_BF16, 40, fr.TYPE_FP32), (fr.TYPE_BF16, 3, fr.TYPE_FIX32),
        (fr.TYPE_FP16, 10, fr.TYPE_FP32), (fr.TYPE_FP16, 24, fr.TYPE_FIX32), (fr.TYPE_FP16, -4, fr.TYPE_FP16),
        (fr.TYPE_FP16, 1, fr.TYPE_BF16),
    ]
    jobs = []
    for index, (in_type, scale, out_type) in enumerate(settings):
        tag = 8 + index
        job = fp32_job(stim, tag, members=len(workers), count=[100, 64, 129][index % 3], out_port=index % 4,
                       rng_range=4, op=fr.OP_EXACT, in_type=in_type, out_type=out_type, scale=scale)
        stim.create(tag, job)
        jobs.append((tag, job))
    stim.start()
    chunks = 3
    schedule = []
    for tag, job in jobs:
        tables = {seq: exact_values(rng, job, seq) for seq in range(chunks)}
        send_rounds(stim, tag, job, workers, chunks, lambda worker, seq, t=tables: t[seq](worker),
                    start=40 + 60 * (tag - 8), spacing=800, schedule=schedule)
    emit(stim, schedule)
    stim.drain()
    stim.final_reads()
    stim.post_checks.append(result_summary("exact scales", {"result": len(jobs) * chunks}))

    def post(checks, result):
        flagged = Counter()
        for segment in result["segments"]:
            for frame in segment["egress"]:
                fields = fr.parse_agg(frame["bytes"]) or {}
                if fields.get("flags", 0) & fr.FLAG_RESULT:
                    flagged[(fields["seq"] % 3, bool(fields["flags"] & fr.FLAG_SAT))] += 1
        print(f"exact scales: results by chunk kind and SAT {dict(flagged)}")
        checks.check(flagged[(0, True)] == 0, "exact scales: a round inside the range carried SAT")
        checks.check(flagged[(1, True)] > 0 and flagged[(2, True)] > 0,
                     "exact scales: no saturating round carried SAT")

    stim.post_checks.append(post)


def fixed(value):
    return value - (1 << 32) if value >> 31 else value


def test_arith_exact_tree(stim):
    """A two-level exact tree. The inner node sends raw FIX32 partials up to the parent
    switch model, whose answer saturates in some elements and comes back down to be
    converted to FP32."""
    rng = stim.random
    stim.configure_engine()

    # INNER NODE
    tag = 6
    scale = 8
    leaves = [stim.worker(0, port=0), stim.worker(1, port=1, vlan=0x0203), stim.worker(2, port=3, ipv6=1)]
    parent = stim.worker(9, port=2)
    inner = fp32_job(stim, tag, members=3, count=70, out_port=2, rng_range=4, inner=1, parent_tag=tag,
                     parent_rank=9, parent_port=parent["tuser"], parent_epoch=3, par_mac=0x02CC00000009,
                     par_ip=0x0A0000FE, par_udp=7400, op=fr.OP_EXACT, in_type=fr.TYPE_BF16,
                     out_type=fr.TYPE_FP32, scale=scale)
    stim.create(tag, inner)

    stim.start()

    for worker in leaves:
        stim.groups.append((inner["group"], worker["id"]))
    chunks = 3
    for seq in range(chunks):
        table = {}
        for worker in leaves:
            values = []
            for _ in range(inner["count"]):
                category = "saturate" if seq == 2 and rng.random() < 0.1 else rng.choice(["inside", "tie", "edge"])
                values.append(exact_element(rng, fr.TYPE_BF16, scale, category))
            table[worker["id"]] = values
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, fr.TYPE_BF16, fr.OP_EXACT, values)
            stim.frame(worker, data, not_before=100 + 300 * seq, gap=rng.randint(0, 10), job=tag, seq=seq)

        # the parent adds the other children's partials, saturating at 32 bits
        partial = []
        sat = 0
        for index in range(inner["count"]):
            total = 0
            for worker in leaves:
                value, flag = ref.cvt_in(fr.TYPE_BF16, True, scale, table[worker["id"]][index])
                total, _ = ref.xadd(total, value)
                sat |= flag
            partial.append(total)
        answer = []
        for index, value in enumerate(partial):
            if seq == 0:
                others = rng.randint(-(1 << 28), 1 << 28)
            else:
                others = rng.choice([1, -1]) * rng.randint(0x7F000000, 0x7FFFFFFF) if rng.random() < 0.3 \
                    else rng.randint(-(1 << 28), 1 << 28)
            total, flag = ref.xadd(value, others & 0xFFFFFFFF)
            if fixed(value) + others != fixed(total):
                sat |= flag
            answer.append(total)
        flags = fr.FLAG_RESULT | (fr.FLAG_SAT if sat or seq else 0)
        data = fr.worker_frame(parent, ENGINE, flags, tag, 3, seq, fr.TYPE_FIX32, fr.OP_EXACT, answer)
        stim.frame(parent, data, not_before=0, job=tag, seq=seq, wait_seq=seq, wait_partials=1)

    stim.drain()
    stim.final_reads()
    stim.post_checks.append(result_summary("exact tree", {"result": chunks, "partial": chunks}))

    def post(checks, result):
        seen = Counter()
        for segment in result["segments"]:
            for frame in segment["egress"]:
                fields = fr.parse_agg(frame["bytes"]) or {}
                if fields.get("flags", 0) & fr.FLAG_PARTIAL:
                    seen[("up", fields["type"], bool(fields["flags"] & fr.FLAG_SAT))] += 1
                elif fields.get("flags", 0) & fr.FLAG_RESULT:
                    seen[(fields["job"], fields["type"], bool(fields["flags"] & fr.FLAG_SAT))] += 1
        print(f"exact tree: frames by kind, type and SAT {dict(seen)}")
        checks.check(sum(count for key, count in seen.items() if key[0] == "up" and key[1] == fr.TYPE_FIX32)
                     == chunks, "exact tree: partials did not all go up as FIX32")

    stim.post_checks.append(post)


def test_arith_exact_root(stim):
    """The engine as the parent of a tree: a root job whose members are switches adds
    FIX32 partials. The first two rounds stay inside 32 bits, and later rounds saturate."""
    rng = stim.random
    stim.configure_engine()
    scale = 8
    root_tag = 7
    switches = [stim.worker(rank, port=rank) for rank in range(4)]
    root = fp32_job(stim, root_tag, members=4, count=90, out_port=1, rng_range=4, op=fr.OP_EXACT,
                    in_type=fr.TYPE_FP32, out_type=fr.TYPE_FIX32, scale=scale, base=200)
    stim.create(root_tag, root)
    stim.start()
    chunks = 4
    for worker in switches:
        stim.groups.append((root["group"], worker["id"]))
    for seq in range(chunks):
        for worker in switches:
            values = []
            for _ in range(root["count"]):
                if seq == 0:
                    values.append(rng.randint(-(1 << 24), 1 << 24) & 0xFFFFFFFF)
                elif seq == 1:
                    # past the 26-bit range of a converted element, but the sum fits 32 bits
                    values.append(rng.randint(-(1 << 29), 1 << 29) & 0xFFFFFFFF)
                else:
                    # four near-limit partials of one sign overflow 32 bits
                    big = rng.randint(0x30000000, 0x7FFFFFFF)
                    values.append((big if rng.random() < 0.5 else -big) & 0xFFFFFFFF)
            data = fr.worker_frame(worker, ENGINE, fr.FLAG_PARTIAL, root_tag, 1, seq, fr.TYPE_FIX32, fr.OP_EXACT,
                                   values)
            stim.frame(worker, data, not_before=150 + 250 * seq, gap=rng.randint(0, 10), job=root_tag, seq=seq)
    stim.drain()
    stim.final_reads()
    stim.post_checks.append(result_summary("exact root", {"result": chunks}))

    def post(checks, result):
        seen = Counter()
        for segment in result["segments"]:
            for frame in segment["egress"]:
                fields = fr.parse_agg(frame["bytes"]) or {}
                if fields.get("flags", 0) & fr.FLAG_RESULT:
                    seen[(fields["seq"], bool(fields["flags"] & fr.FLAG_SAT))] += 1
        print(f"exact root: results by sequence and SAT {dict(sorted(seen.items()))}")
        checks.check(any(saturated for (_, saturated) in seen), "exact root: no round saturated")

    stim.post_checks.append(post)


TESTS = {
    "arith_types": test_arith_types,
    "arith_fp32_specials": test_arith_fp32_specials,
    "arith_exact_scales": test_arith_exact_scales,
    "arith_exact_tree": test_arith_exact_tree,
    "arith_exact_root": test_arith_exact_root,
}
