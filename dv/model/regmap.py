import os
import re

# REGISTER TABLE
GLOBAL_REGS = {
    "ID": 0x0000,
    "PARAMS": 0x0004,
    "CTRL": 0x0008,
    "UDP_PORT": 0x000C,
    "MAC_LO": 0x0010,
    "MAC_HI": 0x0014,
    "IPV4": 0x0018,
    "IPV6_0": 0x0020,
    "IPV6_1": 0x0024,
    "IPV6_2": 0x0028,
    "IPV6_3": 0x002C,
    "INT_STATUS": 0x0030,
    "INT_ENABLE": 0x0034,
    "CMD": 0x0040,
    "CMD_STATUS": 0x0044,
    "JOB_LIVE_LO": 0x0048,
    "JOB_LIVE_HI": 0x004C,
    "JOB_DOWN_LO": 0x0050,
    "JOB_DOWN_HI": 0x0054,
    "ECC_CORRECTED": 0x0060,
    "ECC_UNCORRECTABLE": 0x0064,
    "REPLY_DROPS": 0x0068,
    "TIMEOUT_EVENT": 0x006C,
    "TIMEOUT_POP": 0x0070,
    "TIMEOUT_LOST": 0x0074,
    "SH_MEMBERS_LO": 0x0080,
    "SH_MEMBERS_HI": 0x0084,
    "SH_SLOTS": 0x0088,
    "SH_FORMAT": 0x008C,
    "SH_EPOCH": 0x0090,
    "SH_TIMING": 0x0094,
    "SH_PARENT": 0x0098,
    "SH_GROUP": 0x009C,
    "SH_ENCAP": 0x00A0,
    "SH_GRP_MAC_LO": 0x00A4,
    "SH_GRP_MAC_HI": 0x00A8,
    "SH_GRP_IP_0": 0x00AC,
    "SH_GRP_IP_1": 0x00B0,
    "SH_GRP_IP_2": 0x00B4,
    "SH_GRP_IP_3": 0x00B8,
    "SH_GRP_UDP": 0x00BC,
    "SH_PAR_MAC_LO": 0x00C0,
    "SH_PAR_MAC_HI": 0x00C4,
    "SH_PAR_IP_0": 0x00C8,
    "SH_PAR_IP_1": 0x00CC,
    "SH_PAR_IP_2": 0x00D0,
    "SH_PAR_IP_3": 0x00D4,
    "SH_PAR_UDP": 0x00D8,
}

SHADOW_NAMES = [name for name in GLOBAL_REGS if name.startswith("SH_")]

# Bits that hold a field in the read-write registers; the rest read as zero.
FIELD_MASKS = {
    "CTRL": 0x00000001,
    "UDP_PORT": 0x0000FFFF,
    "MAC_HI": 0x0000FFFF,
    "INT_ENABLE": 0x0000003F,
    "SH_SLOTS": 0x07FF07FF,
    "SH_FORMAT": 0xB3FF0FFF,
    "SH_TIMING": 0xFFFF00FF,
    "SH_PARENT": 0xFF3FFFFF,
    "SH_GRP_MAC_HI": 0x0000FFFF,
    "SH_GRP_UDP": 0x0000FFFF,
    "SH_PAR_MAC_HI": 0x0000FFFF,
    "SH_PAR_UDP": 0x0000FFFF,
}

DROP_BASE = 0x0400
DROP_PORT_STRIDE = 0x40
PAYLOAD_PEAK = 0x3C
JOB_COUNTER_BASE = 0x1000
JOB_COUNTER_STRIDE = 0x40

COUNTER_KINDS = ["FRAMES", "DUPLICATES", "DROPS", "REPLAYS", "NACKS",
                 "TIMEOUTS", "RESULTS", "DISCARDS"]

# COMMANDS AND RESULTS
CMD_CREATE = 1
CMD_MODIFY = 2
CMD_TEARDOWN = 3
CMD_LOAD = 4

RES_OK = 0
RES_EXISTS = 1
RES_NO_JOB = 2
RES_OVERLAP = 3
RES_CONFIG = 4
RES_EPOCH = 5
RES_PENDING = 6
RES_BAD_CMD = 7

INT_TIMEOUT = 1 << 0
INT_ECC_CORRECTED = 1 << 1
INT_ECC_UNCORRECTABLE = 1 << 2
INT_TEARDOWN_DONE = 1 << 3
INT_CMD_DONE = 1 << 4
INT_REPLY_DROP = 1 << 5

ID_VALUE = 0x42424B31


def drop_counter(port, reason):
    return DROP_BASE + DROP_PORT_STRIDE * port + 4 * reason


def job_counter(job, kind):
    return JOB_COUNTER_BASE + JOB_COUNTER_STRIDE * job + 4 * COUNTER_KINDS.index(kind)


# REGISTER HEADER
HEADER_PATH = os.path.join(os.path.dirname(__file__), "..", "..", "sw", "bbk_regs.h")


def load_header(path=HEADER_PATH):
    """Offsets from the register header, checked against the table above.

    Returns (registers, notes). A header that disagrees with the table raises,
    because the sequences would then address the wrong registers. A missing
    header leaves the table in use and says so in the notes.
    """
    if not os.path.exists(path):
        return dict(GLOBAL_REGS), ["sw/bbk_regs.h not found, register offsets from the specification table"]
    defines = {}
    pattern = re.compile(r"#define\s+(\w+)\s+\(?\s*(?:\(\w+\))?\s*(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\s*\)?")
    with open(path) as header:
        for line in header:
            match = pattern.match(line.strip())
            if match:
                defines[match.group(1)] = int(match.group(2), 0)
    registers = {}
    problems = []
    for name, offset in GLOBAL_REGS.items():
        candidates = [key for key in defines
                      if key.upper() in (f"BBK_{name}", f"BBK_{name}_OFFSET", f"BBK_REG_{name}", f"BBK_{name}_REG", f"BBK_{name}_ADDR")]
        if not candidates:
            problems.append(f"{name} missing from the header")
            continue
        value = defines[candidates[0]]
        if value != offset:
            problems.append(f"{name} is 0x{value:04X} in the header and 0x{offset:04X} in the specification")
        registers[name] = value
    if problems:
        raise ValueError("register header disagrees with the specification: " + "; ".join(problems))
    return registers, [f"register offsets from {os.path.normpath(path)}, {len(registers)} checked"]


# SHADOW ENTRY


def shadow_values(job):
    """Shadow register values for a job described by a dict of named fields."""
    get = job.get
    return {
        "SH_MEMBERS_LO": get("members", 0) & 0xFFFFFFFF,
        "SH_MEMBERS_HI": get("members", 0) >> 32,
        "SH_SLOTS": get("base", 0) & 0x7FF | (get("range", 1) & 0x7FF) << 16,
        "SH_FORMAT": get("in_type", 0) & 0xF | (get("op", 0) & 0xF) << 4 | (get("out_type", 0) & 0xF) << 8
        | (get("count", 1) & 0x3FF) << 16 | (get("out_port", 0) & 0x3) << 28 | (get("inner", 0) & 1) << 31,
        "SH_EPOCH": get("epoch", 0) & 0xFFFF | (get("parent_epoch", 0) & 0xFFFF) << 16,
        "SH_TIMING": get("scale", 0) & 0xFF | (get("timeout", 0) & 0xFFFF) << 16,
        "SH_PARENT": get("parent_tag", 0) & 0xFFFF | (get("parent_rank", 0) & 0x3F) << 16
        | (get("parent_port", 0) & 0xFF) << 24,
        "SH_GROUP": get("group", 0) & 0xFFFF | (get("quantum", 0) & 0xFFFF) << 16,
        "SH_ENCAP": get("ipv6", 0) & 1 | (get("vlan", 0) & 1) << 1 | (get("dscp", 0) & 0x3F) << 2
        | (get("ttl", 64) & 0xFF) << 8 | (get("tci", 0) & 0xFFFF) << 16,
        "SH_GRP_MAC_LO": get("grp_mac", 0) & 0xFFFFFFFF,
        "SH_GRP_MAC_HI": get("grp_mac", 0) >> 32,
        "SH_GRP_IP_0": get("grp_ip", 0) >> 96 & 0xFFFFFFFF,
        "SH_GRP_IP_1": get("grp_ip", 0) >> 64 & 0xFFFFFFFF,
        "SH_GRP_IP_2": get("grp_ip", 0) >> 32 & 0xFFFFFFFF,
        "SH_GRP_IP_3": get("grp_ip", 0) & 0xFFFFFFFF,
        "SH_GRP_UDP": get("grp_udp", 0) & 0xFFFF,
        "SH_PAR_MAC_LO": get("par_mac", 0) & 0xFFFFFFFF,
        "SH_PAR_MAC_HI": get("par_mac", 0) >> 32,
        "SH_PAR_IP_0": get("par_ip", 0) >> 96 & 0xFFFFFFFF,
        "SH_PAR_IP_1": get("par_ip", 0) >> 64 & 0xFFFFFFFF,
        "SH_PAR_IP_2": get("par_ip", 0) >> 32 & 0xFFFFFFFF,
        "SH_PAR_IP_3": get("par_ip", 0) & 0xFFFFFFFF,
        "SH_PAR_UDP": get("par_udp", 0) & 0xFFFF,
    }


def engine_values(engine):
    """Global register values for the engine's own addressing."""
    return {
        "UDP_PORT": engine["udp_port"],
        "MAC_LO": engine["mac"] & 0xFFFFFFFF,
        "MAC_HI": engine["mac"] >> 32,
        "IPV4": engine["ipv4"],
        "IPV6_0": engine["ipv6"] >> 96 & 0xFFFFFFFF,
        "IPV6_1": engine["ipv6"] >> 64 & 0xFFFFFFFF,
        "IPV6_2": engine["ipv6"] >> 32 & 0xFFFFFFFF,
        "IPV6_3": engine["ipv6"] & 0xFFFFFFFF,
    }
