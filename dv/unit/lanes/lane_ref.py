"""Reference arithmetic for the reduction lanes, on integer bit patterns.

Every function takes and returns Python ints holding the raw bits. IEEE
results come from softfloatpy (round to nearest even), bfloat16 from
ml_dtypes and float16 from NumPy.
"""

import ml_dtypes
import numpy as np
import softfloatpy as sf

# ELEMENT TYPES
TYPE_FP32 = 0
TYPE_BF16 = 1
TYPE_FP16 = 2
TYPE_INT32 = 3
TYPE_FIX32 = 4

# LANE ALU MODES
ALU_FADD = 0
ALU_FMIN = 1
ALU_FMAX = 2
ALU_IADD = 3
ALU_IMIN = 4
ALU_IMAX = 5
ALU_XADD = 6
ALU_PASS = 7

# CANONICAL NANS
FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0
FP16_QNAN = 0x7E00

FIX_MAX = (1 << 25) - 1
FIX_MIN = -(1 << 25)
MASK32 = 0xFFFFFFFF

sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)


def _f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def _f64(bits):
    return sf.Float64.from_bytes(bits.to_bytes(8, "big"))


def _bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def _signed32(bits):
    bits &= MASK32
    return bits - (1 << 32) if bits & 0x80000000 else bits


def _is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


# FP32 ARITHMETIC


def fp32_add(a, b):
    result = _bits(sf.f32_add(_f32(a), _f32(b)))
    return FP32_QNAN if _is_nan32(result) else result


def _fp32_pick(a, b, want_min):
    if _is_nan32(a) or _is_nan32(b):
        return FP32_QNAN
    fa = _f32(a)
    fb = _f32(b)
    if sf.f32_eq(fa, fb):
        # equal values differ only for zeros, where -0 orders below +0
        a_neg = bool(a & 0x80000000)
        return a if a_neg == want_min else b
    a_less = sf.f32_lt_quiet(fa, fb)
    return a if a_less == want_min else b


def fp32_min(a, b):
    return _fp32_pick(a, b, True)


def fp32_max(a, b):
    return _fp32_pick(a, b, False)


# INTEGER ARITHMETIC


def int_add(a, b):
    return (a + b) & MASK32


def int_min(a, b):
    return a if _signed32(a) <= _signed32(b) else b


def int_max(a, b):
    return a if _signed32(a) >= _signed32(b) else b


def xadd(a, b):
    """Saturating add; returns (result, sat)."""
    total = _signed32(a) + _signed32(b)
    if total > 0x7FFFFFFF:
        return 0x7FFFFFFF, 1
    if total < -0x80000000:
        return 0x80000000, 1
    return total & MASK32, 0


def alu(mode, a, b):
    """One lane ALU operation; returns (result, sat)."""
    if mode == ALU_FADD:
        return fp32_add(a, b), 0
    if mode == ALU_FMIN:
        return fp32_min(a, b), 0
    if mode == ALU_FMAX:
        return fp32_max(a, b), 0
    if mode == ALU_IADD:
        return int_add(a, b), 0
    if mode == ALU_IMIN:
        return int_min(a, b), 0
    if mode == ALU_IMAX:
        return int_max(a, b), 0
    if mode == ALU_XADD:
        return xadd(a, b)
    return a & MASK32, 0


# INPUT CONVERSION


def _widen(elem_type, data):
    """FP32 bits of an FP32, BF16 or FP16 element, NaN made canonical."""
    if elem_type == TYPE_BF16:
        half = np.array([data & 0xFFFF], dtype=np.uint16).view(ml_dtypes.bfloat16)
        result = int(half.astype(np.float32).view(np.uint32)[0])
    elif elem_type == TYPE_FP16:
        half = np.array([data & 0xFFFF], dtype=np.uint16).view(np.float16)
        result = int(half.astype(np.float32).view(np.uint32)[0])
    else:
        result = data & MASK32
    return FP32_QNAN if _is_nan32(result) else result


def _scale_value(scale):
    scale &= 0xFF
    return scale - 256 if scale & 0x80 else scale


def cvt_in(elem_type, exact, scale, data):
    """Element to accumulation value; returns (value, sat)."""
    floating = elem_type in (TYPE_FP32, TYPE_BF16, TYPE_FP16)
    if not floating:
        return data & MASK32, 0
    wide = _widen(elem_type, data)
    if not exact:
        return wide, 0
    if _is_nan32(wide):
        return 0, 1
    # exact in float64: at most 24 significant bits and a power-of-two factor
    single = np.array([wide], dtype=np.uint32).view(np.float32)
    x = np.ldexp(single.astype(np.float64)[0], _scale_value(scale))
    if np.isinf(x):
        fixed = FIX_MAX if x > 0 else FIX_MIN
        return fixed & MASK32, 1
    rounded = np.rint(x)
    if rounded > FIX_MAX:
        return FIX_MAX, 1
    if rounded < FIX_MIN:
        return FIX_MIN & MASK32, 1
    return int(rounded) & MASK32, 0


def cvt_in_line(elem_type, exact, scale, elements, lanes):
    """A line whose first len(elements) lanes hold elements; returns (values, sat).

    Lanes past the elements are not part of the frame. They read as zero and
    never set SAT.
    """
    values = [0] * lanes
    sat = 0
    for lane, data in enumerate(elements):
        values[lane], lane_sat = cvt_in(elem_type, exact, scale, data)
        sat |= lane_sat
    return values, sat


# OUTPUT CONVERSION


def _f64_to_bf16(bits64):
    """Single rounding of a float64 to bfloat16 by round to odd at FP32."""
    flags = sf.get_exception_flags()
    sf.set_exception_flags(0)
    sf.set_rounding_mode(sf.RoundingMode.MIN_MAG)
    truncated = _bits(sf.f64_to_f32(_f64(bits64)))
    inexact = sf.test_exception_flags(sf.ExceptionFlag.INEXACT)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_exception_flags(flags)
    if inexact:
        truncated |= 1
    return _fp32_to_bf16(truncated)


def _fp32_to_bf16(bits):
    if _is_nan32(bits):
        return BF16_QNAN
    single = np.array([bits], dtype=np.uint32).view(np.float32)
    with np.errstate(over="ignore"):
        return int(single.astype(ml_dtypes.bfloat16).view(np.uint16)[0])


def _fp32_to_fp16(bits):
    if _is_nan32(bits):
        return FP16_QNAN
    single = np.array([bits], dtype=np.uint32).view(np.float32)
    with np.errstate(over="ignore"):
        return int(single.astype(np.float16).view(np.uint16)[0])


def cvt_out(out_type, exact, scale, data):
    """Accumulation value to the output element (16-bit types in [15:0])."""
    data &= MASK32
    if out_type not in (TYPE_FP32, TYPE_BF16, TYPE_FP16):
        return data
    if not exact:
        if out_type == TYPE_FP32:
            return data
        if out_type == TYPE_BF16:
            return _fp32_to_bf16(data)
        return _fp32_to_fp16(data)
    # v * 2^-scale is exact in float64, so each conversion below rounds once
    value = np.ldexp(np.float64(_signed32(data)), -_scale_value(scale))
    bits64 = int(np.array([value], dtype=np.float64).view(np.uint64)[0])
    if out_type == TYPE_FP32:
        return _bits(sf.f64_to_f32(_f64(bits64)))
    if out_type == TYPE_FP16:
        return _bits(sf.f64_to_f16(_f64(bits64)))
    return _f64_to_bf16(bits64)
