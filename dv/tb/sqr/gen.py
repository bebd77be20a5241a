#!/usr/bin/env python3
"""Write the hsd_sqr testbench vectors and their floating-point references.

in.txt holds one tone a line: the noise code, then H[r][c] real and imaginary
parts for r, c in row-major order. ref.txt holds, a line per tone, the
Frobenius norm of H_ext, the column order of the sort rule evaluated in float,
a near-tie flag and the number of references, then each reference as its
column order, R (4x4 row-major, real and imaginary parts) and the top
4 x N_RX block of Q^H. A tone whose sort has two remaining norms within TIE_TOLERANCE
of each other at some step carries references for every column order.
model.txt holds, a line per tone, the overflow flag and the packed record_t
of the bit-true model in hexadecimal. round.txt and merge.txt drive the two
saturating roundings alone, a case per line: the inputs, then the outputs
and the overflow flag that the Numerics rules give. full_scale.txt gives the
count and the indices of the tones with two equal full-scale columns.
"""

import argparse
import itertools
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from dv.model import qr  # noqa: E402
from dv.model.pkg import N_RX, N_STREAM, Q_W, R_W, rnd, sat  # noqa: E402
from dv.model.record import REC_W  # noqa: E402

SEED = 20261220
RANDOM_TONES = 1000
TIE_TOLERANCE = 1e-3
FULL_SCALE = 2047


def extended(h, nv):
    sigma = 4.0 * np.sqrt(max(nv, 1))
    return np.vstack([h, sigma * np.eye(N_STREAM)])


def sorted_order(h_ext):
    """Weakest column first, ties to the lower index, norms downdated."""
    norms = [float(np.vdot(h_ext[:, j], h_ext[:, j]).real) for j in range(N_STREAM)]
    remaining = list(range(N_STREAM))
    basis = np.zeros((h_ext.shape[0], 0), complex)
    order = []
    smallest_gap = np.inf
    for _ in range(N_STREAM):
        ranked = sorted(remaining, key=lambda j: (norms[j], j))
        if len(ranked) > 1:
            low, next_low = norms[ranked[0]], norms[ranked[1]]
            if next_low > low:
                smallest_gap = min(smallest_gap, (next_low - low) / low)
        pick = ranked[0]
        order.append(pick)
        remaining.remove(pick)
        v = h_ext[:, pick].astype(complex)
        for _ in range(2):
            v = v - basis @ (basis.conj().T @ v)
        q = v / np.linalg.norm(v)
        basis = np.hstack([basis, q[:, None]])
        for j in remaining:
            norms[j] -= abs(np.vdot(q, h_ext[:, j])) ** 2
    return order, smallest_gap < TIE_TOLERANCE


def reference(h_ext, order):
    q, r = np.linalg.qr(h_ext[:, order], mode="complete")
    phase = np.diag(r)[:N_STREAM] / np.abs(np.diag(r)[:N_STREAM])
    r_top = r[:N_STREAM, :] / phase[:, None]
    qh_top = (q.conj().T)[:N_STREAM, :N_RX] / phase[:, None]
    return r_top, qh_top


def random_channel(rng):
    condition = 10.0 ** rng.uniform(0.0, 2.0)
    singular = np.sort(np.concatenate([[1.0, 1.0 / condition], rng.uniform(1.0 / condition, 1.0, N_STREAM - 2)]))[::-1]
    x = rng.standard_normal((N_RX, N_STREAM)) + 1j * rng.standard_normal((N_RX, N_STREAM))
    u, _, vh = np.linalg.svd(x)
    h = u[:, :N_STREAM] @ np.diag(singular) @ vh
    peak = np.max(np.abs(np.concatenate([h.real.ravel(), h.imag.ravel()])))
    h *= rng.uniform(1500.0, FULL_SCALE) / peak
    return quantize(h)


def quantize(h):
    return np.clip(np.round(h.real), -2048, 2047) + 1j * np.clip(np.round(h.imag), -2048, 2047)


def corner_cases(rng):
    cases = []
    base = random_channel(rng)
    twin = base.copy()
    twin[:, 2] = twin[:, 1]
    cases += [(twin, 1), (twin, 0), (twin, 300)]
    twin = base.copy()
    twin[:, 0] = twin[:, 3]
    cases.append((twin, 5))
    cases += [(random_channel(rng), 0), (random_channel(rng), 1)]
    signs = rng.choice([-1, 1], (N_RX, N_STREAM)) + 1j * rng.choice([-1, 1], (N_RX, N_STREAM))
    cases.append((quantize(signs * 2048), 1))
    cases.append((quantize(signs * 2048), 65535))
    cases.append((np.full((N_RX, N_STREAM), -2048 - 2048j), 0))
    cases.append((np.full((N_RX, N_STREAM), 2047 + 2047j), 40000))
    for nv in (0, 1, 65535):
        cases.append((np.zeros((N_RX, N_STREAM), complex), nv))
    for column in (0, 3):
        zeroed = random_channel(rng)
        zeroed[:, column] = 0
        cases += [(zeroed, 1), (zeroed, 2000)]
    cases.append((random_channel(rng), 65535))
    full = np.full((N_RX, N_STREAM), -2048 - 2048j)
    cases.append((full, 65535))
    full[:, 0::2] = 2047 - 2048j
    cases += [(full, 1), (full, 0)]
    return cases


def full_scale_equal(h):
    """Two equal columns with every coefficient of both at -2048 or 2047 per part."""
    peak = np.all((np.abs(h.real) >= 2047) & (np.abs(h.imag) >= 2047), axis=0)
    return any(peak[a] and peak[b] and np.array_equal(h[:, a], h[:, b])
               for a, b in itertools.combinations(range(N_STREAM), 2))


ELEMENT_W = qr.ELEMENT_W
ROUND_IN_W = ELEMENT_W + 20
MERGE_ELEMENTS = 2 * (N_STREAM + N_RX - 1)


def round_cases(rng):
    """Rotation sums around both saturation limits of sat(rnd(x, 16), ELEMENT_W)."""
    top = ((1 << (ELEMENT_W - 1)) - 1) << 16
    bottom = -(1 << (ELEMENT_W - 1)) << 16
    edges = [top - (1 << 15) - 1, top + (1 << 15) - 1, top + (1 << 15), bottom - (1 << 15), bottom - (1 << 15) - 1,
             (1 << (ROUND_IN_W - 1)) - 1, -(1 << (ROUND_IN_W - 1)), 0, -1, (1 << 15) - 1, 1 << 15]
    lines = []
    for _ in range(200):
        values = [int(rng.choice(edges)) if rng.uniform() < 0.6
                  else int(rng.integers(-(1 << (ROUND_IN_W - 1)), 1 << (ROUND_IN_W - 1))) for _ in range(4)]
        outputs = [rnd(v, 16) for v in values]
        clamped = [sat(v, ELEMENT_W) for v in outputs]
        overflow = int(clamped != outputs)
        lines.append(" ".join(str(v) for v in values + clamped + [overflow]))
    return lines


def merge_cases(rng):
    """Row elements around the limits of sat(rnd(x, 2), R_W) for R and sat(rnd(x, 2), Q_W) for Q^H."""
    high = (1 << (ELEMENT_W - 1)) - 1
    low = -(1 << (ELEMENT_W - 1))
    edges = [high, high - 1, high - 2, low, low + 1, 0, 1, 2, -2, -3]
    for width in (R_W, Q_W):
        limits = [(1 << (width + 1)) - 1, (1 << (width + 1)) - 2, (1 << (width + 1)) - 3,
                  -(1 << (width + 1)) - 2, -(1 << (width + 1)) - 3]
        edges += [v for v in limits if low <= v <= high and v not in edges]
    offdiag = N_STREAM - 1
    lines = []
    for _ in range(100):
        values = [int(rng.choice(edges)) if rng.uniform() < 0.5 else int(rng.integers(low, high + 1))
                  for _ in range(MERGE_ELEMENTS)]
        outputs = [rnd(v, 2) for v in values]
        clamped = [sat(v, R_W if i // 2 < offdiag else Q_W) for i, v in enumerate(outputs)]
        overflow = int(clamped != outputs)
        lines.append(" ".join(str(v) for v in values + clamped + [overflow]))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    rng = np.random.default_rng(SEED)
    tones = []
    for _ in range(RANDOM_TONES):
        nv = 0 if rng.uniform() < 0.02 else int(2.0 ** rng.uniform(0.0, 16.0)) - 1
        tones.append((random_channel(rng), max(nv, 0)))
    tones += corner_cases(rng)

    with open(args.out / "in.txt", "w") as vectors, open(args.out / "ref.txt", "w") as refs:
        for h, nv in tones:
            parts = [str(nv)] + [f"{int(v.real)} {int(v.imag)}" for v in h.ravel()]
            vectors.write(" ".join(parts) + "\n")
            h_ext = extended(h, nv)
            order, near_tie = sorted_order(h_ext)
            orders = [order] + [list(p) for p in itertools.permutations(range(N_STREAM)) if near_tie and list(p) != order]
            fields = [f"{np.linalg.norm(h_ext):.17e}"] + [str(j) for j in order] + [str(int(near_tie)), str(len(orders))]
            for candidate in orders:
                r, qh = reference(h_ext, candidate)
                fields += [str(j) for j in candidate]
                fields += [f"{v:.17e}" for z in r.ravel() for v in (z.real, z.imag)]
                fields += [f"{v:.17e}" for z in qh.ravel() for v in (z.real, z.imag)]
            refs.write(" ".join(fields) + "\n")

    h_parts = np.array([[[int(v.real), int(v.imag)] for v in h.ravel()] for h, _ in tones]).reshape(-1, N_RX, N_STREAM, 2)
    records, overflow = qr.qr(h_parts, np.array([nv for _, nv in tones]))
    digits = (REC_W + 3) // 4
    with open(args.out / "model.txt", "w") as model:
        for tone in range(len(tones)):
            model.write(f"{int(overflow[tone])} {records.pack(tone):0{digits}x}\n")

    full_scale = [str(tone) for tone, (h, _) in enumerate(tones) if full_scale_equal(h)]
    (args.out / "full_scale.txt").write_text(f"{len(full_scale)} " + " ".join(full_scale) + "\n")
    (args.out / "round.txt").write_text("\n".join(round_cases(rng)) + "\n")
    (args.out / "merge.txt").write_text("\n".join(merge_cases(rng)) + "\n")
    print(f"{len(tones)} tones written to {args.out}")


if __name__ == "__main__":
    main()
