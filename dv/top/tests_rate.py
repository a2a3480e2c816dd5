from collections import Counter
from fractions import Fraction

import frames as fr
from run import CLOCK_HZ, ENGINE, PORT_RATE, WIRE_EXTRA_BYTES, check_no_drops, fp32_job, random_bf16, wire_rate
from tests_stress import check_rounds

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
    credit = index * (frame_bytes + WIRE_EXTRA_BYTES) * CYCLES_PER_BYTE
    return START + -(-credit.numerator // credit.denominator)


def frames_per_cycle(frame_bytes):
    return float(1 / ((frame_bytes + WIRE_EXTRA_BYTES) * CYCLES_PER_BYTE))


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


TESTS = {
    "rate_beat_one_port": test_rate_beat_one_port,
    "rate_beat_two_ports": test_rate_beat_two_ports,
    "rate_beat_four_ports": test_rate_beat_four_ports,
    "rate_line_one_port": test_rate_line_one_port,
    "rate_line_two_ports": test_rate_line_two_ports,
    "rate_line_four_ports": test_rate_line_four_ports,
}
