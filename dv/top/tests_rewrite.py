import bbk_model as bm
import frames as fr
import regmap as rm
from run import ENGINE, random_fp32, reads_of
from tests_owner import last_read
from tests_teardown import FEED_PORT, HELD_PORT, fields_of, single_job

FILLER_TAG = 3
FILLER_ROUNDS = 20
REWRITE_TAG = 5
REWRITE_BASE = 32
REWRITE_ROUNDS = 4
REWRITE_PACE = 4  # cycles between the rounds' first beats


class HeldSlot:
    def __init__(self, stim):
        self.stim = stim
        self.feeder = stim.worker(0, port=FEED_PORT)
        self.jobs = {}
        self.payloads = {}  # seq: payload of the rewritten slot's round
        stim.egress_held = True
        stim.hold(1 << HELD_PORT)
        stim.configure_engine()

    def create(self, tag, job):
        self.jobs[tag] = job
        self.stim.groups.append((job["group"], self.feeder["id"]))
        self.stim.create(tag, job)

    def frame(self, tag, seq, not_before):
        data = fr.worker_frame(self.feeder, ENGINE, 0, tag, self.jobs[tag]["epoch"], seq, fr.TYPE_FP32, fr.OP_SUM,
                               [random_fp32(self.stim.random, special=False)])
        if tag == REWRITE_TAG:
            self.payloads[seq] = fr.parse_agg(data)["payload"]
        self.stim.frame(self.feeder, data, not_before=not_before, job=tag, seq=seq)

    def fill(self):
        """The filler's results wait on the held port long enough to take all 16 places, and the
        teardown that follows leaves only started frames of it, so no later frame can start
        before the port is released."""
        stim = self.stim
        self.create(FILLER_TAG, single_job(FILLER_TAG, 0, FILLER_ROUNDS))
        stim.start()
        for seq in range(FILLER_ROUNDS):
            self.frame(FILLER_TAG, seq, 20)
        stim.drain()
        stim.delay(2 * bm.DECIDE_CYCLES + bm.REPLY_RACE)
        stim.command(rm.CMD_TEARDOWN, FILLER_TAG)
        stim.ops.append(("P", rm.GLOBAL_REGS["JOB_DOWN_LO"], 1 << FILLER_TAG, 0))

    def rewrite(self):
        """Every round of the one slot completes, and is counted in FRAMES, while the port holds."""
        stim = self.stim
        self.create(REWRITE_TAG, single_job(REWRITE_TAG, REWRITE_BASE, 1))
        stim.start()
        for seq in range(REWRITE_ROUNDS):
            self.frame(REWRITE_TAG, seq, 20 + REWRITE_PACE * seq)
        stim.ops.append(("P", rm.job_counter(REWRITE_TAG, "FRAMES"), 0xFFFFFFFF, REWRITE_ROUNDS))
        stim.read(rm.job_counter(REWRITE_TAG, "DISCARDS"))

    def release(self):
        stim = self.stim
        stim.hold(0)
        stim.delay(300)
        stim.drain()
        stim.delay(1000)
        stim.final_reads()


# CHECKS


def check_filler(checks, result, label):
    """All 16 places of the held port are taken by filler frames from before the release."""
    down = [(cycle, data) for cycle, data in reads_of(result, rm.GLOBAL_REGS["JOB_DOWN_LO"])]
    clear = [cycle for cycle, data in down if not data >> FILLER_TAG & 1]
    seen = fields_of(result, FILLER_TAG)
    after = [first for _, first, port in seen if clear and first > clear[0] and port == HELD_PORT]
    print(f"{label}: filler job {FILLER_TAG} sent {len(seen)} frames, {len(after)} of them after its teardown ended")
    checks.check(len(seen) == bm.STARTED_PER_PORT and len(after) == len(seen),
                 f"{label}: filler frames.\n"
                 f"  expected: {bm.STARTED_PER_PORT} started frames of job {FILLER_TAG} sent on port {HELD_PORT} after "
                 "its teardown ended\n"
                 f"  seen: {len(seen)} frames, {len(after)} after the teardown")


def check_rewrite(checks, result, slot, label):
    """Only the last round of the slot is sent, and each older round is counted in DISCARDS."""
    # A read never returns more than the count at its read data, so the rounds are decided by then.
    frames = [(event[6], event[4]) for event in result["segments"][0]["events"] if event[2] in ("read", "poll")
              and event[3] == rm.job_counter(REWRITE_TAG, "FRAMES")]
    release = [cycle for cycle, mask in result["segments"][0]["holds"] if not mask >> HELD_PORT & 1]
    seen = [(fields, first) for fields, first, _ in fields_of(result, REWRITE_TAG) if fields["flags"] & fr.FLAG_RESULT]
    last = REWRITE_ROUNDS - 1
    exact = [fields["seq"] for fields, _ in seen if fields["payload"] == slot.payloads.get(fields["seq"])]
    discards = last_read(result, rm.job_counter(REWRITE_TAG, "DISCARDS"))
    sent = last_read(result, rm.job_counter(REWRITE_TAG, "RESULTS"))
    counted = [cycle for cycle, data in frames if data == REWRITE_ROUNDS]
    print(f"{label}: FRAMES of job {REWRITE_TAG} reached {REWRITE_ROUNDS} by cycle "
          f"{counted[0] if counted else 'never'}, port {HELD_PORT} released at cycle "
          f"{release[0] if release else 'never'}, results {[(fields['seq'], first) for fields, first in seen]}, "
          f"DISCARDS {discards}, RESULTS {sent}")
    checks.check(bool(counted) and bool(release) and counted[0] < release[0],
                 f"{label}: every round of job {REWRITE_TAG} decided before the release")
    checks.check([fields["seq"] for fields, _ in seen] == [last] and exact == [last]
                 and discards == REWRITE_ROUNDS - 1 and sent == 1,
                 f"{label}: results of the rewritten slot.\n"
                 f"  expected: the result of round {last} alone, bit-exact, DISCARDS {REWRITE_ROUNDS - 1} and "
                 "RESULTS 1\n"
                 f"  seen: rounds {[fields['seq'] for fields, _ in seen]}, {len(exact)} bit-exact, DISCARDS "
                 f"{discards} and RESULTS {sent}")


# TESTS


def test_rewrite_held_slot(stim):
    """Port 0 is held, and its 16 places are taken by started frames of a torn-down job. Four
    one-member rounds of one slot then complete 4 cycles apart, so each newer result takes the
    place of the older one while it waits, and the port is released once FRAMES counts all
    four."""
    label = "rewrite held slot"
    slot = HeldSlot(stim)
    slot.fill()
    slot.rewrite()
    slot.release()

    def post(checks, result):
        check_filler(checks, result, label)
        check_rewrite(checks, result, slot, label)

    stim.post_checks.append(post)


TESTS = {
    "rewrite_held_slot": test_rewrite_held_slot,
}
