from collections import Counter
from fractions import Fraction

import frames as fr
from run import CLOCK_HZ, ENGINE, PORT_RATE, WIRE_EXTRA_BYTES, check_no_drops, fp32_job, frame_bytes, random_bf16, \
    wire_rate
from tests_stress import check_rounds, group_order_values

HEADER_BYTES = 66  # Ethernet, IPv4, UDP and aggregation header
BEAT_ELEMENTS = 31  # BF16 elements that fill one 128-byte beat
LINE_ELEMENTS = 64  # one accumulator line of LANES lanes
FRAMES_PER_PORT = 256  # each phase, so that no slot takes a second round
START = 20
# cycles that one byte takes at 400 Gb/s and 575 MHz, exactly 23/2000
CYCLES_PER_BYTE = Fraction(8 * int(CLOCK_HZ), int(PORT_RATE))

MIXES = {
    "one_port": [(0,), (1,), (2,), (3,)],
    "two_ports": [(0, 1), (2, 3)],
    "four_ports": [(0, 1, 2, 3)],
}


# HELPERS


def start_cycle(index, frame_bytes):
    """Start of a port's frame index at exactly 400 Gb/s, from the byte credit of whole cycles."""
    return credit_cycle(index * (frame_bytes + WIRE_EXTRA_BYTES))


def credit_cycle(wire_bytes):
    """First whole cycle by which a port at exactly 400 Gb/s has sent wire_bytes."""
    credit = wire_bytes * CYCLES_PER_BYTE
    return START + -(-credit.numerator // credit.denominator)


def frames_per_cycle(frame_bytes):
    return float(1 / ((frame_bytes + WIRE_EXTRA_BYTES) * CYCLES_PER_BYTE))


def print_result_rate(result, label, tags):
    """Result frames of the jobs in tags a cycle, from the first beat of the first to that of the last."""
    starts = sorted(seen["first"] for segment in result["segments"] for seen in segment["egress"]
                    if (fr.parse_agg(seen["bytes"]) or {}).get("flags", 0) & fr.FLAG_RESULT
                    and fr.parse_agg(seen["bytes"])["job"] in tags)
    if len(starts) > 1:
        print(f"{label}: {len(starts)} results from cycle {starts[0]} to {starts[-1]}, "
              f"{(len(starts) - 1) / max(starts[-1] - starts[0], 1):.3f} a cycle")


def print_group_sizes(result, label):
    """Sizes of the groups that formed in the last round of every slot, from the model."""
    sizes = Counter()
    for model in result["models"]:
        for state in model.slot:
            if state and state.get("acc"):
                sizes.update(len(group["members"]) for group in state["acc"]["groups"])
    print(f"{label}: group sizes of the last rounds {dict(sorted(sizes.items()))}")


def check_admission_rate(checks, result, label, skip_first, skip_last):
    """tlast beats taken over all ports once the buffers are full and before they drain,
    which is the admission rate. Admission must take one frame a cycle."""
    times = sorted(event[0] for segment in result["segments"] for event in segment["events"]
                   if event[2] == "frame")
    first, last = times[skip_first], times[-skip_last]
    rate = (len(times) - skip_first - skip_last) / max(last - first, 1)
    print(f"{label}: {rate:.3f} frames a cycle taken over all ports from cycle {first} to {last}")
    checks.check(rate >= 0.95, f"{label}: tlast beats taken at {rate:.3f} frames a cycle, not one")


def print_carried(stim, label, ports):
    """Gb/s that each port carried, preamble and gap counted, from the tlast cycles of its frames."""

    def post(checks, result):
        for port in ports:
            frames = [index for index, frame in enumerate(stim.frames) if stim.workers[frame["worker"]]["port"] == port]
            times = sorted(event[0] for segment in result["segments"] for event in segment["events"]
                           if event[2] == "frame" and event[3] == port)
            if len(times) > 1:
                bits = 8 * sum(frame_bytes(stim, index) + WIRE_EXTRA_BYTES for index in frames[1:])
                print(f"{label}: port {port} carried {bits * CLOCK_HZ / (times[-1] - times[0]) / 1e9:.1f} Gb/s "
                      f"over {times[-1] - times[0]} cycles ({len(times)} frames)")

    return post


def rate_stimulus(stim, phases, elements, label):
    """Single-member BF16 jobs, each port of a phase paced at 400 Gb/s.

    In a phase of n ports every port cycles over n jobs, and job k of the phase's
    port i sends its results to the phase's port (i + k) mod n. Every egress port
    of the phase therefore takes one nth of each ingress port's results, which is
    exactly 400 Gb/s of result bytes because a result is as long as its frame.
    """
    rng = stim.random
    stim.configure_engine()
    jobs_total = sum(len(ports) ** 2 for ports in phases)
    slot_range = 1024 // jobs_total
    plan = []
    tag = 0
    for ports in phases:
        count = len(ports)
        senders = {}
        for index, port in enumerate(ports):
            senders[port] = []
            for step in range(count):
                job = fp32_job(None, tag, members=1, count=elements, out_port=ports[(index + step) % count],
                               rng_range=slot_range, base=slot_range * tag, in_type=fr.TYPE_BF16,
                               out_type=fr.TYPE_BF16)
                stim.create(tag, job)
                senders[port].append((tag, job))
                tag += 1
        plan.append((ports, senders))

    workers = [stim.worker(0, port=port) for port in range(4)]
    expected = {}
    frame_bytes = HEADER_BYTES + 2 * elements
    for ports, senders in plan:
        stim.start()
        for port in ports:
            for _, job in senders[port]:
                stim.groups.append((job["group"], workers[port]["id"]))
        for port in ports:
            jobs = senders[port]
            for index in range(FRAMES_PER_PORT):
                tag, job = jobs[index % len(jobs)]
                seq = index // len(jobs)
                data = fr.worker_frame(workers[port], ENGINE, 0, tag, 1, seq, fr.TYPE_BF16, fr.OP_SUM,
                                       [random_bf16(rng) for _ in range(elements)])
                assert len(data) == frame_bytes
                stim.frame(workers[port], data, not_before=start_cycle(index, frame_bytes), job=tag, seq=seq)
            for tag, _ in jobs:
                expected[tag] = FRAMES_PER_PORT // len(jobs)
        stim.drain()
    stim.final_reads()
    stim.plusargs.update(gap=0, beat_gap=0, bp=0)

    per_port = frames_per_cycle(frame_bytes)
    beats = len(fr.split_beats(data))
    print(f"{label}: {frame_bytes}-byte frames of {beats} beat{'s' if beats > 1 else ''}, "
          f"{wire_rate(frame_bytes, per_port):.1f} Gb/s a port at {per_port:.4f} frames a cycle, "
          + ", ".join(f"ports {list(ports)} {per_port * len(ports):.3f} frames a cycle in all"
                      for ports, _ in plan))

    def post(checks, result):
        check_no_drops(checks, result, label)
        check_rounds(checks, result, label, expected)
        planned_span = start_cycle(FRAMES_PER_PORT - 1, frame_bytes) - start_cycle(0, frame_bytes)
        for phase, (ports, _) in enumerate(plan, start=1):
            taken = sorted(event[0] for segment in result["segments"] for event in segment["events"]
                           if event[2] == "frame" and stim.frames[event[4]]["phase"] == phase)
            if len(taken) > 1:
                print(f"{label}: phase {phase} ports {list(ports)} took {len(taken)} frames at "
                      f"{(len(taken) - 1) / max(taken[-1] - taken[0], 1):.3f} frames a cycle in all")
            for port in ports:
                times = sorted(event[0] for segment in result["segments"] for event in segment["events"]
                               if event[2] == "frame" and event[3] == port
                               and stim.frames[event[4]]["phase"] == phase)
                if not checks.check(len(times) == FRAMES_PER_PORT,
                                    f"{label}: port {port} took {len(times)} of {FRAMES_PER_PORT} frames "
                                    f"in phase {phase}"):
                    continue
                span = times[-1] - times[0]
                carried = wire_rate(frame_bytes, (len(times) - 1) / max(span, 1))
                print(f"{label}: phase {phase} port {port} took its frames at {carried:.1f} Gb/s over {span} "
                      f"cycles ({planned_span} planned)")
                # Admission takes one frame a cycle over all ports, so only a mix that offers
                # less must be taken at the offered rate.
                if per_port * len(ports) <= 1.0:
                    checks.check(span <= planned_span + 1, f"{label}: port {port} took {span} cycles for frames "
                                 f"offered over {planned_span}, {carried:.1f} Gb/s instead of 400 Gb/s")
        for segment in result["segments"]:
            starts = Counter(seen["port"] for seen in segment["egress"]
                             if (fr.parse_agg(seen["bytes"]) or {}).get("flags", 0) & fr.FLAG_RESULT)
            print(f"{label}: results by egress port {dict(sorted(starts.items()))}")
        for phase, (ports, senders) in enumerate(plan, start=1):
            tags = {tag for port in ports for tag, _ in senders[port]}
            print_result_rate(result, f"{label}: phase {phase}", tags)
        latencies = result["latencies"]
        print(f"{label}: worst result latency {max(latencies) if latencies else 'none'} cycles over "
              f"{len(latencies)} results")

    stim.post_checks.append(post)


# ONE-BEAT FRAMES


def test_rate_beat_one_port(stim):
    """Each port alone in turn offers 128-byte one-beat frames at 400 Gb/s (0.588 frames a
    cycle), and its single-member jobs send every result to the same egress port."""
    rate_stimulus(stim, MIXES["one_port"], BEAT_ELEMENTS, "rate beat one port")


def test_rate_beat_two_ports(stim):
    """Ports 0 and 1, then ports 2 and 3, offer 128-byte one-beat frames at 400 Gb/s a port,
    1.175 frames a cycle in all, so admission holds the ports off at one frame a cycle. Each
    pair's results are split evenly over its two egress ports."""
    rate_stimulus(stim, MIXES["two_ports"], BEAT_ELEMENTS, "rate beat two ports")


def test_rate_beat_four_ports(stim):
    """All four ports offer 128-byte one-beat frames at 400 Gb/s a port, 2.35 frames a cycle
    in all, so admission holds the ports off at one frame a cycle. Each port's results are
    split evenly over the four egress ports."""
    rate_stimulus(stim, MIXES["four_ports"], BEAT_ELEMENTS, "rate beat four ports")


# ONE-LINE FRAMES


def test_rate_line_one_port(stim):
    """Each port alone in turn offers 194-byte two-beat frames of one accumulator line (64
    BF16 elements) at 400 Gb/s (0.406 frames a cycle), with every result on the same egress
    port."""
    rate_stimulus(stim, MIXES["one_port"], LINE_ELEMENTS, "rate line one port")


def test_rate_line_two_ports(stim):
    """Ports 0 and 1, then ports 2 and 3, offer 194-byte one-line frames at 400 Gb/s a port,
    0.813 frames a cycle in all, with each pair's results split evenly over its two egress
    ports."""
    rate_stimulus(stim, MIXES["two_ports"], LINE_ELEMENTS, "rate line two ports")


def test_rate_line_four_ports(stim):
    """All four ports offer 194-byte one-line frames at 400 Gb/s a port, 1.625 frames a cycle
    in all, so admission holds the ports off at one frame a cycle. Each port's results are
    split evenly over the four egress ports."""
    rate_stimulus(stim, MIXES["four_ports"], LINE_ELEMENTS, "rate line four ports")


# ONE LINE AT THE PORT RATE


def test_rate_line_pace(stim):
    """All four ports offer 68-byte one-beat frames of one BF16 element at 400 Gb/s a port
    (0.988 frames a cycle, 3.95 in all) to one job of four members, one on each port, so the
    four contributions of each round meet on one line. Port p starts p cycles after port 0.
    Admission holds the ports off at one frame a cycle, so most rounds form a group for each
    contribution. Every result leaves on egress port 0, which is offered one result a round,
    at most the 400 Gb/s of one ingress port."""
    rng = stim.random
    stim.configure_engine()
    tag = 40
    job = fp32_job(None, tag, members=4, count=1, out_port=0, rng_range=FRAMES_PER_PORT, base=512,
                   in_type=fr.TYPE_BF16, out_type=fr.TYPE_BF16)
    stim.create(tag, job)
    stim.start()
    workers = [stim.worker(port, port=port) for port in range(4)]
    for worker in workers:
        stim.groups.append((job["group"], worker["id"]))
        for seq in range(FRAMES_PER_PORT):
            data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, fr.TYPE_BF16, fr.OP_SUM, [random_bf16(rng)])
            stim.frame(worker, data, not_before=start_cycle(seq, len(data)) + worker["port"], job=tag, seq=seq)
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(gap=0, beat_gap=0, bp=0)

    label = "rate line pace"
    per_port = frames_per_cycle(len(data))
    print(f"{label}: {len(data)}-byte frames of one beat, {wire_rate(len(data), per_port):.1f} Gb/s a port at "
          f"{per_port:.4f} frames a cycle, {4 * per_port:.3f} in all")

    def post(checks, result):
        check_no_drops(checks, result, label)
        check_rounds(checks, result, label, {tag: FRAMES_PER_PORT})
        # The buffers hold about 128 one-beat frames, which are taken before the first 200
        # tlast beats and admitted after the last 150.
        check_admission_rate(checks, result, label, 200, 150)
        print_result_rate(result, label, {tag})
        print_group_sizes(result, label)

    stim.post_checks += [print_carried(stim, label, range(4)), post]


# GROUP FORMATION AT THE PORT RATE


def test_rate_group_order(stim):
    """The four jobs and sixteen ranks of stress_group_order, four ranks on each port, with each
    port's frames sent in a random order within each chunk and paced at exactly 400 Gb/s a port.
    The frames of 98 to 466 bytes offer about 1.5 frames a cycle in all, so admission holds the
    ports off. Each job's range covers every chunk, so no rank waits for a result and no slot
    takes a second round."""
    rng = stim.random
    stim.configure_engine()
    chunks = 10
    jobs = {
        50: fp32_job(None, 50, members=16, count=8, out_port=0, rng_range=chunks, base=900),
        51: dict(fp32_job(None, 51, members=16, count=40, out_port=1, rng_range=chunks, base=910),
                 in_type=fr.TYPE_BF16, out_type=fr.TYPE_BF16),
        52: dict(fp32_job(None, 52, members=16, count=16, out_port=2, rng_range=chunks, base=920), op=fr.OP_EXACT,
                 scale=-3, out_type=fr.TYPE_FIX32),
        53: fp32_job(None, 53, members=16, count=100, out_port=3, rng_range=chunks, base=930),
    }
    for tag, job in jobs.items():
        stim.create(tag, job)
    stim.start()
    workers = [stim.worker(rank, port=rank % 4) for rank in range(16)]
    for job in jobs.values():
        for worker in workers:
            stim.groups.append((job["group"], worker["id"]))

    # Paced from the bytes already sent, so each port offers exactly 400 Gb/s
    for port in range(4):
        sent = 0
        for seq in range(chunks):
            order = [(worker, tag) for tag in jobs for worker in workers if worker["port"] == port]
            rng.shuffle(order)
            for worker, tag in order:
                job = jobs[tag]
                elem_type, values = group_order_values(job, rng)
                data = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, elem_type, job["op"], values)
                stim.frame(worker, data, not_before=credit_cycle(sent), job=tag, seq=seq)
                sent += len(data) + WIRE_EXTRA_BYTES
    stim.drain()
    stim.final_reads()
    stim.plusargs.update(gap=0, beat_gap=0, bp=0)

    label = "rate group order"
    cycles = sent * CYCLES_PER_BYTE
    per_port = chunks * 16 / float(cycles)
    print(f"{label}: {sent} bytes a port with preamble and gap over {float(cycles):.1f} cycles, "
          f"{8 * sent * CLOCK_HZ / float(cycles) / 1e9:.1f} Gb/s a port at {per_port:.3f} frames a cycle, "
          f"{4 * per_port:.3f} in all")

    def post(checks, result):
        check_no_drops(checks, result, label)
        check_rounds(checks, result, label, {tag: chunks for tag in jobs})
        print_result_rate(result, label, set(jobs))
        print_group_sizes(result, label)

    stim.post_checks += [print_carried(stim, label, range(4)), post]


TESTS = {
    "rate_beat_one_port": test_rate_beat_one_port,
    "rate_beat_two_ports": test_rate_beat_two_ports,
    "rate_beat_four_ports": test_rate_beat_four_ports,
    "rate_line_one_port": test_rate_line_one_port,
    "rate_line_two_ports": test_rate_line_two_ports,
    "rate_line_four_ports": test_rate_line_four_ports,
    "rate_line_pace": test_rate_line_pace,
    "rate_group_order": test_rate_group_order,
}
