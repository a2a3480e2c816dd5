import struct

from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

# AGGREGATION HEADER
AGG_BYTES = 24
VERSION = 1

FLAG_RESULT = 1 << 0
FLAG_NACK = 1 << 1
FLAG_ERROR = 1 << 2
FLAG_SAT = 1 << 3
FLAG_REPLAY = 1 << 4
FLAG_PARTIAL = 1 << 5

TYPE_FP32 = 0
TYPE_BF16 = 1
TYPE_FP16 = 2
TYPE_INT32 = 3
TYPE_FIX32 = 4
ELEMENT_BYTES = {TYPE_FP32: 4, TYPE_BF16: 2, TYPE_FP16: 2, TYPE_INT32: 4, TYPE_FIX32: 4}

OP_SUM = 0
OP_MIN = 1
OP_MAX = 2
OP_EXACT = 3

NACK_STALE_EPOCH = 1
NACK_NO_JOB = 2
NACK_RESULT_LOST = 3

BEAT_BYTES = 128
MAX_BEATS = 17


def mac_bytes(value):
    return value.to_bytes(6, "big")


def mac_text(value):
    return ":".join(f"{byte:02x}" for byte in mac_bytes(value))


def ip_text(value, ipv6):
    if ipv6:
        raw = value.to_bytes(16, "big")
        return ":".join(f"{raw[i] << 8 | raw[i + 1]:x}" for i in range(0, 16, 2))
    return ".".join(str(byte) for byte in value.to_bytes(4, "big"))


def agg_header(flags, job, epoch, rank, elem_type, op, seq, count, reason=0, version=VERSION):
    return struct.pack(">BBHHBBIHB", version, flags, job, epoch, rank,
                       (elem_type & 0xF) << 4 | (op & 0xF), seq & 0xFFFFFFFF, count, reason) + bytes(9)


def pack_elements(elem_type, values):
    size = ELEMENT_BYTES.get(elem_type, 4)
    return b"".join((value & ((1 << (8 * size)) - 1)).to_bytes(size, "little") for value in values)


def unpack_elements(elem_type, payload, count):
    size = ELEMENT_BYTES[elem_type]
    return [int.from_bytes(payload[size * i:size * i + size], "little") for i in range(count)]


def build(dst_mac, src_mac, vlan, ipv6, src_ip, dst_ip, sport, dport, body,
          dscp=0, ttl=64, udp_checksum=True):
    """Ethernet, optional 802.1Q, IPv4 or IPv6 and UDP around body.

    vlan is the 16-bit TCI or None. IPv4 frames carry identification zero with
    Don't Fragment set.
    """
    layers = Ether(dst=mac_text(dst_mac), src=mac_text(src_mac))
    if vlan is not None:
        layers = layers / Dot1Q(prio=vlan >> 13, id=(vlan >> 12) & 1, vlan=vlan & 0xFFF)
    if ipv6:
        layers = layers / IPv6(src=ip_text(src_ip, True), dst=ip_text(dst_ip, True),
                               tc=dscp << 2, fl=0, hlim=ttl)
    else:
        layers = layers / IP(src=ip_text(src_ip, False), dst=ip_text(dst_ip, False),
                             tos=dscp << 2, id=0, flags="DF", ttl=ttl)
    layers = layers / UDP(sport=sport, dport=dport) / Raw(body)
    frame = bytes(layers)
    return frame if udp_checksum else set_udp_checksum(frame, 0)


def set_udp_checksum(frame, value):
    """The frame with its UDP checksum field replaced by value and nothing else changed."""
    data = bytearray(frame)
    udp = header_offsets(data)[1]
    data[udp + 6:udp + 8] = value.to_bytes(2, "big")
    return bytes(data)


def header_offsets(frame):
    """(ip, udp, agg) byte offsets, or None when the EtherType is unknown."""
    ether = 12
    vlan = None
    if len(frame) >= 14 and frame[12:14] == b"\x81\x00":
        vlan = (frame[14] << 8) | frame[15]
        ether = 16
    if len(frame) < ether + 2:
        return None
    ethertype = (frame[ether] << 8) | frame[ether + 1]
    ip = ether + 2
    if ethertype == 0x0800:
        udp = ip + 20
    elif ethertype == 0x86DD:
        udp = ip + 40
    else:
        return None
    return ip, udp, udp + 8, ethertype == 0x86DD, vlan


def ones_sum(data):
    if len(data) % 2:
        data = bytes(data) + b"\x00"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def split_beats(frame):
    """(data, keep) per beat, data padded to 128 bytes."""
    beats = []
    for start in range(0, len(frame), BEAT_BYTES):
        chunk = frame[start:start + BEAT_BYTES]
        keep = (1 << len(chunk)) - 1
        beats.append((chunk + bytes(BEAT_BYTES - len(chunk)), keep))
    return beats


def parse_agg(frame):
    """Aggregation header fields of a well-formed frame as a dict."""
    offsets = header_offsets(frame)
    if offsets is None:
        return None
    agg = offsets[2]
    if len(frame) < agg + AGG_BYTES:
        return None
    version, flags, job, epoch, rank, type_op, seq, count, reason = struct.unpack(
        ">BBHHBBIHB", frame[agg:agg + 15])
    return {"version": version, "flags": flags, "job": job, "epoch": epoch, "rank": rank,
            "type": type_op >> 4, "op": type_op & 0xF, "seq": seq, "count": count,
            "reason": reason, "payload": frame[agg + AGG_BYTES:], "ipv6": offsets[3],
            "vlan": offsets[4]}


def worker_frame(worker, engine, flags, job, epoch, seq, elem_type, op, values, count=None, reason=0):
    """A frame from a worker (a dict of mac, ip, udp, ipv6, vlan, rank) to the engine."""
    count = len(values) if count is None else count
    body = agg_header(flags, job, epoch, worker["rank"], elem_type, op, seq, count, reason) \
        + pack_elements(elem_type, values)
    ipv6 = worker.get("ipv6", 0)
    return build(engine["mac"], worker["mac"], worker.get("vlan"), ipv6, worker["ip"],
                 engine["ipv6"] if ipv6 else engine["ipv4"], worker["udp"], engine["udp_port"], body,
                 dscp=worker.get("dscp", 0), ttl=worker.get("ttl", 64),
                 udp_checksum=worker.get("udp_checksum", True))
