"""Reference model of the score array and the softmax unit.

Scores follow the aligned-integer rule of the numerics section bit for bit.
The softmax side gives x = fp32(s * c) and the running maximum exactly, and
p, the rescale steps and the slot sums in float64 for comparison with a
tolerance.
"""

import math
import os

import ml_dtypes
import numpy as np

# Head dimension and heads a pass of the units under test. A suite at another
# configuration sets both, and the tests check them against the testbench.
DIM = int(os.environ.get("QK_SMX_HEAD_DIM", "128"))
HEADS = int(os.environ.get("QK_SMX_HEADS_PER_PASS", "8"))
LOG2E_BITS = 0x3FB8AA3B
QNAN = 0x7FC00000
MAX_NONE = -32768
TK_TOKEN, TK_JOB_START, TK_END = 0, 1, 2
KIND_GLOBAL, KIND_LOCAL = 0, 1
# Lanes a pass carries on the streams, whatever the heads a pass of the units
PASS_HEADS = 8
DTOK_W = 3
ST_OK, ST_BT_INVALID, ST_READ_ERR = 0x00, 0x05, 0x06

# Aligned products keep 16 bits below the 16-bit significand product
ALIGN_FRAC = 16
ALIGN_W = 32
SCORE_EXP_OFFSET = 284


def bf16_bits(values):
    """BF16 bit patterns of float values, rounded to nearest even."""
    arr = np.asarray(values, dtype=np.float32).astype(ml_dtypes.bfloat16)
    return arr.view(np.uint16).astype(np.int64)


def fp8_bits(values):
    """FP8 E4M3 bytes of float values, rounded to nearest even with saturation."""
    arr = np.clip(np.asarray(values, dtype=np.float32), -448.0, 448.0)
    return arr.astype(ml_dtypes.float8_e4m3fn).view(np.uint8).astype(np.int64)


def fp8_to_bf16(raw):
    """BF16 bits of FP8 E4M3 bytes; every E4M3 value is exact in BF16."""
    arr = np.asarray(raw, dtype=np.uint8).view(ml_dtypes.float8_e4m3fn).astype(np.float32)
    return bf16_bits(arr)


def bf16_values(bits):
    return np.asarray(bits, dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)


def f32_from_bits(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


def f32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def is_nan32(bits):
    return (bits >> 23) & 0xFF == 0xFF and (bits & 0x7FFFFF) != 0


def round_fp32(sign, mag, exp2):
    """FP32 bits of (-1)^sign * mag * 2^exp2, round to nearest even."""
    if mag == 0:
        return sign << 31
    lead = mag.bit_length() - 1
    biased = lead + exp2 + 127
    shift = lead - 23 if biased >= 1 else lead - 23 + (1 - biased)
    if shift > 0:
        q = mag >> shift
        rem = mag & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rem > half or (rem == half and (q & 1)):
            q += 1
    else:
        q = mag << (-shift)
    if biased >= 1:
        if q == 1 << 24:
            q >>= 1
            biased += 1
        if biased >= 255:
            return (sign << 31) | 0x7F800000
        return (sign << 31) | (biased << 23) | (q - (1 << 23))
    if q == 1 << 23:
        return (sign << 31) | (1 << 23)
    return (sign << 31) | q


def dot_score(q_bits, k_bits):
    """Score bits of one head: products aligned to the largest exponent."""
    q_bits = np.asarray(q_bits, dtype=np.int64)
    k_bits = np.asarray(k_bits, dtype=np.int64)
    q_exp = (q_bits >> 7) & 0xFF
    k_exp = (k_bits >> 7) & 0xFF
    if np.any(q_exp == 0xFF) or np.any(k_exp == 0xFF):
        return QNAN
    q_sig = np.where(q_exp != 0, 0x80, 0) | (q_bits & 0x7F)
    k_sig = np.where(k_exp != 0, 0x80, 0) | (k_bits & 0x7F)
    prod = q_sig * k_sig
    exp = np.maximum(q_exp, 1) + np.maximum(k_exp, 1)
    exp = np.where(prod == 0, 0, exp)
    emax = int(exp.max())
    dist = emax - exp
    mag = np.where((exp != 0) & (dist < ALIGN_W), (prod << ALIGN_FRAC) >> np.minimum(dist, 63), 0)
    sign = ((q_bits >> 15) ^ (k_bits >> 15)) & 1
    total = int(np.where(sign == 1, -mag, mag).sum())
    return round_fp32(1 if total < 0 else 0, abs(total), emax - SCORE_EXP_OFFSET)


def dot_exact(q_bits, k_bits):
    """Exact dot product, correctly rounded to float64, or None with NaN/Inf."""
    qv = bf16_values(q_bits)
    kv = bf16_values(k_bits)
    if not (np.all(np.isfinite(qv)) and np.all(np.isfinite(kv))):
        return None
    return math.fsum((qv * kv).tolist())


def dot_bound(q_bits, k_bits):
    """Largest truncation error of the aligned sum, one grid unit per term."""
    q_bits = np.asarray(q_bits, dtype=np.int64)
    k_bits = np.asarray(k_bits, dtype=np.int64)
    q_exp = (q_bits >> 7) & 0xFF
    k_exp = (k_bits >> 7) & 0xFF
    q_sig = np.where(q_exp != 0, 0x80, 0) | (q_bits & 0x7F)
    k_sig = np.where(k_exp != 0, 0x80, 0) | (k_bits & 0x7F)
    exp = np.where(q_sig * k_sig == 0, 0, np.maximum(q_exp, 1) + np.maximum(k_exp, 1))
    emax = int(exp.max())
    return DIM * math.ldexp(1.0, emax - SCORE_EXP_OFFSET)


def ulp32(value):
    value = abs(value)
    if value < math.ldexp(1.0, -126):
        return math.ldexp(1.0, -149)
    return math.ldexp(1.0, math.frexp(value)[1] - 24)


def mul32(a_bits, b_bits):
    a = np.array([a_bits], dtype=np.uint32).view(np.float32)
    b = np.array([b_bits], dtype=np.uint32).view(np.float32)
    with np.errstate(all="ignore"):
        return int((a * b).view(np.uint32)[0])


def pass_scale(sm_scale_bits, k_scale_bits):
    return mul32(mul32(sm_scale_bits, LOG2E_BITS), k_scale_bits)


def ceil_clamped(x):
    if math.isnan(x):
        return None
    if x >= 32767:
        return 32767
    if x <= -32768:
        return -32768
    return max(-32768, min(32767, math.ceil(x)))


class LaneMask:
    """Positions of a pass's lanes and the layer's mask settings."""

    def __init__(self, kind=KIND_GLOBAL, sinks=0, window=0, qa=0, dtok=None):
        self.kind = kind
        self.sinks = sinks
        self.window = window
        self.qa = qa
        self.dtok = list(dtok) if dtok is not None else [0] * PASS_HEADS
        self.dtok += [0] * (PASS_HEADS - len(self.dtok))

    def sees(self, lane, key):
        """Whether the row of this lane attends to the key at this position."""
        q = self.qa + self.dtok[lane]
        return key <= q and (self.kind == KIND_GLOBAL or key < self.sinks or key + self.window > q)

    def packed(self):
        """The bits of lane_mask_t."""
        value = self.kind
        value = (value << 7) | self.sinks
        value = (value << 16) | self.window
        value = (value << 21) | self.qa
        dtok = 0
        for lane in range(PASS_HEADS):
            dtok |= self.dtok[lane] << (DTOK_W * lane)
        return (value << (DTOK_W * PASS_HEADS)) | dtok


class HeadState:
    """Running maximum and slot sum of one head within a pass."""

    def __init__(self):
        self.max = None
        self.terms = []
        self.nan = False
        self.seen = False


class SoftmaxModel:
    """Turns the score stream into the expected prob and part streams."""

    def __init__(self):
        self.c_bits = 0
        self.heads = [HeadState() for _ in range(HEADS)]

    def beat(self, beat):
        kind = beat["kind"]
        prob = {k: beat[k] for k in ("kind", "job", "pass", "status", "row", "slot_last", "heads")}
        part = None
        all_skip = [1] * PASS_HEADS
        if kind == TK_JOB_START:
            self.c_bits = pass_scale(beat["sm_scale"], beat["k_scale"])
            self.heads = [HeadState() for _ in range(HEADS)]
            prob.update(skip=1, lane_skip=all_skip, p=[0.0] * HEADS, rescale=[0] * HEADS, x=[0.0] * HEADS)
            return prob, None
        if kind == TK_END:
            prob.update(skip=1, lane_skip=all_skip, p=[0.0] * HEADS, rescale=[0] * HEADS, x=[0.0] * HEADS)
            part = {"kind": TK_END, "job": beat["job"], "pass": beat["pass"], "status": beat["status"], "lane_empty": all_skip}
            return prob, part
        # A lane takes the key only where the page's live range and its own mask both allow it
        lanes = beat.get("lanes")
        if lanes is None:
            lanes = [bool(beat["live"]) and h < beat["heads"] for h in range(PASS_HEADS)]
        p_list, rescale, x_list, y_list = [], [], [], []
        for h in range(HEADS):
            st = self.heads[h]
            x_bits = mul32(beat["score"][h], self.c_bits)
            x = f32_from_bits(x_bits)
            x_list.append(x)
            live = lanes[h]
            st.seen = st.seen or live
            if not live:
                p_list.append(0.0)
                rescale.append(0)
                y_list.append(None)
                continue
            if math.isnan(x):
                p_list.append(math.nan)
                rescale.append(0)
                y_list.append(None)
                st.nan = True
                continue
            cx = ceil_clamped(x)
            d = 0
            if st.max is None:
                st.max = cx
            elif cx > st.max:
                d = cx - st.max
                st.max = cx
            rescale.append(min(d, 255))
            y = min(x - st.max, 0.0) if not math.isinf(x) else (0.0 if x > 0 else -math.inf)
            p = 0.0 if y < -126 else 2.0**y
            p_list.append(p)
            y_list.append(y)
            st.terms.append((p, st.max))
        lane_skip = [0 if lanes[h] else 1 for h in range(PASS_HEADS)]
        prob.update(skip=0 if any(lanes) else 1, lane_skip=lane_skip, p=p_list, rescale=rescale, x=x_list, y=y_list)
        if beat["slot_last"]:
            maxes, sums = [], []
            empty = [1] * PASS_HEADS
            for h in range(HEADS):
                st = self.heads[h]
                empty[h] = 0 if st.seen else 1
                st.seen = False
                if st.max is None:
                    maxes.append(MAX_NONE)
                    sums.append(math.nan if st.nan else 0.0)
                else:
                    maxes.append(st.max)
                    total = math.fsum(p * 2.0 ** (m - st.max) for p, m in st.terms)
                    sums.append(math.nan if st.nan else total)
                st.terms = []
                st.nan = False
            part = {
                "kind": TK_TOKEN,
                "job": beat["job"],
                "pass": beat["pass"],
                "status": beat["status"],
                "max": maxes,
                "sum": sums,
                "lane_empty": empty,
            }
        return prob, part


def prob_matches(hw_bits, ref, y=None):
    """p within 2^-22 relative, zero below 2^-126 with a margin at the edge."""
    hw = f32_from_bits(hw_bits)
    if math.isnan(ref):
        return is_nan32(hw_bits)
    edge = math.ldexp(1.0, -126)
    if y is not None and abs(y + 126) <= 2.0**-20:
        return hw == 0.0 or abs(hw - edge) <= edge * 2.0**-21
    if ref == 0.0:
        return hw == 0.0
    return abs(hw - ref) <= ref * 2.0**-22


def sum_matches(hw_bits, ref, count):
    hw = f32_from_bits(hw_bits)
    if math.isnan(ref):
        return is_nan32(hw_bits)
    tol = ref * 2.0**-21 + (4 * count + 4) * 2.0**-30
    return abs(hw - ref) <= tol
