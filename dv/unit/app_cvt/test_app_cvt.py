"""Unit tests of the FP8 append reciprocal and the BF16 to E4M3 converter."""

import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from fp8_ref import bf16_bits_of, e4m3_byte, f32_bits, pack_recip, recip_bits, unpack_f32, unpack_recip

LANES = 8
WATCHDOG = 200


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    dut.rst_ni.value = 0
    dut.recip_in_valid_i.value = 0
    dut.recip_in_tag_i.value = 0
    dut.recip_in_scale_i.value = 0
    dut.cvt_in_valid_i.value = 0
    dut.cvt_in_side_i.value = 0
    dut.cvt_in_data_i.value = 0
    dut.cvt_in_recip_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2)


def scale_cases(rng, count):
    """Scales across the whole FP32 range, with the special and boundary values."""
    fixed = [
        0x3F800000, 0x40400000, 0x3DCCCCCD, 0x00000000, 0x80000000, 0x7F800000, 0xFF800000,
        0x7FC00000, 0xFFC00001, 0x7F7FFFFF, 0x7F000000, 0x7F000001, 0x7E800000, 0x7EFFFFFF,
        0x00800000, 0x00400000, 0x00200000, 0x00200001, 0x001FFFFF, 0x00000001, 0x007FFFFF,
        0x3FFFFFFF, 0x3F800001, 0xBF800001, 0x43E00000, 0x3B800000,
    ]
    cases = list(fixed)
    while len(cases) < count:
        kind = rng.random()
        if kind < 0.5:
            exp = rng.randint(1, 254)
        elif kind < 0.7:
            exp = rng.choice([0, 1, 2, 252, 253, 254])
        else:
            exp = rng.randint(117, 137)
        cases.append((rng.getrandbits(1) << 31) | (exp << 23) | rng.getrandbits(23))
    return cases


def recip_matches(got, expected):
    g_sign, g_nan, g_inf, g_zero, g_exp, g_sig = got
    e_sign, e_nan, e_inf, e_zero, e_exp, e_sig = expected
    if e_nan:
        return g_nan == 1
    if (g_nan, g_inf, g_zero) != (0, e_inf, e_zero) or g_sign != e_sign:
        return False
    if e_inf or e_zero:
        return True
    return (g_exp, g_sig) == (e_exp, e_sig)


@cocotb.test()
async def test_recip_exact(dut):
    """The reciprocal equals IEEE binary32 1/scale for normal, subnormal and special scales."""
    await start(dut)
    rng = random.Random(5)
    cases = scale_cases(rng, 3000)
    sent = []
    got = []

    async def collect():
        while len(got) < len(cases):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.recip_out_valid_o.value):
                got.append((int(dut.recip_out_tag_o.value), int(dut.recip_out_o.value)))

    collector = cocotb.start_soon(collect())
    for index, scale in enumerate(cases):
        # Back to back, with a gap now and then
        if rng.random() < 0.1:
            dut.recip_in_valid_i.value = 0
            await RisingEdge(dut.clk_i)
        dut.recip_in_valid_i.value = 1
        dut.recip_in_tag_i.value = index % 16
        dut.recip_in_scale_i.value = scale
        sent.append(scale)
        await RisingEdge(dut.clk_i)
        if index % 1000 == 999:
            dut._log.info("recip: %d scales sent", index + 1)
    dut.recip_in_valid_i.value = 0
    await ClockCycles(dut.clk_i, 40)
    assert collector.done(), f"recip: {len(got)} of {len(cases)} results came out"

    bad = 0
    for index, (scale, (tag, value)) in enumerate(zip(sent, got)):
        assert tag == index % 16, f"recip: result {index} carries tag {tag}"
        expected = unpack_f32(recip_bits(scale))
        result = unpack_recip(value)
        if not recip_matches(result, expected):
            bad += 1
            if bad <= 10:
                dut._log.error("recip of 0x%08x: got %s expected %s", scale, result, expected)
    dut._log.info("recip: %d scales compared, %d wrong", len(cases), bad)
    assert bad == 0, f"recip: {bad} of {len(cases)} reciprocals wrong"


def element_cases(rng, scale):
    """BF16 elements near the interesting points of the scaled E4M3 range."""
    kind = rng.random()
    if kind < 0.05:
        return rng.choice([0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0xFFC1, 0x0001, 0x807F, 0x0040])
    if kind < 0.15:
        return rng.getrandbits(16)
    if kind < 0.25:
        # Elements whose quotient sits on or next to an E4M3 tie or the saturation point
        target = rng.choice([448.0, 464.0, 480.0, 2.0**-9, 2.0**-10, 1.5 * 2.0**-9, 1.0625, 3.0 * 2.0**-11])
        return bf16_bits_of(target * scale * rng.choice([1.0, 1.0 + 2.0**-7, 1.0 - 2.0**-8]) * rng.choice([1, -1]))
    magnitude = rng.gauss(0.0, 1.0) * scale * 2.0 ** rng.randint(-12, 10)
    return bf16_bits_of(magnitude)


@cocotb.test()
async def test_convert_exact(dut):
    """Every byte equals E4M3 of the exact product of the element and the reciprocal."""
    await start(dut)
    rng = random.Random(9)
    scales = [1.0, 0.5, 3.0, 0.0123, 7.5e-3, 2.0**-20, 1.0 / 3.0, 250.0, -0.75, 2.0**100]
    scales += [struct.unpack("<f", struct.pack("<I", bits))[0] for bits in (0x00000000, 0x7F800000, 0x7FC00000, 0x7F7FFFFF, 0x00000003)]
    scales += [rng.uniform(1e-3, 10.0) for _ in range(20)]
    beats = []
    for scale in scales:
        scale_bits = f32_bits(scale)
        reciprocal = recip_bits(scale_bits)
        for _ in range(64):
            elements = [element_cases(rng, abs(scale) if scale == scale and 0 < abs(scale) < 1e30 else 1.0) for _ in range(LANES)]
            beats.append((scale_bits, reciprocal, elements))
    got = []

    async def collect():
        while len(got) < len(beats):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.cvt_out_valid_o.value):
                got.append((int(dut.cvt_out_side_o.value), int(dut.cvt_out_data_o.value)))

    collector = cocotb.start_soon(collect())
    for index, (_, reciprocal, elements) in enumerate(beats):
        if rng.random() < 0.1:
            dut.cvt_in_valid_i.value = 0
            await RisingEdge(dut.clk_i)
        data = 0
        for lane, element in enumerate(elements):
            data |= element << (16 * lane)
        dut.cvt_in_valid_i.value = 1
        dut.cvt_in_side_i.value = index & 0xFFFF
        dut.cvt_in_data_i.value = data
        dut.cvt_in_recip_i.value = pack_recip(unpack_f32(reciprocal))
        await RisingEdge(dut.clk_i)
    dut.cvt_in_valid_i.value = 0
    await ClockCycles(dut.clk_i, 10)
    assert collector.done(), f"convert: {len(got)} of {len(beats)} beats came out"
    assert int(dut.cvt_busy_o.value) == 0, "convert: busy with nothing in flight"

    bad = 0
    for index, ((scale_bits, reciprocal, elements), (side, data)) in enumerate(zip(beats, got)):
        assert side == index & 0xFFFF, f"convert: beat {index} carries side {side}"
        for lane, element in enumerate(elements):
            expected = e4m3_byte(element, reciprocal)
            seen = (data >> (8 * lane)) & 0xFF
            if seen != expected:
                bad += 1
                if bad <= 10:
                    dut._log.error(
                        "convert 0x%04x with scale 0x%08x (1/scale 0x%08x): got 0x%02x expected 0x%02x",
                        element, scale_bits, reciprocal, seen, expected,
                    )
    dut._log.info("convert: %d elements compared over %d scales, %d wrong", len(beats) * LANES, len(scales), bad)
    assert bad == 0, f"convert: {bad} of {len(beats) * LANES} bytes wrong"
