import frames as fr
from run import ENGINE
from tests_burst import parent_answer, typed_job, values

FLOATS = (fr.TYPE_FP32, fr.TYPE_BF16, fr.TYPE_FP16)

# input type, operation, output type of every valid job format
FORMATS = [(elem_type, op, elem_type) for elem_type in FLOATS for op in (fr.OP_SUM, fr.OP_MIN, fr.OP_MAX)] \
    + [(elem_type, fr.OP_EXACT, fr.TYPE_FP32) for elem_type in FLOATS] \
    + [(fr.TYPE_INT32, op, fr.TYPE_INT32) for op in (fr.OP_SUM, fr.OP_MIN, fr.OP_MAX)]
SPACING = 80


def test_types_by_role(stim):
    """One round of every valid format, once on a root and once on an inner node, with small
    frames and the rounds far enough apart that no two results meet on a port. One member of
    the first exact root job sends fixed-point frames, as a child switch does, and the parent
    answers every exact inner node in fixed point."""
    rng = stim.random
    stim.configure_engine()
    parent = stim.worker(40, port=0)
    jobs = {}
    for inner in (0, 1):
        for index, (in_type, op, out_type) in enumerate(FORMATS):
            tag = inner * len(FORMATS) + index
            jobs[tag] = typed_job(tag, in_type, op, out_type, 16, tag % 4, inner, parent)
            stim.create(tag, jobs[tag])
    stim.start()

    child_switch_tag = FORMATS.index((fr.TYPE_FP32, fr.OP_EXACT, fr.TYPE_FP32))
    for order, (tag, job) in enumerate(sorted(jobs.items())):
        members = [stim.worker(rank, port=(tag + rank) % 4, ipv6=(tag + rank) % 2, vlan=0x0100 + tag if rank else None)
                   for rank in range(2)]
        for worker in members:
            stim.groups.append((job["group"], worker["id"]))
        for worker in members:
            if tag == child_switch_tag and worker["rank"] == 1:
                data = [rng.randint(-1 << 20, 1 << 20) & 0xFFFFFFFF for _ in range(job["count"])]
                frame = fr.worker_frame(worker, ENGINE, 0, tag, 1, 0, fr.TYPE_FIX32, fr.OP_EXACT, data)
            else:
                frame = fr.worker_frame(worker, ENGINE, 0, tag, 1, 0, job["in_type"], job["op"], values(rng, job))
            stim.frame(worker, frame, not_before=100 + SPACING * order + 10 * worker["rank"], job=tag, seq=0)
        if job.get("inner"):
            parent_answer(stim, parent, tag, job, 0)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(watchdog=100000)


TESTS = {
    "types_by_role": test_types_by_role,
}
