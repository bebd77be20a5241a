#!/usr/bin/env python3

import argparse
import importlib.util
import os
import random

HERE = os.path.dirname(os.path.abspath(__file__))
SPEC = importlib.util.spec_from_file_location("enum_gen", os.path.join(HERE, "..", "enum", "gen.py"))
model = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(model)

PD_SAT = model.PD_SAT
PD_W = model.PD_W
N_LEVEL = model.N_LEVEL


def wrap_symbol(symbol):
    return ((symbol + 64) % 128) - 64


def random_list(rng, k_best, style):
    cap = k_best - 1
    if style == "ties":
        base = rng.choice([0, 5, 5, 7, 9])
        first = lambda: base + rng.choice([0, 0, 1, 2])
        delta = lambda: rng.choice([0, 0, 1, 2])
    elif style == "saturated":
        base = PD_SAT - rng.randrange(1 << rng.choice([2, 10, PD_W - 8]))
        first = lambda: model.usat(base + rng.randrange(1 << 20))
        delta = lambda: rng.choice([0, rng.randrange(1 << 20), PD_SAT])
    else:
        base = rng.randrange(1 << rng.choice([8, 20, PD_W - 1, PD_W]))
        first = lambda: model.usat(base + rng.randrange(1 << rng.choice([4, 16, PD_W - 2])))
        delta = lambda: rng.randrange(1 << rng.choice([4, 16, PD_W - 2, PD_W]))
    counts = [rng.randrange(cap + 1), rng.randrange(cap + 1)]
    if style == "short":
        counts = [rng.randrange(2), rng.randrange(2)]
    if rng.random() < 0.15:
        counts[rng.randrange(2)] = 0
    symbol = 2 * rng.randrange(64) - 63
    up = rng.randrange(2)
    step = 2 if up else -2
    return {
        "distance": base,
        "symbol": symbol,
        "up": up,
        "toward": [first(), delta(), symbol + step, counts[0]],
        "away": [first(), delta(), symbol - step, counts[1]],
    }


def tone(rng, level, k_best):
    style = rng.choice(["random", "random", "ties", "saturated", "short", "single", "exhausted"])
    list_style = style if style in ("ties", "saturated", "short") else "random"
    if style == "ties":
        r2x8 = rng.choice([0, 0, 2])
    elif style == "saturated":
        r2x8 = rng.choice([0, rng.randrange(1 << 20), PD_SAT])
    else:
        r2x8 = rng.randrange(1 << rng.choice([2, 16, PD_W]))
    lists = []
    paths = []
    lone = rng.randrange(k_best)
    for rank in range(k_best):
        valid = rng.random() < 0.9
        if style == "single":
            valid = rank == lone
        lst = random_list(rng, k_best, list_style)
        if style == "exhausted" and rng.random() < 0.6:
            lst["toward"][3] = 0
            lst["away"][3] = 0
        lists.append(lst if valid else None)
        path = [0] * N_LEVEL
        for earlier in range(level):
            path[earlier] = 2 * rng.randrange(64) - 63
        paths.append(path)

    tokens = [r2x8, rng.randrange(2)]
    overflow = tokens[1]
    for rank in range(k_best):
        lst = lists[rank]
        if lst is None:
            garbage = random_list(rng, k_best, "random")
            tokens += [0] + model.list_tokens(garbage)
        else:
            tokens += [1] + model.list_tokens(lst)
    for path in paths:
        tokens += path
    survivors = model.kbest(lists, paths, level, k_best, r2x8)
    for rank in range(k_best):
        if rank < len(survivors):
            distance, path = survivors[rank]
            tokens += [1, distance] + [wrap_symbol(symbol) for symbol in path]
        else:
            tokens += [0, 0] + [0] * N_LEVEL
    tokens.append(overflow)
    return " ".join(str(token) for token in tokens)


BENCHES = [(5, 16), (2, 4)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tones", type=int, default=3000)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for level, k_best in BENCHES:
        rng = random.Random(args.seed * 1000 + level * 17 + k_best)
        lines = [tone(rng, level, k_best) for _ in range(args.tones)]
        with open(os.path.join(args.out, f"kbest_l{level}_k{k_best}.txt"), "w") as handle:
            handle.write(f"{len(lines)}\n")
            handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
