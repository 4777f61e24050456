"""Number formats and the float64 attention reference."""

import numpy as np
import ml_dtypes

BF16 = ml_dtypes.bfloat16
FP8 = ml_dtypes.float8_e4m3fn
HEAD_DIM = 128
BF16_MANT_BITS = 7


def to_bf16(values):
    """Round float values to BF16 (round to nearest even)."""
    return np.asarray(values, dtype=np.float64).astype(np.float32).astype(BF16)


def bf16_bytes(values):
    return to_bf16(values).view(np.uint16).astype("<u2").tobytes()


def bf16_from_bytes(data):
    return np.frombuffer(bytes(data), dtype="<u2").view(BF16).astype(np.float64)


def fp32_bits(value):
    return int(np.array([value], dtype="<f4").view("<u4")[0])


def bf16_ulp(reference):
    """BF16 unit in the last place at each reference value (subnormal floor)."""
    magnitude = np.abs(np.asarray(reference, dtype=np.float64))
    exponent = np.floor(np.log2(np.where(magnitude > 0, magnitude, 1.0)))
    exponent = np.maximum(exponent, -126.0)
    return np.exp2(exponent - BF16_MANT_BITS)


def attention(query, keys, values, sm_scale, k_scale=1.0, v_scale=1.0, mask=None):
    """Float64 softmax(q.K^T * scale) V over the attended keys.

    query [heads][dim], keys and values [tokens][dim] as float64 of the
    stored (already rounded) numbers. mask [tokens] selects attended keys.
    """
    q = np.asarray(query, dtype=np.float64)
    k = np.asarray(keys, dtype=np.float64) * k_scale
    v = np.asarray(values, dtype=np.float64) * v_scale
    if mask is not None:
        k = k[mask]
        v = v[mask]
    # A NaN or infinity in a head's query or in any key makes that head's output NaN
    broken = ~np.isfinite(q).all(axis=1) | (not np.isfinite(k).all())
    q = np.where(np.isfinite(q), q, 0.0)
    k = np.where(np.isfinite(k), k, 0.0)
    scores = (q @ k.T) * sm_scale
    scores -= scores.max(axis=1, keepdims=True)
    weights = np.exp(scores)
    weights /= weights.sum(axis=1, keepdims=True)
    output = weights @ v
    output[broken] = np.nan
    return output


class Accuracy:
    """Accumulates output errors against the float64 reference.

    The unit of error is max(1 BF16 ulp of the reference, 2^-12 of the
    largest |V| the job attends), so an error of 1.0 is the 1-ulp bound.
    """

    WITHIN_FRACTION = 0.999
    WORST_LIMIT = 4.0

    def __init__(self):
        self.count = 0
        self.within = 0
        self.worst = 0.0
        self.worst_where = None

    def add(self, name, got, reference, max_abs_v):
        got = np.asarray(got, dtype=np.float64)
        reference = np.asarray(reference, dtype=np.float64)
        tolerance = np.maximum(bf16_ulp(reference), max_abs_v * 2.0**-12)
        with np.errstate(invalid="ignore"):
            error = np.abs(got - reference) / np.where(np.isnan(tolerance), 1.0, tolerance)
        # A NaN is right only where the reference is NaN too
        error = np.where(np.isnan(reference), np.where(np.isnan(got), 0.0, np.inf), error)
        error = np.where(np.isnan(got) & ~np.isnan(reference), np.inf, error)
        self.count += error.size
        self.within += int(np.count_nonzero(error <= 1.0))
        index = int(np.argmax(error))
        if float(error.flat[index]) > self.worst:
            self.worst = float(error.flat[index])
            flat_got = got.flat[index]
            flat_ref = reference.flat[index]
            self.worst_where = f"{name} element {index} got {flat_got!r} expected {flat_ref!r}"
        return float(error.max())

    @property
    def fraction(self):
        return self.within / self.count if self.count else 0.0

    def summary(self):
        return (
            f"accuracy: {self.count} outputs, {100.0 * self.fraction:.3f}% within 1 ulp "
            f"(or 2^-12 max|V|), worst {self.worst:.2f} ulp"
            + (f" at {self.worst_where}" if self.worst_where else "")
        )

    def check(self):
        assert self.count > 0, "accuracy: no output was compared"
        assert self.fraction >= self.WITHIN_FRACTION, self.summary()
        assert self.worst <= self.WORST_LIMIT, self.summary()
