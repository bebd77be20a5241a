#!/usr/bin/env python3

import argparse
import os
import random
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))
from dv.model import search  # noqa: E402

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
PM_W = package_value("PM_W")
PM_SAT = (1 << PM_W) - 1
AP_PRODUCT_W = package_value("GAIN_A_W") + package_value("NV_W")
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
    def __init__(self, bits, z, r_diag, r_off, inv_r, stream=0, ap_llr=None, ap_product=0):
        self.bits = bits
        self.ap_llr = list(ap_llr) if ap_llr else [0] * PAM_BITS_MAX
        self.ap_product = ap_product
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
        return out + self.ap_llr + [self.ap_product]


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


def gray_label(symbol, bits):
    """Bits b_0 .. b_(n-1) of the per-axis Gray label of a symbol, b_0 the msb."""
    index = (symbol + (1 << bits) - 1) // 2
    gray = index ^ (index >> 1)
    return [(gray >> (bits - 1 - k)) & 1 for k in range(bits)]


def apriori_setup(row):
    """Bits, hard bits and weights of a level, from its bytes and the tone's product."""
    bits = min(row.bits, PAM_BITS_MAX)
    hard = [0] * PAM_BITS_MAX
    weight = [0] * PAM_BITS_MAX
    for k in range(bits):
        byte = row.ap_llr[k]
        hard[k] = 1 if byte < 0 else 0
        weight[k] = min(abs(byte), 127) * row.ap_product * 256
    return bits, hard, weight


def penalty(symbol, setup):
    bits, hard, weight = setup
    top = (1 << bits) - 1
    if bits == 0 or symbol % 2 == 0 or abs(symbol) > top:
        return 0
    label = gray_label(symbol, bits)
    return sum(weight[k] for k in range(bits) if label[k] != hard[k])


def madd(metric, term):
    if metric == PM_SAT:
        return PM_SAT
    return usat(metric + term, PM_W)


def slice_level(row, b):
    bits = min(row.bits, PAM_BITS_MAX)
    r = row.r_diag
    mantissa, exponent = row.inv_r
    if bits == 0:
        return 0, 0, b
    top = (1 << bits) - 1
    s0 = 2 * ((b * mantissa) >> (exponent + 13)) + 1
    s0 = max(-top, min(top, s0))
    e0 = b - r * s0
    if abs(e0) > r:
        sign = 1 if e0 > 0 else -1
        if -top <= s0 + 2 * sign <= top:
            s0 += 2 * sign
            e0 -= 2 * sign * r
    return top, s0, e0


def child_list(row, level, distance, path, k_best, n_stream=N_STREAM):
    """Fronts of one parent's list before any emission: nearest, toward and away as dicts."""
    b, saturated = residual(row, level, path, n_stream)
    setup = apriori_setup(row)
    top, s0, e0 = slice_level(row, b)
    r = row.r_diag
    up = 1 if e0 >= 0 else -1
    a = min(abs(e0), MAG_LIMIT)
    clamp = abs(e0) >= MAG_LIMIT
    large = r >= MAG_LIMIT
    full = distance == PM_SAT
    cap = k_best - 1
    above = (top - s0) // 2
    below = (s0 + top) // 2
    e_near = PM_SAT if full or clamp else usat(distance + a * a, PM_W)
    e_toward = PM_SAT if full or large or clamp else usat(distance + a * a - 4 * r * a + 4 * r * r, PM_W)
    e_away = PM_SAT if full or large or clamp else usat(distance + a * a + 4 * r * a + 4 * r * r, PM_W)
    near = {"pending": 1, "metric": madd(e_near, penalty(s0, setup)), "symbol": s0}
    toward = {
        "metric": madd(e_toward, penalty(s0 + 2 * up, setup)),
        "delta": PD_SAT if large else usat(12 * r * r - 4 * r * a),
        "symbol": s0 + 2 * up,
        "count": min(above if up > 0 else below, cap),
        "step": 2 * up,
    }
    away = {
        "metric": madd(e_away, penalty(s0 - 2 * up, setup)),
        "delta": PD_SAT if large else usat(12 * r * r + 4 * r * a),
        "symbol": s0 - 2 * up,
        "count": min(below if up > 0 else above, cap),
        "step": -2 * up,
    }
    return {"b": b, "saturated": saturated, "up": 1 if up > 0 else 0, "near": near, "toward": toward,
            "away": away, "setup": setup, "e0": e0}


def r2x8(row):
    if row.r_diag >= MAG_LIMIT:
        return PD_SAT
    return usat(8 * row.r_diag * row.r_diag)


def step_ray(ray, r2x8_value, setup):
    if ray["delta"] == PD_SAT:
        metric = PM_SAT
    else:
        after = ray["symbol"] + ray["step"]
        metric = madd(ray["metric"], ray["delta"] + penalty(after, setup) - penalty(ray["symbol"], setup))
    ray["metric"] = metric
    ray["delta"] = usat(ray["delta"] + r2x8_value)
    ray["symbol"] += ray["step"]
    ray["count"] -= 1


def emit(lst, r2x8_value):
    """One emission by the list order: least front, ties near, toward, away. None when empty."""
    near, toward, away = lst["near"], lst["toward"], lst["away"]
    fronts = []
    if near["pending"]:
        fronts.append((near["metric"], 0))
    if toward["count"] > 0:
        fronts.append((toward["metric"], 1))
    if away["count"] > 0:
        fronts.append((away["metric"], 2))
    if not fronts:
        return None
    _, pick = min(fronts)
    if pick == 0:
        near["pending"] = 0
        return (near["metric"], near["symbol"])
    ray = toward if pick == 1 else away
    child = (ray["metric"], ray["symbol"])
    step_ray(ray, r2x8_value, lst["setup"])
    return child


def list_tokens(valid, lst, r2x8_value):
    """Expected fields after the first two emissions and a mask of the specified ones."""
    head = emit(lst, r2x8_value)
    following = emit(lst, r2x8_value)
    near, toward, away = lst["near"], lst["toward"], lst["away"]
    values = [valid, lst["up"], head[0], head[1]]
    values += [1, following[0], following[1]] if following else [0, 0, 0]
    values += [near["pending"], near["metric"], near["symbol"]]
    for ray in (toward, away):
        values += [ray["metric"], ray["delta"], ray["symbol"], ray["count"]]
    mask = [1] * 4 + [1, int(bool(following)), int(bool(following))]
    mask += [1, near["pending"], near["pending"]]
    for ray in (toward, away):
        used = int(ray["count"] > 0)
        mask += [used, used, used, 1]
    if not valid:
        mask = [1] + [0] * (len(values) - 1)
    return values, mask


def expand(lst, r2x8_value):
    children = []
    while True:
        child = emit(lst, r2x8_value)
        if child is None:
            return children
        children.append(child)


def self_check(row, level, distance, path, k_best):
    """The generator's own list against direct metrics, where nothing saturates."""
    spec = child_list(row, level, distance, path, k_best)
    length = 1 + spec["toward"]["count"] + spec["away"]["count"]
    children = expand(spec, r2x8(row))
    setup = spec["setup"]
    bits = setup[0]
    top = (1 << bits) - 1
    symbols = [symbol for _, symbol in children]
    assert len(set(symbols)) == len(symbols)
    if bits == 0:
        assert symbols == [0]
        return
    size = 1 << bits
    assert len(children) == length and length >= min(size, k_best)
    assert all(symbol % 2 and abs(symbol) <= top for symbol in symbols)
    b = spec["b"]
    for metric, symbol in children:
        error = b - row.r_diag * symbol
        direct = distance + error * error + penalty(symbol, setup)
        if direct < PD_SAT and abs(spec["e0"]) < MAG_LIMIT and row.r_diag < MAG_LIMIT:
            assert metric == direct, (metric, direct, symbol)
    if all(w == 0 for w in setup[2]):
        metrics = [metric for metric, _ in children]
        assert metrics == sorted(metrics)


MODEL_FIELDS = ["valid", "up", "head_metric", "head_symbol", "next_valid", "next_metric", "next_symbol",
                "nearest_valid", "nearest_metric", "nearest_symbol", "toward_metric", "toward_delta",
                "toward_symbol", "toward_count", "away_metric", "away_delta", "away_symbol", "away_count"]


def model_level(row, level, k_best, parents):
    """The model's lists, setup and 8R^2 for one tone of one level."""
    fields = {
        "bits": row.bits,
        "z": row.z,
        "r_diag": row.r_diag,
        "r_off": row.r_off,
        "inv_mantissa": row.inv_r[0],
        "inv_exponent": row.inv_r[1],
        "ap_llr": row.ap_llr,
        "ap_product": row.ap_product,
    }
    return search.enum_tone(level, fields, parents, k_best)


def tone_line(row, level, k_best, parents, overflow_in):
    """Expected values from the model, held against the generator's own reading of the rules."""
    tokens = row.tokens() + [overflow_in]
    expected = []
    masks = []
    overflow = overflow_in
    reference = model_level(row, level, k_best, parents)
    for rank, (valid, distance, path) in enumerate(parents):
        tokens += [valid, distance] + path
        spec = child_list(row, level, distance, path, k_best)
        if valid and reference["b_saturated"][rank]:
            overflow = 1
        assert bool(reference["b_saturated"][rank]) == bool(spec["saturated"])
        own, mask = list_tokens(valid, spec, r2x8(row))
        values = [int(reference["lists"][rank][field]) for field in MODEL_FIELDS]
        differ = [field for field, a, b, m in zip(MODEL_FIELDS, values, own, mask) if m and a != b]
        if differ:
            raise SystemExit(f"model and generator differ at level {level} parent {rank}: {differ}")
        expected += values
        masks += mask
        self_check(row, level, distance, path, k_best)
    setup = reference["setup"]
    bits, hard, weight = apriori_setup(row)
    assert setup["bits"] == bits and list(setup["weight"]) == weight
    assert list(setup["hard"])[:bits] == hard[:bits]
    assert reference["r2x8"] == r2x8(row)
    tokens += expected + masks + [reference["r2x8"], overflow, setup["bits"]] + list(setup["hard"])
    tokens += list(setup["weight"])
    return " ".join(str(int(token)) for token in tokens)


def random_distance(rng):
    pick = rng.random()
    if pick < 0.15:
        return 0
    if pick < 0.4:
        return rng.randrange(1 << (PD_W // 2))
    if pick < 0.7:
        return rng.randrange(1 << (PD_W - 1))
    if pick < 0.85:
        return rng.randrange(1 << (PM_W - 1))
    if pick < 0.93:
        return PM_SAT - rng.randrange(1 << (PM_W - 12))
    return PM_SAT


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


def random_product(rng):
    pick = rng.random()
    if pick < 0.1:
        return 0
    if pick < 0.2:
        return (1 << AP_PRODUCT_W) - 1 - rng.randrange(1 << 16)
    gain = rng.choice([1, 4096, rng.randrange(1 << 15), (1 << 15) - 1])
    noise = rng.choice([1, 16, rng.randrange(1, 1 << 14), rng.randrange(1, 1 << 16), (1 << 16) - 1])
    return gain * noise


def random_bytes(rng, bits):
    """A priori bytes of a level: every value up to the extremes, bytes past the level's bits may hold anything."""
    out = []
    for k in range(PAM_BITS_MAX):
        if k >= bits and rng.random() < 0.7:
            out.append(0)
            continue
        pick = rng.random()
        if pick < 0.15:
            out.append(rng.choice([-128, -127, 127, 0, 1, -1]))
        elif pick < 0.5:
            out.append(rng.randrange(-8, 9))
        else:
            out.append(rng.randrange(-128, 128))
    return out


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


def tones_for(rng, level, k_best, apriori):
    """Phase without a priori bytes, or with random bytes and products."""
    lines = []

    def bytes_for(bits):
        return random_bytes(rng, bits) if apriori else [0] * PAM_BITS_MAX

    def product():
        return random_product(rng)

    # sweep of the center over and beyond every constellation
    r_set = [0, 1, 3, 7, 40, 300, 5000, 40000, MAG_LIMIT - 1, MAG_LIMIT, (1 << REFF_W) - 1]
    sweep_bits = range(PAM_BITS_MAX + 1) if level == 0 else [0, 1, 3, 6]
    for bits in sweep_bits:
        top = (1 << bits) - 1 if bits else 1
        for r in r_set:
            if rng.random() < (0.5 if level == 0 else 0.75):
                continue
            step = 1 if bits < 5 else 3
            centers = [x / 2 for x in range(-2 * (top + 5), 2 * (top + 5) + 1, step)]
            for center in centers:
                z = sat(round(center * max(r, 1)) + rng.randrange(-2, 3), Z_W)
                parents = parents_for(rng, level, k_best, lambda _: rng.randrange(0, PAM_BITS_MAX + 1))
                row = Row(bits, z, r, random_off(rng, level, rng.choice([0, 3, 300])), reciprocal(rng, r, False),
                          ap_llr=bytes_for(bits), ap_product=product())
                lines.append(tone_line(row, level, k_best, parents, rng.randrange(2)))

    # far outside, saturated residuals and random tones
    for _ in range(300 if level == 0 else 600):
        bits = rng.randrange(PAM_BITS_MAX + 1)
        r = random_r(rng)
        pick = rng.random()
        if pick < 0.2:
            z = rng.choice([-(1 << (Z_W - 1)), (1 << (Z_W - 1)) - 1])
        else:
            z = rng.randrange(-(1 << (Z_W - 1)), 1 << (Z_W - 1))
        scale = rng.choice([0, 50, 5000, 1 << (REFF_W // 2 + 2), (1 << (REFF_W - 1)) - 1])
        parents = parents_for(rng, level, k_best, lambda _: rng.randrange(0, PAM_BITS_MAX + 1))
        row = Row(bits, z, r, random_off(rng, level, scale), reciprocal(rng, r, rng.random() < 0.3),
                  ap_llr=bytes_for(bits), ap_product=product())
        lines.append(tone_line(row, level, k_best, parents, rng.randrange(2)))
    return lines


def clamp_tones(rng, level, k_best):
    """Metrics at both ends of their range and |e0| at the bound, on an axis without symbols (s0 = 0, e0 = b)."""
    lines = []
    cases = ((PM_SAT - 1, 1 << 20, 1), (PM_SAT, -(1 << 22), 5), (0, 1000, 1), (1 << 30, -7000, 40),
             (PM_SAT - 5, (1 << 20) - 1, 3), (0, -(1 << 20), 2), (0, (1 << 20) - 1, 1))
    for distance, z, r in cases:
        parents = []
        for _ in range(k_best):
            path = [0] * N_LEVEL
            for earlier in range(level):
                path[earlier] = random_symbol(rng, rng.randrange(PAM_BITS_MAX + 1))
            parents.append((1, distance, path))
        row = Row(0, z, r, [(0, 0)] * (level // 2), reciprocal(rng, r, False),
                  ap_llr=random_bytes(rng, 0), ap_product=random_product(rng))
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
        lines = tones_for(rng, level, k_best, False) + tones_for(rng, level, k_best, True)
        lines += clamp_tones(rng, level, k_best)
        with open(os.path.join(args.out, f"enum_l{level}_k{k_best}.txt"), "w") as handle:
            handle.write(f"{len(lines)}\n")
            handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
