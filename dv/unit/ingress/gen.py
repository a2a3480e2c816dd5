"""Frames and expected ingress verdicts for the ingress unit testbench.

Usage: gen.py <outdir> <seed>. Writes <outdir>/frames.txt. The verdicts, descriptor
fields and payload beats come from the model below, written from the Ingress checks,
Frames and Aggregation header sections of the interface specification.
"""

import os
import random
import struct
import sys

from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

BEAT = 128
PORTS = 4
UDP_PORT_A = 4791
UDP_PORT_B = 0x4000

DISABLED, TKEEP, OVERSIZE, ETH, IP_, IP_CSUM, UDP_PORT, LENGTH, HEADER, UDP_CSUM = range(1, 11)
REASONS = list(range(1, 11))

MODE_RANDOM, MODE_ALIGNED, MODE_BURST, MODE_RESET, MODE_RATE = range(5)

FLAG_NACK = 0x02

LONG_BEATS = (32, 40)  # past the parser's five-bit beat index
TAIL_BEATS = (32, 33, 64, 65, 1023, 1024, 1030)  # up to past the range of the measured length


# MODEL

def be16(data, offset):
    return (data[offset] << 8) | data[offset + 1]


def ones_sum(data):
    if len(data) % 2:
        data = data + b"\0"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def udp_sum(hdr, l3, udp, ipv6, datagram):
    if ipv6:
        pseudo = hdr[l3 + 8:l3 + 40] + struct.pack(">IxxxB", be16(hdr, udp + 4), 17)
    else:
        pseudo = hdr[l3 + 12:l3 + 20] + struct.pack(">xBH", 17, be16(hdr, udp + 4))
    return ones_sum(bytes(pseudo) + bytes(datagram))


def model(beats, enable, udp_port):
    """Verdict, written beat count, descriptor fields and payload of one frame.

    beats is a list of (data bytes, keep list). Bytes whose keep is clear are
    seen as zero, as on the wire they carry nothing.
    """
    masked = [bytes(b if k else 0 for b, k in zip(data, keep)) for data, keep in beats]
    nb = len(beats)
    keep_bad = any(not all(keep) for _, keep in beats[:-1])
    last_keep = beats[-1][1]
    run = 0
    while run < BEAT and last_keep[run]:
        run += 1
    if run == 0 or any(last_keep[run:]):
        keep_bad = True
    length = (nb - 1) * BEAT + run
    frame = b"".join(masked)[:length]
    hdr = masked[0]

    vlan = be16(hdr, 12) == 0x8100
    etype = be16(hdr, 16) if vlan else be16(hdr, 12)
    ipv6 = etype == 0x86DD
    known = ipv6 or etype == 0x0800
    l3 = 18 if vlan else 14
    udp = l3 + (40 if ipv6 else 20)
    agg = udp + 8
    pay = agg + 24
    if ipv6:
        ip_bad = (hdr[l3] >> 4) != 6 or hdr[l3 + 6] != 17
        ip_len = be16(hdr, l3 + 4) + 40
    else:
        ip_bad = hdr[l3] != 0x45 or (be16(hdr, l3 + 6) & 0x3FFF) != 0 or hdr[l3 + 9] != 17
        ip_len = be16(hdr, l3 + 2)
    count = be16(hdr, agg + 12)
    etype_code = hdr[agg + 7] >> 4
    op = hdr[agg + 7] & 0xF
    flags = hdr[agg + 1]
    rank = hdr[agg + 6]
    esize = 2 if etype_code in (1, 2) else 4
    cbytes = count * esize
    parsed = known and not ip_bad
    need = min(-(-(pay + cbytes) // BEAT), 17) if parsed else 17

    fails = set()
    if not enable:
        fails.add(DISABLED)
    if keep_bad:
        fails.add(TKEEP)
    if nb > need:
        fails.add(OVERSIZE)
    if not known or length < pay:
        fails.add(ETH)
    if ip_bad:
        fails.add(IP_)
    if not ipv6 and ones_sum(hdr[l3:l3 + 20]) != 0xFFFF:
        fails.add(IP_CSUM)
    if be16(hdr, udp + 2) != udp_port:
        fails.add(UDP_PORT)
    if ip_len + l3 != length or be16(hdr, udp + 4) + udp != length or cbytes + pay != length:
        fails.add(LENGTH)
    if (hdr[agg] != 1 or etype_code > 4 or op > 3 or count > 512
            or (count == 0) != bool(flags & FLAG_NACK) or rank >= 64):
        fails.add(HEADER)
    udp_csum = be16(hdr, udp + 6)
    if udp_csum == 0:
        if ipv6:
            fails.add(UDP_CSUM)
    elif udp_sum(hdr, l3, udp, ipv6, frame[udp:]) != 0xFFFF:
        fails.add(UDP_CSUM)
    reason = min(fails) if fails else 0

    write_limit = min(-(-cbytes // BEAT), 16) if parsed else 0
    tail = 1 if last_keep[pay] else 0
    nbeats = min(write_limit, nb - 1 + tail)

    fields = {
        "tag": be16(hdr, agg + 2),
        "epoch": be16(hdr, agg + 4),
        "seq": int.from_bytes(hdr[agg + 8:agg + 12], "big"),
        "rank": rank & 0x3F,
        "type": etype_code,
        "op": op,
        "count": count & 0x3FF,
        "flags": flags,
        "ipv6": int(ipv6),
        "vlan": int(vlan),
        "tci": be16(hdr, 14) if vlan else 0,
        "mac": int.from_bytes(hdr[6:12], "big"),
        "ip": int.from_bytes(hdr[l3 + 8:l3 + 24] if ipv6 else hdr[l3 + 12:l3 + 16], "big"),
        "sport": be16(hdr, udp),
    }
    payload = []
    if reason == 0:
        body = frame[pay:pay + cbytes]
        body = body + bytes(nbeats * BEAT - len(body))
        payload = [body[i * BEAT:(i + 1) * BEAT] for i in range(nbeats)]
    return reason, nbeats, fields, payload


# FRAME BUILDING

def agg_header(rng, **over):
    fields = {
        "version": 1, "flags": 0, "tag": rng.randrange(64), "epoch": rng.randrange(1 << 16),
        "rank": rng.randrange(64), "type": rng.randrange(5), "op": rng.randrange(4),
        "seq": rng.randrange(1 << 32), "count": None, "reason": 0,
    }
    fields.update(over)
    return fields


def pack_agg(f):
    return struct.pack(">BBHHBBIHB9x", f["version"], f["flags"], f["tag"], f["epoch"], f["rank"],
                       ((f["type"] & 0xF) << 4) | (f["op"] & 0xF), f["seq"], f["count"], f["reason"])


def rand_mac(rng):
    return ":".join("%02x" % rng.randrange(256) for _ in range(6))


def rand_ip4(rng):
    return ".".join(str(rng.randrange(256)) for _ in range(4))


def rand_ip6(rng):
    return ":".join("%x" % rng.randrange(1 << 16) for _ in range(8))


def build(rng, ipv6=None, vlan=None, dport=UDP_PORT_A, count=None, payload=None, **agg_over):
    if ipv6 is None:
        ipv6 = rng.random() < 0.5
    if vlan is None:
        vlan = rng.random() < 0.5
    agg = agg_header(rng, **agg_over)
    if agg["count"] is None:
        if count is not None:
            agg["count"] = count
        elif agg["flags"] & FLAG_NACK:
            agg["count"] = 0
        else:
            agg["count"] = rng.choice(
                [1, 2, 31, 32, 33, 64, 65, 128, 255, 256, 300, 511, 512, rng.randrange(1, 513)])
    if payload is None:
        esize = 2 if agg["type"] in (1, 2) else 4
        payload = bytes(rng.randrange(256) for _ in range(agg["count"] * esize))
    frame = Ether(dst=rand_mac(rng), src=rand_mac(rng))
    if vlan:
        frame = frame / Dot1Q(prio=rng.randrange(8), vlan=rng.randrange(4096))
    if ipv6:
        frame = frame / IPv6(src=rand_ip6(rng), dst=rand_ip6(rng), hlim=64)
    else:
        frame = frame / IP(src=rand_ip4(rng), dst=rand_ip4(rng), flags="DF", ttl=64)
    frame = frame / UDP(sport=rng.randrange(1 << 16), dport=dport) / Raw(pack_agg(agg) + payload)
    return bytearray(bytes(frame))


def offsets(frame):
    vlan = be16(frame, 12) == 0x8100
    l3 = 18 if vlan else 14
    ipv6 = be16(frame, l3 - 2) == 0x86DD
    udp = l3 + (40 if ipv6 else 20)
    return l3, udp, udp + 8, udp + 32, ipv6


def fix_ip_csum(frame):
    l3, _, _, _, ipv6 = offsets(frame)
    if not ipv6:
        frame[l3 + 10:l3 + 12] = b"\0\0"
        frame[l3 + 10:l3 + 12] = struct.pack(">H", 0xFFFF - ones_sum(bytes(frame[l3:l3 + 20])))


def to_beats(frame):
    beats = []
    for i in range(0, len(frame), BEAT):
        chunk = bytes(frame[i:i + BEAT])
        keep = [1] * len(chunk) + [0] * (BEAT - len(chunk))
        beats.append((chunk + bytes(BEAT - len(chunk)), keep))
    return beats


def bad_frame(rng, reason):
    """A frame whose first failing check is reason (DISABLED comes from the phase)."""
    if reason == TKEEP:
        frame = build(rng, count=rng.randrange(100, 513))
        beats = to_beats(frame)
        choice = rng.randrange(3)
        if choice == 0 and len(beats) > 2:
            beats[rng.randrange(len(beats) - 1)][1][rng.randrange(BEAT)] = 0
        elif choice == 1:
            keep = beats[-1][1]
            run = sum(keep)
            if run > 1:
                keep[rng.randrange(run - 1)] = 0
            else:
                keep[5] = 1
        else:
            data, _ = beats[-1]
            beats[-1] = (data, [0] * BEAT)
        return beats
    if reason == OVERSIZE:
        choice = rng.randrange(4)
        if choice == 0:
            frame = build(rng, count=rng.randrange(1, 200))
            frame += bytes(rng.randrange(256) for _ in range(rng.randrange(128, 600)))
        elif choice == 1:
            frame = build(rng, count=512, type=0)
            frame += bytes(rng.randrange(256) for _ in range(9000 - len(frame)))
        elif choice == 2:
            frame = build(rng, count=20)
            frame[12:14] = b"\x88\xb5"
            frame += bytes(18 * BEAT)
        else:
            frame = build(rng, ipv6=False, count=20)
            l3 = offsets(frame)[0]
            frame[l3 + 9] = 6
            frame += bytes(17 * BEAT)
        return to_beats(frame)
    if reason == ETH:
        frame = build(rng, count=rng.randrange(1, 400))
        choice = rng.randrange(3)
        if choice == 0:
            frame[12:14] = b"\x88\xb5"
        elif choice == 1:
            frame = frame[:rng.randrange(14, offsets(frame)[3])]
        else:
            frame = build(rng, vlan=True, count=rng.randrange(1, 400))
            frame[16:18] = b"\x81\x00"
        return to_beats(frame)
    if reason == IP_:
        frame = build(rng, count=rng.randrange(1, 513))
        l3, _, _, _, ipv6 = offsets(frame)
        if ipv6:
            if rng.random() < 0.5:
                frame[l3 + 6] = 6
            else:
                frame[l3] = 0x70 | (frame[l3] & 0xF)
        else:
            choice = rng.randrange(4)
            if choice == 0:
                frame[l3] = 0x46
            elif choice == 1:
                frame[l3 + 6] |= 0x20
            elif choice == 2:
                frame[l3 + 7] = rng.randrange(1, 256)
            else:
                frame[l3 + 9] = 6
            fix_ip_csum(frame)
        return to_beats(frame)
    if reason == IP_CSUM:
        frame = build(rng, ipv6=False, count=rng.randrange(1, 513))
        l3 = offsets(frame)[0]
        frame[l3 + 10] ^= 1 << rng.randrange(8)
        return to_beats(frame)
    if reason == UDP_PORT:
        return to_beats(build(rng, dport=UDP_PORT_A ^ (1 << rng.randrange(16))))
    if reason == LENGTH:
        choice = rng.randrange(5)
        if choice == 0:
            frame = build(rng, count=rng.randrange(2, 513))
            frame = frame[:-2]
        elif choice == 1:
            frame = build(rng, ipv6=False, count=rng.randrange(1, 513))
            l3 = offsets(frame)[0]
            frame[l3 + 2:l3 + 4] = struct.pack(">H", be16(frame, l3 + 2) + 4)
            fix_ip_csum(frame)
        elif choice == 2:
            frame = build(rng, count=rng.randrange(1, 513))
            udp = offsets(frame)[1]
            frame[udp + 4:udp + 6] = struct.pack(">H", be16(frame, udp + 4) - 2)
        elif choice == 3:
            frame = build(rng, flags=FLAG_NACK, count=0, payload=bytes(8))
        else:
            frame = build(rng, type=0, count=rng.randrange(1, 500), payload=None)
            agg = offsets(frame)[2]
            frame[agg + 12:agg + 14] = struct.pack(">H", be16(frame, agg + 12) + 1)
        return to_beats(frame)
    if reason == HEADER:
        choice = rng.randrange(7)
        if choice == 0:
            frame = build(rng, version=2)
        elif choice == 1:
            frame = build(rng, type=rng.randrange(5, 16), count=rng.randrange(1, 400))
        elif choice == 2:
            frame = build(rng, op=rng.randrange(4, 16))
        elif choice == 3:
            frame = build(rng, type=1, count=600)
        elif choice == 4:
            frame = build(rng, count=0, payload=b"")
        elif choice == 5:
            frame = build(rng, flags=FLAG_NACK, type=0, count=3, payload=bytes(12))
        else:
            frame = build(rng, rank=rng.randrange(64, 256))
        return to_beats(frame)
    if reason == UDP_CSUM:
        choice = rng.randrange(3)
        frame = build(rng, count=rng.randrange(1, 513), ipv6=(choice == 2) or None)
        udp = offsets(frame)[1]
        if choice == 2:
            frame[udp + 6:udp + 8] = b"\0\0"
        elif choice == 1:
            frame[udp + 6] ^= 0x10
            if be16(frame, udp + 6) == 0:
                frame[udp + 7] ^= 0x01
        else:
            frame[rng.randrange(offsets(frame)[3], len(frame))] ^= 1 << rng.randrange(8)
        return to_beats(frame)
    raise ValueError(reason)


def zero_sum_frame(rng, ipv6, vlan, field, count):
    """A frame whose UDP words other than the checksum field sum to 0xFFFF.

    The UDP source port absorbs the difference, so a zero field passes the sum
    and only the zero rule can reject it.
    """
    frame = build(rng, ipv6=ipv6, vlan=vlan, count=count)
    l3, udp, _, _, _ = offsets(frame)
    frame[udp + 6:udp + 8] = b"\0\0"
    total = be16(frame, udp) + 0xFFFF - udp_sum(frame, l3, udp, ipv6, frame[udp:])
    frame[udp:udp + 2] = struct.pack(">H", (total & 0xFFFF) + (total >> 16))
    assert udp_sum(frame, l3, udp, ipv6, frame[udp:]) == 0xFFFF
    frame[udp + 6:udp + 8] = struct.pack(">H", field)
    return to_beats(frame)


def long_frame(rng, beats, tail=BEAT):
    frame = build(rng, count=rng.randrange(1, 200))
    frame += bytes(rng.randrange(256) for _ in range((beats - 1) * BEAT + tail - len(frame)))
    return to_beats(frame)


def good_frame(rng):
    choice = rng.randrange(10)
    if choice == 0:
        frame = build(rng, flags=FLAG_NACK, reason=rng.randrange(1, 4))
    elif choice == 1:
        frame = build(rng, ipv6=False, count=rng.randrange(1, 513))
        udp = offsets(frame)[1]
        frame[udp + 6:udp + 8] = b"\0\0"
    else:
        frame = build(rng)
    return to_beats(frame)


# OUTPUT

class Writer:
    def __init__(self, path, rng):
        self.out = open(path, "w")
        self.rng = rng
        self.enable = 1
        self.udp_port = UDP_PORT_A
        self.counts = {reason: 0 for reason in range(11)}

    def phase(self, enable, udp_port, mode, slow):
        self.enable = enable
        self.udp_port = udp_port
        self.out.write("PHASE %d %d %d %d\n" % (enable, udp_port, mode, slow))

    def frame(self, port, beats, expect=None, cut=0, gap=None, switch=None):
        # switch (delay, enable, udp_port) stands for a write that takes effect
        # delay cycles after the tlast cycle, and the tlast cycle sees it at delay 0
        if switch is not None and switch[0] == 0:
            self.enable, self.udp_port = switch[1], switch[2]
        reason, nbeats, f, payload = model(beats, self.enable, self.udp_port)
        if switch is not None:
            self.enable, self.udp_port = switch[1], switch[2]
        if expect is not None and reason != expect:
            raise AssertionError("generator built reason %d, model says %d" % (expect, reason))
        if cut == 0:
            self.counts[reason] += 1
        if gap is None:
            gap = self.rng.choice([0, 0, 0, 1, 2, 3, 7])
        user = self.rng.randrange(1 << 32)
        self.out.write("FRAME %d %d %d %d %x %d %d %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x\n" % (
            port, len(beats), cut, gap, user, reason, nbeats, user & 0xFF, f["tag"], f["epoch"],
            f["seq"], f["rank"], f["type"], f["op"], f["count"], f["flags"], f["ipv6"], f["vlan"],
            f["tci"], f["mac"], f["ip"], f["sport"]))
        if switch is not None:
            self.out.write("SWITCH %d %d %d\n" % switch)
        for data, keep in beats:
            keep_bits = sum(1 << i for i, k in enumerate(keep) if k)
            self.out.write("B %0256x %032x\n" % (int.from_bytes(data, "little"), keep_bits))
        for beat in payload:
            self.out.write("P %0256x\n" % int.from_bytes(beat, "little"))

    def close(self):
        self.out.write("END\n")
        self.out.close()


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    rng = random.Random(seed)
    os.makedirs(outdir, exist_ok=True)
    w = Writer(os.path.join(outdir, "frames.txt"), rng)

    # mixed traffic with every reason on every port
    w.phase(1, UDP_PORT_A, MODE_RANDOM, 0)
    for port in range(PORTS):
        kinds = [r for r in REASONS if r != DISABLED] * 2 + [0] * 40
        rng.shuffle(kinds)
        for kind in kinds:
            if kind == 0:
                w.frame(port, good_frame(rng))
            else:
                w.frame(port, bad_frame(rng, kind), expect=kind)

    # disabled, including a broken tkeep that DISABLED outranks
    w.phase(0, UDP_PORT_A, MODE_RANDOM, 0)
    for port in range(PORTS):
        for _ in range(3):
            w.frame(port, good_frame(rng), expect=DISABLED)
        w.frame(port, bad_frame(rng, TKEEP), expect=DISABLED)

    # tlast in the same cycle on every port
    w.phase(1, UDP_PORT_B, MODE_ALIGNED, 0)
    for _ in range(12):
        for port in range(PORTS):
            frame = build(rng, dport=UDP_PORT_B, count=rng.choice([1, 20, 64, 200, 512]))
            w.frame(port, to_beats(frame), expect=0, gap=0)

    # queue and buffer backpressure: short frames back to back, then long ones
    w.phase(1, UDP_PORT_A, MODE_BURST, 1)
    for port in range(PORTS):
        for _ in range(48):
            w.frame(port, to_beats(build(rng, count=rng.randrange(1, 30))), expect=0, gap=0)
        for _ in range(12):
            w.frame(port, to_beats(build(rng, type=0, count=512)), expect=0, gap=0)

    # a bad frame followed at once by a good one, and a jumbo frame on an empty port
    w.phase(1, UDP_PORT_A, MODE_BURST, 0)
    frame = build(rng, type=0, count=512)
    frame[-1] ^= 0x01
    w.frame(0, to_beats(frame), expect=UDP_CSUM, gap=0)
    for _ in range(4):
        w.frame(0, to_beats(build(rng, count=rng.randrange(100, 513))), expect=0, gap=0)
    jumbo = build(rng, type=1, count=512)
    jumbo += bytes(rng.randrange(256) for _ in range(9000 - len(jumbo)))
    w.frame(1, to_beats(jumbo), expect=OVERSIZE, gap=0)
    for _ in range(4):
        w.frame(1, to_beats(build(rng, count=rng.randrange(100, 513))), expect=0, gap=0)
    unknown = build(rng, count=40)
    unknown[12:14] = b"\x88\xb5"
    unknown += bytes(40 * BEAT)
    w.frame(2, to_beats(unknown), expect=OVERSIZE, gap=0)
    w.frame(2, to_beats(build(rng)), expect=0, gap=0)
    w.frame(3, to_beats(build(rng, flags=FLAG_NACK)), expect=0, gap=0)
    w.frame(3, to_beats(build(rng, count=512, type=3)), expect=0, gap=0)

    # two-beat frames back to back on every port, twice the admission rate
    w.phase(1, UDP_PORT_A, MODE_RATE, 0)
    for port in range(PORTS):
        for _ in range(48):
            beats = to_beats(build(rng, type=0, count=rng.randrange(20, 40)))
            assert len(beats) == 2
            w.frame(port, beats, expect=0, gap=0)

    # reset in mid-frame, then a one-beat frame in the first cycle after reset
    w.phase(1, UDP_PORT_A, MODE_RESET, 0)
    for port in range(PORTS):
        w.frame(port, to_beats(build(rng, type=0, count=300)), cut=2 + port, gap=0)
        w.frame(port, to_beats(build(rng, type=1, count=rng.randrange(1, 19))), expect=0, gap=0)
        for _ in range(5):
            w.frame(port, good_frame(rng))

    # register writes that take effect in the tlast cycle and in the cycle after
    w.phase(1, UDP_PORT_A, MODE_BURST, 0)
    edge = [
        (UDP_PORT_A, (0, 0, UDP_PORT_A), DISABLED),
        (UDP_PORT_A, (1, 1, UDP_PORT_A), DISABLED),
        (UDP_PORT_A, None, 0),
        (UDP_PORT_A, (0, 1, UDP_PORT_B), UDP_PORT),
        (UDP_PORT_A, (1, 1, UDP_PORT_A), UDP_PORT),
        (UDP_PORT_A, None, 0),
        (UDP_PORT_B, (0, 1, UDP_PORT_B), 0),
        (UDP_PORT_B, (1, 1, UDP_PORT_A), 0),
        (UDP_PORT_A, (0, 0, UDP_PORT_A), DISABLED),
        (UDP_PORT_A, (0, 1, UDP_PORT_A), 0),
        (UDP_PORT_A, None, 0),
    ]
    for dport, switch, reason in edge:
        frame = build(rng, dport=dport, count=rng.randrange(1, 200))
        w.frame(0, to_beats(frame), expect=reason, gap=3, switch=switch)

    # long frames with good headers and a full last beat, each followed at once by a good frame
    w.phase(1, UDP_PORT_A, MODE_BURST, 0)
    for port in range(PORTS):
        for beats in LONG_BEATS:
            w.frame(port, long_frame(rng, beats), expect=OVERSIZE, gap=0)
            w.frame(port, to_beats(build(rng, count=rng.randrange(100, 513))), expect=0, gap=0)
            frame = long_frame(rng, beats)
            frame[3][1][rng.randrange(BEAT)] = 0
            w.frame(port, frame, expect=TKEEP, gap=0)
            w.frame(port, to_beats(build(rng, count=rng.randrange(100, 513))), expect=0, gap=0)
    for beats in LONG_BEATS:
        w.phase(0, UDP_PORT_A, MODE_BURST, 0)
        for port in range(PORTS):
            w.frame(port, long_frame(rng, beats), expect=DISABLED, gap=0)
        w.phase(1, UDP_PORT_A, MODE_BURST, 0)
        for port in range(PORTS):
            for _ in range(2):
                w.frame(port, to_beats(build(rng, count=rng.randrange(100, 513))), expect=0, gap=0)

    # long frames whose last beat is partly kept
    w.phase(1, UDP_PORT_A, MODE_BURST, 0)
    for index, beats in enumerate(TAIL_BEATS):
        port = index % PORTS
        w.frame(port, long_frame(rng, beats, rng.randrange(1, BEAT)), expect=OVERSIZE, gap=0)
        w.frame(port, to_beats(build(rng, count=rng.randrange(100, 513))), expect=0, gap=0)

    # UDP checksum field zero or all ones over a sum that passes either way, one and several beats
    w.phase(1, UDP_PORT_A, MODE_RANDOM, 0)
    for index, (vlan, count) in enumerate([(False, 8), (True, 8), (False, 300), (True, 300)]):
        port = index % PORTS
        w.frame(port, zero_sum_frame(rng, True, vlan, 0x0000, count), expect=UDP_CSUM)
        w.frame(port, zero_sum_frame(rng, True, vlan, 0xFFFF, count), expect=0)
        w.frame(port, zero_sum_frame(rng, False, vlan, 0x0000, count), expect=0)
        w.frame(port, zero_sum_frame(rng, False, vlan, 0xFFFF, count), expect=0)
        frame = build(rng, ipv6=False, vlan=vlan, count=count)
        l3, udp, _, _, _ = offsets(frame)
        frame[udp + 6:udp + 8] = b"\0\0"
        if udp_sum(frame, l3, udp, False, frame[udp:]) == 0xFFFF:
            frame[udp] ^= 0x01
        w.frame(port, to_beats(frame), expect=0)
    w.close()

    missing = [r for r in REASONS if w.counts[r] == 0]
    if missing:
        raise AssertionError("no frame for reasons %s" % missing)
    print("frames by reason: %s" % w.counts)


if __name__ == "__main__":
    main()
