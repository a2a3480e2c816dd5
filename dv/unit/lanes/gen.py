#!/usr/bin/env python3
"""Writes the lane test vectors and their expected results into <outdir>.

Usage: gen.py <outdir> <seed>

Expected values come from lane_ref (softfloatpy, ml_dtypes, NumPy). Vectors
go out in blocks of BLOCK that share the mode or the converter controls, so
the line testbenches can take one block a cycle.
"""

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lane_ref as ref  # noqa: E402

BLOCK = 4  # lanes of the line instances in tb_lanes
PART_LANES = 16  # lanes of the partial-line converter in tb_lanes

ALU_COUNTS = {
    ref.ALU_FADD: 150000,
    ref.ALU_FMIN: 30000,
    ref.ALU_FMAX: 30000,
    ref.ALU_IADD: 20000,
    ref.ALU_IMIN: 20000,
    ref.ALU_IMAX: 20000,
    ref.ALU_XADD: 30000,
    ref.ALU_PASS: 10000,
}
CVT_IN_BLOCKS = 30000
CVT_OUT_BLOCKS = 30000
PART_LINES = 6000

FLOAT_TYPES = (ref.TYPE_FP32, ref.TYPE_BF16, ref.TYPE_FP16)
ALL_TYPES = FLOAT_TYPES + (ref.TYPE_INT32, ref.TYPE_FIX32)
SCALE_EDGES = (-128, -127, -126, -1, 0, 1, 126, 127)


# FP32 OPERANDS


def fp32(sign, exp, frac):
    return (sign << 31) | (exp << 23) | frac


def fp32_class(rng):
    kind = rng.randrange(12)
    sign = rng.getrandbits(1)
    frac = rng.getrandbits(23)
    if kind == 0:
        return fp32(sign, 0, rng.choice((frac, frac & 0xFF, 1, 0x7FFFFF)) or 1)
    if kind == 1:
        return fp32(sign, 0, 0)
    if kind == 2:
        return fp32(sign, 0xFF, 0)
    if kind == 3:
        payload = rng.choice((frac | 1, 0x400000, 0x400000 | frac, 1, 0x7FFFFF))
        return fp32(sign, 0xFF, payload or 1)
    if kind == 4:
        return fp32(sign, rng.choice((253, 254)), rng.choice((frac, 0x7FFFFF)))
    if kind == 5:
        return fp32(sign, rng.choice((1, 2)), frac)
    if kind == 6:
        return rng.getrandbits(32)
    return fp32(sign, rng.randrange(1, 255), frac)


def fp32_pair(rng):
    """Operand pairs aimed at alignment, cancellation and rounding."""
    kind = rng.randrange(10)
    if kind < 3:
        return fp32_class(rng), fp32_class(rng)
    sign_a = rng.getrandbits(1)
    sign_b = rng.getrandbits(1)
    exp_a = rng.randrange(1, 255)
    frac_a = rng.getrandbits(23)
    if kind == 3:
        diff = rng.choice((0, 1, 2))
    elif kind == 4:
        diff = rng.randrange(24, 31)
    elif kind == 5:
        diff = rng.randrange(0, 40)
    elif kind == 6:
        # cancellation: equal exponents, opposite signs, close fractions
        frac_b = frac_a ^ rng.getrandbits(rng.randrange(1, 24))
        return fp32(sign_a, exp_a, frac_a), fp32(sign_a ^ 1, exp_a, frac_b)
    elif kind == 7:
        # a rounding tie: the bits shifted out of b are exactly one half
        diff = rng.randrange(1, 25)
        exp_b = exp_a - diff
        if exp_b < 1:
            exp_b = 1
            diff = exp_a - 1
        mant_b = (rng.getrandbits(24) | (1 << 23)) if diff < 24 else (1 << 23)
        if diff:
            mant_b = (mant_b & ~((1 << diff) - 1)) | (1 << (diff - 1))
        return fp32(sign_a, exp_a, frac_a), fp32(sign_b, exp_b, mant_b & 0x7FFFFF)
    elif kind == 8:
        # subnormal range, results crossing the normal boundary
        return (fp32(sign_a, rng.choice((0, 1)), frac_a),
                fp32(sign_b, rng.choice((0, 1)), rng.getrandbits(23)))
    else:
        return fp32(sign_a, 254, frac_a), fp32(sign_a, rng.choice((254, 253, 230)), rng.getrandbits(23))
    exp_b = max(0, exp_a - diff)
    pair = (fp32(sign_a, exp_a, frac_a), fp32(sign_b, exp_b, rng.getrandbits(23)))
    return pair if rng.getrandbits(1) else pair[::-1]


def int_operand(rng):
    kind = rng.randrange(6)
    if kind == 0:
        return rng.choice((0, 1, 0xFFFFFFFF, 0x7FFFFFFF, 0x80000000, 0x80000001, 0x7FFFFFFE))
    if kind == 1:
        return rng.getrandbits(rng.randrange(1, 33))
    if kind == 2:
        return (-rng.getrandbits(rng.randrange(1, 32))) & ref.MASK32
    if kind == 3:
        # large magnitudes of either sign, to overflow adds
        return rng.choice((0x40000000, 0xC0000000)) | rng.getrandbits(30)
    return rng.getrandbits(32)


def alu_operands(rng, mode):
    if mode in (ref.ALU_FADD, ref.ALU_FMIN, ref.ALU_FMAX):
        a, b = fp32_pair(rng)
    else:
        a, b = int_operand(rng), int_operand(rng)
    if rng.randrange(50) == 0:
        b = a  # equal operands
    elif rng.randrange(50) == 0:
        b = a ^ 0x80000000  # x and -x
    return a, b


# CONVERTER ELEMENTS


def half_pattern(rng, exp_bits, frac_bits):
    sign = rng.getrandbits(1)
    exp_max = (1 << exp_bits) - 1
    kind = rng.randrange(8)
    frac = rng.getrandbits(frac_bits)
    if kind == 0:
        exp = 0
    elif kind == 1:
        exp, frac = 0, 0
    elif kind == 2:
        exp, frac = exp_max, 0
    elif kind == 3:
        exp, frac = exp_max, frac or 1
    elif kind == 4:
        exp = rng.choice((1, exp_max - 1))
    else:
        exp = rng.randrange(1, exp_max)
    return (sign << (exp_bits + frac_bits)) | (exp << frac_bits) | frac


def element_for_scale(rng, elem_type, scale):
    """An element whose scaled value lands near a rounding or saturation edge."""
    frac_bits = {ref.TYPE_FP32: 23, ref.TYPE_BF16: 7, ref.TYPE_FP16: 10}[elem_type]
    bias = {ref.TYPE_FP32: 127, ref.TYPE_BF16: 127, ref.TYPE_FP16: 15}[elem_type]
    exp_bits = {ref.TYPE_FP32: 8, ref.TYPE_BF16: 8, ref.TYPE_FP16: 5}[elem_type]
    # value = 1.f * 2^(exp - bias) * 2^scale lands at 2^target
    target = rng.choice((rng.randrange(-3, 27), 24, 25, 26, -1, 0, 1))
    exp = target - scale + bias
    if not 1 <= exp < (1 << exp_bits) - 1:
        return None
    frac = rng.getrandbits(frac_bits)
    if target < frac_bits and rng.getrandbits(1):
        # exactly half an integer step below the kept bits
        drop = frac_bits - max(target, 0)
        frac = (frac & ~((1 << drop) - 1)) | (1 << (drop - 1))
    sign = rng.getrandbits(1)
    return (sign << (exp_bits + frac_bits)) | (exp << frac_bits) | frac


def cvt_in_element(rng, elem_type, exact, scale):
    if exact and elem_type in FLOAT_TYPES and rng.randrange(2):
        element = element_for_scale(rng, elem_type, scale)
        if element is not None:
            return element
    if elem_type == ref.TYPE_FP32:
        return fp32_class(rng)
    if elem_type == ref.TYPE_BF16:
        return half_pattern(rng, 8, 7)
    if elem_type == ref.TYPE_FP16:
        return half_pattern(rng, 5, 10)
    return int_operand(rng)


def fixed_value(rng):
    kind = rng.randrange(5)
    if kind == 0:
        return rng.choice((0, 1, 0xFFFFFFFF, 0x7FFFFFFF, 0x80000000, 1 << 25, (-(1 << 25)) & ref.MASK32))
    width = rng.randrange(1, 33)
    value = rng.getrandbits(width) | (1 << (width - 1))
    if kind == 1:
        # a tie below bit 8, 11 or 24
        keep = rng.choice((8, 11, 24))
        if width > keep + 1:
            drop = width - keep
            value = (value & ~((1 << drop) - 1)) | (1 << (drop - 1))
    if rng.getrandbits(1):
        value = -value
    return value & ref.MASK32


def narrowing_source(rng, out_type):
    """FP32 values near the BF16 or FP16 rounding, overflow and subnormal edges."""
    if rng.randrange(3) == 0:
        return fp32_class(rng)
    sign = rng.getrandbits(1)
    if out_type == ref.TYPE_FP16:
        exp = rng.choice((rng.randrange(98, 146), 142, 143, 102, 103, 112, 113))
        drop = 13 if exp >= 113 else min(23, 13 + 113 - exp)
    else:
        exp = rng.choice((rng.randrange(1, 255), 1, 254, 0))
        drop = 16
    frac = rng.getrandbits(23)
    if rng.getrandbits(1) and drop <= 23:
        frac = (frac & ~((1 << drop) - 1)) | (1 << (drop - 1))
    if rng.randrange(4) == 0:
        frac |= ((1 << 23) - 1) ^ ((1 << drop) - 1)
    return fp32(sign, exp, frac)


def in_range_element(rng, elem_type):
    """A float from 2^-27 to 4096 in magnitude, or an FP16 subnormal."""
    sign = rng.getrandbits(1)
    if elem_type == ref.TYPE_FP16:
        if rng.randrange(8) == 0:
            return (sign << 15) | (rng.getrandbits(10) or 1)
        exp = rng.randrange(1, 28)
        frac = 0 if exp == 27 else rng.getrandbits(10)
        return (sign << 15) | (exp << 10) | frac
    exp = rng.randrange(100, 140)
    if elem_type == ref.TYPE_BF16:
        frac = 0 if exp == 139 else rng.getrandbits(7)
        return (sign << 15) | (exp << 7) | frac
    frac = 0 if exp == 139 else rng.getrandbits(23)
    return fp32(sign, exp, frac)


def outside_word(rng, elem_type, fill):
    """What a lane past the element count may hold: zero bytes or another beat."""
    if fill == 0:
        return 0
    if elem_type in (ref.TYPE_BF16, ref.TYPE_FP16):
        pattern = half_pattern(rng, 8, 7) if elem_type == ref.TYPE_BF16 else half_pattern(rng, 5, 10)
        return rng.choice((pattern, 0x7F80, 0xFC00, 0x7FC0, 0x7BFF))
    if fill == 1:
        return rng.getrandbits(32)
    return rng.choice((0x7F800000, 0xFF800000, 0x7FC00000, 0x7F7FFFFF, 0xCB000000,
                       0x7FFFFFFF, 0x80000000, fp32_class(rng), int_operand(rng)))


def part_line(rng):
    elem_type = rng.choice((ref.TYPE_FP32,) * 4 + ALL_TYPES)
    floating = elem_type in FLOAT_TYPES
    exact = 1 if floating and rng.randrange(4) else rng.getrandbits(1)
    scale = rng.choice((0, 8)) if rng.randrange(2) else pick_scale(rng)
    count = rng.choice((8, rng.randrange(PART_LANES + 1), PART_LANES, 1))
    fill = rng.randrange(3)
    elements = []
    for _ in range(count):
        if floating and rng.randrange(4):
            elements.append(in_range_element(rng, elem_type))
        else:
            data = cvt_in_element(rng, elem_type, exact, scale)
            elements.append(data & 0xFFFF if elem_type in (ref.TYPE_BF16, ref.TYPE_FP16) else data)
    words = elements + [outside_word(rng, elem_type, fill) for _ in range(PART_LANES - count)]
    values, sat = ref.cvt_in_line(elem_type, exact, scale & 0xFF, elements, PART_LANES)
    return elem_type, exact, scale & 0xFF, count, words, values, sat


def pick_scale(rng):
    if rng.randrange(3) == 0:
        return rng.choice(SCALE_EDGES)
    return rng.randrange(-128, 128)


# WRITERS


def write_alu(rng, path):
    blocks = []
    for mode, count in ALU_COUNTS.items():
        blocks += [mode] * (count // BLOCK)
    rng.shuffle(blocks)
    with open(path, "w") as out:
        out.write("%d\n" % (len(blocks) * BLOCK))
        for mode in blocks:
            for _ in range(BLOCK):
                a, b = alu_operands(rng, mode)
                result, sat = ref.alu(mode, a, b)
                out.write("%x %08x %08x %08x %x\n" % (mode, a, b, result, sat))
    return len(blocks) * BLOCK


def write_cvt_in(rng, path):
    with open(path, "w") as out:
        out.write("%d\n" % (CVT_IN_BLOCKS * BLOCK))
        for _ in range(CVT_IN_BLOCKS):
            elem_type = rng.choice(ALL_TYPES + FLOAT_TYPES)
            exact = rng.getrandbits(1)
            scale = pick_scale(rng)
            for _ in range(BLOCK):
                data = cvt_in_element(rng, elem_type, exact, scale)
                if elem_type in (ref.TYPE_BF16, ref.TYPE_FP16):
                    data &= 0xFFFF
                result, sat = ref.cvt_in(elem_type, exact, scale & 0xFF, data)
                out.write("%x %x %02x %08x %08x %x\n" % (elem_type, exact, scale & 0xFF, data, result, sat))
    return CVT_IN_BLOCKS * BLOCK


def write_cvt_out(rng, path):
    with open(path, "w") as out:
        out.write("%d\n" % (CVT_OUT_BLOCKS * BLOCK))
        for _ in range(CVT_OUT_BLOCKS):
            out_type = rng.choice(ALL_TYPES + FLOAT_TYPES)
            exact = rng.getrandbits(1)
            scale = pick_scale(rng)
            for _ in range(BLOCK):
                if exact:
                    data = fixed_value(rng)
                elif out_type in (ref.TYPE_BF16, ref.TYPE_FP16):
                    data = narrowing_source(rng, out_type)
                else:
                    data = fp32_class(rng)
                result = ref.cvt_out(out_type, exact, scale & 0xFF, data)
                out.write("%x %x %02x %08x %08x\n" % (out_type, exact, scale & 0xFF, data, result))
    return CVT_OUT_BLOCKS * BLOCK


def write_cvt_in_part(rng, path):
    with open(path, "w") as out:
        out.write("%d\n" % PART_LINES)
        for _ in range(PART_LINES):
            elem_type, exact, scale, count, words, values, sat = part_line(rng)
            out.write("%x %x %02x %02x %s %s %x\n" % (
                elem_type, exact, scale, count, " ".join("%08x" % word for word in words),
                " ".join("%08x" % value for value in values), sat))
    return PART_LINES


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: gen.py <outdir> <seed>")
    outdir = sys.argv[1]
    rng = random.Random(int(sys.argv[2]))
    os.makedirs(outdir, exist_ok=True)
    alu = write_alu(rng, os.path.join(outdir, "alu.txt"))
    cvt_in = write_cvt_in(rng, os.path.join(outdir, "cvt_in.txt"))
    cvt_out = write_cvt_out(rng, os.path.join(outdir, "cvt_out.txt"))
    part = write_cvt_in_part(rng, os.path.join(outdir, "cvt_in_part.txt"))
    print("gen.py: %d ALU, %d cvt_in, %d cvt_out vectors and %d partial lines in %s"
          % (alu, cvt_in, cvt_out, part, outdir))


if __name__ == "__main__":
    main()
