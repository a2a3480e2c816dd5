from collections import Counter

import frames as fr
from run import ENGINE, fp32_job, random_fp32
from tests_mixed import Members

# Rounds of one window start in the same cycle on their ports, and a later group
# comes a whole alignment later.
ALIGN = 30
SPACING = 300
LATER = 2 * ALIGN

# Where the flagged contribution enters its round
PLACES = ["first frame", "later group", "first of a shared group", "joining frame"]


def elements(rng, job, elem_type):
    if elem_type == fr.TYPE_FIX32:
        return [rng.randint(-(1 << 24), 1 << 24) & 0xFFFFFFFF for _ in range(job["count"])]
    return [random_fp32(rng, special=False) for _ in range(job["count"])]


def flagged_round(stim, members, tag, job, elem_type, seq, place, flag, start, retx=0):
    """Rank 0 sends with flag and rank 1 without, the flagged frame entering the round at place.
    A later group comes a whole alignment after the first, and in a shared group the frame on
    port 0 opens the group. Rank 1 retransmits after retx cycles when retx is set."""
    rng = stim.random
    flagged_port, clean_port = (1, 0) if place == "joining frame" else (0, 1)
    flagged_start = start + (LATER if place == "later group" else 0)
    clean_start = start + (LATER if place == "first frame" else 0)
    flagged = members.on(0, flagged_port)
    clean = members.on(1, clean_port)
    data = fr.worker_frame(flagged, ENGINE, flag, tag, 1, seq, elem_type, job["op"], elements(rng, job, elem_type))
    stim.frame(flagged, data, not_before=flagged_start, job=tag, seq=seq)
    data = fr.worker_frame(clean, ENGINE, 0, tag, 1, seq, elem_type, job["op"], elements(rng, job, elem_type))
    stim.frame(clean, data, not_before=clean_start, job=tag, seq=seq, retx_timeout=retx, retx_max=2 if retx else 0)
    return clean, data


def flag_test(stim, op, flag, label):
    """A root job and an inner-node job of op, each with rounds in which one contribution carries
    flag: as the round's first frame, as a later group, as the first frame of a shared group and as
    a frame that joins a shared group, then one round without flags. The root's rounds are replayed
    to the clean member. The inner node sends each round up as a partial, resends the first one up
    when its clean member retransmits, and the parent answers with flag."""
    stim.configure_engine()
    exact = op == fr.OP_EXACT
    elem_type = fr.TYPE_FIX32 if exact else fr.TYPE_FP32
    out_type = fr.TYPE_FIX32 if exact else fr.TYPE_FP32
    root = fp32_job(None, 3, members=2, count=4 if exact else 40, out_port=0, rng_range=8, base=64, op=op,
                    out_type=out_type, scale=0)
    parent = stim.worker(9, port=2)
    inner = fp32_job(None, 4, members=2, count=4 if exact else 40, out_port=2, rng_range=8, base=80, op=op,
                     out_type=out_type, scale=0, inner=1, parent_tag=4, parent_rank=9,
                     parent_port=parent["tuser"], parent_epoch=3, par_mac=0x02CC00000009, par_ip=0x0A0000FE,
                     par_udp=7400)
    stim.create(3, root)
    stim.create(4, inner)
    stim.start()
    roots = Members(stim, root)
    inners = Members(stim, inner)
    rng = stim.random

    # ROOT
    replays = []
    for seq, place in enumerate(PLACES):
        clean, data = flagged_round(stim, roots, 3, root, elem_type, seq, place, flag, 100 + SPACING * seq)
        replays.append((clean, data, seq))
    workers = [roots.on(0, 0), roots.on(1, 1)]
    for worker in workers:
        data = fr.worker_frame(worker, ENGINE, 0, 3, 1, len(PLACES), elem_type, op, elements(rng, root, elem_type))
        stim.frame(worker, data, not_before=100 + SPACING * len(PLACES), job=3, seq=len(PLACES))
    # the clean member asks again for every round once all are done
    for clean, data, seq in replays:
        stim.frame(clean, data, not_before=100 + SPACING * (len(PLACES) + 1) + 20 * seq, job=3, seq=seq)

    # INNER NODE
    # Sequence 0 waits for a partial and a resend-up, the others for their partial.
    for seq, place in enumerate(PLACES):
        flagged_round(stim, inners, 4, inner, elem_type, seq, place, flag, 150 + SPACING * seq,
                      retx=900 if seq == 0 else 0)
        answer = fr.worker_frame(parent, ENGINE, fr.FLAG_RESULT | flag, 4, 3, seq, out_type, op,
                                 elements(rng, inner, out_type))
        stim.frame(parent, answer, not_before=0, job=4, seq=seq, wait_seq=seq, wait_partials=2 if seq == 0 else 1)

    stim.drain()
    stim.final_reads()
    stim.plusargs.update(align=ALIGN)

    def post(checks, result):
        name = "SAT" if flag == fr.FLAG_SAT else "ERROR"
        kinds = Counter()
        for segment in result["segments"]:
            for frame in segment["egress"]:
                fields = fr.parse_agg(frame["bytes"]) or {}
                if fields.get("flags", 0) & fr.FLAG_NACK or fields.get("job") not in (3, 4):
                    continue
                kind = "partial" if fields["flags"] & fr.FLAG_PARTIAL else \
                    "replay" if fields["flags"] & fr.FLAG_REPLAY else "result"
                kinds[(fields["job"], kind, fields["seq"], bool(fields["flags"] & flag))] += 1
        print(f"{label}: frames seen by job, kind, sequence and {name}: {dict(sorted(kinds.items()))}")
        for seq, place in enumerate(PLACES):
            for job, kind in ((3, "result"), (3, "replay"), (4, "partial")):
                clean = kinds[(job, kind, seq, False)]
                checks.check(clean == 0, f"{label}: job {job} sequence {seq}, a contribution with {name} as the "
                             f"{place}.\n  expected: every {kind} with {name}\n"
                             f"  seen: {clean} without it")
        # The parent's result follows the resend-up closely, so the model may mark the resend-up
        # optional. The case needs it sent, so it must be predicted and seen with the flag.
        model = result["models"][0]
        predicted = Counter(item["kind"] for item in model.egress)
        print(f"{label}: model predicted {dict(predicted)}, optional frames included")
        checks.check(predicted["resend-up"] == 1, f"{label}: model predicted {predicted['resend-up']} resend-ups")
        checks.check(kinds[(4, "partial", 0, True)] == 2,
                     f"{label}: expected the partial of sequence 0 and its resend-up with {name}\n"
                     f"  seen: {kinds[(4, 'partial', 0, True)]} of them")

    stim.post_checks.append(post)


def test_flags_exact_sat(stim):
    flag_test(stim, fr.OP_EXACT, fr.FLAG_SAT, "flags exact sat")


def test_flags_exact_error(stim):
    flag_test(stim, fr.OP_EXACT, fr.FLAG_ERROR, "flags exact error")


def test_flags_sum_error(stim):
    flag_test(stim, fr.OP_SUM, fr.FLAG_ERROR, "flags sum error")


TESTS = {
    "flags_exact_sat": test_flags_exact_sat,
    "flags_exact_error": test_flags_exact_error,
    "flags_sum_error": test_flags_sum_error,
}
