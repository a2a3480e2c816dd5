import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit", "lanes"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lane_ref  # noqa: E402
import frames as fr  # noqa: E402
import regmap as rm  # noqa: E402

# DROP REASONS
DISABLED = 1
TKEEP = 2
OVERSIZE = 3
ETH = 4
IP = 5
IP_CSUM = 6
UDP_PORT = 7
LENGTH = 8
HEADER = 9
UDP_CSUM = 10

ELEMENTS = 512
WINDOW = 5
UNIT_CYCLES = 4096

# A round's result-ready bit is set some cycles after completion. A frame admitted
# within this many cycles of the admission of the round's last contribution may
# see it set or not, so both outcomes are allowed. Admission cycles are used, as in
# the back-to-back rule, because a backlog of short frames can hold admission far
# behind tlast.
READY_WINDOW = 64

# A teardown ends at some cycle up to this bound after its command. Until the
# end is seen in a register read, or the bound passes, the job's JOB_DOWN bit
# and INT_STATUS.TEARDOWN_DONE may read either way.
TEARDOWN_CYCLES = 4096

# An open round is reported once its age exceeds TIMEOUT units. The tracker
# scans every slot at least once in SLOTS idle cycles, so the report falls in a
# window whose end this slack bounds on an idle block. Reads inside the window
# may see either outcome. A round that closes inside the window may have been
# reported or not, and the model keeps both outcomes until a read tells them apart.
TIMEOUT_QUEUE = 16
TIMEOUT_STATES = 4096

# A replay or resend-up waits in the reply pool until it is built. If its held
# round is freed within this many cycles of the request, the build-start check
# may discard it, so the frame becomes optional and DISCARDS may count it.
REPLY_RACE = 512
TIMEOUT_SLACK = 2 * 1024

# A frame is checked and decided, and its counter incremented, at most this many
# cycles after its tlast, or one cycle after the frame decided ahead of it. A
# counter read earlier may or may not include the frame. The latency rule counts
# from the cycle of the trigger's tlast, which an egress frame keeps as "trigger".
# The back-to-back rule counts from the trigger's admission cycle, the later of
# its tlast and one cycle after the admission cycle of the frame ahead of it.
DECIDE_CYCLES = 64

# Replies wait in a pool of 32 descriptors. A descriptor leaves the pool when its
# frame starts to be built, and a port has at most 16 frames started and not
# wholly sent or discarded.
REPLY_POOL = 32
STARTED_PER_PORT = 16

# A frame of a job that lost its slot may be discarded as late as its port would start it, so
# a discard that is certain joins the low bound of DISCARDS only once the port has drained: it
# has been released and has moved no beat for this many cycles after the loss.
DRAIN_QUIET = 200

# An injected error must reach a line that no update of its slot has touched in
# this many cycles, and a result or replay of the slot must not be on its way,
# so that the read which finds it is the next one that the model predicts.
ECC_QUIET = 200
ECC_WORD_BITS = 64

# Header bytes of a frame built from a template, by IPv6 and 802.1Q
TEMPLATE_HEADER = {(0, 0): 66, (0, 1): 70, (1, 0): 86, (1, 1): 90}

JOB_FREE = 0
JOB_LIVE = 1
JOB_DOWN = 2

HELD_NONE = 0
HELD_DONE = 1
HELD_PARTIAL_SENT = 2

FLOAT_TYPES = (fr.TYPE_FP32, fr.TYPE_BF16, fr.TYPE_FP16)

# A held round keeps the format that it was accumulated in, and every frame built
# from it carries that format, whatever the entry holds by then.
FORMAT_FIELDS = ("count", "out_type", "op", "scale")


def round_format(entry):
    return {name: entry[name] for name in FORMAT_FIELDS}


def serial_newer(a, b, bits):
    diff = (a - b) % (1 << bits)
    return 1 <= diff <= (1 << (bits - 1)) - 1


def timeout_value(addr, item):
    """TIMEOUT_EVENT or TIMEOUT_LOST as one possible (queue, lost, flag) outcome has it."""
    queue, lost, _ = item
    if addr == rm.GLOBAL_REGS["TIMEOUT_EVENT"]:
        return 1 << 31 | queue[0][0] << 16 | queue[0][1] if queue else 0
    return lost & 0xFFFFFFFF


def popcount(value):
    return bin(value).count("1")


# INGRESS CHECKS


def check_frame(beats, enable, udp_port):
    """Drop reason of a frame given as [(data, keep)], or 0 with its fields.

    Returns (reason, fields, frame_bytes).
    """
    if not enable:
        return DISABLED, None, None

    full = (1 << fr.BEAT_BYTES) - 1
    keep_ok = all(keep == full for _, keep in beats[:-1])
    last_keep = beats[-1][1]
    if last_keep == 0 or (last_keep & (last_keep + 1)) != 0:
        keep_ok = False
    data = b"".join(beat for beat, _ in beats[:-1])
    if keep_ok:
        data += beats[-1][0][:last_keep.bit_length()]
    else:
        data += beats[-1][0]
    if not keep_ok:
        return TKEEP, None, None

    # header walk
    offsets = fr.header_offsets(data)
    eth_bad = offsets is None or len(data) < offsets[2] + fr.AGG_BYTES
    ip_bad = False
    if not eth_bad:
        ip, udp, agg, ipv6, _ = offsets
        if ipv6:
            ip_bad = (data[ip] >> 4) != 6 or data[ip + 6] != 17
        else:
            flags_frag = (data[ip + 6] << 8) | data[ip + 7]
            ip_bad = (data[ip] >> 4) != 4 or (data[ip] & 0xF) != 5 or (flags_frag & 0x2000) != 0 \
                or (flags_frag & 0x1FFF) != 0 or data[ip + 9] != 17

    fields = None
    if not eth_bad:
        fields = fr.parse_agg(data)
    if eth_bad or ip_bad or fields["type"] not in fr.ELEMENT_BYTES or fields["count"] > ELEMENTS:
        need = fr.MAX_BEATS
    else:
        size = fr.ELEMENT_BYTES[fields["type"]]
        need = -(-(offsets[2] + fr.AGG_BYTES + fields["count"] * size) // fr.BEAT_BYTES)
    if len(beats) > need:
        return OVERSIZE, None, None
    if eth_bad:
        return ETH, None, None
    if ip_bad:
        return IP, None, None

    ip, udp, agg, ipv6, vlan = offsets
    if not ipv6 and fr.ones_sum(data[ip:ip + 20]) != 0xFFFF:
        return IP_CSUM, None, None
    if ((data[udp + 2] << 8) | data[udp + 3]) != udp_port:
        return UDP_PORT, None, None

    size = fr.ELEMENT_BYTES.get(fields["type"], 4)
    body = fr.AGG_BYTES + fields["count"] * size
    udp_length = (data[udp + 4] << 8) | data[udp + 5]
    ip_length = (data[ip + 4] << 8 | data[ip + 5]) if ipv6 else (data[ip + 2] << 8 | data[ip + 3])
    lengths_ok = udp_length == 8 + body and len(data) == agg + body
    lengths_ok = lengths_ok and ip_length == (8 + body if ipv6 else 28 + body)
    if not lengths_ok:
        return LENGTH, None, None

    nack = bool(fields["flags"] & fr.FLAG_NACK)
    header_ok = fields["version"] == fr.VERSION and fields["type"] <= 4 and fields["op"] <= 3 \
        and fields["rank"] < 64 and (fields["count"] == 0 if nack else 1 <= fields["count"] <= ELEMENTS)
    if not header_ok:
        return HEADER, None, None

    checksum = (data[udp + 6] << 8) | data[udp + 7]
    if checksum == 0 and not ipv6:
        pass
    else:
        if checksum == 0:
            return UDP_CSUM, None, None
        if ipv6:
            pseudo = data[ip + 8:ip + 40] + (udp_length).to_bytes(4, "big") + b"\x00\x00\x00\x11"
        else:
            pseudo = data[ip + 12:ip + 20] + b"\x00\x11" + udp_length.to_bytes(2, "big")
        if fr.ones_sum(pseudo + data[udp:udp + udp_length]) != 0xFFFF:
            return UDP_CSUM, None, None

    # reply addressing
    fields["src_mac"] = int.from_bytes(data[6:12], "big")
    if ipv6:
        fields["src_ip"] = int.from_bytes(data[ip + 8:ip + 24], "big")
    else:
        fields["src_ip"] = int.from_bytes(data[ip + 12:ip + 16], "big")
    fields["src_port"] = (data[udp] << 8) | data[udp + 1]
    fields["payload"] = data[agg + fr.AGG_BYTES:]
    return 0, fields, data


# JOB ENTRIES


def decode_entry(shadow):
    def reg(name):
        return shadow[name]

    members = reg("SH_MEMBERS_HI") << 32 | reg("SH_MEMBERS_LO")
    fmt = reg("SH_FORMAT")
    timing = reg("SH_TIMING")
    parent = reg("SH_PARENT")
    encap = reg("SH_ENCAP")
    scale = timing & 0xFF
    return {
        "members": members,
        "base": reg("SH_SLOTS") & 0x7FF,
        "range": (reg("SH_SLOTS") >> 16) & 0x7FF,
        "in_type": fmt & 0xF,
        "op": (fmt >> 4) & 0xF,
        "out_type": (fmt >> 8) & 0xF,
        "count": (fmt >> 16) & 0x3FF,
        "out_port": (fmt >> 28) & 0x3,
        "inner": (fmt >> 31) & 1,
        "epoch": reg("SH_EPOCH") & 0xFFFF,
        "parent_epoch": reg("SH_EPOCH") >> 16,
        "scale": scale - 256 if scale & 0x80 else scale,
        "timeout": timing >> 16,
        "parent_tag": parent & 0xFFFF,
        "parent_rank": (parent >> 16) & 0x3F,
        "parent_port": (parent >> 24) & 0xFF,
        "group": reg("SH_GROUP") & 0xFFFF,
        "quantum": reg("SH_GROUP") >> 16,
        "ipv6": encap & 1,
        "vlan": (encap >> 1) & 1,
        "dscp": (encap >> 2) & 0x3F,
        "ttl": (encap >> 8) & 0xFF,
        "tci": encap >> 16,
        "grp_mac": (reg("SH_GRP_MAC_HI") & 0xFFFF) << 32 | reg("SH_GRP_MAC_LO"),
        "grp_ip": reg("SH_GRP_IP_0") << 96 | reg("SH_GRP_IP_1") << 64 | reg("SH_GRP_IP_2") << 32 | reg("SH_GRP_IP_3"),
        "grp_udp": reg("SH_GRP_UDP") & 0xFFFF,
        "par_mac": (reg("SH_PAR_MAC_HI") & 0xFFFF) << 32 | reg("SH_PAR_MAC_LO"),
        "par_ip": reg("SH_PAR_IP_0") << 96 | reg("SH_PAR_IP_1") << 64 | reg("SH_PAR_IP_2") << 32 | reg("SH_PAR_IP_3"),
        "par_udp": reg("SH_PAR_UDP") & 0xFFFF,
        "shadow": dict(shadow),
    }


def entry_valid(entry, slots, ports):
    if entry["range"] == 0 or entry["base"] + entry["range"] > slots:
        return False
    if entry["members"] == 0 or entry["count"] == 0 or entry["count"] > ELEMENTS:
        return False
    if entry["in_type"] > 4 or entry["out_type"] > 4 or entry["op"] > 3:
        return False
    if entry["op"] == fr.OP_EXACT and entry["in_type"] in (fr.TYPE_INT32, fr.TYPE_FIX32):
        return False
    if (entry["in_type"] == fr.TYPE_INT32) != (entry["out_type"] == fr.TYPE_INT32):
        return False
    if entry["out_type"] == fr.TYPE_FIX32 and entry["op"] != fr.OP_EXACT:
        return False
    return entry["out_port"] < ports


def alu_mode(entry):
    op = entry["op"]
    if op == fr.OP_EXACT:
        return lane_ref.ALU_XADD
    integer = entry["in_type"] == fr.TYPE_INT32
    if op == fr.OP_SUM:
        return lane_ref.ALU_IADD if integer else lane_ref.ALU_FADD
    if op == fr.OP_MIN:
        return lane_ref.ALU_IMIN if integer else lane_ref.ALU_FMIN
    return lane_ref.ALU_IMAX if integer else lane_ref.ALU_FMAX


# ARITHMETIC


def convert_in(elem_type, exact, scale, raw):
    """Element to accumulation value, (value, sat)."""
    return lane_ref.cvt_in(elem_type, exact, scale, raw)


def combine(mode, a, b):
    return lane_ref.alu(mode, a, b)


def group_value(mode, members, count):
    """Tree ((p0 + p1) + (p2 + p3)) per element; returns (values, sat)."""
    sat = 0

    def pair(x, y):
        nonlocal sat
        if x is None:
            return y
        if y is None:
            return x
        out = []
        for a, b in zip(x, y):
            value, flag = combine(mode, a, b)
            sat |= flag
            out.append(value)
        return out

    ports = [members.get(port) for port in range(4)]
    return pair(pair(ports[0], ports[1]), pair(ports[2], ports[3])), sat


def round_value(mode, groups, count):
    total = None
    sat = 0
    for group in groups:
        value, flag = group_value(mode, group["members"], count)
        sat |= flag
        if total is None:
            total = value
        else:
            merged = []
            for a, b in zip(total, value):
                out, flag = combine(mode, a, b)
                sat |= flag
                merged.append(out)
            total = merged
    return total, sat


def convert_out(entry, values, out_type):
    exact = entry["op"] == fr.OP_EXACT
    if out_type == fr.TYPE_FIX32 or out_type == fr.TYPE_INT32:
        return list(values)
    return [lane_ref.cvt_out(out_type, exact, entry["scale"], value) for value in values]


# MODEL


class Model:
    def __init__(self, ports=4, jobs=64, slots=1024, lanes=64, banks=4):
        self.ports = ports
        self.jobs = jobs
        self.slots = slots
        self.lanes = lanes
        self.banks = banks
        self.reset()

    def reset(self):
        self.regs = {name: 0 for name in rm.GLOBAL_REGS}
        self.regs["ID"] = rm.ID_VALUE
        self.regs["PARAMS"] = (self.ports & 0xF) | (self.banks & 0xF) << 4 | (self.lanes & 0xFF) << 8 \
            | (self.slots & 0xFFF) << 16
        self.table = [{"state": JOB_FREE, "entry": None, "prev": None, "pending": {}}
                      for _ in range(self.jobs)]
        self.slot = [None] * self.slots
        self.counters = [[[0, 0] for _ in rm.COUNTER_KINDS] for _ in range(self.jobs)]
        self.drops = [[0] * 11 for _ in range(self.ports)]
        self.egress = []
        self.cmd_results = []
        self.notes = []
        self.teardowns = []
        self.four_port_groups = 0
        # possible (event queue, TIMEOUT_LOST, INT_STATUS.TIMEOUT) triples
        self.timeout_states = {((), 0, 0)}
        self.timeout_closing = 0
        self.now = 0
        # With egress_held set the switch accepts no egress beat in the whole segment,
        # so the pool and the teardown discards can be counted without egress timing.
        self.egress_held = False
        self.replies = []
        self.reply_drops = [0, 0]
        self.irq_writes = []
        self.port_beats = [0] * self.ports
        self.peak = [[0, 0] for _ in range(self.ports)]
        self.line_errors = {}
        self.injections = []
        self.unpaired = []
        self.ecc_problems = []
        self.slot_touched = {}
        self.irq_history = [(0, 0)]
        self.problems = []
        # first beats of the partials seen at egress, by tag and sequence
        self.partial_starts = {}
        # first beats of every frame seen at egress, by compare key
        self.egress_starts = {}
        # (cycle, mask) of every change of the m_axis_tready holds, and (first, last) beat cycles of
        # the frames seen on each port
        self.holds = [(0, 0)]
        self.egress_spans = {}
        # (latest loss cycle, job) of stale frames that will surely be discarded, by port
        self.stale = {}
        # the earliest trigger at which each held port surely had every start place taken
        self.port_full = {}
        self.deciding = None
        self.decide_due = 0
        self.deferred = []
        self.drops_low = [[0] * 11 for _ in range(self.ports)]
        self.admission = -1

    # COUNTERS

    def count(self, job, kind, low=1, high=None):
        if job >= self.jobs:
            return
        index = rm.COUNTER_KINDS.index(kind)
        cell = self.counters[job][index]
        cell[1] += low if high is None else high
        if self.deciding is not None and low:
            # the decision's count is certain only once its decision is
            self.deferred.append((self.deciding, job, index, low))
        else:
            cell[0] += low

    def _settle_counts(self, cycle):
        """Counts of decisions that have surely been made by this cycle join the low bounds."""
        waiting = []
        for due, job, index, low in self.deferred:
            if due > cycle:
                waiting.append((due, job, index, low))
            elif job is None:
                self.drops_low[index[0]][index[1]] += low
            else:
                self.counters[job][index][0] += low
        self.deferred = waiting

    # REGISTERS

    def _shadow(self):
        return {name: self.regs[name] for name in rm.SHADOW_NAMES}

    def read_range(self, addr):
        """(low, high, resp) of a read; counters may be ranges."""
        addr &= 0xFFFC
        for name, offset in rm.GLOBAL_REGS.items():
            if offset == addr:
                if name in ("CMD", "TIMEOUT_POP"):
                    return 0, 0, 0
                if name.startswith("JOB_"):
                    value = self._job_bits(name)
                    return value, value, 0
                if name == "REPLY_DROPS":
                    return self.reply_drops[0] & 0xFFFFFFFF, self.reply_drops[1] & 0xFFFFFFFF, 0
                if name in ("TIMEOUT_EVENT", "TIMEOUT_LOST"):
                    choices = self.read_choices(addr)
                    return min(choices), max(choices), 0
                value = self.regs[name]
                return value, value, 0
        if rm.DROP_BASE <= addr < rm.DROP_BASE + rm.DROP_PORT_STRIDE * self.ports:
            port = (addr - rm.DROP_BASE) // rm.DROP_PORT_STRIDE
            field = (addr - rm.DROP_BASE) % rm.DROP_PORT_STRIDE
            if 4 <= field <= 40:
                low = self.drops_low[port][field // 4] & 0xFFFFFFFF
                return low, self.drops[port][field // 4] & 0xFFFFFFFF, 0
            if field == rm.PAYLOAD_PEAK:
                low, high = self.peak[port]
                return low, high, 0
        if rm.JOB_COUNTER_BASE <= addr < rm.JOB_COUNTER_BASE + rm.JOB_COUNTER_STRIDE * self.jobs:
            job = (addr - rm.JOB_COUNTER_BASE) // rm.JOB_COUNTER_STRIDE
            kind = (addr - rm.JOB_COUNTER_BASE) % rm.JOB_COUNTER_STRIDE // 4
            if kind < len(rm.COUNTER_KINDS):
                low, high = self.counters[job][kind]
                return low & 0xFFFFFFFF, high & 0xFFFFFFFF, 0
        return 0, 0, 2

    def _job_bits(self, name):
        state = JOB_LIVE if "LIVE" in name else JOB_DOWN
        first = 32 if name.endswith("HI") else 0
        value = 0
        for job in range(first, min(first + 32, self.jobs)):
            if self.table[job]["state"] == state:
                value |= 1 << (job - first)
        return value

    def write(self, cycle, addr, data, strb):
        resp = self._write(cycle, addr, data, strb)
        self._track_irq(cycle)
        return resp

    def _write(self, cycle, addr, data, strb):
        addr &= 0xFFFC
        mask = 0
        for byte in range(4):
            if strb >> byte & 1:
                mask |= 0xFF << (8 * byte)
        name = None
        for key, offset in rm.GLOBAL_REGS.items():
            if offset == addr:
                name = key
        if name is None:
            if rm.DROP_BASE <= addr < rm.DROP_BASE + rm.DROP_PORT_STRIDE * self.ports \
                    and (addr - rm.DROP_BASE) % rm.DROP_PORT_STRIDE in range(4, 44, 4):
                return 0
            if rm.DROP_BASE <= addr < rm.DROP_BASE + rm.DROP_PORT_STRIDE * self.ports \
                    and (addr - rm.DROP_BASE) % rm.DROP_PORT_STRIDE == rm.PAYLOAD_PEAK:
                # the peak restarts from the current occupancy, which is at most every beat received
                port = (addr - rm.DROP_BASE) // rm.DROP_PORT_STRIDE
                self.peak[port] = [0, self.port_beats[port]]
                return 0
            if rm.JOB_COUNTER_BASE <= addr < rm.JOB_COUNTER_BASE + rm.JOB_COUNTER_STRIDE * self.jobs \
                    and (addr - rm.JOB_COUNTER_BASE) % rm.JOB_COUNTER_STRIDE < 4 * len(rm.COUNTER_KINDS):
                return 0
            return 2
        if name == "CMD":
            self.command(cycle, data)
            return 0
        if name == "TIMEOUT_POP":
            self.timeout_states = {(queue[1:], lost, flag) for queue, lost, flag in self.timeout_states}
            return 0
        if name == "INT_STATUS":
            self.regs[name] &= ~(data & mask) & 0xFFFFFFFF
            if data & mask & rm.INT_TIMEOUT:
                self.timeout_states = {(queue, lost, 0) for queue, lost, _ in self.timeout_states}
            self.irq_writes.append((cycle, self.irq()))
            return 0
        if name in ("ID", "PARAMS", "CMD_STATUS", "ECC_CORRECTED", "ECC_UNCORRECTABLE", "REPLY_DROPS",
                    "TIMEOUT_EVENT", "TIMEOUT_LOST") or name.startswith("JOB_"):
            return 0
        mask &= rm.FIELD_MASKS.get(name, 0xFFFFFFFF)
        self.regs[name] = (self.regs[name] & ~mask | data & mask) & 0xFFFFFFFF
        if name == "INT_ENABLE":
            self.irq_writes.append((cycle, self.irq()))
        return 0

    def irq(self):
        return int((self.regs["INT_STATUS"] & self.regs["INT_ENABLE"]) != 0)

    def _track_irq(self, cycle):
        if self.irq() != self.irq_history[-1][1]:
            self.irq_history.append((cycle, self.irq()))

    # COMMANDS

    def _owned(self, exclude):
        owned = set()
        for job, row in enumerate(self.table):
            if job == exclude:
                continue
            if row["state"] != JOB_FREE:
                entry = row["entry"]
                owned.update(range(entry["base"], entry["base"] + entry["range"]))
            owned.update(row["pending"].keys())
        return owned

    def _release_pending(self, cycle):
        for job, row in enumerate(self.table):
            for slot, due in list(row["pending"].items()):
                if cycle >= due:
                    del row["pending"][slot]
                    self._lose_slot(job, slot, due)
                    if self.slot[slot] is not None and self.slot[slot]["job"] == job:
                        self._close_round(self.slot[slot], slot, due + UNIT_CYCLES)
                        self._free_held(self.slot[slot], cycle)
                        self.slot[slot] = None

    def command(self, cycle, data):
        self._release_pending(cycle)
        self.advance(cycle)
        opcode = data & 0x7
        job = (data >> 16) & 0x3F
        result = self._decide(cycle, opcode, job)
        self.regs["CMD_STATUS"] = (job << 16) | result
        self.regs["INT_STATUS"] |= rm.INT_CMD_DONE
        self.cmd_results.append((cycle, opcode, job, result))

    # TEARDOWN ENDS

    def _finish_teardown(self, job, cycle, seen):
        row = self.table[job]
        row["state"] = JOB_FREE
        row["pending"] = {}
        self.regs["INT_STATUS"] |= rm.INT_TEARDOWN_DONE
        for record in self.teardowns:
            if record["job"] == job and record["done"] is None:
                record.update(done=cycle, seen=seen)

    # TIMEOUTS

    def read_choices(self, addr):
        """Every value that a read of the timeout queue registers may return, or None."""
        addr &= 0xFFFC
        if addr in (rm.GLOBAL_REGS["TIMEOUT_EVENT"], rm.GLOBAL_REGS["TIMEOUT_LOST"]):
            return {timeout_value(addr, item) for item in self.timeout_states}
        return None

    def _timeout_bounds(self, acc, units):
        """First cycle in which the round may be reported, and the cycle after which it must be.

        The round's first contribution is decided between its tlast and its decision bound, so
        its starting unit is one of the two units that hold them.
        """
        early = (acc["opened"] // UNIT_CYCLES + units + 1) * UNIT_CYCLES
        late = (acc["opened_due"] // UNIT_CYCLES + units + 1) * UNIT_CYCLES
        return early, max(late, acc["opened"] + (units + 1) * UNIT_CYCLES) + TIMEOUT_SLACK

    def _report(self, job, slot, early, latest, optional):
        """Enter one report in every possible queue. A required report goes to the tail. An
        optional one may also be left out, or sit ahead of reports whose windows overlap its own."""
        states = set()
        for queue, lost, flag in self.timeout_states:
            if optional:
                states.add((queue, lost, flag))
            if len(queue) >= TIMEOUT_QUEUE:
                states.add((queue, lost + 1, 1))
                continue
            position = len(queue)
            while optional and position > 0 and queue[position - 1][3] >= early:
                position -= 1
            for index in range(position, len(queue) + 1):
                states.add((queue[:index] + ((job, slot, early, latest),) + queue[index:], lost, 1))
        if len(states) > TIMEOUT_STATES:
            self.problems.append(f"timeout reports have {len(states)} possible outcomes, more than the model follows")
            states = set(sorted(states)[:TIMEOUT_STATES])
        self.timeout_states = states
        if all(flag for _, _, flag in states):
            self.regs["INT_STATUS"] |= rm.INT_TIMEOUT

    def _close_round(self, state, slot, closed):
        """An open round completes, is abandoned or leaves with its slot, by cycle closed at the
        latest. The check sees only open rounds, so a round that has exceeded its TIMEOUT by then
        may have been reported or not."""
        acc = state.get("acc") if state is not None else None
        if acc is None or not acc["open"] or acc["reported"]:
            return
        row = self.table[state["job"]]
        if row["state"] != JOB_LIVE or row["entry"]["timeout"] == 0:
            return
        early, _ = self._timeout_bounds(acc, row["entry"]["timeout"])
        if closed < early:
            return
        acc["reported"] = True
        self.count(state["job"], "TIMEOUTS", 0, 1)
        self._report(state["job"], slot, early, closed, optional=True)
        self.timeout_closing = max(self.timeout_closing, closed)
        self.notes.append(f"slot {slot} closes by cycle {closed} after its round may have aged from cycle "
                          f"{early}, the timeout report is optional")

    def _aging(self, cycle):
        """Open rounds past their timeout window, and those inside it."""
        due, maybe = [], []
        for slot, state in enumerate(self.slot):
            if state is None or state["acc"] is None or not state["acc"]["open"] or state["acc"]["reported"]:
                continue
            row = self.table[state["job"]]
            if row["state"] != JOB_LIVE or row["entry"]["timeout"] == 0:
                continue
            early, required = self._timeout_bounds(state["acc"], row["entry"]["timeout"])
            if cycle > required:
                due.append((slot, state, early, required))
            elif cycle >= early:
                maybe.append((slot, state))
        return due, maybe

    def advance(self, cycle):
        """Close every teardown whose bound has passed and report rounds past their timeout."""
        self._settle_counts(cycle)
        self._settle_stale(cycle)
        for slot, state, early, required in self._aging(cycle)[0]:
            state["acc"]["reported"] = True
            self.count(state["job"], "TIMEOUTS")
            self._report(state["job"], slot, early, required, optional=False)
        self.now = cycle
        for job, row in enumerate(self.table):
            if row["state"] == JOB_DOWN and cycle > row["down_since"] + TEARDOWN_CYCLES:
                self._finish_teardown(job, row["down_since"] + TEARDOWN_CYCLES, seen=False)

    def uncertain(self, addr):
        """Bits of a register that may read either way while teardowns run."""
        down = [job for job, row in enumerate(self.table) if row["state"] == JOB_DOWN]
        addr &= 0xFFFC
        mask = 0
        if self._aging(self.now)[1] or self.now <= self.timeout_closing:
            if addr in (rm.GLOBAL_REGS["TIMEOUT_EVENT"], rm.GLOBAL_REGS["TIMEOUT_LOST"]):
                mask = 0xFFFFFFFF
            if addr == rm.GLOBAL_REGS["INT_STATUS"]:
                mask |= rm.INT_TIMEOUT
            if rm.JOB_COUNTER_BASE <= addr < rm.JOB_COUNTER_BASE + rm.JOB_COUNTER_STRIDE * self.jobs \
                    and (addr - rm.JOB_COUNTER_BASE) % rm.JOB_COUNTER_STRIDE == 4 * rm.COUNTER_KINDS.index("TIMEOUTS"):
                mask = 0xFFFFFFFF
        for job in down:
            if addr == rm.GLOBAL_REGS["JOB_DOWN_LO"] and job < 32:
                mask |= 1 << job
            if addr == rm.GLOBAL_REGS["JOB_DOWN_HI"] and job >= 32:
                mask |= 1 << (job - 32)
        if down and addr == rm.GLOBAL_REGS["INT_STATUS"]:
            mask |= rm.INT_TEARDOWN_DONE
        if addr == rm.GLOBAL_REGS["INT_STATUS"] and self.reply_drops[0] == 0 < self.reply_drops[1]:
            mask |= rm.INT_REPLY_DROP
        if addr == rm.GLOBAL_REGS["INT_STATUS"] and len({flag for _, _, flag in self.timeout_states}) > 1:
            mask |= rm.INT_TIMEOUT
        return mask

    def observe(self, cycle, addr, data):
        """A read that shows a teardown has ended ends it in the model too. A read of the timeout
        registers outside every report window keeps only the outcomes that agree with it."""
        addr &= 0xFFFC
        if not (self._aging(self.now)[1] or self.now <= self.timeout_closing):
            self._observe_timeouts(addr, data)
        for job, row in enumerate(self.table):
            if row["state"] != JOB_DOWN:
                continue
            if (addr == rm.GLOBAL_REGS["JOB_DOWN_LO"] and job < 32 and not data >> job & 1) \
                    or (addr == rm.GLOBAL_REGS["JOB_DOWN_HI"] and job >= 32 and not data >> (job - 32) & 1):
                self._finish_teardown(job, cycle, seen=True)

    def _observe_timeouts(self, addr, data):
        if addr == rm.GLOBAL_REGS["INT_STATUS"]:
            seen = 1 if data & rm.INT_TIMEOUT else 0
            kept = {item for item in self.timeout_states if item[2] == seen}
        elif addr in (rm.GLOBAL_REGS["TIMEOUT_EVENT"], rm.GLOBAL_REGS["TIMEOUT_LOST"]):
            kept = {item for item in self.timeout_states if timeout_value(addr, item) == data}
        else:
            return
        if not kept:
            return
        self.timeout_states = kept
        if all(flag for _, _, flag in kept):
            self.regs["INT_STATUS"] |= rm.INT_TIMEOUT
        elif not any(flag for _, _, flag in kept):
            self.regs["INT_STATUS"] &= ~rm.INT_TIMEOUT

    def _decide(self, cycle, opcode, job):
        if opcode not in (rm.CMD_CREATE, rm.CMD_MODIFY, rm.CMD_TEARDOWN, rm.CMD_LOAD) or job >= self.jobs:
            return rm.RES_BAD_CMD
        row = self.table[job]
        if opcode == rm.CMD_LOAD:
            if row["entry"] is not None:
                for name, value in row["entry"]["shadow"].items():
                    self.regs[name] = value
                self.regs["SH_EPOCH"] = row["entry"]["epoch"] | row["entry"]["parent_epoch"] << 16
            else:
                for name in rm.SHADOW_NAMES:
                    self.regs[name] = 0
            return rm.RES_OK
        if opcode == rm.CMD_TEARDOWN:
            if row["state"] != JOB_LIVE:
                return rm.RES_NO_JOB
            for slot in range(self.slots):
                if self.slot[slot] is not None and self.slot[slot]["job"] == job:
                    self._close_round(self.slot[slot], slot, cycle + TEARDOWN_CYCLES)
                    self._free_held(self.slot[slot], cycle)
                    self.slot[slot] = None
            if self.egress_held:
                self._discard_held(job)
            else:
                self._discard_waiting(job, cycle)
            row["state"] = JOB_DOWN
            row["down_since"] = cycle
            self.teardowns.append({"job": job, "command": cycle, "done": None, "seen": False})
            return rm.RES_OK
        entry = decode_entry(self._shadow())
        if opcode == rm.CMD_CREATE:
            if row["state"] != JOB_FREE:
                return rm.RES_EXISTS
            if not entry_valid(entry, self.slots, self.ports):
                return rm.RES_CONFIG
            if self._owned(job) & set(range(entry["base"], entry["base"] + entry["range"])):
                return rm.RES_OVERLAP
            row.update(state=JOB_LIVE, entry=entry, prev=(entry["base"], entry["range"]))
            # Every decision that the model has made for the job so far was made before the
            # commit, so the clear removes it, however late its count would arrive.
            for kind in range(len(rm.COUNTER_KINDS)):
                self.counters[job][kind] = [0, 0]
            self.deferred = [item for item in self.deferred if item[1] != job]
            self.stale = {port: [record for record in records if record[1] != job]
                          for port, records in self.stale.items()}
            return rm.RES_OK
        # modify
        if row["state"] != JOB_LIVE:
            return rm.RES_NO_JOB
        if not entry_valid(entry, self.slots, self.ports):
            return rm.RES_CONFIG
        old = row["entry"]
        if not serial_newer(entry["epoch"], old["epoch"], 16):
            return rm.RES_EPOCH
        self._release_pending(cycle)
        changed = (entry["base"], entry["range"]) != (old["base"], old["range"])
        if changed and row["pending"]:
            return rm.RES_PENDING
        if self._owned(job) & set(range(entry["base"], entry["base"] + entry["range"])):
            return rm.RES_OVERLAP
        new_slots = set(range(entry["base"], entry["base"] + entry["range"]))
        due = cycle + UNIT_CYCLES * max(entry["timeout"], 1)
        for slot in range(old["base"], old["base"] + old["range"]):
            if slot not in new_slots:
                row["pending"][slot] = due
        entry["prev_epoch"] = old["epoch"]
        row.update(entry=entry, prev=(old["base"], old["range"]))
        self._discard_resized(job, old, entry, cycle)
        return rm.RES_OK

    # DECISIONS

    def _slot_of(self, row, fields):
        entry = row["entry"]
        epoch = fields["epoch"]
        base, size = entry["base"], entry["range"]
        if "prev_epoch" in entry and epoch == entry["prev_epoch"] and epoch != entry["epoch"]:
            base, size = row["prev"]
        return base + fields["seq"] % size

    def frame(self, cycle, port, tuser, beats):
        """Decide one frame whose tlast was accepted in cycle."""
        self._release_pending(cycle)
        self.advance(cycle)
        reason, fields, data = check_frame(beats, self.regs["CTRL"] & 1, self.regs["UDP_PORT"] & 0xFFFF)
        self.port_beats[port] += len(beats)
        self.peak[port][1] = max(self.peak[port][1], self.port_beats[port])
        self.decide_due = max(cycle + DECIDE_CYCLES, self.decide_due + 1)
        self.admission = max(cycle, self.admission + 1)
        if reason:
            self.drops[port][reason] += 1
            self.deferred.append((self.decide_due, None, (port, reason), 1))
            return ("drop", reason)
        if fields["payload"]:
            self.peak[port][0] = max(self.peak[port][0], 1)
        fields["port"] = port
        fields["tuser"] = tuser & 0xFF
        fields["cycle"] = cycle
        self.deciding = self.decide_due
        try:
            decision = self._decide_frame(cycle, fields)
        finally:
            self.deciding = None
        if decision[0] == "row" and decision[1] in (1, 2, 5, 10, 12) and fields["job"] < self.jobs \
                and self.table[fields["job"]]["state"] == JOB_LIVE:
            entry = self.table[fields["job"]]["entry"]
            epoch = entry["epoch"] if decision[1] in (1, 2) else fields["epoch"]
            self.slot_touched[self._slot_of(self.table[fields["job"]], {"epoch": epoch, "seq": fields["seq"]})] = cycle
        self._track_irq(cycle)
        return decision

    def _held_matches(self, state, fields):
        return state is not None and state["job"] == fields["job"] and state["held"] is not None \
            and state["held"]["epoch"] == fields["epoch"] and state["held"]["seq"] == fields["seq"]

    def _decide_frame(self, cycle, fields):
        job = fields["job"]
        flags = fields["flags"]
        row = self.table[job] if job < self.jobs else None
        live = row is not None and row["state"] == JOB_LIVE
        entry = row["entry"] if live else None

        # row 1
        if flags & fr.FLAG_NACK:
            if live and entry["inner"]:
                state = self.slot[self._slot_of(row, {"epoch": entry["epoch"], "seq": fields["seq"]})]
                if state is not None and state["job"] == job and state["held"] is not None \
                        and state["held"]["seq"] == fields["seq"] and state["held"]["state"] == HELD_PARTIAL_SENT:
                    self._parent_nack(state, entry, fields, cycle)
                    return ("row", 1)
            self.count(job, "DROPS")
            return ("row", 1)

        # row 2
        if flags & fr.FLAG_RESULT:
            if live and entry["inner"]:
                slot = self._slot_of(row, {"epoch": entry["epoch"], "seq": fields["seq"]})
                state = self.slot[slot]
                if state is not None and state["job"] == job and state["held"] is not None \
                        and state["held"]["seq"] == fields["seq"] \
                        and state["held"]["state"] == HELD_PARTIAL_SENT \
                        and fields["count"] == state["held"]["format"]["count"] and cycle > state["held"]["ready"]:
                    if not self._surely_ready(state["held"], job, fields["seq"], cycle):
                        self.problems.append(f"cycle {cycle}: a parent result for job {job} sequence "
                                             f"{fields['seq']} meets a round that may not be result-ready, "
                                             "so whether it is taken is not predictable")
                    self._overwrite(state, entry, fields, cycle)
                    self.count(job, "FRAMES")
                    return ("row", 2)
            self.count(job, "DROPS")
            return ("row", 2)

        # row 3
        if not live:
            self.count(job, "NACKS")
            self._send_nack(fields, fr.NACK_NO_JOB, fields["epoch"])
            return ("row", 3)

        # row 4
        if serial_newer(fields["epoch"], entry["epoch"], 16):
            self.count(job, "DROPS")
            return ("row", 4)

        slot = self._slot_of(row, fields)
        state = self.slot[slot]

        # rows 5 and 6
        if self._held_matches(state, fields):
            held = state["held"]
            if self._admitted(cycle) > held["admitted"] + READY_WINDOW:
                self._replay(state, entry, fields, optional=False)
                self.count(job, "REPLAYS")
                return ("row", 5)
            if cycle <= held["ready"]:
                self.count(job, "DUPLICATES")
                return ("row", 6)
            self._replay(state, entry, fields, optional=True)
            self.count(job, "REPLAYS", 0, 1)
            self.count(job, "DUPLICATES", 0, 1)
            self.notes.append(f"cycle {cycle}: frame meets a round completed at {held['ready']}, replay optional")
            return ("row", 5)

        # row 7
        if serial_newer(entry["epoch"], fields["epoch"], 16):
            self.count(job, "NACKS")
            if state is not None and state["job"] == job and state["held"] is not None \
                    and serial_newer(state["held"]["seq"], fields["seq"], 32):
                self._send_nack(fields, fr.NACK_RESULT_LOST, fields["epoch"])
            else:
                self._send_nack(fields, fr.NACK_STALE_EPOCH, entry["epoch"])
            return ("row", 7)

        # row 8
        type_ok = fields["type"] == entry["in_type"] or (
            entry["op"] == fr.OP_EXACT and fields["type"] == fr.TYPE_FIX32)
        if not (entry["members"] >> fields["rank"] & 1) or not type_ok or fields["op"] != entry["op"] \
                or fields["count"] != entry["count"]:
            self.count(job, "DROPS")
            return ("row", 8)

        acc = state["acc"] if state is not None and state["job"] == job else None
        if acc is not None and acc["open"] and acc["epoch"] == fields["epoch"] and acc["seq"] == fields["seq"]:
            # row 9
            if acc["bitmap"] >> fields["rank"] & 1:
                self.count(job, "DUPLICATES")
                return ("row", 9)
            # row 10
            self._accumulate(state, entry, fields, cycle, start=False)
            self.count(job, "FRAMES")
            return ("row", 10)

        # row 11
        if acc is not None and acc["open"] and acc["epoch"] == fields["epoch"]:
            self.count(job, "DROPS")
            return ("row", 11)
        if state is not None and state["job"] == job:
            newest = None
            if acc is not None and acc["epoch"] == fields["epoch"]:
                newest = acc["seq"]
            held = state["held"]
            if held is not None and held["epoch"] == fields["epoch"]:
                if newest is None or serial_newer(held["seq"], newest, 32):
                    newest = held["seq"]
            if newest is not None and not serial_newer(fields["seq"], newest, 32):
                self.count(job, "DROPS")
                return ("row", 11)

        # row 12
        self._close_round(state, slot, self.decide_due)
        if state is None or state["job"] != job:
            if state is not None:
                self._free_held(state, cycle)
            state = {"job": job, "acc": None, "held": None}
            self.slot[slot] = state
        state["slot"] = slot
        self._accumulate(state, entry, fields, cycle, start=True)
        self.count(job, "FRAMES")
        return ("row", 12)

    # ACCUMULATION

    def _elements(self, entry, fields):
        exact = entry["op"] == fr.OP_EXACT
        raw = fr.unpack_elements(fields["type"], fields["payload"], fields["count"])
        values = []
        sat = 0
        for element in raw:
            value, flag = convert_in(fields["type"], exact, entry["scale"], element)
            values.append(value)
            sat |= flag
        return values, sat

    def _accumulate(self, state, entry, fields, cycle, start):
        values, sat = self._elements(entry, fields)
        window = cycle // WINDOW
        port = fields["port"]
        if start:
            opened_due = self.decide_due if self.deciding is not None else cycle
            state["acc"] = {"open": True, "opened": cycle, "opened_due": opened_due, "reported": False,
                            "epoch": fields["epoch"],
                            "seq": fields["seq"], "bitmap": 0,
                            "count": 0, "groups": [], "sat": 0, "trigger": cycle, "error": 0}
            state["acc_label"] = 1 - state["held_label"] if state.get("held") is not None else 0
        acc = state["acc"]
        acc["bitmap"] |= 1 << fields["rank"]
        acc["count"] += 1
        acc["sat"] |= sat | (1 if fields["flags"] & fr.FLAG_SAT else 0)
        acc["error"] |= 1 if fields["flags"] & fr.FLAG_ERROR else 0
        acc["trigger"] = cycle
        groups = acc["groups"]
        if groups and groups[-1]["window"] == window and port not in groups[-1]["members"]:
            groups[-1]["members"][port] = values
        else:
            groups.append({"window": window, "members": {port: values}})
            self._group_lines(state, entry, cycle, start)
        if len(groups[-1]["members"]) == 4:
            self.four_port_groups += 1
        if acc["count"] == popcount(entry["members"]):
            self._complete(state, entry, cycle)

    def _complete(self, state, entry, cycle):
        acc = state["acc"]
        value, sat = round_value(alu_mode(entry), acc["groups"], entry["count"])
        self._close_round(state, state["slot"], self.decide_due if self.deciding is not None else cycle)
        acc["open"] = False
        self._supersede(state, cycle)
        self._free_held(state, cycle)
        state["held"] = {"epoch": acc["epoch"], "seq": acc["seq"], "values": value,
                         "sat": acc["sat"] | sat, "error": acc.get("error", 0), "ready": cycle, "completed": cycle,
                         "admitted": self._admitted(cycle), "format": round_format(entry),
                         "state": HELD_PARTIAL_SENT if entry["inner"] else HELD_DONE}
        state["held_label"] = state["acc_label"]
        if entry["inner"]:
            self._send_partial(state, entry, cycle, kind="partial")
        else:
            self._send_result(state, entry, cycle)
        self._count_result(state["job"])

    def _parent_nack(self, state, entry, fields, cycle):
        """Row 1 on a partial-sent round. The parent epoch is stored in every case. A round that
        is result-ready has its partial resent up, and one that is not only counts a drop, because
        its partial is still to be sent and will carry the new epoch."""
        held = state["held"]
        entry["parent_epoch"] = fields["epoch"]
        if cycle - held["completed"] <= REPLY_RACE:
            self._retag_partials(state, entry, cycle, certain=cycle <= held["ready"])
        if cycle <= held["ready"]:
            self.count(state["job"], "DROPS")
            return
        window = not self._surely_ready(held, state["job"], fields["seq"], cycle)
        if window:
            self.count(state["job"], "DROPS", 0, 1)
            self.count(state["job"], "REPLAYS", 0, 1)
            self.notes.append(f"cycle {cycle}: parent NACK meets a round completed at {held['ready']}, "
                              "resend-up optional")
        else:
            self.count(state["job"], "REPLAYS")
        read_error = self._read_held(state, entry, cycle, window)
        self._send_partial(state, entry, cycle, kind="resend-up", read_error=read_error)
        self.egress[-1]["optional"] = window
        held.setdefault("replies", []).append((cycle, self.egress[-1]))

    def _admitted(self, cycle):
        return self.admission if self.deciding is not None else cycle

    def _surely_ready(self, held, tag, seq, cycle):
        """A round is surely result-ready a window after it completed, or once one of its partials
        has been seen to start, because a partial is sent only when its round is result-ready."""
        if self._admitted(cycle) > held["admitted"] + READY_WINDOW:
            return True
        return any(held["ready"] < start < cycle for start in self.partial_starts.get((tag, seq), []))

    def _retag_partials(self, state, entry, cycle, certain):
        """The round's partial, still waiting, is built with the parent epoch just stored. When
        the partial may already have been built, either epoch is accepted."""
        for item in held_partials(self.egress, state, cycle):
            renewed = with_epoch(item["bytes"], entry["parent_epoch"])
            if certain:
                item["bytes"] = renewed
            else:
                item.setdefault("alternates", []).append(renewed)

    def _overwrite(self, state, entry, fields, cycle):
        held = state["held"]
        values, sat = self._elements(held["format"], fields)
        self._drop_resend_ups(state, cycle)
        self._drop_partial(state, cycle)
        held["values"] = values
        held["sat"] = sat | (1 if fields["flags"] & fr.FLAG_SAT else 0)
        held["error"] = 1 if fields["flags"] & fr.FLAG_ERROR else 0
        held["state"] = HELD_DONE
        held["ready"] = cycle
        held["admitted"] = self._admitted(cycle)
        self._write_lines(state, state["held_label"], held["format"])
        self._send_result(state, entry, cycle)
        self._count_result(state["job"])

    # ACCUMULATOR ERRORS
    # Errors are kept per slot, line and copy label. Label 0 is the copy of the slot's
    # first round, which the block may place in either copy, so an injection is taken
    # only as a pair that hits both copies of a line alike.

    def inject(self, cycle, bank, row, bits):
        self.advance(cycle)
        lines = ELEMENTS // self.lanes
        address = row * self.banks + bank
        record = {"cycle": cycle, "slot": address // (2 * lines), "copy": address // lines % 2,
                  "line": address % lines, "bits": frozenset(bits)}
        self.injections.append(record)
        touched = self.slot_touched.get(record["slot"])
        if touched is not None and cycle - touched < ECC_QUIET:
            self.ecc_problems.append(f"cycle {cycle}: injection into slot {record['slot']} only "
                                     f"{cycle - touched} cycles after a frame used it")
        for other in self.unpaired:
            if all(other[key] == record[key] for key in ("cycle", "slot", "line", "bits")) \
                    and other["copy"] != record["copy"]:
                self.unpaired.remove(other)
                for label in (0, 1):
                    key = (record["slot"], label, record["line"])
                    self.line_errors[key] = self.line_errors.get(key, frozenset()) ^ record["bits"]
                return
        self.unpaired.append(record)

    def _lines(self, entry):
        return -(-entry["count"] // self.lanes)

    def _read_lines(self, state, label, entry, cycle):
        """Read every line of a copy; returns (corrected, uncorrectable) line counts."""
        for record in self.unpaired:
            if record["slot"] == state["slot"]:
                self.ecc_problems.append(f"cycle {cycle}: slot {record['slot']} read with an injection into one "
                                         "copy only, whose round is not predictable")
        corrected = uncorrectable = 0
        for line in range(self._lines(entry)):
            bits = self.line_errors.get((state["slot"], label, line), frozenset())
            low = [bit for bit in bits if bit < ECC_WORD_BITS]
            if len(bits) > 2 or (len(bits) == 2 and len(low) != 2):
                self.ecc_problems.append(f"cycle {cycle}: slot {state['slot']} line {line} holds bits "
                                         f"{sorted(bits)}, not one error or two in word 0")
            if len(low) >= 2:
                uncorrectable += 1
            elif bits:
                corrected += 1
        self.regs["ECC_CORRECTED"] = (self.regs["ECC_CORRECTED"] + corrected) & 0xFFFFFFFF
        self.regs["ECC_UNCORRECTABLE"] = (self.regs["ECC_UNCORRECTABLE"] + uncorrectable) & 0xFFFFFFFF
        if corrected:
            self.regs["INT_STATUS"] |= rm.INT_ECC_CORRECTED
        if uncorrectable:
            self.regs["INT_STATUS"] |= rm.INT_ECC_UNCORRECTABLE
        return corrected, uncorrectable

    def _write_lines(self, state, label, entry):
        for line in range(self._lines(entry)):
            self.line_errors.pop((state["slot"], label, line), None)

    def _group_lines(self, state, entry, cycle, first):
        """A group reads its lines unless it is the round's first, then writes them."""
        label = state["acc_label"]
        if not first and self._read_lines(state, label, entry, cycle)[1]:
            state["acc"]["error"] = 1
        self._write_lines(state, label, entry)

    def _read_held(self, state, entry, cycle, optional):
        """A replay or resend-up reads the lines that the held round's own count covers."""
        if state.get("held_label") is None:
            return 0
        if optional and any(key[0] == state["slot"] for key in self.line_errors):
            self.ecc_problems.append(f"cycle {cycle}: a replay that may or may not be sent reads slot "
                                     f"{state['slot']}, which holds an injected error")
        return 1 if self._read_lines(state, state["held_label"], state["held"]["format"], cycle)[1] else 0

    # EGRESS

    def _source(self, ipv6):
        if ipv6:
            return (self.regs["IPV6_0"] << 96 | self.regs["IPV6_1"] << 64 | self.regs["IPV6_2"] << 32
                    | self.regs["IPV6_3"])
        return self.regs["IPV4"]

    def _mac(self):
        return (self.regs["MAC_HI"] & 0xFFFF) << 32 | self.regs["MAC_LO"]

    def _flags(self, held, read_error=0):
        return (fr.FLAG_SAT if held["sat"] else 0) | (fr.FLAG_ERROR if held["error"] or read_error else 0)

    def _payload(self, held, out_type):
        out = convert_out(held["format"], held["values"], out_type)
        return fr.pack_elements(out_type, out)

    def _template_frame(self, entry, dst_mac, dst_ip, dst_udp, body):
        return fr.build(dst_mac, self._mac(), entry["tci"] if entry["vlan"] else None, entry["ipv6"],
                        self._source(entry["ipv6"]), dst_ip, self.regs["UDP_PORT"] & 0xFFFF, dst_udp, body,
                        dscp=entry["dscp"], ttl=entry["ttl"])

    def _reply_frame(self, fields, body):
        return fr.build(fields["src_mac"], self._mac(), fields["vlan"], fields["ipv6"],
                        self._source(fields["ipv6"]), fields["src_ip"], self.regs["UDP_PORT"] & 0xFFFF,
                        fields["src_port"], body)

    def _emit(self, kind, port, tuser, frame, trigger=None, optional=False):
        admitted = self.admission if self.deciding is not None and trigger is not None else trigger
        self.egress.append({"kind": kind, "port": port, "tuser": tuser, "bytes": frame,
                            "trigger": trigger, "admitted": admitted, "optional": optional})
        if self.egress_held and kind in ("replay", "resend-up", "nack"):
            self._pool_reply(self.egress[-1])

    # HELD EGRESS

    def _count_result(self, job):
        """RESULTS counts frames sent, which a held port may not have done by a read."""
        self.count(job, "RESULTS", 0 if self.egress_held else 1, 1)

    def _pool_reply(self, item):
        """A reply on held egress is dropped for a full pool unless up to four frames of each
        port in use have left the pool, so the drop count is a range."""
        self.replies.append(item)
        waiting = len(self.replies)
        ports = {reply["port"] for reply in self.replies}
        self.reply_drops[1] += waiting > REPLY_POOL
        self.reply_drops[0] += waiting > REPLY_POOL + STARTED_PER_PORT * len(ports)
        if waiting > REPLY_POOL:
            item["optional"] = True
        if self.reply_drops[0]:
            self.regs["INT_STATUS"] |= rm.INT_REPLY_DROP

    def _discard_held(self, job):
        """A teardown on held egress discards the job's waiting frames except those a port has
        already started."""
        mine = [item for item in self.egress if item["kind"] in ("result", "partial", "replay", "resend-up")
                and not item.get("discarded") and fr.parse_agg(item["bytes"])["job"] == job]
        ports = {item["port"] for item in mine}
        for item in mine:
            item["discarded"] = True
            item["optional"] = True
        self.count(job, "DISCARDS", max(0, len(mine) - STARTED_PER_PORT * len(ports)), len(mine))
        self.replies = [item for item in self.replies if item not in mine]

    def _discard_waiting(self, job, cycle):
        """A teardown discards the job's results and partials that have not started, so one whose
        round completed recently becomes optional, and RESULTS and DISCARDS become ranges."""
        for item in self.egress:
            if item.get("job") != job or item["kind"] not in ("result", "partial") or item.get("discardable"):
                continue
            if cycle - item["trigger"] > REPLY_RACE:
                continue
            item["optional"] = True
            item["discardable"] = True
            self.count(job, "DISCARDS", 0, 1)
            self._uncount(job, "RESULTS")
            self.notes.append(f"cycle {cycle}: teardown {cycle - item['trigger']} cycles after a {item['kind']} "
                              "was due, the frame is optional")

    def _discard_resized(self, job, old, new, cycle):
        """A commit that changes the length of a waiting frame of the job makes the frame fail
        its build-start check. A frame not seen to start by the command cycle may still have
        started before the commit, up to the 16 started frames of its port, and is then sent
        as it was. Such a frame becomes optional and DISCARDS a range."""
        resized = {}
        for item in self.egress:
            if item.get("job") != job or item["kind"] not in ("result", "partial", "replay", "resend-up"):
                continue
            if item.get("discardable") or item["trigger"] is None or item["trigger"] > cycle:
                continue
            if frame_length(item, new) == frame_length(item, old):
                continue
            key = compare_key(item["port"], item["tuser"], item["bytes"])
            if any(first <= cycle for first in self.egress_starts.get(key, [])):
                continue
            item["optional"] = True
            item["discardable"] = True
            if item["kind"] in ("result", "partial"):
                self._uncount(job, "RESULTS")
            resized.setdefault(item["port"], []).append(item)
        for port, items in sorted(resized.items()):
            self.count(job, "DISCARDS", max(0, len(items) - STARTED_PER_PORT), len(items))
            self.notes.append(f"cycle {cycle}: commit changes the length of {len(items)} waiting frames of job "
                              f"{job} on port {port}, each discarded unless it had started")

    def _uncount(self, job, kind):
        """Lowers the certain count of an event that may not happen after all."""
        index = rm.COUNTER_KINDS.index(kind)
        for position, (due, other, counted, low) in enumerate(self.deferred):
            if other == job and counted == index and low > 0:
                self.deferred[position] = (due, other, counted, low - 1)
                return
        cell = self.counters[job][index]
        cell[0] = max(0, cell[0] - 1)

    # NEWER ROUND OF A SLOT

    def _supersede(self, state, cycle):
        """A newer round of the slot completes, so the older round's result or partial, if it
        still waits, gives its place to the new frame and is discarded. One seen to start by now
        is kept. One that surely had not started is dropped from the predictions and counted in
        DISCARDS once its port has drained. Any other may have started and is optional."""
        held = state.get("held")
        if held is None:
            return
        job = state["job"]
        for item in held.get("frames", []):
            if item.get("discardable") or item.get("discarded"):
                continue
            key = compare_key(item["port"], item["tuser"], item["bytes"])
            if any(first <= cycle for first in self.egress_starts.get(key, [])):
                continue
            item["optional"] = True
            item["discardable"] = True
            item["discarded"] = True
            self._uncount(job, "RESULTS")
            self.count(job, "DISCARDS", 0, 1)
            if self._surely_unstarted(item, cycle):
                self._forget(item)
                self.counters[job][rm.COUNTER_KINDS.index("RESULTS")][1] -= 1
                self.stale.setdefault(item["port"], []).append((cycle, job))
        held["frames"] = []

    def _forget(self, item):
        """Removes a prediction, searching from the newest, where a superseded frame sits."""
        for index in range(len(self.egress) - 1, -1, -1):
            if self.egress[index] is item:
                del self.egress[index]
                return

    # SLOT LOSS

    def _lose_slot(self, job, slot, due):
        """The job's results and partials of the slot that have not started are never sent. The
        slot is released between due and one unit later. A frame seen to start by due is kept. One
        that surely had not started is dropped from the predictions, so that a copy seen later
        fails, and it is counted in DISCARDS once its port has drained. Any other may have started
        and is optional."""
        lost = due + UNIT_CYCLES
        for item in list(self.egress):
            if item.get("job") != job or item.get("slot") != slot or item["kind"] not in ("result", "partial") \
                    or item.get("discardable") or item.get("discarded"):
                continue
            key = compare_key(item["port"], item["tuser"], item["bytes"])
            if any(first <= due for first in self.egress_starts.get(key, [])):
                continue
            item["optional"] = True
            item["discardable"] = True
            item["discarded"] = True
            self._uncount(job, "RESULTS")
            if self._surely_unstarted(item, lost):
                self.egress.remove(item)
                self.counters[job][rm.COUNTER_KINDS.index("RESULTS")][1] -= 1
                self.count(job, "DISCARDS", 0, 1)
                self.stale.setdefault(item["port"], []).append((lost, job))
                self.notes.append(f"job {job} lost slot {slot} by cycle {lost} with its {item['kind']} of cycle "
                                  f"{item['trigger']} unstarted on port {item['port']}, which never sends it")
            else:
                self.count(job, "DISCARDS", 0, 1)
                self.notes.append(f"job {job} lost slot {slot} by cycle {lost}, its {item['kind']} of cycle "
                                  f"{item['trigger']} may have started and is optional")

    def _held_since(self, port, start, end):
        """Cycle from which port has been held without a break through start to end, or None."""
        since = None
        for cycle, mask in self.holds:
            if cycle > end:
                break
            if not mask >> port & 1:
                since = None
            elif since is None:
                since = cycle
        return since if since is not None and since <= start else None

    def _surely_unstarted(self, item, lost):
        """A held port starts at most 16 frames. When 16 frames that are sent in the end were
        waiting on it from more than REPLY_RACE cycles before the item, they have taken every
        place, and the item cannot start before the port is released. Started frames leave
        only when sent, so the places stay taken for as long as the hold lasts, even after the
        frames ahead have become optional."""
        port = item["port"]
        since = self._held_since(port, item["trigger"], lost)
        if since is None:
            return False
        full = self.port_full.get(port)
        if full is not None and since <= full <= item["trigger"]:
            return True
        ahead = 0
        for other in self.egress:
            if other is not item and other["port"] == port and not other["optional"] \
                    and other["trigger"] is not None and since <= other["trigger"] <= item["trigger"] - REPLY_RACE:
                ahead += 1
                if ahead >= STARTED_PER_PORT:
                    if full is None or full < since or item["trigger"] < full:
                        self.port_full[port] = item["trigger"]
                    return True
        return False

    def _settle_stale(self, cycle):
        for port, records in self.stale.items():
            if not records or not self._drained(port, float("-inf"), cycle):
                continue
            waiting = []
            for lost, job in records:
                if cycle - DRAIN_QUIET >= lost:
                    self.counters[job][rm.COUNTER_KINDS.index("DISCARDS")][0] += 1
                else:
                    waiting.append((lost, job))
            self.stale[port] = waiting

    def _drained(self, port, after, cycle):
        start = cycle - DRAIN_QUIET
        if start < after:
            return False
        held = 0
        for change, mask in self.holds:
            if change > cycle:
                break
            if change <= start:
                held = mask >> port & 1
            elif mask >> port & 1:
                return False
        if held:
            return False
        return not any(first <= cycle and last >= start for first, last in self.egress_spans.get(port, []))

    def _send_result(self, state, entry, cycle):
        held = state["held"]
        form = held["format"]
        header = fr.agg_header(fr.FLAG_RESULT | self._flags(held), state["job"], held["epoch"], 0,
                               form["out_type"], form["op"], held["seq"], form["count"])
        frame = self._template_frame(entry, entry["grp_mac"], entry["grp_ip"], entry["grp_udp"],
                                     header + self._payload(held, form["out_type"]))
        self._emit("result", entry["out_port"], 1 << 24 | entry["group"] << 8, frame, trigger=cycle)
        self.egress[-1]["job"] = state["job"]
        self.egress[-1]["slot"] = state["slot"]
        self.egress[-1]["format"] = form
        held.setdefault("frames", []).append(self.egress[-1])

    def _send_partial(self, state, entry, cycle, kind, read_error=0):
        held = state["held"]
        form = held["format"]
        out_type = fr.TYPE_FIX32 if form["op"] == fr.OP_EXACT else form["out_type"]
        header = fr.agg_header(fr.FLAG_PARTIAL | self._flags(held, read_error), entry["parent_tag"],
                               entry["parent_epoch"],
                               entry["parent_rank"], out_type, form["op"], held["seq"], form["count"])
        frame = self._template_frame(entry, entry["par_mac"], entry["par_ip"], entry["par_udp"],
                                     header + self._payload(held, out_type))
        self._emit(kind, entry["out_port"], entry["parent_port"], frame, trigger=cycle)
        self.egress[-1]["slot"] = state["slot"]
        self.egress[-1]["job"] = state["job"]
        self.egress[-1]["format"] = form
        if kind == "partial":
            held.setdefault("frames", []).append(self.egress[-1])

    def _replay(self, state, entry, fields, optional):
        held = state["held"]
        read_error = self._read_held(state, entry, fields["cycle"], optional)
        if held["state"] == HELD_PARTIAL_SENT:
            if optional:
                self.notes.append("optional resend-up is not modelled, expect none")
            self._send_partial(state, entry, fields["cycle"], kind="resend-up", read_error=read_error)
            held.setdefault("replies", []).append((fields["cycle"], self.egress[-1]))
            return
        form = held["format"]
        header = fr.agg_header(fr.FLAG_RESULT | fr.FLAG_REPLAY | self._flags(held, read_error), state["job"],
                               held["epoch"], fields["rank"], form["out_type"], form["op"], held["seq"],
                               form["count"])
        frame = self._reply_frame(fields, header + self._payload(held, form["out_type"]))
        self._emit("replay", fields["port"], fields["tuser"], frame, trigger=fields["cycle"], optional=optional)
        self.egress[-1]["job"] = state["job"]
        self.egress[-1]["format"] = form
        held.setdefault("replies", []).append((fields["cycle"], self.egress[-1]))

    def _allow_discard(self, state, item):
        """The frame may fail its build-start check, so it becomes optional and DISCARDS may
        count it, once whichever event allows it first."""
        item["optional"] = True
        item["discardable"] = True
        self.count(state["job"], "DISCARDS", 0, 1)

    def _drop_resend_ups(self, state, cycle):
        """The round leaves partial-sent, so a resend-up still waiting fails its build-start check.
        Egress backpressure can hold a resend-up for any time, so every earlier one is optional."""
        for requested, item in state["held"].get("replies", []):
            if item["kind"] == "resend-up" and not item["optional"]:
                self._allow_discard(state, item)
                self.notes.append(f"cycle {cycle}: parent result {cycle - requested} cycles after a resend-up "
                                  "request, the resend-up is optional")

    def _drop_partial(self, state, cycle):
        """The round's partial fails its build-start check if it still waits when the parent's
        result overwrites the round, so a partial whose trigger is recent becomes optional."""
        for item in held_partials(self.egress, state, cycle):
            if cycle - item["trigger"] <= REPLY_RACE and not item["optional"]:
                self._allow_discard(state, item)
                self._uncount(state["job"], "RESULTS")
                self.notes.append(f"cycle {cycle}: parent result {cycle - item['trigger']} cycles after the "
                                  "partial was due, the partial is optional")

    def _free_held(self, state, cycle):
        """The held round leaves the slot. Replies to it that may still wait become optional."""
        held = state.get("held")
        if held is None:
            return
        # A replay that is already optional, because its request raced the round's completion,
        # may still be decided and wait, so its discard is allowed as well.
        for requested, item in held.get("replies", []):
            if cycle - requested <= REPLY_RACE and not item.get("discardable"):
                self._allow_discard(state, item)
                self.notes.append(f"cycle {cycle}: held round freed {cycle - requested} cycles after a "
                                  f"{item['kind']} request, the reply is optional")
        held["replies"] = []

    def _send_nack(self, fields, reason, epoch):
        header = fr.agg_header(fr.FLAG_NACK, fields["job"], epoch, fields["rank"], fields["type"], fields["op"],
                               fields["seq"], 0, reason)
        self._emit("nack", fields["port"], fields["tuser"], self._reply_frame(fields, header), trigger=fields["cycle"])


def frame_length(item, entry):
    """The byte count of a waiting result, partial, replay or resend-up built under entry. A
    replay keeps its requester's header, and the others take the template's. Every one of them
    carries its held round in the round's own format, so only the header follows the entry."""
    form = item["format"]
    exact = item["kind"] in ("partial", "resend-up") and form["op"] == fr.OP_EXACT
    payload = form["count"] * fr.ELEMENT_BYTES[fr.TYPE_FIX32 if exact else form["out_type"]]
    if item["kind"] == "replay":
        return len(item["bytes"]) - len(fr.parse_agg(item["bytes"])["payload"]) + payload
    return TEMPLATE_HEADER[(entry["ipv6"], entry["vlan"])] + payload


def held_partials(egress, state, cycle):
    """The partial of a slot's held round, found by its completion cycle."""
    held = state["held"]
    return [item for item in egress if item["kind"] == "partial" and item["trigger"] == held["completed"]
            and item.get("slot") == state["slot"]]


def with_epoch(frame, epoch):
    """The frame with another aggregation epoch and its UDP checksum recomputed."""
    data = bytearray(frame)
    ip, udp, agg, ipv6, _ = fr.header_offsets(data)
    data[agg + 4:agg + 6] = epoch.to_bytes(2, "big")
    data[udp + 6:udp + 8] = b"\x00\x00"
    length = (data[udp + 4] << 8) | data[udp + 5]
    if ipv6:
        pseudo = data[ip + 8:ip + 40] + length.to_bytes(4, "big") + b"\x00\x00\x00\x11"
    else:
        pseudo = data[ip + 12:ip + 20] + b"\x00\x11" + length.to_bytes(2, "big")
    checksum = 0xFFFF - fr.ones_sum(bytes(pseudo) + bytes(data[udp:udp + length]))
    data[udp + 6:udp + 8] = (checksum or 0xFFFF).to_bytes(2, "big")
    return bytes(data)


# NORMALIZED COMPARISON


def compare_key(port, tuser, frame):
    """Content key of an egress frame for multiset comparison.

    The specification gives no DSCP, TTL or IPv6 flow label for replies and
    NACKs, so those bytes and the IPv4 header checksum that covers them are
    masked in frames carrying REPLAY or NACK. tshark checks the checksum.
    """
    data = bytearray(frame)
    fields = fr.parse_agg(bytes(data))
    if fields is not None and fields["flags"] & fr.FLAG_ERROR:
        # the payload of a poisoned frame is unspecified, and so is its UDP checksum
        _, udp, agg, _, _ = fr.header_offsets(data)
        data[udp + 6:udp + 8] = b"\x00\x00"
        data[agg + fr.AGG_BYTES:] = bytes(len(data) - agg - fr.AGG_BYTES)
    if fields is not None and fields["flags"] & (fr.FLAG_REPLAY | fr.FLAG_NACK):
        ip = fr.header_offsets(data)[0]
        if fields["ipv6"]:
            data[ip] &= 0xF0
            data[ip + 1] = 0
            data[ip + 2] = 0
            data[ip + 3] = 0
            data[ip + 7] = 0
        else:
            data[ip + 1] = 0
            data[ip + 8] = 0
            data[ip + 10] = 0
            data[ip + 11] = 0
    return (port, tuser, bytes(data))


def describe(frame):
    fields = fr.parse_agg(frame)
    if fields is None:
        return f"unparsed frame of {len(frame)} bytes"
    return (f"flags 0x{fields['flags']:02x} job {fields['job']} epoch {fields['epoch']} rank {fields['rank']} "
            f"type {fields['type']} op {fields['op']} seq {fields['seq']} count {fields['count']} "
            f"reason {fields['reason']} bytes {len(frame)}")
