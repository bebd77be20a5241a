#!/usr/bin/env python3

import argparse
import importlib.util
import os
import random

HERE = os.path.dirname(os.path.abspath(__file__))
SPEC = importlib.util.spec_from_file_location("kbest_gen", os.path.join(HERE, "..", "kbest", "gen.py"))
merge_model = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(merge_model)
SPEC = importlib.util.spec_from_file_location("enum_gen", os.path.join(HERE, "..", "enum", "gen.py"))
level_model = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(level_model)

constant = merge_model.constant
N_STREAM = constant("N_STREAM")
N_LEVEL = constant("N_LEVEL")
K_BEST = constant("K_BEST")
D_FRAC = constant("D_FRAC")
Z_W = constant("Z_W")
REFF_W = constant("REFF_W")
PD_W = merge_model.PD_W
PM_W = merge_model.PM_W
PD_SAT = merge_model.PD_SAT
PM_SAT = merge_model.PM_SAT
WEIGHT_W = merge_model.WEIGHT_W
BITS_AXIS_MAX = merge_model.BITS_AXIS_MAX
usat = merge_model.usat
madd = merge_model.madd
penalty = merge_model.penalty
Ray = merge_model.Ray
List = merge_model.List
sat = level_model.sat
recip_of = level_model.recip_of
residual = level_model.residual
slice_level = level_model.slice_level


class Row:
    def __init__(self, bits, z, r_diag, r_off, inv_r, stream, ap_llr, ap_product):
        self.bits = bits
        self.stream = stream
        self.z = z
        self.r_diag = r_diag
        self.r_off = list(r_off) + [(0, 0)] * (N_STREAM - 1 - len(r_off))
        self.inv_r = inv_r
        self.ap_llr = ap_llr
        self.ap_product = ap_product

    def tokens(self):
        out = [self.bits, self.stream, self.z, self.r_diag]
        for re, im in self.r_off:
            out += [re, im]
        out += [self.inv_r[1], self.inv_r[0]]
        return out + self.ap_llr + [self.ap_product]

    def setup(self):
        hard = 0
        weight = [0] * BITS_AXIS_MAX
        for k in range(self.bits):
            byte = self.ap_llr[k]
            hard |= (1 if byte < 0 else 0) << k
            weight[k] = min(abs(byte), 127) * self.ap_product * 256
        return self.bits, hard, weight


def child_list(row, level, parent, path, setup):
    """The three-ray list of one parent and whether its residual saturated."""
    b, saturated = residual(row, level, path)
    bits = row.bits
    r = row.r_diag
    top, s0, e0 = slice_level(row, b)
    u = 1 if e0 >= 0 else -1
    a = min(abs(e0), 1 << 20)
    clamp = abs(e0) >= (1 << 20)
    large = r >= (1 << 20)
    dead = parent == PM_SAT or clamp
    nearest = (madd(PM_SAT if dead else usat(parent + a * a, PM_W), penalty(s0, setup)), s0)
    above = (top - s0) // 2
    below = (s0 + top) // 2
    counts = [min(above if u > 0 else below, K_BEST - 1), min(below if u > 0 else above, K_BEST - 1)]
    if bits == 0:
        counts = [0, 0]
    rays = []
    for sign, count in zip((-1, 1), counts):
        symbol = s0 - 2 * u * sign
        delta = PD_SAT if large else usat(12 * r * r + sign * 4 * r * a, PD_W)
        front = PM_SAT if dead or large else usat(parent + a * a + sign * 4 * r * a + 4 * r * r, PM_W)
        rays.append(Ray(madd(front, penalty(symbol, setup)), delta, symbol, count, -2 * u * sign))
    return List(1 if u > 0 else 0, nearest, rays[0], rays[1]), saturated


def model_search(rows):
    """The model's enumerator and merge, level by level."""
    search_model = merge_model.search
    parents = [(0, [0] * N_LEVEL)]
    overflow = 0
    for level, row in enumerate(rows):
        row_dict = {"bits": row.bits, "z": row.z, "r_diag": row.r_diag, "r_off": row.r_off,
                    "inv_mantissa": row.inv_r[0], "inv_exponent": row.inv_r[1], "ap_llr": row.ap_llr,
                    "ap_product": row.ap_product}
        padded = [(1, metric, path) for metric, path in parents]
        padded += [(0, 0, [0] * N_LEVEL)] * (K_BEST - len(parents))
        level_out = search_model.enum_tone(level, row_dict, padded, K_BEST)
        overflow |= int(any(saturated for (valid, _, _), saturated in zip(padded, level_out["b_saturated"]) if valid))
        chosen = []
        for valid, index, metric, symbol in search_model.kbest_tone(level_out["lists"], level_out["setup"],
                                                                    level_out["r2x8"], K_BEST):
            if valid:
                path = list(padded[index][2])
                path[level] = symbol
                chosen.append((metric, path))
        parents = chosen
    return parents, overflow


def search(rows):
    """Survivors after the last level and whether any residual of a valid parent saturated."""
    parents = [(0, [0] * N_LEVEL)]
    overflow = 0
    for level, row in enumerate(rows):
        setup = row.setup()
        lists = []
        paths = []
        for rank in range(K_BEST):
            if rank < len(parents):
                parent, path = parents[rank]
                lst, saturated = child_list(row, level, parent, path, setup)
                overflow |= int(saturated)
                lists.append(lst)
                paths.append(path)
            else:
                lists.append(None)
                paths.append([0] * N_LEVEL)
        r2x8 = usat(8 * row.r_diag * row.r_diag, PD_W)
        parents, _ = merge_model.merge(lists, paths, level, K_BEST, r2x8, setup)
    return parents, overflow


def axis_symbol(rng, bits):
    return 0 if bits == 0 else 2 * rng.randrange(1 << bits) - (1 << bits) + 1


def label_bits(symbol, bits):
    """b_0 .. b_(n-1) of a symbol."""
    index = (symbol + (1 << bits) - 1) // 2
    label = index ^ (index >> 1)
    return [(label >> (bits - 1 - k)) & 1 for k in range(bits)]


# channel magnitudes are drawn in units of LSB/16 and scaled to the detection units
UNIT = 1 << (D_FRAC - 4)


def lane_bytes(rng, strength, sent_bits):
    """A priori bytes of one axis: zero, random, or strong and partly disagreeing with the sent bits."""
    out = []
    for bit in sent_bits:
        if strength == "none":
            out.append(0)
        elif strength == "random":
            out.append(rng.choice([0, rng.randrange(-128, 128), rng.randrange(-8, 9)]))
        else:
            agree = rng.random() < 0.6
            value = rng.choice([127, 127, 100, 128])
            sign = 1 if (bit == 0) == agree else -1
            out.append(max(-128, min(127, sign * value)))
    return out + [0] * (BITS_AXIS_MAX - len(out))


def make_tone(rng, stream_bits, noise, strength, off_scale=4000 * UNIT):
    """Rows of one tone in tree order and the transmitted path."""
    diag = [rng.randrange(500, 8000) * UNIT for _ in range(N_STREAM)]
    off = {}
    for row in range(N_STREAM):
        for column in range(row + 1, N_STREAM):
            off[(row, column)] = (rng.randrange(-off_scale, off_scale + 1), rng.randrange(-off_scale, off_scale + 1))
    sent = []
    for stream in range(N_STREAM):
        real_bits, imag_bits = stream_bits[stream]
        sent.append((axis_symbol(rng, real_bits), axis_symbol(rng, imag_bits)))
    z = []
    for row in range(N_STREAM):
        re = diag[row] * sent[row][0]
        im = diag[row] * sent[row][1]
        for column in range(row + 1, N_STREAM):
            r_re, r_im = off[(row, column)]
            s_re, s_im = sent[column]
            re += r_re * s_re - r_im * s_im
            im += r_re * s_im + r_im * s_re
        if noise:
            re += round(rng.gauss(0, noise * diag[row]))
            im += round(rng.gauss(0, noise * diag[row]))
        z.append((sat(re, Z_W), sat(im, Z_W)))
    if strength == "none":
        product = rng.choice([0, rng.randrange(1 << 31)])
    else:
        product = rng.choice([rng.randrange(1 << 31), (1 << 31) - 1, rng.randrange(1, 1 << 12),
                              rng.randrange(1 << 20)])
    rows = []
    path = [0] * N_LEVEL
    for level in range(N_LEVEL):
        column = N_STREAM - 1 - level // 2
        part = level % 2
        bits = stream_bits[column][part]
        r_off = [off[(column, other)] for other in range(column + 1, N_STREAM)]
        ap_llr = lane_bytes(rng, strength, label_bits(sent[column][part], bits) if bits else [])
        rows.append(Row(bits, z[column][part], diag[column], r_off, recip_of(diag[column]), column, ap_llr,
                        product))
        path[level] = sent[column][part]
    return rows, path


CONFIGS = {
    "bpsk_alone": [(1, 0), (0, 0), (0, 0), (0, 0)],
    "bpsk": [(1, 0)] * N_STREAM,
    "qpsk": [(1, 1)] * N_STREAM,
    "qam16": [(2, 2)] * N_STREAM,
    "qam64": [(3, 3)] * N_STREAM,
    "qam256": [(4, 4)] * N_STREAM,
    "qam1k": [(5, 5)] * N_STREAM,
    "qam4k": [(6, 6)] * N_STREAM,
    "mixed": [(1, 0), (2, 2), (0, 0), (3, 3)],
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)
    lines = []
    for name, stream_bits in CONFIGS.items():
        for noise in (0.0, 0.35, 0.8):
            for strength in ("none", "random", "strong"):
                for _ in range(2):
                    rows, sent = make_tone(rng, stream_bits, noise, strength)
                    plain = strength == "none" or rows[0].ap_product == 0
                    lines.append((rows, sent, noise == 0.0 and plain))
    # residual saturation
    rows, sent = make_tone(rng, CONFIGS["qam64"], 0.35, "random", off_scale=(1 << (REFF_W - 1)) - 1)
    lines.append((rows, sent, False))
    with open(os.path.join(args.out, "tree.txt"), "w") as handle:
        handle.write(f"{len(lines)}\n")
        for rows, sent, noise_free in lines:
            survivors, overflow = model_search(rows)
            assert (survivors, overflow) == search(rows), "the model and the independent search differ"
            tokens = []
            for row in rows:
                tokens += row.tokens()
            tokens += [int(noise_free)] + sent
            for rank in range(K_BEST):
                if rank < len(survivors):
                    metric, path = survivors[rank]
                    tokens += [1, metric] + [merge_model.wrap_symbol(symbol) for symbol in path]
                else:
                    tokens += [0, 0] + [0] * N_LEVEL
            tokens.append(overflow)
            handle.write(" ".join(str(token) for token in tokens) + "\n")
    print(f"tree: {len(lines)} tones")


if __name__ == "__main__":
    main()
