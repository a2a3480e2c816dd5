import os
import struct
import sys
import traceback

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bbk_model as bm  # noqa: E402
import frames as fr  # noqa: E402
import lane_ref as lr  # noqa: E402
import regmap as rm  # noqa: E402

ENGINE = {"mac": 0x02BB00000001, "ipv4": 0x0A000001, "ipv6": 0xFD000000000000000000000000000001,
          "udp_port": 4791}


def f32(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def worker(rank, port=0, ipv6=0, vlan=None):
    return {"rank": rank, "mac": 0x020000000100 + rank, "ip": (0xFD00 << 112 | rank + 16) if ipv6 else 0x0A000100 + rank,
            "udp": 5000 + rank, "ipv6": ipv6, "vlan": vlan, "port": port}


JOB = {"members": 0b111, "base": 8, "range": 4, "in_type": fr.TYPE_FP32, "op": fr.OP_SUM,
       "out_type": fr.TYPE_FP32, "count": 4, "out_port": 1, "epoch": 5, "group": 0x123,
       "grp_mac": 0x01005E000001, "grp_ip": 0xEF000001, "grp_udp": 6000, "ttl": 32, "dscp": 10}


def configured(job=JOB, tag=3):
    model = bm.Model()
    for name, value in rm.engine_values(ENGINE).items():
        model.write(0, rm.GLOBAL_REGS[name], value, 0xF)
    model.write(0, rm.GLOBAL_REGS["CTRL"], 1, 0xF)
    for name, value in rm.shadow_values(job).items():
        model.write(0, rm.GLOBAL_REGS[name], value, 0xF)
    model.write(1, rm.GLOBAL_REGS["CMD"], rm.CMD_CREATE | tag << 16, 0xF)
    assert model.cmd_results[-1][3] == rm.RES_OK, model.cmd_results
    return model


def send(model, cycle, port, frame, tuser=7):
    return model.frame(cycle, port, tuser, fr.split_beats(frame))


def contribution(rank, seq, values, tag=3, epoch=5, flags=0, elem_type=fr.TYPE_FP32, op=fr.OP_SUM, **extra):
    return fr.worker_frame(worker(rank, **extra), ENGINE, flags, tag, epoch, seq, elem_type, op, values)


# ARITHMETIC


def test_fp32_add():
    one = f32(1.0)
    assert lr.fp32_add(one, f32(2.0 ** -24)) == one
    assert lr.fp32_add(one, f32(3 * 2.0 ** -24)) == f32(1.0 + 2.0 ** -22)
    assert lr.fp32_add(0x7F800000, 0xFF800000) == 0x7FC00000
    assert lr.fp32_add(f32(3.5), f32(-3.5)) == 0
    assert lr.fp32_add(0x80000000, 0x80000000) == 0x80000000
    assert lr.fp32_add(1, 1) == 2
    assert lr.fp32_add(0x7F7FFFFF, 0x7F7FFFFF) == 0x7F800000
    assert lr.fp32_add(0x7FA00000, one) == 0x7FC00000


def test_min_max():
    assert lr.fp32_min(0, 0x80000000) == 0x80000000
    assert lr.fp32_min(0x80000000, 0) == 0x80000000
    assert lr.fp32_max(0x80000000, 0) == 0
    assert lr.fp32_min(0x7FC00001, f32(1.0)) == 0x7FC00000
    assert lr.fp32_max(f32(-2.0), f32(1.0)) == f32(1.0)
    assert lr.int_min(0xFFFFFFFF, 1) == 0xFFFFFFFF
    assert lr.int_max(0x80000000, 0x7FFFFFFF) == 0x7FFFFFFF
    assert lr.int_add(0xFFFFFFFF, 2) == 1


def test_widen_and_narrow():
    assert bm.convert_in(fr.TYPE_BF16, False, 0, 0x3F80) == (0x3F800000, 0)
    assert bm.convert_in(fr.TYPE_BF16, False, 0, 0x7F81) == (0x7FC00000, 0)
    assert bm.convert_in(fr.TYPE_FP16, False, 0, 0x3C00) == (0x3F800000, 0)
    assert bm.convert_in(fr.TYPE_FP16, False, 0, 0x0001) == (0x33800000, 0)
    assert bm.convert_in(fr.TYPE_FP32, False, 0, 0xFFC00001) == (0x7FC00000, 0)
    assert lr.cvt_out(fr.TYPE_BF16, False, 0, 0x3F808000) == 0x3F80
    assert lr.cvt_out(fr.TYPE_BF16, False, 0, 0x3F818000) == 0x3F82
    assert lr.cvt_out(fr.TYPE_BF16, False, 0, 0x7FC00000) == 0x7FC0
    assert lr.cvt_out(fr.TYPE_FP16, False, 0, f32(70000.0)) == 0x7C00
    assert lr.cvt_out(fr.TYPE_FP16, False, 0, f32(65520.0)) == 0x7C00
    assert lr.cvt_out(fr.TYPE_FP16, False, 0, f32(2.0 ** -24)) == 0x0001
    assert lr.cvt_out(fr.TYPE_FP16, False, 0, 0xFF800001) == 0x7E00


def test_exact_conversion():
    assert bm.convert_in(fr.TYPE_FP32, True, 0, f32(2.5)) == (2, 0)
    assert bm.convert_in(fr.TYPE_FP32, True, 0, f32(3.5)) == (4, 0)
    assert bm.convert_in(fr.TYPE_FP32, True, 0, f32(-2.5)) == ((-2) & 0xFFFFFFFF, 0)
    assert bm.convert_in(fr.TYPE_FP32, True, 4, f32(2.0 ** -5)) == (0, 0)
    assert bm.convert_in(fr.TYPE_FP32, True, 4, f32(3 * 2.0 ** -5)) == (2, 0)
    assert bm.convert_in(fr.TYPE_FP32, True, 0, f32(2.0 ** 25)) == ((1 << 25) - 1, 1)
    assert bm.convert_in(fr.TYPE_FP32, True, 0, f32(2.0 ** 25 - 2)) == ((1 << 25) - 2, 0)
    assert bm.convert_in(fr.TYPE_FP32, True, 0, f32(-(2.0 ** 25))) == ((-(1 << 25)) & 0xFFFFFFFF, 0)
    assert bm.convert_in(fr.TYPE_FP32, True, 0, 0xFF800000) == ((-(1 << 25)) & 0xFFFFFFFF, 1)
    assert bm.convert_in(fr.TYPE_FP32, True, 0x7F, 0x7F800000) == ((1 << 25) - 1, 1)
    assert bm.convert_in(fr.TYPE_FP32, True, 0, 0x7FC00000) == (0, 1)
    assert bm.convert_in(fr.TYPE_BF16, True, 0xFE, 0x4040) == (1, 0)
    assert bm.convert_in(fr.TYPE_FIX32, True, 0, 0x87654321) == (0x87654321, 0)
    assert lr.cvt_out(fr.TYPE_FP32, True, 1, 3) == f32(1.5)
    assert lr.cvt_out(fr.TYPE_FP32, True, 0, (1 << 24) + 1) == f32(2.0 ** 24)
    assert lr.cvt_out(fr.TYPE_BF16, True, 0, 0x181) == 0x43C0
    assert lr.xadd(0x7FFFFFFF, 1) == (0x7FFFFFFF, 1)
    assert lr.xadd(0x80000000, 0xFFFFFFFF) == (0x80000000, 1)


def test_group_shape():
    # one window and three ports: (p0 + p1) + p2 keeps the 2, port order would lose it
    big = f32(2.0 ** 24)
    one = f32(1.0)
    groups = [{"members": {0: [one], 1: [one], 2: [big]}}]
    assert bm.round_value(lr.ALU_FADD, groups, 1)[0] == [f32(2.0 ** 24 + 2)]
    groups = [{"members": {2: [big]}}, {"members": {0: [one]}}, {"members": {1: [one]}}]
    assert bm.round_value(lr.ALU_FADD, groups, 1)[0] == [big]
    groups = [{"members": {0: [one], 3: [one]}}, {"members": {1: [big]}}]
    assert bm.round_value(lr.ALU_FADD, groups, 1)[0] == [f32(2.0 ** 24 + 2)]


# INGRESS CHECKS


def test_drop_reasons():
    model = configured()
    good = contribution(0, 0, [f32(1.0)] * 4)
    beats = fr.split_beats(good)

    def reason(frame=None, beats_in=None):
        result = model.frame(100, 2, 1, beats_in if beats_in is not None else fr.split_beats(frame))
        return result[1] if result[0] == "drop" else 0

    broken = list(beats)
    broken[-1] = (broken[-1][0], 0b1011)
    assert reason(beats_in=broken) == bm.TKEEP
    assert reason(frame=good + bytes(128 - len(good) + 10)) == bm.OVERSIZE
    assert reason(frame=good[:12] + b"\x08\x06" + good[14:]) == bm.ETH
    assert reason(frame=good[:60]) == bm.ETH
    assert reason(frame=good[:14] + bytes([0x46]) + good[15:]) == bm.IP
    assert reason(frame=good[:20] + bytes([0x20]) + good[21:]) == bm.IP
    assert reason(frame=good[:22] + bytes([good[22] ^ 1]) + good[23:]) == bm.IP_CSUM
    assert reason(frame=contribution(0, 0, [f32(1.0)] * 4)[:36] + b"\x00\x01" + good[38:]) in (bm.UDP_PORT,)
    assert reason(frame=good + b"\x00\x00\x00\x00") == bm.LENGTH
    assert reason(frame=contribution(0, 0, [f32(1.0)] * 4, op=5)) == bm.HEADER
    assert reason(frame=fr.worker_frame(worker(70), ENGINE, 0, 3, 5, 0, 0, 0, [1])) == bm.HEADER
    assert reason(frame=good[:-1] + bytes([good[-1] ^ 0x40])) == bm.UDP_CSUM
    assert reason(frame=contribution(0, 0, [f32(1.0)] * 4, ipv6=1)) == 0
    assert reason(frame=contribution(0, 0, [f32(1.0)] * 4, vlan=0x2005)) == 0
    no_sum = fr.worker_frame(dict(worker(1), udp_checksum=False), ENGINE, 0, 3, 5, 0, 0, 0, [f32(1.0)] * 4)
    assert reason(frame=no_sum) == 0
    six = fr.worker_frame(dict(worker(1, ipv6=1), udp_checksum=False), ENGINE, 0, 3, 5, 0, 0, 0, [1] * 4)
    assert reason(frame=six) == bm.UDP_CSUM
    model.write(200, rm.GLOBAL_REGS["CTRL"], 0, 0xF)
    assert reason(frame=good) == bm.DISABLED
    assert model.drops[2][bm.TKEEP] == 1 and model.drops[2][bm.ETH] == 2 and model.drops[2][bm.DISABLED] == 1


# DECISION TABLE


def counters(model, tag=3):
    model._settle_counts(1 << 62)
    return {kind: tuple(model.counters[tag][i]) for i, kind in enumerate(rm.COUNTER_KINDS)}


def test_sum_round_and_result_frame():
    model = configured()
    values = [[f32(1.0), f32(2.0), f32(-0.0), 0x7F800000],
              [f32(2.0), f32(2.0 ** -24), f32(-0.0), f32(1.0)],
              [f32(3.0), f32(-2.0), f32(-0.0), 0xFF800000]]
    assert send(model, 10, 0, contribution(0, 6, values[0])) == ("row", 12)
    assert send(model, 11, 0, contribution(1, 6, values[1])) == ("row", 10)
    assert send(model, 20, 2, contribution(1, 6, values[1])) == ("row", 9)
    assert send(model, 21, 2, contribution(2, 6, values[2])) == ("row", 10)
    assert len(model.egress) == 1
    out = model.egress[0]
    assert out["port"] == 1 and out["tuser"] == (1 << 24 | 0x123 << 8) and out["trigger"] == 21
    fields = fr.parse_agg(out["bytes"])
    assert fields["flags"] == fr.FLAG_RESULT and fields["job"] == 3 and fields["epoch"] == 5
    assert fields["seq"] == 6 and fields["count"] == 4 and fields["rank"] == 0
    # (1 + 2) in one group, then 3; 2 + 2^-24 + -2 loses the tiny term
    assert fr.unpack_elements(0, fields["payload"], 4) == [f32(6.0), f32(0.0), 0x80000000, 0x7FC00000]
    frame = out["bytes"]
    assert frame[0:6] == (0x01005E000001).to_bytes(6, "big") and frame[6:12] == ENGINE["mac"].to_bytes(6, "big")
    assert frame[15] == 10 << 2 and frame[22] == 32 and frame[20] == 0x40 and frame[18:20] == b"\x00\x00"
    assert fr.ones_sum(frame[14:34]) == 0xFFFF

    # a retransmission long after completion is replayed to the sender
    assert send(model, 500, 3, contribution(1, 6, values[1]), tuser=0x42) == ("row", 5)
    replay = model.egress[-1]
    assert replay["port"] == 3 and replay["tuser"] == 0x42 and replay["kind"] == "replay"
    fields = fr.parse_agg(replay["bytes"])
    assert fields["flags"] == fr.FLAG_RESULT | fr.FLAG_REPLAY and fields["rank"] == 1
    assert replay["bytes"][0:6] == worker(1)["mac"].to_bytes(6, "big")
    assert counters(model)["FRAMES"] == (3, 3) and counters(model)["DUPLICATES"] == (1, 1)
    assert counters(model)["REPLAYS"] == (1, 1) and counters(model)["RESULTS"] == (1, 1)

    # row 11: an older sequence of the same slot, row 12: the next round
    assert send(model, 600, 0, contribution(0, 2, values[0])) == ("row", 11)
    assert send(model, 601, 0, contribution(0, 10, values[0])) == ("row", 12)
    assert send(model, 602, 0, contribution(1, 14, values[0])) == ("row", 11)


def test_nacks_and_epochs():
    model = configured()
    assert send(model, 10, 0, contribution(0, 1, [0] * 4, tag=9)) == ("row", 3)
    nack = fr.parse_agg(model.egress[-1]["bytes"])
    assert nack["flags"] == fr.FLAG_NACK and nack["reason"] == fr.NACK_NO_JOB and nack["count"] == 0
    assert nack["job"] == 9 and nack["seq"] == 1 and nack["epoch"] == 5
    assert send(model, 11, 0, contribution(0, 1, [0] * 4, epoch=6)) == ("row", 4)
    assert send(model, 12, 0, contribution(0, 1, [0] * 4, epoch=4)) == ("row", 7)
    nack = fr.parse_agg(model.egress[-1]["bytes"])
    assert nack["reason"] == fr.NACK_STALE_EPOCH and nack["epoch"] == 5
    assert send(model, 13, 0, contribution(5, 1, [0] * 4)) == ("row", 8)
    assert send(model, 14, 0, contribution(0, 1, [0] * 4, elem_type=fr.TYPE_BF16)) == ("row", 8)
    assert send(model, 15, 0, contribution(0, 1, [0] * 4, tag=70)) == ("row", 3)
    assert counters(model)["NACKS"] == (1, 1) and counters(model)["DROPS"] == (3, 3)

    # serial comparison across the wrap
    assert bm.serial_newer(0, 0xFFFF, 16) and not bm.serial_newer(0xFFFF, 0, 16)
    assert not bm.serial_newer(0x8000, 0, 16) and bm.serial_newer(0x7FFF, 0, 16)


def test_result_lost_after_epoch_change():
    model = configured(dict(JOB, members=1))
    assert send(model, 10, 0, contribution(0, 1, [0] * 4)) == ("row", 12)
    assert send(model, 20, 0, contribution(0, 5, [0] * 4)) == ("row", 12)
    for name, value in rm.shadow_values(dict(JOB, members=1, epoch=6)).items():
        model.write(30, rm.GLOBAL_REGS[name], value, 0xF)
    model.write(31, rm.GLOBAL_REGS["CMD"], rm.CMD_MODIFY | 3 << 16, 0xF)
    assert model.cmd_results[-1][3] == rm.RES_OK
    # the old epoch's held round 5 is replayed, sequence 1 of that slot is gone
    assert send(model, 200, 0, contribution(0, 5, [0] * 4)) == ("row", 5)
    assert send(model, 201, 0, contribution(0, 1, [0] * 4)) == ("row", 7)
    assert fr.parse_agg(model.egress[-1]["bytes"])["reason"] == fr.NACK_RESULT_LOST
    assert send(model, 202, 0, contribution(0, 2, [0] * 4)) == ("row", 7)
    assert fr.parse_agg(model.egress[-1]["bytes"])["reason"] == fr.NACK_STALE_EPOCH


def test_exact_round():
    job = dict(JOB, op=fr.OP_EXACT, scale=2, members=0b11, count=2)
    model = configured(job)
    send(model, 10, 0, contribution(0, 0, [f32(0.375), f32(2.0 ** 30)], op=fr.OP_EXACT))
    send(model, 11, 1, contribution(1, 0, [f32(0.125), f32(1.0)], op=fr.OP_EXACT))
    fields = fr.parse_agg(model.egress[-1]["bytes"])
    # 0.375 * 4 = 1.5 -> 2, 0.125 * 4 = 0.5 -> 0, sum 2 -> 0.5; 2^32 saturates
    assert fields["flags"] == fr.FLAG_RESULT | fr.FLAG_SAT and fields["op"] == fr.OP_EXACT
    assert fr.unpack_elements(0, fields["payload"], 2) == [f32(0.5), f32(((1 << 25) - 1 + 4) / 4)]


def test_inner_node():
    job = dict(JOB, inner=1, members=0b1, parent_tag=3, parent_rank=7, parent_port=0x21,
               parent_epoch=40, par_mac=0x02AA00000002, par_ip=0x0A0000FE, par_udp=4791)
    model = configured(job)
    send(model, 10, 0, contribution(0, 0, [f32(1.0)] * 4))
    partial = model.egress[-1]
    fields = fr.parse_agg(partial["bytes"])
    assert partial["kind"] == "partial" and partial["tuser"] == 0x21 and partial["port"] == 1
    assert fields["flags"] == fr.FLAG_PARTIAL and fields["epoch"] == 40 and fields["rank"] == 7
    # the parent NACKs with a new epoch, the partial goes up again with it
    assert send(model, 100, 1, contribution(7, 0, [], flags=fr.FLAG_NACK, epoch=41)) == ("row", 1)
    assert fr.parse_agg(model.egress[-1]["bytes"])["epoch"] == 41
    assert send(model, 200, 1, contribution(0, 0, [f32(5.0)] * 4, flags=fr.FLAG_RESULT, epoch=41)) == ("row", 2)
    result = model.egress[-1]
    assert result["kind"] == "result" and fr.unpack_elements(0, fr.parse_agg(result["bytes"])["payload"], 4) \
        == [f32(5.0)] * 4
    assert send(model, 300, 1, contribution(0, 0, [f32(5.0)] * 4, flags=fr.FLAG_RESULT)) == ("row", 2)
    assert counters(model)["DROPS"] == (1, 1) and counters(model)["REPLAYS"] == (1, 1)


def test_commands():
    model = configured()
    model.write(50, rm.GLOBAL_REGS["CMD"], rm.CMD_CREATE | 3 << 16, 0xF)
    assert model.cmd_results[-1][3] == rm.RES_EXISTS
    model.write(51, rm.GLOBAL_REGS["CMD"], rm.CMD_CREATE | 4 << 16, 0xF)
    assert model.cmd_results[-1][3] == rm.RES_OVERLAP
    for name, value in rm.shadow_values(dict(JOB, base=1020, range=8)).items():
        model.write(52, rm.GLOBAL_REGS[name], value, 0xF)
    model.write(53, rm.GLOBAL_REGS["CMD"], rm.CMD_CREATE | 4 << 16, 0xF)
    assert model.cmd_results[-1][3] == rm.RES_CONFIG
    model.write(54, rm.GLOBAL_REGS["CMD"], rm.CMD_MODIFY | 3 << 16, 0xF)
    assert model.cmd_results[-1][3] == rm.RES_CONFIG
    model.write(55, rm.GLOBAL_REGS["CMD"], 7 | 3 << 16, 0xF)
    assert model.cmd_results[-1][3] == rm.RES_BAD_CMD
    model.write(56, rm.GLOBAL_REGS["CMD"], rm.CMD_TEARDOWN | 3 << 16, 0xF)
    assert model.cmd_results[-1][3] == rm.RES_OK
    assert model.read_range(rm.GLOBAL_REGS["JOB_LIVE_LO"])[0] == 0
    assert model.uncertain(rm.GLOBAL_REGS["JOB_DOWN_LO"]) == 1 << 3
    assert model.uncertain(rm.GLOBAL_REGS["INT_STATUS"]) == rm.INT_TEARDOWN_DONE
    model.observe(56 + 100, rm.GLOBAL_REGS["JOB_DOWN_LO"], 0)
    assert model.teardowns[-1]["done"] == 156 and model.uncertain(rm.GLOBAL_REGS["INT_STATUS"]) == 0
    assert model.read_range(rm.GLOBAL_REGS["INT_STATUS"])[0] == rm.INT_CMD_DONE | rm.INT_TEARDOWN_DONE
    model.write(57, rm.GLOBAL_REGS["INT_STATUS"], rm.INT_CMD_DONE, 0x1)
    assert model.read_range(rm.GLOBAL_REGS["INT_STATUS"])[0] == rm.INT_TEARDOWN_DONE
    assert model.read_range(0x0F00)[2] == 2 and model.write(58, 0x0F00, 1, 0xF) == 2
    model.write(59, rm.GLOBAL_REGS["UDP_PORT"], 0xABCD, 0x2)
    assert model.read_range(rm.GLOBAL_REGS["UDP_PORT"])[0] == 0xAB00 | (ENGINE["udp_port"] & 0xFF)


def test_timeouts():
    model = configured(dict(JOB, timeout=1))
    assert send(model, 100, 0, contribution(0, 0, [f32(1.0)] * 4)) == ("row", 12)
    assert send(model, 110, 0, contribution(0, 1, [f32(1.0)] * 4)) == ("row", 12)
    for rank in (1, 2):
        send(model, 120, 0, contribution(rank, 1, [f32(1.0)] * 4))
    event = rm.GLOBAL_REGS["TIMEOUT_EVENT"]
    model.advance(2 * 4096 - 1)
    assert model.uncertain(event) == 0 and model.read_choices(event) == {0}
    model.advance(2 * 4096)
    assert model.uncertain(event) == 0xFFFFFFFF
    model.advance(100 + 2 * 4096 + bm.TIMEOUT_SLACK + 1)
    assert model.uncertain(event) == 0
    assert model.read_choices(event) == {1 << 31 | 3 << 16 | JOB["base"]}
    assert model.regs["INT_STATUS"] & rm.INT_TIMEOUT
    model.write(20000, rm.GLOBAL_REGS["TIMEOUT_POP"], 1, 0xF)
    model.advance(40000)
    assert model.read_range(event)[0] == 0 and counters(model)["TIMEOUTS"] == (1, 1)


def test_timeout_of_closed_rounds():
    model = configured(dict(JOB, timeout=1))
    event = rm.GLOBAL_REGS["TIMEOUT_EVENT"]
    status = rm.GLOBAL_REGS["INT_STATUS"]
    send(model, 100, 0, contribution(0, 0, [f32(1.0)] * 4))
    send(model, 110, 0, contribution(0, 1, [f32(1.0)] * 4))
    # closes before its age exceeds TIMEOUT, so never reported
    for rank in (1, 2):
        send(model, 8000, 0, contribution(rank, 1, [f32(1.0)] * 4))
    # closes after exceeding and before the check must reach it, so either outcome
    for rank in (1, 2):
        send(model, 2 * 4096 + 500, 0, contribution(rank, 0, [f32(1.0)] * 4))
    model.advance(2 * 4096 + 510)
    assert model.uncertain(event) == 0xFFFFFFFF
    model.advance(2 * 4096 + 600)
    assert model.uncertain(event) == 0 and model.uncertain(status) & rm.INT_TIMEOUT
    assert model.read_choices(event) == {0, 1 << 31 | 3 << 16 | JOB["base"]}
    assert counters(model)["TIMEOUTS"] == (0, 1)
    model.observe(20000, event, 1 << 31 | 3 << 16 | JOB["base"])
    assert model.uncertain(status) & rm.INT_TIMEOUT == 0 and model.regs["INT_STATUS"] & rm.INT_TIMEOUT
    model.write(20010, rm.GLOBAL_REGS["TIMEOUT_POP"], 1, 0xF)
    assert model.read_choices(event) == {0}


def test_counts_at_decision():
    model = configured()
    send(model, 100, 0, contribution(0, 0, [f32(1.0)] * 4))
    send(model, 100, 1, contribution(5, 0, [f32(1.0)] * 4))
    frames_counter = rm.job_counter(3, "FRAMES")
    model.advance(101)
    assert model.read_range(frames_counter)[:2] == (0, 1)
    assert model.read_range(rm.job_counter(3, "DROPS"))[:2] == (0, 1)
    # the second frame is decided at most one cycle after the first one's bound
    model.advance(100 + bm.DECIDE_CYCLES)
    assert model.read_range(frames_counter)[:2] == (1, 1)
    assert model.read_range(rm.job_counter(3, "DROPS"))[:2] == (0, 1)
    model.advance(101 + bm.DECIDE_CYCLES)
    assert model.read_range(rm.job_counter(3, "DROPS"))[:2] == (1, 1)
    model.write(300, rm.GLOBAL_REGS["CTRL"], 0, 0xF)
    send(model, 400, 2, contribution(0, 1, [f32(1.0)] * 4))
    model.advance(401)
    assert model.read_range(rm.drop_counter(2, bm.DISABLED))[:2] == (0, 1)
    model.advance(400 + bm.DECIDE_CYCLES)
    assert model.read_range(rm.drop_counter(2, bm.DISABLED))[:2] == (1, 1)


INNER = dict(JOB, inner=1, members=0b1, parent_tag=3, parent_rank=7, parent_port=0x21, parent_epoch=40,
             par_mac=0x02AA00000002, par_ip=0x0A0000FE, par_udp=4791)


def test_parent_nack_before_ready():
    model = configured(INNER)
    send(model, 10, 0, contribution(0, 0, [f32(1.0)] * 4))
    # a NACK decided in the completion cycle finds the round not yet result-ready
    assert send(model, 10, 1, contribution(7, 0, [], flags=fr.FLAG_NACK, epoch=41)) == ("row", 1)
    kinds = [item["kind"] for item in model.egress]
    assert kinds == ["partial"]
    assert fr.parse_agg(model.egress[0]["bytes"])["epoch"] == 41
    assert counters(model)["DROPS"] == (1, 1) and counters(model)["REPLAYS"] == (0, 0)
    # inside the result-ready window the resend-up is optional and the partial may carry either epoch
    model = configured(INNER)
    send(model, 10, 0, contribution(0, 0, [f32(1.0)] * 4))
    send(model, 30, 1, contribution(7, 0, [], flags=fr.FLAG_NACK, epoch=42))
    partial, resend = model.egress
    assert fr.parse_agg(partial["bytes"])["epoch"] == 40
    assert [fr.parse_agg(frame)["epoch"] for frame in partial["alternates"]] == [42]
    assert resend["kind"] == "resend-up" and resend["optional"] and fr.parse_agg(resend["bytes"])["epoch"] == 42
    assert counters(model)["DROPS"] == (0, 1) and counters(model)["REPLAYS"] == (0, 1)


def test_overwrite_discards_waiting_partial():
    model = configured(INNER)
    send(model, 10, 0, contribution(0, 0, [f32(1.0)] * 4))
    assert send(model, 200, 1, contribution(0, 0, [f32(5.0)] * 4, flags=fr.FLAG_RESULT, epoch=40)) == ("row", 2)
    partial = model.egress[0]
    assert partial["kind"] == "partial" and partial["optional"]
    assert counters(model)["DISCARDS"] == (0, 1)
    # a parent result long after the partial finds it sent
    model = configured(INNER)
    send(model, 10, 0, contribution(0, 0, [f32(1.0)] * 4))
    send(model, 10 + bm.REPLY_RACE + 1, 1, contribution(0, 0, [f32(5.0)] * 4, flags=fr.FLAG_RESULT, epoch=40))
    assert not model.egress[0]["optional"] and counters(model)["DISCARDS"] == (0, 0)
    # a parent result that may meet the round before result-ready is not predictable
    model = configured(INNER)
    send(model, 10, 0, contribution(0, 0, [f32(1.0)] * 4))
    assert send(model, 10, 1, contribution(0, 0, [f32(5.0)] * 4, flags=fr.FLAG_RESULT, epoch=40)) == ("row", 2)
    assert counters(model)["DROPS"] == (1, 1) and not model.problems
    send(model, 40, 1, contribution(0, 0, [f32(5.0)] * 4, flags=fr.FLAG_RESULT, epoch=40))
    assert model.problems
    # a partial seen at egress shows that its round was result-ready
    model = configured(INNER)
    model.partial_starts[(3, 0)] = [30]
    send(model, 10, 0, contribution(0, 0, [f32(1.0)] * 4))
    assert send(model, 40, 1, contribution(0, 0, [f32(5.0)] * 4, flags=fr.FLAG_RESULT, epoch=40)) == ("row", 2)
    assert not model.problems and model.egress[-1]["kind"] == "result"


def test_epoch_rewrite_checksum():
    frame = contribution(0, 4, [f32(1.0)] * 5, ipv6=1, vlan=0x0123)
    renewed = bm.with_epoch(frame, 77)
    assert fr.parse_agg(renewed)["epoch"] == 77
    assert bm.check_frame(fr.split_beats(renewed), 1, ENGINE["udp_port"])[0] == 0
    frame = contribution(1, 4, [f32(2.0)] * 3)
    assert bm.check_frame(fr.split_beats(bm.with_epoch(frame, 9)), 1, ENGINE["udp_port"])[0] == 0


def test_mixed_exact_group():
    # a FIX32 partial and an FP32 contribution in one window form one group, each
    # converted with its own type, in either port order
    job = dict(JOB, op=fr.OP_EXACT, out_type=fr.TYPE_FIX32, scale=0, members=0b11)
    fixed = [0x11223344, 0xFFFFFFFE, 5, 0x80000001]
    floats = [f32(1.0), f32(2.0), f32(3.0), f32(4.0)]
    for fixed_port in (0, 1):
        model = configured(job)
        send(model, 10, fixed_port, contribution(0, 0, fixed, elem_type=fr.TYPE_FIX32, op=fr.OP_EXACT))
        send(model, 10, 1 - fixed_port, contribution(1, 0, floats, op=fr.OP_EXACT))
        assert len(model.slot[8]["acc"]["groups"]) == 1
        fields = fr.parse_agg(model.egress[-1]["bytes"])
        assert fields["flags"] == fr.FLAG_RESULT
        assert fr.unpack_elements(fr.TYPE_FIX32, fields["payload"], 4) == [0x11223345, 0, 8, 0x80000005]


def test_contribution_flags():
    # SAT and ERROR of a contribution join its round, whether the frame opens it, joins a
    # group or adds a later group, and its replays carry them too
    job = dict(JOB, op=fr.OP_EXACT, out_type=fr.TYPE_FIX32, scale=0, members=0b11)
    for flag in (fr.FLAG_SAT, fr.FLAG_ERROR):
        for first, second in ((10, 40), (10, 10), (40, 10)):
            model = configured(job)
            frames = [(first, 0, contribution(0, 0, [1] * 4, flags=flag, elem_type=fr.TYPE_FIX32, op=fr.OP_EXACT)),
                      (second, 1, contribution(1, 0, [2] * 4, elem_type=fr.TYPE_FIX32, op=fr.OP_EXACT))]
            for cycle, port, frame in sorted(frames, key=lambda item: (item[0], item[1])):
                send(model, cycle, port, frame)
            assert fr.parse_agg(model.egress[-1]["bytes"])["flags"] == fr.FLAG_RESULT | flag
            send(model, 500, 1, frames[1][2])
            assert fr.parse_agg(model.egress[-1]["bytes"])["flags"] == fr.FLAG_RESULT | fr.FLAG_REPLAY | flag


def test_replay_keeps_round_format():
    # a replay of the previous epoch's held round carries the round as it was, whatever the
    # MODIFY changed in the count and the output type
    model = configured(dict(JOB, members=1, count=8))
    values = [f32(float(index)) for index in range(8)]
    send(model, 10, 0, contribution(0, 2, values))
    for name, value in rm.shadow_values(dict(JOB, members=1, count=200, out_type=fr.TYPE_BF16, epoch=6)).items():
        model.write(30, rm.GLOBAL_REGS[name], value, 0xF)
    model.write(31, rm.GLOBAL_REGS["CMD"], rm.CMD_MODIFY | 3 << 16, 0xF)
    assert model.cmd_results[-1][3] == rm.RES_OK
    assert send(model, 200, 0, contribution(0, 2, values)) == ("row", 5)
    fields = fr.parse_agg(model.egress[-1]["bytes"])
    assert fields["count"] == 8 and fields["type"] == fr.TYPE_FP32 and fields["flags"] & fr.FLAG_ERROR == 0
    assert fr.unpack_elements(fr.TYPE_FP32, fields["payload"], 8) == values
    assert model.regs["ECC_CORRECTED"] == 0 and model.regs["ECC_UNCORRECTABLE"] == 0


def test_create_clears_earlier_nacks():
    # a NO_JOB NACK decided before a CREATE's commit is cleared by it, however late its count
    model = configured()
    send(model, 100, 0, contribution(0, 0, [0] * 4, tag=20))
    for name, value in rm.shadow_values(dict(JOB, base=100)).items():
        model.write(101, rm.GLOBAL_REGS[name], value, 0xF)
    model.write(102, rm.GLOBAL_REGS["CMD"], rm.CMD_CREATE | 20 << 16, 0xF)
    assert model.cmd_results[-1][3] == rm.RES_OK
    assert counters(model, 20)["NACKS"] == (0, 0)


def test_stale_frame_after_slot_loss():
    # Port 0 holds 20 results of job 3 from cycle 0, and job 1's result of slot 1 waits there
    # when a MODIFY takes the slot away. The result is never sent, and DISCARDS counts it for
    # certain only once the port has been released and has drained.
    model = configured(dict(JOB, members=1, base=8, range=24, count=1, out_port=0))
    model.egress_held = True
    model.holds = [(0, 0), (0, 1)]
    for seq in range(20):
        send(model, 10 + 10 * seq, 0, contribution(0, seq, [f32(1.0)]))
    owner = dict(JOB, members=1, base=0, range=2, count=4, out_port=0, epoch=1, timeout=1)
    for name, value in rm.shadow_values(owner).items():
        model.write(300, rm.GLOBAL_REGS[name], value, 0xF)
    model.write(301, rm.GLOBAL_REGS["CMD"], rm.CMD_CREATE | 1 << 16, 0xF)
    send(model, 1000, 0, contribution(0, 1, [f32(2.0)] * 4, tag=1, epoch=1))
    stale = model.egress[-1]
    for name, value in rm.shadow_values(dict(owner, range=1, epoch=2)).items():
        model.write(1100, rm.GLOBAL_REGS[name], value, 0xF)
    model.write(1101, rm.GLOBAL_REGS["CMD"], rm.CMD_MODIFY | 1 << 16, 0xF)
    for name, value in rm.shadow_values(dict(owner, base=1, range=1)).items():
        model.write(10000, rm.GLOBAL_REGS[name], value, 0xF)
    model.write(10001, rm.GLOBAL_REGS["CMD"], rm.CMD_CREATE | 2 << 16, 0xF)
    assert model.cmd_results[-1][3] == rm.RES_OK
    assert stale not in model.egress
    assert counters(model, 1)["DISCARDS"] == (0, 1) and counters(model, 1)["RESULTS"] == (0, 0)
    send(model, 10100, 0, contribution(0, 0, [f32(3.0)] * 4, tag=2, epoch=1))
    assert not model.egress[-1]["optional"] and fr.parse_agg(model.egress[-1]["bytes"])["job"] == 2
    model.advance(12000)
    assert counters(model, 1)["DISCARDS"] == (0, 1)
    model.holds.append((12000, 0))
    model.egress_spans[0] = [(12002, 12030)]
    model.advance(12100)
    assert counters(model, 1)["DISCARDS"] == (0, 1)
    model.advance(12030 + bm.DRAIN_QUIET + 1)
    assert counters(model, 1)["DISCARDS"] == (1, 1)
    assert counters(model, 2)["DISCARDS"] == (0, 0)

    # without 16 older frames ahead of it the stale result may have started, so it is optional
    model = configured(dict(owner, base=0, range=2))
    model.egress_held = True
    model.holds = [(0, 0), (0, 1)]
    send(model, 1000, 0, contribution(0, 1, [f32(2.0)] * 4, epoch=1))
    for name, value in rm.shadow_values(dict(owner, range=1, epoch=2)).items():
        model.write(1100, rm.GLOBAL_REGS[name], value, 0xF)
    model.write(1101, rm.GLOBAL_REGS["CMD"], rm.CMD_MODIFY | 3 << 16, 0xF)
    model.advance(20000)
    send(model, 20000, 0, contribution(0, 0, [f32(2.0)] * 4, epoch=2))
    assert model.egress[0]["optional"] and not model.stale
    assert counters(model)["DISCARDS"] == (0, 1)


TESTS = [test_fp32_add, test_timeouts, test_timeout_of_closed_rounds, test_min_max, test_widen_and_narrow, test_exact_conversion, test_group_shape,
         test_drop_reasons, test_sum_round_and_result_frame, test_nacks_and_epochs,
         test_result_lost_after_epoch_change, test_exact_round, test_inner_node, test_commands,
         test_counts_at_decision, test_parent_nack_before_ready, test_overwrite_discards_waiting_partial,
         test_epoch_rewrite_checksum, test_mixed_exact_group, test_contribution_flags, test_replay_keeps_round_format,
         test_create_clears_earlier_nacks, test_stale_frame_after_slot_loss]


def main():
    passed = failed = 0
    for test in TESTS:
        try:
            test()
            passed += 1
        except Exception:
            failed += 1
            print(f"FAIL {test.__name__}")
            traceback.print_exc()
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
