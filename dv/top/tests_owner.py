import frames as fr
import regmap as rm
from run import ENGINE, fp32_job, random_fp32, reads_of

FILLER_RESULTS = 20
UNIT = 4096


def last_read(result, addr):
    reads = reads_of(result, addr)
    return reads[-1][1] if reads else None


def results_of(result, tag):
    """Aggregation fields of every result frame of tag seen at egress."""
    return [fields for segment in result["segments"] for frame in segment["egress"]
            for fields in [fr.parse_agg(frame["bytes"]) or {}]
            if fields.get("job") == tag and fields["flags"] & fr.FLAG_RESULT]


def modify(stim, tag, job):
    for name, value in rm.shadow_values(job).items():
        stim.write(name, value)
    stim.command(rm.CMD_MODIFY, tag)


# OWNER CHAINS
# A chain is one slot that changes owner while its egress port holds. The filler job fills
# the port with 20 results first, so the port's 16 started frames are all the filler's.
# Every owner but the last completes a round in the slot and then gives the slot up by a
# MODIFY, so its result waits on the port with the slot released.


def chain(port, filler_tag, filler_base, owners):
    """owners: (tag, base, range, sequence, (base, range) after the MODIFY or None)."""
    return {"port": port, "filler": (filler_tag, fp32_job(None, filler_tag, members=1, count=1, out_port=port,
                                                          rng_range=24, base=filler_base)),
            "owners": [(tag, fp32_job(None, tag, members=1, count=8, out_port=port, rng_range=size, base=base,
                                      timeout=1), seq, leave) for tag, base, size, seq, leave in owners]}


def slot_one(*middle):
    """Jobs 1 and 2 own slot 1 in turn as filed, then the owners of middle, then job 4."""
    return chain(0, 3, 8, [(1, 0, 2, 1, (0, 1)), (2, 1, 2, 0, (2, 1))] + list(middle) + [(4, 1, 1, 0, None)])


def slot_five():
    return chain(1, 13, 32, [(11, 4, 2, 1, (4, 1)), (12, 5, 2, 0, (6, 1)), (14, 5, 1, 0, None)])


class Owners:
    def __init__(self, stim, chains, release_wait):
        self.stim = stim
        self.chains = chains
        self.release_wait = release_wait
        self.worker = stim.worker(0, port=1)
        self.payloads = {}

    def chunk(self, tag, job, seq, not_before):
        # no NaN, so a one-member round returns the member's own bits
        values = [random_fp32(self.stim.random, special=False) for _ in range(job["count"])]
        data = fr.worker_frame(self.worker, ENGINE, 0, tag, job["epoch"], seq, fr.TYPE_FP32, fr.OP_SUM, values)
        self.payloads[(tag, seq)] = fr.parse_agg(data)["payload"]
        self.stim.frame(self.worker, data, not_before=not_before, job=tag, seq=seq)

    def create_round(self, step):
        stim = self.stim
        owners = [(tag, job, seq) for each in self.chains for tag, job, seq, _ in each["owners"][step:step + 1]]
        for tag, job, _ in owners:
            stim.groups.append((job["group"], self.worker["id"]))
            stim.create(tag, job)
        stim.start()
        for index, (tag, job, seq) in enumerate(owners):
            self.chunk(tag, job, seq, 20 + 40 * index)
        # Held egress leaves the drain nothing to wait for, so the rounds get time to complete.
        stim.drain()
        stim.delay(200)

    def run(self):
        """Fillers, then every owner in turn."""
        stim = self.stim
        stim.egress_held = True
        stim.hold(sum(1 << each["port"] for each in self.chains))
        stim.configure_engine()
        for each in self.chains:
            tag, job = each["filler"]
            stim.groups.append((job["group"], self.worker["id"]))
            stim.create(tag, job)
        stim.start()
        for each in self.chains:
            tag, job = each["filler"]
            for seq in range(FILLER_RESULTS):
                self.chunk(tag, job, seq, 20 + 10 * seq)
        stim.drain()
        # the owners' results come well after every filler result has started
        stim.delay(600)

        for step in range(max(len(each["owners"]) for each in self.chains)):
            self.create_round(step)
            leaving = [(tag, job, leave) for each in self.chains for tag, job, _, leave in each["owners"][step:step + 1]
                       if leave is not None]
            for tag, job, leave in leaving:
                modify(stim, tag, dict(job, base=leave[0], range=leave[1], epoch=2))
            if leaving:
                stim.delay(self.release_wait)

    def release(self):
        stim = self.stim
        stim.delay(300)
        # Before the ports run a stale frame may or may not have been discarded yet.
        for tag in self.stale_tags():
            stim.read(rm.job_counter(tag, "DISCARDS"))
        stim.hold(0)
        stim.delay(2000)
        stim.final_reads()

    def stale_tags(self):
        return [tag for each in self.chains for tag, _, _, leave in each["owners"] if leave is not None]

    def last_owners(self):
        return [each["owners"][-1] for each in self.chains]


def check_chains(checks, result, owners, label, later=""):
    """Every filler result and every last owner's result is sent bit-exact, no stale owner's
    result is sent, and the counters agree once the ports have drained."""
    for each in owners.chains:
        filler = each["filler"][0]
        seqs = sorted(fields["seq"] for fields in results_of(result, filler))
        checks.check(seqs == list(range(FILLER_RESULTS)), f"{label}: filler job {filler} sent results {seqs}, "
                     f"not 0 to {FILLER_RESULTS - 1}")
        counters = {kind: last_read(result, rm.job_counter(filler, kind)) for kind in ("RESULTS", "DISCARDS")}
        checks.check(counters == {"RESULTS": FILLER_RESULTS, "DISCARDS": 0},
                     f"{label}: filler job {filler} counters {counters}, expected RESULTS {FILLER_RESULTS} "
                     "and DISCARDS 0")

        history = " then ".join(f"job {tag}" for tag, _, _, _ in each["owners"])
        stimulus = (f"slot owned by {history} while egress port {each['port']} held 16 started results of job "
                    f"{filler}, every owner completing one round there")
        tag, _, seq, _ = each["owners"][-1]
        seen = results_of(result, tag)
        wanted = owners.payloads[(tag, seq)]
        exact = [fields for fields in seen if fields["seq"] == seq and fields["payload"] == wanted]
        counters = {kind: last_read(result, rm.job_counter(tag, kind)) for kind in ("RESULTS", "DISCARDS")}
        print(f"{label}: port {each['port']}: job {tag} results seen {[fields['seq'] for fields in seen]}, "
              f"counters {counters}")
        checks.check(len(seen) == 1 and len(exact) == 1 and counters == {"RESULTS": 1, "DISCARDS": 0},
                     f"{label}: last owner's result.\n"
                     f"  stimulus: {stimulus}{later}, then the port released\n"
                     f"  expected: one result of job {tag} sequence {seq} with the member's 8 elements, job {tag} "
                     "RESULTS 1 and DISCARDS 0\n"
                     f"  seen: {len(seen)} results of job {tag} ({len(exact)} bit-exact), RESULTS "
                     f"{counters['RESULTS']}, DISCARDS {counters['DISCARDS']}")

        for tag, _, _, leave in each["owners"]:
            if leave is None:
                continue
            seen = results_of(result, tag)
            counters = {kind: last_read(result, rm.job_counter(tag, kind)) for kind in ("RESULTS", "DISCARDS")}
            checks.check(not seen and counters == {"RESULTS": 0, "DISCARDS": 1},
                         f"{label}: stale result of job {tag}.\n"
                         f"  stimulus: {stimulus}, job {tag}'s result waiting when it lost the slot\n"
                         f"  expected: no result of job {tag}, RESULTS 0 and DISCARDS 1 once the port has drained\n"
                         f"  seen: {len(seen)} results of job {tag}, RESULTS {counters['RESULTS']}, DISCARDS "
                         f"{counters['DISCARDS']}")


# TESTS


def owner_test(stim, chains, release_wait, label, watchdog):
    owners = Owners(stim, chains, release_wait)
    owners.run()
    owners.release()
    stim.plusargs.update(watchdog=watchdog)

    def post(checks, result):
        check_chains(checks, result, owners, label)

    stim.post_checks.append(post)


def test_owner_three_jobs(stim):
    """The filed case: slot 1 goes from job 1 to job 2 to job 4 while port 0 holds, three units
    and 500 cycles apart."""
    owner_test(stim, [slot_one()], 3 * UNIT + 500, "three owners", 60000)


def test_owner_five_jobs(stim):
    """Jobs 5 and 6 own slot 1 between job 2 and job 4, each moving to a slot of its own, so
    four stale results wait. A slot is released within two units of its MODIFY."""
    owner_test(stim, [slot_one((5, 1, 1, 0, (40, 1)), (6, 1, 1, 0, (41, 1)))], 2 * UNIT + 500, "five owners",
               80000)


def test_owner_two_ports(stim):
    """Slot 1 on port 0 and slot 5 on port 1 change owner three times together, with both ports
    held and each filled by its own filler job."""
    owner_test(stim, [slot_one(), slot_five()], 2 * UNIT + 500, "two ports", 60000)


def test_owner_teardown_third(stim):
    """Job 4, the third owner of slot 1, is torn down while its result waits on the held port 0,
    and job 4 is created again with the same entry. Its new round of sequence 0 in slot 1 must
    be the only result of job 4 sent, and the new job must not count the old frame."""
    label = "teardown third owner"
    owners = Owners(stim, [slot_one()], 2 * UNIT + 500)
    owners.run()
    tag, job, seq, _ = owners.last_owners()[0]
    old_payload = owners.payloads[(tag, seq)]

    stim.command(rm.CMD_TEARDOWN, tag)
    stim.ops.append(("P", rm.GLOBAL_REGS["JOB_DOWN_LO"], 1 << tag, 0))
    stim.read(rm.job_counter(tag, "DISCARDS"))
    stim.read(rm.job_counter(tag, "RESULTS"))

    stim.create(tag, job)
    stim.start()
    owners.chunk(tag, job, seq, 20)
    stim.drain()
    stim.delay(200)
    stim.read(rm.job_counter(tag, "DISCARDS"))
    owners.release()
    stim.plusargs.update(watchdog=60000)

    def post(checks, result):
        reads = [data for _, data in reads_of(result, rm.job_counter(tag, "DISCARDS"))]
        results = [data for _, data in reads_of(result, rm.job_counter(tag, "RESULTS"))]
        old = [fields for fields in results_of(result, tag) if fields["payload"] == old_payload]
        print(f"{label}: job {tag} DISCARDS reads {reads}, RESULTS reads {results}, old frames seen {len(old)}")
        checks.check(reads[:1] == [1] and results[:1] == [0] and not old,
                     f"{label}: teardown of the third owner.\n"
                     f"  stimulus: slot 1 owned by jobs 1, 2 and 4 while port 0 held, job 4 torn down with its "
                     "result waiting, counters read once JOB_DOWN clears\n"
                     f"  expected: job {tag}'s old result never sent, DISCARDS 1 and RESULTS 0 after the teardown\n"
                     f"  seen: {len(old)} old results sent, DISCARDS {reads[:1]}, RESULTS {results[:1]}")
        check_chains(checks, result, owners, label, later=f", job {tag} torn down and created again with the "
                     "same entry, its new round of sequence 0 completed in slot 1")

    stim.post_checks.append(post)


TESTS = {
    "owner_three_jobs": test_owner_three_jobs,
    "owner_five_jobs": test_owner_five_jobs,
    "owner_two_ports": test_owner_two_ports,
    "owner_teardown_third": test_owner_teardown_third,
}
