"""FP8 E4M3 conversion, page layout and rows."""

import numpy as np
import ml_dtypes

from model import numerics

FP8 = ml_dtypes.float8_e4m3fn
FP8_MAX = 448.0
FP8_NAN = 0x7F
SIGN = 0x80
ROW_BYTES_BF16 = 256
ROW_BYTES_FP8 = 128
TOKENS_PER_PAGE = 32

# Decoded value of every positive code below NaN, from ml_dtypes
CODES = np.arange(0x7F, dtype=np.uint8)
VALUES = CODES.view(FP8).astype(np.float64)
MIDPOINTS = (VALUES[:-1] + VALUES[1:]) / 2.0


def reciprocal(scale):
    """The FP32 reciprocal of an FP32 scale, rounded to nearest even once."""
    with np.errstate(divide="ignore", over="ignore"):
        return float(np.float32(1.0) / np.float32(scale))


def encode_exact(products):
    """Round exact float64 values to E4M3 codes: nearest even, saturate at 448, NaN as 0x7F.

    ml_dtypes rounds a float64 through FP32, which rounds twice, so the
    rounding is done here against the midpoints of the code table instead.
    Every midpoint has at most five significant bits, so the compares are exact.
    """
    values = np.asarray(products, dtype=np.float64)
    nan = np.isnan(values)
    magnitude = np.minimum(np.abs(np.where(nan, 0.0, values)), FP8_MAX)
    low = np.clip(np.searchsorted(VALUES, magnitude, side="right") - 1, 0, len(VALUES) - 2)
    middle = MIDPOINTS[low]
    up = (magnitude > middle) | ((magnitude == middle) & (low % 2 == 1))
    code = np.where(magnitude >= FP8_MAX, len(VALUES) - 1, low + up)
    # The sign survives a rounding to zero, but every NaN is stored as 0x7F
    code = code | np.where(np.signbit(values), SIGN, 0)
    codes = np.where(nan, FP8_NAN, code).astype(np.uint8)
    return codes.reshape(np.shape(products))


def quantize(row, scale):
    """E4M3 codes of a BF16 row stored with a scale: row times the FP32 reciprocal."""
    bf16 = numerics.to_bf16(row).astype(np.float64)
    # A BF16 times an FP32 has at most 32 significant bits, exact in float64
    with np.errstate(invalid="ignore"):
        return encode_exact(bf16 * reciprocal(scale))


def decode(codes):
    return np.asarray(codes, dtype=np.uint8).view(FP8).astype(np.float64)


class RowFormat:
    """Where the rows of one layer's pages sit, and how a row is stored."""

    def __init__(self, fmt, k_scale=1.0, v_scale=1.0):
        self.fmt = fmt
        self.k_scale = k_scale
        self.v_scale = v_scale
        self.row_bytes = ROW_BYTES_FP8 if fmt else ROW_BYTES_BF16
        self.v_offset = TOKENS_PER_PAGE * self.row_bytes

    def k_address(self, page_address, row):
        return page_address + self.row_bytes * row

    def v_address(self, page_address, row):
        return page_address + self.v_offset + self.row_bytes * row

    def store(self, row, which):
        """Bytes of a row as the engine stores it, and their decoded float64 values."""
        if not self.fmt:
            values = numerics.to_bf16(row).astype(np.float64)
            return numerics.bf16_bytes(values), values
        codes = quantize(row, self.k_scale if which == "k" else self.v_scale)
        return codes.tobytes(), decode(codes)


def row_format(model, layer, kv_head):
    """The row format of a table under the model's active configuration."""
    config = model.layers[layer]
    k_scale, v_scale = model.scales.get((layer, kv_head), (1.0, 1.0))
    if config.fmt:
        return RowFormat(1, k_scale, v_scale)
    return RowFormat(0)


def selfcheck():
    """Compare the encoder with ml_dtypes wherever ml_dtypes rounds once.

    Every BF16 value and random FP32 values are exact in FP32, so ml_dtypes
    rounds them once. It turns
    values past 448 into NaN where the engine saturates, so those are checked
    against 448 instead. Returns the number of values compared.
    """
    bits = np.arange(1 << 16, dtype=np.uint32).astype(np.uint16)
    with np.errstate(invalid="ignore"):
        values = bits.view(ml_dtypes.bfloat16).astype(np.float64)
    ours = encode_exact(values)
    reference = values.astype(np.float32).astype(FP8).view(np.uint8)
    finite = np.isfinite(values) & (np.abs(values) < FP8_MAX + 16.0)
    mismatch = finite & (ours != reference)
    assert not mismatch.any(), f"E4M3 encoder differs from ml_dtypes at BF16 0x{int(bits[mismatch][0]):04x}"
    big = ~np.isnan(values) & (np.abs(values) > FP8_MAX)
    want = np.where(np.signbit(values[big]), SIGN | 0x7E, 0x7E)
    assert np.all(ours[big] == want), "values past 448 do not saturate"
    assert np.all(ours[np.isnan(values)] == FP8_NAN), "NaN is not stored as 0x7F"
    # Random FP32 values, which ml_dtypes also rounds once
    patterns = np.random.default_rng(8).integers(0, 1 << 32, size=1 << 20, dtype=np.uint64).astype(np.uint32)
    singles = patterns.view(np.float32)
    singles = singles[np.isfinite(singles) & (np.abs(singles) < FP8_MAX + 16.0)]
    wrong = encode_exact(singles.astype(np.float64)) != singles.astype(FP8).view(np.uint8)
    assert not wrong.any(), f"E4M3 encoder differs from ml_dtypes at FP32 {singles[wrong][0]!r}"

    # One rounding: just above a tie goes up, where rounding through FP32 would go down
    above_tie = 1.0625 + 2.0**-30
    assert encode_exact(np.array([above_tie]))[0] == 0x39, "a value above a tie rounds down"
    return int(values.size + singles.size)
