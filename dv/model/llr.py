import numpy as np

from dv.model.pkg import GRAY_NP, LANE_LLR, LLR_MAX, N_LEVEL, N_STREAM, vrnd
from dv.model.search import level_column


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


def magnitude(delta, scale_mantissa, scale_exponent):
    raw = vrnd(delta * scale_mantissa, scale_exponent + 20)
    return np.minimum(np.maximum(raw, 1), LLR_MAX), raw > LLR_MAX


class LlrResult:
    def __init__(self, llr, keep, saturated, clipped):
        self.llr = llr
        self.keep = keep
        self.saturated = saturated
        self.clipped = clipped


def generate(tree, perm, bits, scale_mantissa, scale_exponent, clip, lane_valid):
    """LLR bytes (T, 4, 12) in original stream lanes, TKEEP (T, 4, 12) and per-tone flags.

    bits (T, 8) are per tree level, lane_valid (T, 4) per original stream.
    """
    tones = perm.shape[0]
    llr = np.zeros((tones, N_STREAM, LANE_LLR), dtype=np.int64)
    keep = np.zeros((tones, N_STREAM, LANE_LLR), dtype=bool)
    saturated = np.zeros(tones, dtype=bool)
    clipped = np.zeros(tones, dtype=bool)
    clip_value = np.maximum(np.asarray(clip, dtype=np.int64), 1)
    rows = np.arange(tones)
    best_distance = tree.distance[:, 0]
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
            bit = label_bit(symbols, level_bits[:, None], k)
            differs = (bit != bit[:, :1]) & tree.valid
            found = differs.any(axis=1)
            counter = np.argmax(differs, axis=1)
            delta = tree.distance[rows, counter] - best_distance
            mag, sat = magnitude(delta, scale_mantissa, scale_exponent)
            mag = np.where(found, mag, clip_value)
            value = np.where(bit[:, 0] == 0, mag, -mag)
            byte = offset + k
            llr[rows[used], stream[used], byte[used]] = value[used]
            keep[rows[used], stream[used], byte[used]] = True
            saturated |= used & found & sat
            clipped |= used & ~found
    return LlrResult(llr, keep, saturated, clipped)
