#!/usr/bin/env python3

import argparse
import importlib.util
import os
import random

HERE = os.path.dirname(os.path.abspath(__file__))
SPEC = importlib.util.spec_from_file_location("enum_gen", os.path.join(HERE, "..", "enum", "gen.py"))
model = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(model)

N_STREAM = model.N_STREAM
N_LEVEL = model.N_LEVEL
K_BEST = 16


def axis_symbol(rng, bits):
    return 0 if bits == 0 else 2 * rng.randrange(1 << bits) - (1 << bits) + 1


# channel magnitudes are drawn in units of LSB/16 and scaled to the detection units
UNIT = 1 << (model.D_FRAC - 4)


def make_tone(rng, stream_bits, noise, off_scale=4000 * UNIT):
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
        z.append((model.sat(re, model.Z_W), model.sat(im, model.Z_W)))
    rows = []
    path = [0] * N_LEVEL
    for level in range(N_LEVEL):
        column = N_STREAM - 1 - level // 2
        part = level % 2
        r_off = [off[(column, other)] for other in range(column + 1, N_STREAM)]
        rows.append(model.Row(stream_bits[column][part], z[column][part], diag[column], r_off,
                              model.recip_of(diag[column]), stream=column))
        path[level] = sent[column][part]
    return rows, path


def search(rows):
    """Survivors after the last level and whether any residual saturated."""
    parents = [(0, [0] * N_LEVEL)]
    overflow = 0
    for level, row in enumerate(rows):
        lists = []
        paths = []
        for rank in range(K_BEST):
            if rank < len(parents):
                distance, path = parents[rank]
                lst = model.child_list(row, level, distance, path, K_BEST)
                overflow |= int(lst["saturated"])
                lists.append(lst)
                paths.append(path)
            else:
                lists.append(None)
                paths.append([0] * N_LEVEL)
        parents = model.kbest(lists, paths, level, K_BEST, model.r2x8(row))
    return parents, overflow


CONFIGS = {
    "qpsk": [(1, 1)] * N_STREAM,
    "qam16": [(2, 2)] * N_STREAM,
    "qam64": [(3, 3)] * N_STREAM,
    "mixed": [(1, 0), (2, 2), (0, 0), (3, 3)],
    "bpsk_alone": [(1, 0), (0, 0), (0, 0), (0, 0)],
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
            for _ in range(3):
                rows, sent = make_tone(rng, stream_bits, noise)
                lines.append((rows, sent, noise == 0.0))
    # residual saturation
    rows, sent = make_tone(rng, CONFIGS["qam64"], 0.35, off_scale=(1 << (model.REFF_W - 1)) - 1)
    lines.append((rows, sent, False))
    with open(os.path.join(args.out, "tree.txt"), "w") as handle:
        handle.write(f"{len(lines)}\n")
        for rows, sent, noise_free in lines:
            survivors, overflow = search(rows)
            tokens = []
            for row in rows:
                tokens += row.tokens()
            tokens += [int(noise_free)] + sent
            for rank in range(K_BEST):
                if rank < len(survivors):
                    distance, path = survivors[rank]
                    tokens += [1, distance] + path
                else:
                    tokens += [0, 0] + [0] * N_LEVEL
            tokens.append(overflow)
            handle.write(" ".join(str(token) for token in tokens) + "\n")


if __name__ == "__main__":
    main()
