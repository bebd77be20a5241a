import numpy as np

from dv.model.pkg import GRAY_NP, GRAY_TABLE, LANE_LLR, LLR_MAX, N_LEVEL, N_STREAM, PM_SAT, WEIGHT_SHIFT, vrnd
from dv.model.search import INVALID_KEY, level_column


def label(symbol, bits):
    """Gray label of odd-integer symbols on an axis with the given bits (0 gives 0)."""
    symbol = np.asarray(symbol, dtype=np.int64)
    bits = np.asarray(bits, dtype=np.int64)
    pam = np.left_shift(np.int64(1), bits)
    index = np.clip((symbol + pam - 1) // 2, 0, 63)
    return np.where(bits > 0, GRAY_NP[index] & (pam - 1), 0)


def label_bit(symbol, bits, k):
    """Bit b_k of the axis, b_0 is the most significant label bit."""
    bits = np.asarray(bits, dtype=np.int64)
    return (label(symbol, bits) >> np.maximum(bits - 1 - k, 0)) & 1


# |v| * m reaches 2^66, and every product of 2^62 or more is far past 127 at the largest shift of 55
PRODUCT_LIMIT = float(1 << 62)


def magnitude(value, scale_mantissa, scale_exponent):
    """min(max(rnd(|v| * m, e + 20), 1), 127) and whether the rounded value exceeded 127."""
    value = np.abs(np.asarray(value, dtype=np.int64))
    scale_mantissa = np.asarray(scale_mantissa, dtype=np.int64)
    huge = value.astype(np.float64) * scale_mantissa.astype(np.float64) >= PRODUCT_LIMIT
    raw = vrnd(np.where(huge, 0, value) * scale_mantissa, scale_exponent + 20)
    over = huge | (raw > LLR_MAX)
    return np.where(over, LLR_MAX, np.maximum(raw, 1)), over


class LlrResult:
    def __init__(self, llr, keep, saturated, clipped):
        self.llr = llr
        self.keep = keep
        self.saturated = saturated
        self.clipped = clipped


def best_survivor(metric, valid):
    """Index of the valid survivor with the least metric, ties to the lowest index (T,)."""
    return np.argmin(np.where(valid, metric, INVALID_KEY), axis=1)


def generate(tree, perm, bits, scale_mantissa, scale_exponent, clip, lane_valid, ap_llr=None, ap_product=None):
    """LLR bytes (T, 4, 12) in original stream lanes, TKEEP (T, 4, 12) and per-tone flags.

    bits (T, 8) are per tree level, lane_valid (T, 4) per original stream. ap_llr (T, 4, 12) holds the a priori
    bytes by original stream lane and ap_product (T,) the tone's P; None for no a priori information.
    The output is the extrinsic LLR.
    """
    tones = perm.shape[0]
    llr = np.zeros((tones, N_STREAM, LANE_LLR), dtype=np.int64)
    keep = np.zeros((tones, N_STREAM, LANE_LLR), dtype=bool)
    saturated = np.zeros(tones, dtype=bool)
    clipped = np.zeros(tones, dtype=bool)
    clip_value = np.maximum(np.asarray(clip, dtype=np.int64), 1)
    if ap_llr is None:
        ap_llr = np.zeros((tones, N_STREAM, LANE_LLR), dtype=np.int64)
        ap_product = np.zeros(tones, dtype=np.int64)
    ap_llr = np.asarray(ap_llr, dtype=np.int64)
    ap_product = np.broadcast_to(np.asarray(ap_product, dtype=np.int64), (tones,))
    rows = np.arange(tones)
    best = best_survivor(tree.metric, tree.valid)
    best_metric = tree.metric[rows, best]
    for level in range(N_LEVEL):
        column = level_column(level)
        stream = perm[:, column]
        level_bits = bits[:, level]
        real_bits = bits[:, level - (level % 2)]
        offset = real_bits if level % 2 else np.zeros(tones, dtype=np.int64)
        symbols = tree.paths[:, :, level]
        for k in range(int(level_bits.max(initial=0))):
            used = (k < level_bits) & lane_valid[rows, stream]
            if not used.any():
                continue
            byte = offset + k
            bit = label_bit(symbols, level_bits[:, None], k)
            best_bit = bit[rows, best]
            differs = (bit != best_bit[:, None]) & tree.valid
            counter = np.argmin(np.where(differs, tree.metric, INVALID_KEY), axis=1)
            counter_metric = tree.metric[rows, counter]
            found = differs.any(axis=1) & (counter_metric != PM_SAT)
            delta = np.where(found, counter_metric - best_metric, 0)

            # extrinsic value: the a priori weight leaves the difference
            prior = ap_llr[rows, stream, byte]
            hard = (prior < 0).astype(np.int64)
            weight = np.minimum(np.abs(prior), LLR_MAX) * ap_product << WEIGHT_SHIFT
            agree = np.where(best_bit == hard, 1, -1)
            value = delta - agree * weight
            mag, sat = magnitude(value, scale_mantissa, scale_exponent)
            positive = (best_bit == 0) ^ (value < 0)
            mag = np.where(found, mag, clip_value)
            positive = np.where(found, positive, best_bit == 0)
            out = np.where(positive, mag, -mag)
            llr[rows[used], stream[used], byte[used]] = out[used]
            keep[rows[used], stream[used], byte[used]] = True
            saturated |= used & found & sat
            clipped |= used & ~found
    return LlrResult(llr, keep, saturated, clipped)


def llr_tone(survivors, bits, perm, scale_mantissa, scale_exponent, clip, lane_valid, ap_llr=None, ap_product=0):
    """One tone on python ints: survivors [(valid, metric, path)], bits [8], perm [4], lane_valid [4], ap_llr [4][12].

    Returns the bytes [4][12], TKEEP [4][12], the saturation and the clip flags.
    """
    llr = [[0] * LANE_LLR for _ in range(N_STREAM)]
    keep = [[False] * LANE_LLR for _ in range(N_STREAM)]
    saturated = clipped = False
    live = [(metric, index, path) for index, (valid, metric, path) in enumerate(survivors) if valid]
    best_metric, _, best_path = min(live)
    for level in range(N_LEVEL):
        n = bits[level]
        stream = perm[level_column(level)]
        if not lane_valid[stream]:
            continue
        offset = bits[level - 1] if level % 2 else 0
        for k in range(n):
            def bit_of(path):
                return (GRAY_TABLE[(path[level] + (1 << n) - 1) // 2] >> (n - 1 - k)) & 1

            c = bit_of(best_path)
            others = [(metric, index) for metric, index, path in live if bit_of(path) != c]
            byte = offset + k
            if not others or min(others)[0] == PM_SAT:
                value = max(clip, 1) if c == 0 else -max(clip, 1)
                clipped = True
            else:
                delta = min(others)[0] - best_metric
                prior = ap_llr[stream][byte] if ap_llr is not None else 0
                weight = min(abs(prior), LLR_MAX) * ap_product * (1 << WEIGHT_SHIFT)
                v = delta - (1 if c == (1 if prior < 0 else 0) else -1) * weight
                shift = scale_exponent + 20
                raw = (abs(v) * scale_mantissa + (1 << (shift - 1))) >> shift if shift > 0 else abs(v) * scale_mantissa
                saturated |= raw > LLR_MAX
                mag = min(max(raw, 1), LLR_MAX)
                value = mag if (c == 0) != (v < 0) else -mag
            llr[stream][byte] = value
            keep[stream][byte] = True
    return llr, keep, saturated, clipped
