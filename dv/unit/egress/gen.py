"""Egress unit test vectors and the frames they must produce, built with Scapy."""
import os
import random
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "lanes"))

import frames  # noqa: E402
import lane_ref  # noqa: E402

# Testbench sizes, as in tb_egress.sv
PORTS = 4
JOBS = 8
SLOTS = 64
LANES = 16
LINES = 512 // LANES
BUILDS = 240
BATCHES = 10

KIND_RESULT, KIND_PARTIAL, KIND_REPLAY, KIND_RESEND, KIND_NACK = range(5)
MODE_DIRECT, MODE_QUEUED, MODE_REPLY = range(3)


def layout():
    """Field positions of the shared layouts, read from the definitions header."""
    names = {}
    pattern = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    with open(os.path.join(ROOT, "rtl", "bbk_defs.vh")) as handle:
        for line in handle:
            match = pattern.search(line.split("//")[0])
            if not match:
                continue
            expr = re.sub(r"\d+'[dD](\d+)", r"\1", match.group(2))
            expr = re.sub(r"\d+'[hH]([0-9a-fA-F_]+)", lambda m: str(int(m.group(1).replace("_", ""), 16)), expr)
            try:
                names[match.group(1)] = eval(expr, {}, dict(names))
            except (NameError, SyntaxError):
                pass
    return names


L = layout()


def put(word, lsb, width, value):
    return word | ((value & ((1 << width) - 1)) << lsb)


def hexw(value, bits):
    return format(value, "0%dx" % ((bits + 3) // 4))


def rand_float_bits(rng):
    pick = rng.random()
    if pick < 0.03:
        return rng.choice([0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0x80000000, 0x00000001])
    if pick < 0.1:
        return rng.getrandbits(32)
    exponent = rng.randint(100, 150)
    return (rng.getrandbits(1) << 31) | (exponent << 23) | rng.getrandbits(23)


def random_format(rng):
    out_type = rng.choice([0, 1, 2, 3, 4])
    if out_type == 3:
        op = rng.choice([0, 1, 2])
        in_type = 3
    elif out_type == 4:
        op = 3
        in_type = rng.choice([0, 1, 2])
    else:
        op = rng.choice([0, 1, 2, 3])
        in_type = rng.choice([0, 1, 2])
    return out_type, op, in_type, rng.randint(-20, 20) & 0xFF


def format_word(op, out_type, count, scale):
    word = put(0, L["FMT_OP"], 4, op)
    word = put(word, L["FMT_OUT_TYPE"], 4, out_type)
    word = put(word, L["FMT_COUNT"], 10, count)
    return put(word, L["FMT_SCALE"], 8, scale)


def make_build(rng, index, port, kind, mode, count=None, job=None, slot=None):
    out_type, op, in_type, scale = random_format(rng)
    exact = op == 3
    count = count or rng.choice([1, 2, 15, 16, 17, 63, 64, 65, 100, 255, 256, 511, 512, rng.randint(1, 512)])
    job = rng.randrange(JOBS) if job is None else job
    slot = rng.randrange(SLOTS) if slot is None else slot
    epoch = rng.getrandbits(16)
    seq = rng.getrandbits(32)
    entry = 0
    entry = put(entry, L["J_STATE"], 2, 1)
    entry = put(entry, L["J_EPOCH"], 16, epoch)
    entry = put(entry, L["J_PARENT_EPOCH"], 16, rng.getrandbits(16))
    entry = put(entry, L["J_IN_TYPE"], 4, in_type)
    entry = put(entry, L["J_OP"], 4, op)
    entry = put(entry, L["J_OUT_TYPE"], 4, out_type)
    entry = put(entry, L["J_COUNT"], 10, count)
    entry = put(entry, L["J_INNER"], 1, int(kind in (KIND_PARTIAL, KIND_RESEND)))
    entry = put(entry, L["J_OUT_PORT"], 2, port)
    entry = put(entry, L["J_SCALE"], 8, scale)
    entry = put(entry, L["J_PARENT_TAG"], 16, rng.getrandbits(16))
    entry = put(entry, L["J_PARENT_RANK"], 6, rng.getrandbits(6))
    entry = put(entry, L["J_PARENT_PORT"], 8, rng.getrandbits(8))
    entry = put(entry, L["J_GROUP"], 16, rng.getrandbits(16))
    entry = put(entry, L["J_QUANTUM"], 16, 1500)
    tpl = 0
    ipv6 = rng.getrandbits(1)
    tpl = put(tpl, L["T_IPV6"], 1, ipv6)
    tpl = put(tpl, L["T_VLAN"], 1, rng.getrandbits(1))
    tpl = put(tpl, L["T_DSCP"], 6, rng.getrandbits(6))
    tpl = put(tpl, L["T_TTL"], 8, rng.getrandbits(8))
    tpl = put(tpl, L["T_TCI"], 16, rng.getrandbits(16))
    for prefix in ("GRP", "PAR"):
        tpl = put(tpl, L["T_%s_MAC" % prefix], 48, rng.getrandbits(48))
        tpl = put(tpl, L["T_%s_IP" % prefix], 128, rng.getrandbits(128))
        tpl = put(tpl, L["T_%s_UDP" % prefix], 16, rng.getrandbits(16))

    reply = 0
    requester = {"ipv6": rng.getrandbits(1), "vlan": rng.getrandbits(1), "tci": rng.getrandbits(16),
                 "mac": rng.getrandbits(48), "ip": rng.getrandbits(128), "udp": rng.getrandbits(16),
                 "swport": rng.getrandbits(8)}
    if not requester["ipv6"]:
        requester["ip"] &= 0xFFFFFFFF
    q = {"kind": kind, "reason": rng.choice([1, 2, 3]) if kind == KIND_NACK else 0,
         "tag": rng.getrandbits(16) if kind == KIND_NACK else job, "job": job, "slot": slot,
         "epoch": epoch, "seq": seq, "rank": rng.getrandbits(6), "type": rng.getrandbits(4),
         "op": rng.getrandbits(4), "egress": port}
    for name in q:
        width = {"kind": 3, "reason": 8, "tag": 16, "job": 6, "slot": 10, "epoch": 16, "seq": 32,
                 "rank": 6, "type": 4, "op": 4, "egress": 2}[name]
        reply = put(reply, L["Q_" + name.upper()], width, q[name])
    round_format = format_word(op, out_type, count, scale)
    if kind != KIND_NACK:
        reply = put(reply, L["Q_FORMAT"], L["FORMAT_W"], round_format)
    base = L["Q_ADDR"]
    off = lambda field: base + L["D_" + field] - L["D_IPV6"]  # noqa: E731
    reply = put(reply, off("IPV6"), 1, requester["ipv6"])
    reply = put(reply, off("VLAN"), 1, requester["vlan"])
    reply = put(reply, off("TCI"), 16, requester["tci"])
    reply = put(reply, off("MAC"), 48, requester["mac"])
    reply = put(reply, off("IP"), 128, requester["ip"])
    reply = put(reply, off("UDP"), 16, requester["udp"])
    reply = put(reply, off("SWPORT"), 8, requester["swport"])

    # round flags and errors
    error = int(rng.random() < 0.15)
    sat = int(rng.random() < 0.15)
    chk_ok = 1 if mode == MODE_DIRECT or kind == KIND_NACK else int(rng.random() > 0.1)
    lines_used = (count + LANES - 1) // LANES
    rr_err_line = rng.randrange(lines_used) if (mode != MODE_DIRECT and kind != KIND_NACK
                                               and rng.random() < 0.1) else 0xFF
    if out_type == 3 or (exact and rng.random() < 0.5) or out_type == 4:
        values = [rng.getrandbits(32) if out_type == 3 else rng.randint(-(1 << 31), (1 << 31) - 1) & 0xFFFFFFFF
                  for _ in range(LINES * LANES)]
    else:
        values = [rand_float_bits(rng) for _ in range(LINES * LANES)]

    frame, tuser = None, 0
    if chk_ok:
        frame, tuser = expected_frame(kind, job, entry_fields(entry), tpl, q, requester, values,
                                      error | (rr_err_line != 0xFF), sat)
    copy = rng.getrandbits(1)

    # A MODIFY after the round: the job table shows another format, and the
    # frame must still be built in the round's own.
    if rng.random() < 0.4:
        new_type, new_op, new_in_type, new_scale = random_format(rng)
        new_count = rng.choice([1, 16, 100, 512, rng.randint(1, 512)])
        for name, width, value in (("J_IN_TYPE", 4, new_in_type), ("J_OP", 4, new_op), ("J_OUT_TYPE", 4, new_type),
                                   ("J_COUNT", 10, new_count), ("J_SCALE", 8, new_scale)):
            entry = (entry & ~(((1 << width) - 1) << L[name])) | (value << L[name])
    return {"index": index, "port": port, "mode": mode, "kind": kind, "job": job, "slot": slot,
            "copy": copy, "epoch": epoch, "seq": seq, "error": error, "sat": sat,
            "rr_err_line": rr_err_line, "chk_ok": chk_ok, "reply": reply, "entry": entry, "tpl": tpl,
            "format": round_format, "values": values, "frame": frame, "tuser": tuser}


def entry_fields(entry):
    get = lambda name, width: (entry >> L[name]) & ((1 << width) - 1)  # noqa: E731
    return {"op": get("J_OP", 4), "out_type": get("J_OUT_TYPE", 4), "count": get("J_COUNT", 10),
            "scale": get("J_SCALE", 8), "parent_tag": get("J_PARENT_TAG", 16),
            "parent_rank": get("J_PARENT_RANK", 6), "parent_port": get("J_PARENT_PORT", 8),
            "parent_epoch": get("J_PARENT_EPOCH", 16), "group": get("J_GROUP", 16)}


ENGINE = {"mac": 0x02AB_CDEF_0101, "ipv4": 0x0A00_0001, "ipv6": 0xFD00_0000_0000_0000_0000_0000_0000_0001,
          "udp": 0x4A55}


def tget(tpl, name, width):
    return (tpl >> L[name]) & ((1 << width) - 1)


def expected_frame(kind, job, e, tpl, q, requester, values, error, sat):
    to_parent = kind in (KIND_PARTIAL, KIND_RESEND)
    to_requester = kind in (KIND_REPLAY, KIND_NACK)
    exact = e["op"] == 3
    out_type = 4 if (to_parent and exact) else e["out_type"]
    if to_requester:
        ipv6, vlan = requester["ipv6"], requester["tci"] if requester["vlan"] else None
        dscp, ttl = 0, 64
        dst_mac, dst_ip, dport = requester["mac"], requester["ip"], requester["udp"]
        tuser = requester["swport"]
    else:
        ipv6 = tget(tpl, "T_IPV6", 1)
        vlan = tget(tpl, "T_TCI", 16) if tget(tpl, "T_VLAN", 1) else None
        dscp, ttl = tget(tpl, "T_DSCP", 6), tget(tpl, "T_TTL", 8)
        prefix = "T_PAR_" if to_parent else "T_GRP_"
        dst_mac, dst_ip, dport = tget(tpl, prefix + "MAC", 48), tget(tpl, prefix + "IP", 128), \
            tget(tpl, prefix + "UDP", 16)
        tuser = e["parent_port"] if to_parent else (1 << 24) | (e["group"] << 8)
    if not ipv6:
        dst_ip &= 0xFFFFFFFF
    flag_bits = (frames.FLAG_ERROR if error else 0) | (frames.FLAG_SAT if sat else 0)
    if kind == KIND_NACK:
        body = frames.agg_header(frames.FLAG_NACK, q["tag"], q["epoch"], q["rank"], q["type"], q["op"],
                                 q["seq"], 0, q["reason"])
    else:
        count = e["count"]
        if to_parent:
            head = frames.agg_header(frames.FLAG_PARTIAL | flag_bits, e["parent_tag"], e["parent_epoch"],
                                     e["parent_rank"], out_type, e["op"], q["seq"], count)
        elif kind == KIND_REPLAY:
            head = frames.agg_header(frames.FLAG_RESULT | frames.FLAG_REPLAY | flag_bits, q["tag"], q["epoch"],
                                     q["rank"], out_type, e["op"], q["seq"], count)
        else:
            head = frames.agg_header(frames.FLAG_RESULT | flag_bits, job, q["epoch"], 0, out_type, e["op"],
                                     q["seq"], count)
        elements = [lane_ref.cvt_out(out_type, exact, e["scale"], value) for value in values[:count]]
        body = head + frames.pack_elements(out_type, elements)
    frame = frames.build(dst_mac, ENGINE["mac"], vlan, ipv6, ENGINE["ipv6"] if ipv6 else ENGINE["ipv4"], dst_ip,
                         ENGINE["udp"], dport, body, dscp=dscp, ttl=ttl)
    return frame, tuser


def write_build(handle, build):
    fields = [build["index"], build["port"], build["mode"], build["kind"], build["job"], build["slot"],
              build["copy"], build["epoch"], build["seq"], build["error"], build["sat"], build["rr_err_line"],
              build["chk_ok"], build["tuser"], len(build["frame"]) if build["frame"] else 0]
    handle.write(" ".join(format(value, "x") for value in fields) + "\n")
    handle.write(hexw(build["reply"], L["REPLY_W"]) + "\n")
    handle.write(hexw(build["entry"], L["JOB_ENTRY_W"]) + "\n")
    handle.write(hexw(build["format"], L["FORMAT_W"]) + "\n")
    handle.write(hexw(build["tpl"], L["TPL_W"]) + "\n")
    for line in range(LINES):
        word = 0
        for lane in range(LANES):
            word |= build["values"][line * LANES + lane] << (32 * lane)
        handle.write(hexw(word, LANES * 32) + "\n")
    frame = build["frame"] or b""
    # one 128-byte beat a line, byte 0 in the low bits
    for start in range(0, len(frame), 128):
        chunk = frame[start:start + 128]
        handle.write(hexw(int.from_bytes(chunk, "little"), 1024) + "\n")


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    rng = random.Random(seed * 7919 + 17)
    os.makedirs(outdir, exist_ok=True)
    builds = []
    for index in range(BUILDS):
        port = rng.randrange(PORTS)
        mode = rng.choice([MODE_DIRECT, MODE_QUEUED, MODE_REPLY])
        if mode == MODE_REPLY:
            kind = rng.choice([KIND_REPLAY, KIND_RESEND, KIND_NACK])
        else:
            kind = rng.choice([KIND_RESULT, KIND_PARTIAL])
        builds.append(make_build(rng, index, port, kind, mode))
    # four direct rounds completing together on four ports
    for port in range(PORTS):
        builds.append(make_build(rng, len(builds), port, KIND_RESULT, MODE_DIRECT, count=512))
    # batches of frames in flight together on one port, each of its own job and slot
    batches = []
    for port in range(PORTS):
        for _ in range(BATCHES):
            size = rng.randint(3, 7)
            jobs = rng.sample(range(JOBS), size)
            slots = rng.sample(range(SLOTS), size)
            members = []
            for k in range(size):
                mode = rng.choice([MODE_DIRECT, MODE_QUEUED, MODE_QUEUED, MODE_REPLY, MODE_REPLY])
                if mode == MODE_REPLY:
                    kind = rng.choice([KIND_REPLAY, KIND_RESEND, KIND_NACK])
                else:
                    kind = rng.choice([KIND_RESULT, KIND_PARTIAL])
                count = rng.choice([None, 512, 16, 1])
                members.append(len(builds))
                builds.append(make_build(rng, len(builds), port, kind, mode, count=count, job=jobs[k],
                                         slot=slots[k]))
            batches.append((port, members))
    with open(os.path.join(outdir, "batches.txt"), "w") as handle:
        handle.write("%x\n" % len(batches))
        for port, members in batches:
            handle.write(" ".join(format(value, "x") for value in [port, len(members)] + members) + "\n")
    with open(os.path.join(outdir, "builds.txt"), "w") as handle:
        handle.write("%x\n" % len(builds))
        for build in builds:
            write_build(handle, build)
    with open(os.path.join(outdir, "check_pcap.sh"), "w") as handle:
        handle.write("#!/bin/sh\n# Generated by dv/unit/egress/gen.py.\n")
        handle.write("command -v tshark >/dev/null || { echo missing > \"$1.out\"; exit 0; }\n")
        handle.write("tshark -r \"$1\" -o ip.check_checksum:TRUE -o udp.check_checksum:TRUE "
                     "-T fields -e ip.checksum.status -e udp.checksum.status > \"$1.fields\" 2>\"$1.err\" "
                     "|| { echo failed > \"$1.out\"; exit 0; }\n")
        handle.write("awk -F'\\t' '{n++} $1!=\"\" && $1!=1 {b++} $2!=1 {b++} "
                     "END {printf \"%d %d\\n\", n, b+0}' \"$1.fields\" > \"$1.out\"\n")
    print("%d builds written to %s" % (len(builds), outdir))


if __name__ == "__main__":
    main()
