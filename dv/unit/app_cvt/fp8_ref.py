"""Bit-exact reference of the FP8 append conversion.

The new K or V element (BF16) is multiplied exactly by the FP32 reciprocal of
the scale, and the product is rounded once to E4M3 with round to nearest even.
Values beyond 448 saturate, NaN is written as 0x7F, and a zero keeps its sign.
"""

import bisect
import math
import struct
from fractions import Fraction

import numpy as np

FP8_NAN = 0x7F
FP8_MAX_CODE = 0x7E
E4M3_VALUES = [
    Fraction(code & 7, 1 << 9) if code >> 3 == 0 else Fraction(8 + (code & 7)) * Fraction(2) ** ((code >> 3) - 10)
    for code in range(FP8_MAX_CODE + 1)
]


def f32_from_bits(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def recip_bits(scale_bits):
    """IEEE binary32 1/scale, round to nearest even, subnormals kept."""
    with np.errstate(divide="ignore", over="ignore", under="ignore", invalid="ignore"):
        scale = np.frombuffer(struct.pack("<I", scale_bits), dtype="<f4")[0]
        result = np.float32(1.0) / scale
    return int(np.array([result], dtype="<f4").view("<u4")[0])


def unpack_f32(bits):
    """(sign, nan, inf, zero, exp, sig) with the significand normalized to 24 bits."""
    sign = bits >> 31
    exp = (bits >> 23) & 0xFF
    man = bits & 0x7FFFFF
    if exp == 0xFF:
        return (sign, int(man != 0), int(man == 0), 0, 0, 0)
    if exp == 0 and man == 0:
        return (sign, 0, 0, 1, 0, 0)
    if exp == 0:
        lead = man.bit_length() - 1
        return (sign, 0, 0, 0, lead - 149, man << (23 - lead))
    return (sign, 0, 0, 0, exp - 127, (1 << 23) | man)


def pack_recip(fields):
    """The RTL's recip_t: sign, nan, inf, zero, 10-bit exponent, 24-bit significand."""
    sign, nan, inf, zero, exp, sig = fields
    return (sign << 37) | (nan << 36) | (inf << 35) | (zero << 34) | ((exp & 0x3FF) << 24) | sig


def unpack_recip(value):
    exp = (value >> 24) & 0x3FF
    if exp >= 0x200:
        exp -= 0x400
    return ((value >> 37) & 1, (value >> 36) & 1, (value >> 35) & 1, (value >> 34) & 1, exp, value & 0xFFFFFF)


def bf16_class(bits):
    exp = (bits >> 7) & 0xFF
    man = bits & 0x7F
    if exp == 0xFF:
        return "nan" if man else "inf"
    if exp == 0 and man == 0:
        return "zero"
    return "finite"


def e4m3_byte(x_bits, r_bits):
    """E4M3 byte of BF16 x times FP32 r, rounded once."""
    x_sign = (x_bits >> 15) & 1
    r_sign = (r_bits >> 31) & 1
    x_cls = bf16_class(x_bits)
    r_exp = (r_bits >> 23) & 0xFF
    r_man = r_bits & 0x7FFFFF
    r_cls = "nan" if r_exp == 0xFF and r_man else "inf" if r_exp == 0xFF else "zero" if (r_bits & 0x7FFFFFFF) == 0 else "finite"
    if "nan" in (x_cls, r_cls) or {x_cls, r_cls} == {"zero", "inf"}:
        return FP8_NAN
    sign = (x_sign ^ r_sign) << 7
    if "inf" in (x_cls, r_cls):
        return sign | FP8_MAX_CODE
    if "zero" in (x_cls, r_cls):
        return sign
    x_value = Fraction(f32_from_bits(x_bits << 16))
    r_value = Fraction(f32_from_bits(r_bits))
    magnitude = abs(x_value * r_value)
    if magnitude > E4M3_VALUES[-1]:
        return sign | FP8_MAX_CODE
    upper = bisect.bisect_left(E4M3_VALUES, magnitude)
    if E4M3_VALUES[upper] == magnitude:
        return sign | upper
    lower = upper - 1
    below = magnitude - E4M3_VALUES[lower]
    above = E4M3_VALUES[upper] - magnitude
    if below < above or (below == above and lower % 2 == 0):
        return sign | lower
    return sign | upper


def bf16_bits_of(value):
    """BF16 bits of a float, round to nearest even (NaN kept quiet)."""
    bits = f32_bits(value)
    if math.isnan(value):
        return 0x7FC0
    rounding = 0x7FFF + ((bits >> 16) & 1)
    return ((bits + rounding) >> 16) & 0xFFFF
