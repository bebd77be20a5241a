#!/usr/bin/env python3

import argparse
import os
import random
import re

HERE = os.path.dirname(os.path.abspath(__file__))
PACKAGE = os.environ.get("HSD_PKG", os.path.join(HERE, "..", "..", "..", "rtl", "hsd_pkg.sv"))


def package_value(name):
    with open(PACKAGE) as handle:
        text = handle.read()
    # the shipped sizes, unless the reduced build is asked for as in the model
    reduced = os.environ.get("HSD_REDUCED_BUILD", "") not in ("", "0")
    text = re.sub(r"`ifdef\s+HSD_REDUCED_BUILD\b(.*?)`else\b(.*?)`endif",
                  lambda m: m.group(1) if reduced else m.group(2), text, flags=re.S)
    match = re.search(r"localparam int %s = (\d+);" % name, text)
    if not match:
        raise SystemExit(f"{name} not found in {PACKAGE}")
    return int(match.group(1))


D_FRAC = package_value("D_FRAC")
PD_W = package_value("PD_W")
B_W = package_value("B_W")
Z_W = package_value("Z_W")
REFF_W = package_value("REFF_W")
N_STREAM = package_value("N_STREAM")
PD_SAT = (1 << PD_W) - 1
N_LEVEL = 2 * N_STREAM
PAM_BITS_MAX = 6
# bound on |e0|, 2^20 at 40-bit distances
MAG_LIMIT = 1 << (PD_W // 2)


def usat(value, width=PD_W):
    return max(0, min(value, (1 << width) - 1))


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return max(low, min(value, high))


def recip_of(value):
    """Nearest normalized recip m * 2^-(e + 12) of 1 / value, saturated like inv_r_eff."""
    if value <= 0:
        return 4095, 0
    for exponent in range(32):
        mantissa = ((1 << (exponent + 12 + 1)) // value + 1) >> 1
        if 2048 <= mantissa <= 4095:
            return mantissa, exponent
        if mantissa > 4095:
            return 4095, exponent
    return 4095, 31


class Row:
    def __init__(self, bits, z, r_diag, r_off, inv_r, stream=0):
        self.bits = bits
        self.stream = stream
        self.z = z
        self.r_diag = r_diag
        self.r_off = list(r_off) + [(0, 0)] * (N_STREAM - 1 - len(r_off))
        self.inv_r = inv_r

    def tokens(self):
        out = [self.bits, self.stream, self.z, self.r_diag]
        for re, im in self.r_off:
            out += [re, im]
        out += [self.inv_r[1], self.inv_r[0]]
        return out


def residual(row, level, path, n_stream=N_STREAM):
    """b of one parent and whether it saturated."""
    column = n_stream - 1 - level // 2
    interference = 0
    for offset in range(level // 2):
        other = column + 1 + offset
        s_re = path[2 * (n_stream - 1 - other)]
        s_im = path[2 * (n_stream - 1 - other) + 1]
        r_re, r_im = row.r_off[offset]
        if level % 2 == 0:
            interference += r_re * s_re - r_im * s_im
        else:
            interference += r_re * s_im + r_im * s_re
    exact = row.z - interference
    b = sat(exact, B_W)
    return b, b != exact


def child_list(row, level, distance, path, k_best, bounded=True, n_stream=N_STREAM):
    """Compact child list of one parent: dict of D0, s0, up and the two rays."""
    b, saturated = residual(row, level, path, n_stream)
    bits = min(row.bits, PAM_BITS_MAX)
    r = row.r_diag
    mantissa, exponent = row.inv_r
    if bits > 0:
        top = (1 << bits) - 1
        s0 = 2 * ((b * mantissa) >> (exponent + 13)) + 1
        s0 = max(-top, min(top, s0))
        e0 = b - r * s0
        if abs(e0) > r:
            sign = 1 if e0 > 0 else -1
            if -top <= s0 + 2 * sign <= top:
                s0 += 2 * sign
                e0 -= 2 * sign * r
    else:
        top = 0
        s0 = 0
        e0 = b
    up = 1 if e0 >= 0 else -1
    a = abs(e0)
    if bounded:
        a = min(a, MAG_LIMIT)
    above = (top - s0) // 2
    below = (s0 + top) // 2
    cap = k_best - 1
    toward_count = min(above if up > 0 else below, cap)
    away_count = min(below if up > 0 else above, cap)
    toward = [usat(distance + a * a - 4 * r * a + 4 * r * r), usat(12 * r * r - 4 * r * a), s0 + 2 * up, toward_count]
    away = [usat(distance + a * a + 4 * r * a + 4 * r * r), usat(12 * r * r + 4 * r * a), s0 - 2 * up, away_count]
    return {
        "b": b,
        "saturated": saturated,
        "distance": usat(distance + a * a),
        "symbol": s0,
        "up": 1 if up > 0 else 0,
        "toward": toward,
        "away": away,
    }


def r2x8(row):
    return usat(8 * row.r_diag * row.r_diag)


def list_tokens(lst):
    return [lst["distance"], lst["symbol"], lst["up"]] + lst["toward"] + lst["away"]


def expand(lst, r2x8_value):
    """Children of a compact list in list order, as (distance, symbol)."""
    children = [(lst["distance"], lst["symbol"])]
    step = 2 if lst["up"] else -2
    rays = [list(lst["toward"]) + [step], list(lst["away"]) + [-step]]
    while True:
        toward_ok = rays[0][3] > 0
        away_ok = rays[1][3] > 0
        if not toward_ok and not away_ok:
            return children
        ray = rays[0] if toward_ok and (not away_ok or rays[0][0] <= rays[1][0]) else rays[1]
        children.append((ray[0], ray[2]))
        ray[0] = usat(ray[0] + ray[1])
        ray[1] = usat(ray[1] + r2x8_value)
        ray[2] += ray[4]
        ray[3] -= 1


def kbest(lists, paths, level, k_best, r2x8_value):
    """K least children over all lists by (distance, list rank, position)."""
    pool = []
    for rank, lst in enumerate(lists):
        if lst is None:
            continue
        for position, (distance, symbol) in enumerate(expand(lst, r2x8_value)):
            pool.append((distance, rank, position, symbol))
    pool.sort()
    survivors = []
    for distance, rank, _, symbol in pool[:k_best]:
        path = list(paths[rank])
        path[level] = symbol
        survivors.append((distance, path))
    return survivors


def random_distance(rng):
    pick = rng.random()
    if pick < 0.2:
        return 0
    if pick < 0.5:
        return rng.randrange(1 << (PD_W // 2))
    if pick < 0.85:
        return rng.randrange(1 << (PD_W - 1))
    return PD_SAT - rng.randrange(1 << (PD_W - 12))


def random_r(rng):
    if rng.random() < 0.03:
        return 0
    if rng.random() < 0.1:
        return (1 << (PD_W // 2)) + rng.randrange(-2, 3)
    exponent = rng.randrange(REFF_W)
    return rng.randrange(1 << exponent, 1 << (exponent + 1))


def random_symbol(rng, bits):
    if bits == 0:
        return 0
    return 2 * rng.randrange(1 << bits) - (1 << bits) + 1


def reciprocal(rng, r, perturb):
    mantissa, exponent = recip_of(r)
    if perturb and r > 0 and mantissa < 4095:
        mantissa = max(2048, min(4095, mantissa + rng.randrange(-3, 4)))
    return mantissa, exponent


def tone_line(row, level, k_best, parents, overflow_in):
    tokens = row.tokens() + [overflow_in]
    expected = []
    overflow = overflow_in
    for valid, distance, path in parents:
        tokens += [valid, distance] + path
        spec = child_list(row, level, distance, path, k_best)
        unbounded = child_list(row, level, distance, path, k_best, bounded=False)
        if valid and spec["saturated"]:
            overflow = 1
        expected += [spec["b"]] + list_tokens(spec) + list_tokens(unbounded)
    tokens += expected + [r2x8(row), overflow]
    return " ".join(str(token) for token in tokens)


def parents_for(rng, level, k_best, bits_of_level):
    parents = []
    for rank in range(k_best):
        path = [0] * N_LEVEL
        for earlier in range(level):
            path[earlier] = random_symbol(rng, bits_of_level(earlier))
        valid = 0 if rng.random() < 0.1 and rank > 0 else 1
        parents.append((valid, random_distance(rng), path))
    return parents


def random_off(rng, level, scale):
    return [(rng.randrange(-scale, scale + 1), rng.randrange(-scale, scale + 1)) for _ in range(level // 2)]


def tones_for(rng, level, k_best):
    lines = []

    def bits_of(_):
        return rng.randrange(1, PAM_BITS_MAX + 1)

    # sweep of the center over and beyond every constellation
    half = 1 << (PD_W // 2)
    r_set = [0, 1, 3, 7, 40, 300, 5000, 40000, half - 1, half, (1 << REFF_W) - 1]
    sweep_bits = range(PAM_BITS_MAX + 1) if level == 0 else [0, 1, 3, 6]
    for bits in sweep_bits:
        top = (1 << bits) - 1 if bits else 1
        for r in r_set:
            if level != 0 and rng.random() < 0.5:
                continue
            centers = [x / 2 for x in range(-2 * (top + 5), 2 * (top + 5) + 1)]
            for center in centers:
                z = sat(round(center * max(r, 1)) + rng.randrange(-2, 3), Z_W)
                parents = parents_for(rng, level, k_best, lambda _: rng.randrange(0, PAM_BITS_MAX + 1))
                row = Row(bits, z, r, random_off(rng, level, rng.choice([0, 3, 300])), reciprocal(rng, r, False))
                lines.append(tone_line(row, level, k_best, parents, rng.randrange(2)))

    # far outside, saturated residuals and random tones
    for _ in range(400 if level == 0 else 1200):
        bits = rng.randrange(PAM_BITS_MAX + 1)
        r = random_r(rng)
        pick = rng.random()
        if pick < 0.2:
            z = rng.choice([-(1 << (Z_W - 1)), (1 << (Z_W - 1)) - 1])
        else:
            z = rng.randrange(-(1 << (Z_W - 1)), 1 << (Z_W - 1))
        scale = rng.choice([0, 50, 5000, 1 << (REFF_W // 2 + 2), (1 << (REFF_W - 1)) - 1])
        parents = parents_for(rng, level, k_best, lambda _: rng.randrange(0, PAM_BITS_MAX + 1))
        row = Row(bits, z, r, random_off(rng, level, scale), reciprocal(rng, r, rng.random() < 0.3))
        lines.append(tone_line(row, level, k_best, parents, rng.randrange(2)))
    return lines


def clamp_tones(rng, level, k_best):
    """Tones whose distances leave the 40-bit range at both ends, on an axis without symbols (s0 = 0, e0 = b)."""
    lines = []
    for distance, z, r in ((PD_SAT - 1, 1 << 20, 1), (PD_SAT, -(1 << 22), 5), (0, 1000, 1), (1 << 30, -7000, 40)):
        a = min(abs(z), MAG_LIMIT)
        high = distance + a * a > PD_SAT
        low = 12 * r * r - 4 * r * a < 0
        assert high or low, (distance, z, r)
        parents = []
        for _ in range(k_best):
            path = [0] * N_LEVEL
            for earlier in range(level):
                path[earlier] = random_symbol(rng, rng.randrange(PAM_BITS_MAX + 1))
            parents.append((1, distance, path))
        row = Row(0, z, r, [(0, 0)] * (level // 2), reciprocal(rng, r, False))
        lines.append(tone_line(row, level, k_best, parents, 0))
    return lines


BENCHES = [(0, 16), (3, 16), (6, 16), (7, 16), (5, 4)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for level, k_best in BENCHES:
        rng = random.Random(args.seed * 1000 + level * 17 + k_best)
        lines = tones_for(rng, level, k_best) + clamp_tones(rng, level, k_best)
        with open(os.path.join(args.out, f"enum_l{level}_k{k_best}.txt"), "w") as handle:
            handle.write(f"{len(lines)}\n")
            handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
