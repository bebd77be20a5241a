#!/usr/bin/env python3

import argparse
import os
import random
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
sys.path.insert(0, ROOT)

from dv.model import pkg, search  # noqa: E402

PARAMS, _ = pkg.read_package(os.path.join(ROOT, "rtl", "hsd_pkg.sv"))


def constant(name):
    return pkg.eval_package_int(PARAMS, name)


PM_W = constant("PM_W")
PD_W = constant("PD_W")
SYM_W = constant("SYM_W")
WEIGHT_W = constant("WEIGHT_W")
N_LEVEL = constant("N_LEVEL")
BITS_AXIS_MAX = constant("BITS_AXIS_MAX")
PM_SAT = (1 << PM_W) - 1
PD_SAT = (1 << PD_W) - 1
LIST_TOKENS = 19
APRIORI_TOKENS = 2 + BITS_AXIS_MAX


def usat(value, width):
    return max(0, min(value, (1 << width) - 1))


def madd(metric, term):
    return PM_SAT if metric == PM_SAT else usat(metric + term, PM_W)


def wrap_symbol(symbol):
    half = 1 << (SYM_W - 1)
    return ((symbol + half) % (2 * half)) - half


def inside(symbol, bits):
    top = (1 << bits) - 1
    return bits > 0 and symbol % 2 != 0 and -top <= symbol <= top


def penalty(symbol, setup):
    bits, hard, weight = setup
    if not inside(symbol, bits):
        return 0
    index = (symbol + (1 << bits) - 1) // 2
    label = index ^ (index >> 1)
    total = 0
    for k in range(bits):
        if ((label >> (bits - 1 - k)) & 1) != ((hard >> k) & 1):
            total += weight[k]
    return total


class Ray:
    def __init__(self, metric, delta, symbol, count, step):
        self.metric = metric
        self.delta = delta
        self.symbol = symbol
        self.count = count
        self.step = step

    def advance(self, r2x8, setup):
        after = self.symbol + self.step
        if self.delta == PD_SAT:
            self.metric = PM_SAT
        else:
            self.metric = madd(self.metric, self.delta + penalty(after, setup) - penalty(self.symbol, setup))
        self.delta = min(self.delta + r2x8, PD_SAT)
        self.symbol = after
        self.count -= 1


class List:
    """Three-ray child list: the pending nearest symbol and the toward and away rays."""

    def __init__(self, up, nearest, toward, away):
        self.up = up
        self.nearest = nearest
        self.toward = toward
        self.away = away

    def emit(self, r2x8, setup):
        candidates = []
        if self.nearest is not None:
            candidates.append((self.nearest[0], 0))
        if self.toward.count > 0:
            candidates.append((self.toward.metric, 1))
        if self.away.count > 0:
            candidates.append((self.away.metric, 2))
        if not candidates:
            return None
        _, which = min(candidates)
        if which == 0:
            child = self.nearest
            self.nearest = None
        else:
            ray = self.toward if which == 1 else self.away
            child = (ray.metric, ray.symbol)
            ray.advance(r2x8, setup)
        return child

    def children(self, r2x8, setup, limit):
        out = []
        while len(out) < limit:
            child = self.emit(r2x8, setup)
            if child is None:
                break
            out.append(child)
        return out


def copy_list(lst):
    def ray(r):
        return Ray(r.metric, r.delta, r.symbol, r.count, r.step)
    return List(lst.up, lst.nearest, ray(lst.toward), ray(lst.away))


def garbage_child(rng):
    return [rng.randrange(1 << PM_W), 2 * rng.randrange(64) - 63]


FIELDS = ["valid", "up", "head_valid", "head_metric", "head_symbol", "next_valid", "next_metric", "next_symbol",
          "nearest_valid", "nearest_metric", "nearest_symbol"]
FIELDS += [f"{ray}_{field}" for ray in ("toward", "away") for field in ("metric", "delta", "symbol", "count")]


def list_dict(tokens):
    """child_list_t of the model from a list's tokens."""
    return dict(zip(FIELDS, tokens))


def list_tokens(rng, lst, r2x8, setup):
    """The list after its first two emissions, as the enumerator hands it over."""
    state = copy_list(lst)
    head = state.emit(r2x8, setup)
    second = state.emit(r2x8, setup)
    tokens = [1, state.up, 1, head[0], head[1]]
    tokens += [1, second[0], second[1]] if second else [0] + garbage_child(rng)
    tokens += [1, state.nearest[0], state.nearest[1]] if state.nearest else [0] + garbage_child(rng)
    for ray in (state.toward, state.away):
        if ray.count > 0:
            tokens += [ray.metric, ray.delta, ray.symbol, ray.count]
        else:
            tokens += [rng.randrange(1 << PM_W), rng.randrange(1 << PD_W), 2 * rng.randrange(64) - 63, 0]
    return tokens


def invalid_tokens(rng, k_best):
    tokens = [0, rng.randrange(2)]
    for _ in range(3):
        tokens += [rng.randrange(2)] + garbage_child(rng)
    for _ in range(2):
        tokens += [rng.randrange(1 << PM_W), rng.randrange(1 << PD_W), 2 * rng.randrange(64) - 63,
                   rng.randrange(k_best)]
    return tokens


def merge(lists, paths, level, k_best, r2x8, setup):
    """K steps, each emitting the least current head by metric, then list index."""
    sequences = []
    for lst in lists:
        sequences.append([] if lst is None else copy_list(lst).children(r2x8, setup, k_best))
    taken = [0] * len(lists)
    survivors = []
    for _ in range(k_best):
        best = None
        for index, sequence in enumerate(sequences):
            if taken[index] < len(sequence):
                key = (sequence[taken[index]][0], index)
                if best is None or key < best[0]:
                    best = (key, index)
        if best is None:
            break
        index = best[1]
        metric, symbol = sequences[index][taken[index]]
        taken[index] += 1
        path = list(paths[index])
        path[level] = symbol
        survivors.append((metric, path))
    return survivors, sequences


def least(sequences, paths, level, k_best):
    """The K least children of all lists by metric, list index and position."""
    everything = []
    for index, sequence in enumerate(sequences):
        for position, (metric, symbol) in enumerate(sequence):
            everything.append((metric, index, position, symbol))
    everything.sort()
    out = []
    for metric, index, _, symbol in everything[:k_best]:
        path = list(paths[index])
        path[level] = symbol
        out.append((metric, path))
    return out


def random_setup(rng, bits, strength):
    hard = rng.randrange(1 << BITS_AXIS_MAX)
    weight = [0] * BITS_AXIS_MAX
    if strength != "none":
        product = rng.randrange(1 << rng.choice([4, 16, 31])) if strength == "random" else (1 << 31) - 1
        for k in range(bits):
            magnitude = rng.randrange(128) if strength == "random" else 127
            if strength == "random" and rng.random() < 0.2:
                magnitude = 0
            weight[k] = usat(magnitude * product * 256, WEIGHT_W)
    return bits, hard, weight


def spec_list(rng, bits, r_diag, setup, k_best, parent, s0=None):
    """A parent's list from the slice and correction, with metrics as the enumerator forms them."""
    top = (1 << bits) - 1
    large = r_diag >= (1 << 20)
    if bits == 0:
        s0 = 0
        e0 = rng.randrange(-(1 << 24), 1 << 24)
    else:
        if s0 is None:
            s0 = 2 * rng.randrange(1 << bits) - top
        e0 = rng.randrange(-r_diag, r_diag + 1)
        if rng.random() < 0.05:
            e0 = rng.choice([-1, 1]) * rng.randrange(1 << 21)
    clamp = abs(e0) >= (1 << 20)
    a = min(abs(e0), 1 << 20)
    u = 1 if e0 >= 0 else -1
    dead = parent == PM_SAT or clamp
    e_near = PM_SAT if dead else usat(parent + a * a, PM_W)
    nearest = (madd(e_near, penalty(s0, setup)), s0)
    if bits == 0:
        empty = Ray(0, 0, 0, 0, 2)
        return List(1 if u > 0 else 0, nearest, empty, Ray(0, 0, 0, 0, -2))
    above = (top - s0) // 2
    below = (s0 + top) // 2
    toward_count = min(above if u > 0 else below, k_best - 1)
    away_count = min(below if u > 0 else above, k_best - 1)
    rays = []
    for sign, count in ((-1, toward_count), (1, away_count)):
        symbol = s0 - 2 * u * sign
        delta = PD_SAT if large else usat(12 * r_diag * r_diag + sign * 4 * r_diag * a, PD_W)
        if dead or large:
            front = PM_SAT
        else:
            front = usat(parent + a * a + sign * 4 * r_diag * a + 4 * r_diag * r_diag, PM_W)
        rays.append(Ray(madd(front, penalty(symbol, setup)), delta, symbol, count, -2 * u * sign))
    return List(1 if u > 0 else 0, nearest, rays[0], rays[1])


def raw_list(rng, bits, k_best, style):
    """A list with free metrics, for ties and saturation."""
    top = (1 << bits) - 1
    if bits == 0:
        return List(rng.randrange(2), (rng.randrange(1 << PM_W), 0), Ray(0, 0, 0, 0, 2), Ray(0, 0, 0, 0, -2))
    s0 = 2 * rng.randrange(1 << bits) - top
    up = rng.randrange(2)
    u = 1 if up else -1
    if style == "ties":
        metric = lambda: rng.choice([0, 5, 5, 7, 9]) + rng.choice([0, 0, 1, 2])
        delta = lambda: rng.choice([0, 0, 1, 2])
    elif style == "saturated":
        metric = lambda: rng.choice([PM_SAT, PM_SAT - rng.randrange(1 << 20), PM_SAT - rng.randrange(1 << 45)])
        delta = lambda: rng.choice([0, rng.randrange(1 << 20), PD_SAT, PD_SAT - 1])
    else:
        metric = lambda: rng.randrange(1 << rng.choice([8, 20, PM_W - 1, PM_W]))
        delta = lambda: rng.randrange(1 << rng.choice([4, 16, PD_W - 2, PD_W]))
    above = (top - s0) // 2
    below = (s0 + top) // 2
    toward_count = min(above if u > 0 else below, k_best - 1)
    away_count = min(below if u > 0 else above, k_best - 1)
    if style == "short":
        toward_count = min(toward_count, 1)
        away_count = min(away_count, 1)
    nearest = (metric(), s0)
    return List(up, nearest, Ray(metric(), delta(), s0 + 2 * u, toward_count, 2 * u),
                Ray(metric(), delta(), s0 - 2 * u, away_count, -2 * u))


KINDS = ["spec", "spec", "spec", "strong", "unsorted", "binary", "ties", "saturated", "short", "random",
         "single", "exhausted"]


def tone(rng, level, k_best, pam_bits, kind):
    bits = rng.randrange(pam_bits + 1)
    if kind == "binary":
        bits = 1
    if kind == "unsorted":
        bits = rng.randrange(2, pam_bits + 1)
    if kind in ("ties", "saturated", "short", "random") and bits == 0 and rng.random() < 0.8:
        bits = rng.randrange(1, pam_bits + 1)
    strength = {"strong": "strong", "unsorted": "strong", "binary": "strong"}.get(kind)
    if strength is None:
        strength = rng.choice(["none", "random", "random"])
    setup = random_setup(rng, bits, strength)
    # at one bit per axis every nearest symbol is the one that the a priori bit disagrees with
    forced = (1 - 2 * (setup[1] & 1)) if kind == "binary" else None
    if kind == "ties":
        r_diag = rng.randrange(2)
    else:
        r_diag = rng.choice([rng.randrange(20, 1 << 12), rng.randrange(1 << 16), rng.randrange(1 << 21)])
    r2x8 = PD_SAT if r_diag >= (1 << 20) else usat(8 * r_diag * r_diag, PD_W)
    if kind == "ties":
        r2x8 = rng.choice([0, 0, 2])
    elif kind in ("saturated", "random"):
        r2x8 = rng.choice([r2x8, rng.randrange(1 << 20), PD_SAT, rng.randrange(1 << rng.choice([2, 16, PD_W]))])

    lists = []
    paths = []
    lone = rng.randrange(k_best)
    for rank in range(k_best):
        valid = rng.random() < 0.9
        if kind == "single":
            valid = rank == lone
        if kind in ("ties", "saturated", "short", "random"):
            lst = raw_list(rng, bits, k_best, kind)
        else:
            parent = rng.choice([rng.randrange(1 << rng.choice([10, 30, 44])), PM_SAT if rng.random() < 0.05 else 0])
            if kind == "binary":
                parent = rng.randrange(1 << 20)
            lst = spec_list(rng, bits, r_diag, setup, k_best, parent, forced)
        if kind == "exhausted" and rng.random() < 0.6:
            lst.toward.count = 0
            lst.away.count = 0
        lists.append(lst if valid else None)
        path = [0] * N_LEVEL
        for earlier in range(level):
            path[earlier] = 2 * rng.randrange(64) - 63
        paths.append(path)

    overflow = rng.randrange(2)
    tokens = [r2x8, overflow, setup[0], setup[1]] + setup[2]
    dicts = []
    for lst in lists:
        list_part = invalid_tokens(rng, k_best) if lst is None else list_tokens(rng, lst, r2x8, setup)
        dicts.append(list_dict(list_part))
        tokens += list_part
    for path in paths:
        tokens += path

    # the model gives the expected survivors, the merge above must agree with it
    model_setup = {"bits": setup[0], "hard": [(setup[1] >> k) & 1 for k in range(BITS_AXIS_MAX)],
                   "weight": list(setup[2])}
    survivors = []
    for valid, index, metric, symbol in search.kbest_tone(dicts, model_setup, r2x8, k_best):
        if valid:
            path = list(paths[index])
            path[level] = symbol
            survivors.append((metric, path))
    reference, sequences = merge(lists, paths, level, k_best, r2x8, setup)
    assert survivors == reference, "the model and the independent merge differ"
    sorted_lists = all(all(a[0] <= b[0] for a, b in zip(s, s[1:])) for s in sequences)
    if sorted_lists:
        assert survivors == least(sequences, paths, level, k_best), "sorted lists must give the K least"
    if kind == "binary":
        assert sorted_lists, "binary lists are sorted by the three-ray rule"
    for rank in range(k_best):
        if rank < len(survivors):
            metric, path = survivors[rank]
            tokens += [1, metric] + [wrap_symbol(symbol) for symbol in path]
        else:
            tokens += [0, 0] + [0] * N_LEVEL
    tokens.append(overflow)
    return " ".join(str(token) for token in tokens), sorted_lists


BENCHES = [(5, 16, 6), (2, 4, 6)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tones", type=int, default=3000)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for level, k_best, pam_bits in BENCHES:
        rng = random.Random(args.seed * 1000 + level * 17 + k_best)
        lines = []
        unsorted = 0
        for count in range(args.tones):
            line, sorted_lists = tone(rng, level, k_best, min(pam_bits, BITS_AXIS_MAX), KINDS[count % len(KINDS)])
            lines.append(line)
            unsorted += not sorted_lists
        assert unsorted > args.tones // 20, "too few tones with unsorted lists"
        print(f"kbest_l{level}_k{k_best}: {len(lines)} tones, {unsorted} with unsorted lists")
        with open(os.path.join(args.out, f"kbest_l{level}_k{k_best}.txt"), "w") as handle:
            handle.write(f"{len(lines)}\n")
            handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
