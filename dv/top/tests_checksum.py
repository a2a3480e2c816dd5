from collections import Counter

from run import ENGINE, PORTS, fp32_job, reads_of
import bbk_model as bm
import frames as fr
import regmap as rm
from tests_arith import int_element

COUNT = 8
ZERO_SUM_TAG = 1
UNCHECKED_TAG = 2


def udp_sum(frame):
    """Ones' complement sum of the pseudo-header and the UDP datagram, field included."""
    ip, udp, _, ipv6, _ = fr.header_offsets(frame)
    length = (frame[udp + 4] << 8) | frame[udp + 5]
    if ipv6:
        pseudo = frame[ip + 8:ip + 40] + length.to_bytes(4, "big") + bytes([0, 0, 0, 17])
    else:
        pseudo = frame[ip + 12:ip + 20] + bytes([0, 17]) + length.to_bytes(2, "big")
    return fr.ones_sum(pseudo + frame[udp:udp + length])


def zero_sum_values(rng, worker, tag, seq):
    """INT32 elements whose frame has a computed UDP checksum of zero.

    The low half of the last element is the first 16-bit word of that element on the
    wire, so setting it to the ones' complement of the rest of the sum brings the
    whole sum to 0xFFFF.
    """
    values = [int_element(rng, None) for _ in range(COUNT - 1)] + [rng.getrandbits(16) << 16]
    frame = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, fr.TYPE_INT32, fr.OP_SUM, values)
    word = 0xFFFF - udp_sum(fr.set_udp_checksum(frame, 0))
    values[-1] |= (word >> 8) | (word & 0xFF) << 8
    return values


def frame_pair(rng, worker, tag, seq):
    """(zero-field frame, 0xFFFF copy, elements) of one chunk."""
    values = zero_sum_values(rng, worker, tag, seq)
    frame = fr.worker_frame(worker, ENGINE, 0, tag, 1, seq, fr.TYPE_INT32, fr.OP_SUM, values)
    offsets = fr.header_offsets(frame)
    field = (frame[offsets[1] + 6] << 8) | frame[offsets[1] + 7]
    zero = fr.set_udp_checksum(frame, 0)
    # Scapy sends a computed zero as 0xFFFF, which confirms the construction independently.
    if field != 0xFFFF or udp_sum(zero) != 0xFFFF or udp_sum(frame) != 0xFFFF:
        raise RuntimeError(f"chunk {seq}: UDP checksum does not compute to zero (field 0x{field:04x})")
    return zero, frame, values


def int32_job(tag, base):
    job = fp32_job(None, tag, members=1, count=COUNT, out_port=tag % PORTS, rng_range=8, in_type=fr.TYPE_INT32,
                   out_type=fr.TYPE_INT32)
    job["base"] = base
    return job


def test_checksum_ipv6_zero(stim):
    """IPv6 chunks whose UDP checksum computes to zero, each sent first with the field
    at zero and then with 0xFFFF, with and without 802.1Q, and IPv4 chunks sent with
    the field at zero and a payload that a checked frame could not carry."""
    rng = stim.random
    stim.configure_engine()
    zero_job = int32_job(ZERO_SUM_TAG, 0)
    unchecked_job = int32_job(UNCHECKED_TAG, 8)
    stim.create(ZERO_SUM_TAG, zero_job)
    stim.create(UNCHECKED_TAG, unchecked_job)
    stim.start()

    # IPV6 MEMBER
    senders = [stim.worker(0, port=port, ipv6=1, vlan=0x2000 + port if tagged else None)
               for port in range(PORTS) for tagged in (False, True)]
    for worker in senders:
        stim.groups.append((zero_job["group"], worker["id"]))
    expected = {}  # elements and completing frame of each round
    zero_frames = []
    zero_per_port = Counter()
    start = 100
    for seq in range(16):
        worker = senders[seq % len(senders)]
        zero, copy, values = frame_pair(rng, worker, ZERO_SUM_TAG, seq)
        wait = seq - 8 if seq >= 8 else -1
        zero_frames.append(len(stim.frames))
        stim.frame(worker, zero, not_before=start, wait_seq=wait, job=ZERO_SUM_TAG, seq=seq)
        expected[(ZERO_SUM_TAG, seq)] = (values, len(stim.frames))
        stim.frame(worker, copy, gap=0, job=ZERO_SUM_TAG, seq=seq, retx_timeout=4000, retx_max=2)
        zero_per_port[worker["port"]] += 1
        start += rng.randint(0, 40)

    # IPV4 MEMBER
    plain = [stim.worker(0, port=port, vlan=0x3000 + port if port % 2 else None) for port in range(PORTS)]
    for worker in plain:
        stim.groups.append((unchecked_job["group"], worker["id"]))
    for seq in range(4):
        worker = plain[seq % len(plain)]
        values = [int_element(rng, None) for _ in range(COUNT)]
        frame = fr.worker_frame(dict(worker, udp_checksum=False), ENGINE, 0, UNCHECKED_TAG, 1, seq, fr.TYPE_INT32,
                                fr.OP_SUM, values)
        if udp_sum(frame) == 0xFFFF:
            raise RuntimeError(f"IPv4 chunk {seq} would pass a checksum check with the field at zero")
        expected[(UNCHECKED_TAG, seq)] = (values, len(stim.frames))
        stim.frame(worker, frame, not_before=130 + 90 * seq, job=UNCHECKED_TAG, seq=seq, retx_timeout=4000,
                   retx_max=2)

    stim.drain()
    stim.final_reads()

    def post(checks, result):
        label = "checksum"
        tlast = {}
        for segment in result["segments"]:
            for event in segment["events"]:
                if event[2] == "frame":
                    tlast.setdefault(event[4], event[0])
        checks.check(len(result["segments"]) == 1, f"{label}: {len(result['segments'])} reset segments")

        # drop counters
        for port in range(PORTS):
            for reason in range(1, 11):
                reads = reads_of(result, rm.drop_counter(port, reason))
                want = zero_per_port[port] if reason == bm.UDP_CSUM else 0
                seen = reads[-1][1] if reads else None
                checks.check(seen == want, f"{label}: port {port} drop counter {reason} read {seen}, expected {want}")
            modelled = sum(model.drops[port][bm.UDP_CSUM] for model in result["models"])
            checks.check(modelled == zero_per_port[port], f"{label}: model counted {modelled} UDP_CSUM drops on "
                         f"port {port}, expected {zero_per_port[port]}")
        print(f"{label}: zero-field IPv6 frames per port {dict(sorted(zero_per_port.items()))}")

        # job counters
        for tag, rounds in ((ZERO_SUM_TAG, 16), (UNCHECKED_TAG, 4)):
            for kind in rm.COUNTER_KINDS:
                reads = reads_of(result, rm.job_counter(tag, kind))
                want = rounds if kind in ("FRAMES", "RESULTS") else 0
                seen = reads[-1][1] if reads else None
                checks.check(seen == want, f"{label}: job {tag} {kind} read {seen}, expected {want}")

        # one result a round, from the frame that must complete it
        results = {}
        for segment in result["segments"]:
            for frame in segment["egress"]:
                fields = fr.parse_agg(frame["bytes"]) or {}
                checks.check(fields.get("flags") == fr.FLAG_RESULT, f"{label}: egress frame on port {frame['port']} "
                             f"({bm.describe(frame['bytes'])}) is not a plain result")
                results.setdefault((fields.get("job"), fields.get("seq")), []).append((frame, fields))
        for (tag, seq), (values, trigger) in sorted(expected.items()):
            seen = results.pop((tag, seq), [])
            if not checks.check(len(seen) == 1, f"{label}: job {tag} chunk {seq} got {len(seen)} results"):
                continue
            frame, fields = seen[0]
            got = fr.unpack_elements(fr.TYPE_INT32, fields["payload"], fields["count"])
            checks.check(fields["type"] == fr.TYPE_INT32 and got == values,
                         f"{label}: job {tag} chunk {seq} result {[hex(value) for value in got]}, expected "
                         f"{[hex(value) for value in values]}")
            accepted = tlast.get(trigger)
            checks.check(accepted is not None and frame["first"] > accepted,
                         f"{label}: job {tag} chunk {seq} result started in cycle {frame['first']}, not after the "
                         f"tlast of the frame that completes it (cycle {accepted})")
        checks.check(not results, f"{label}: results of rounds never sent {sorted(results)}")
        checks.check(all(index in tlast for index in zero_frames),
                     f"{label}: {sum(index not in tlast for index in zero_frames)} zero-field frames never sent")

    stim.post_checks.append(post)


TESTS = {
    "checksum_ipv6_zero": test_checksum_ipv6_zero,
}
