import math

import numpy as np

from dv.model.pkg import N_OFFDIAG, N_RX, N_STREAM, bl, rnd, sat, vbl, vrnd, vsat
from dv.model.record import Records, offdiag_index

ELEMENT_W = 18
SQR_DEPTH = 118

# two receive chains take G1a and then G3 with n01 in place of n03
if N_RX not in (2, 4):
    raise ImportError(f"the QR schedule is defined for 2 or 4 receive chains, not {N_RX}")
FOUR_ROWS = N_RX == 4


def _seed(i):
    return int(math.floor(2**21 / math.sqrt(i + 0.5) + 0.5))


RSQRT_SEED = [0] * 64 + [_seed(i) for i in range(64, 256)]
RSQRT_SQUARE = [rnd(seed * seed, 18) for seed in RSQRT_SEED]
SEED_NP = np.array(RSQRT_SEED, dtype=np.int64)
SQUARE_NP = np.array(RSQRT_SQUARE, dtype=np.int64)


# reciprocal square root
def rsqrt(n, width):
    t = (width - bl(n)) >> 1
    u = (n * 4**t) >> (width - 18)
    i = u >> 10
    y0, q = RSQRT_SEED[i], RSQRT_SQUARE[i]
    p = u * q
    d = 2**18 - rnd(p, 16)
    y = y0 + rnd(y0 * d, 19)
    s = rnd(u * y, 17)
    return y, s, t


def vrsqrt(n, width):
    n = np.asarray(n, dtype=np.int64)
    t = (width - vbl(n)) >> 1
    u = (n << (2 * t)) >> (width - 18)
    i = u >> 10
    y0, q = SEED_NP[i], SQUARE_NP[i]
    p = u * q
    d = (1 << 18) - vrnd(p, 16)
    y = y0 + vrnd(y0 * d, 19)
    s = vrnd(u * y, 17)
    return y, s, t


def inv_noise_recip(y_nv, t_nv):
    big = y_nv * y_nv
    if big >= 2**35:
        return big >> 24, 16 - 2 * t_nv
    return big >> 23, 17 - 2 * t_nv


# column norms with their reciprocal roots
def column_norms(m, noise, root):
    """m: squared magnitudes of the column by row, either ints or arrays over tones; root: rsqrt or vrsqrt."""
    n01 = m[0] + m[1]
    root01 = root(n01, 38)
    if FOUR_ROWS:
        n23 = m[2] + m[3]
        n03 = n01 + n23
        root23 = root(n23, 38)
        root03 = root(n03, 38)
    else:
        n23, root23 = None, (None, None, None)
        n03, root03 = n01, root01
    return n01, n23, n03, root01, root23, root03, root(n03 + noise, 38)


# one tone on python ints, written for clarity
def qr_tone(h, nv):
    """h: N_RX x N_STREAM nested list of (re, im) ints, h[r][c]. Returns the record fields and the overflow flag."""
    overflow = False
    nv_eff = max(int(nv), 1)
    y_nv, s_nv, t_nv = rsqrt(nv_eff, 18)
    noise = 4096 * nv_eff

    def rotate(c, s, x, y):
        nonlocal overflow
        out = []
        for value in (
            c[0] * x[0] + c[1] * x[1] + s[0] * y[0] + s[1] * y[1],
            c[0] * x[1] - c[1] * x[0] + s[0] * y[1] - s[1] * y[0],
            -s[0] * x[0] + s[1] * x[1] + c[0] * y[0] - c[1] * y[1],
            -s[0] * x[1] - s[1] * x[0] + c[0] * y[1] + c[1] * y[0],
        ):
            rounded = rnd(value, 16)
            clamped = sat(rounded, 18)
            overflow |= clamped != rounded
            out.append(clamped)
        return (out[0], out[1]), (out[2], out[3])

    # row: matrix positions then qh columns, each (re, im)
    stored = []
    for r in range(N_RX):
        row = [(16 * h[r][c][0], 16 * h[r][c][1]) for c in range(N_STREAM)]
        row += [(65536 if k == r else 0, 0) for k in range(N_RX)]
        stored.append(row)
    norms = [256 * sum(h[r][c][0] ** 2 + h[r][c][1] ** 2 for r in range(N_RX)) + noise for c in range(N_STREAM)]
    order = list(range(N_STREAM))
    finished = []
    r_diag = []

    for k in range(N_STREAM):
        if k < N_STREAM - 1:
            pick = min(range(k, N_STREAM), key=lambda position: (norms[position], position))
            new = [pick] + [position for position in range(k, N_STREAM) if position != pick]
            index = list(range(k)) + new

            def reorder(values):
                return [values[i] for i in index]

            norms = reorder(norms)
            order = reorder(order)
            stored = [reorder(row[:N_STREAM]) + row[N_STREAM:] for row in stored]
            finished = [reorder(row[:N_STREAM]) + row[N_STREAM:] for row in finished]

        a = [row[k] for row in stored]
        m = [x[0] ** 2 + x[1] ** 2 for x in a]
        roots = column_norms(m, noise, rsqrt)
        n01, n23, n03, (y01, s01, t01), (y23, s23, t23), (y03, s03, t03), (y04, s04, t04) = roots

        identity = ((65536, 0), (0, 0))
        if n01:
            g1a = (tuple(rnd(v * y01, 20 - t01) for v in a[0]), tuple(rnd(v * y01, 20 - t01) for v in a[1]))
        else:
            g1a = identity
        if FOUR_ROWS and n23:
            g1b = (tuple(rnd(v * y23, 20 - t23) for v in a[2]), tuple(rnd(v * y23, 20 - t23) for v in a[3]))
        else:
            g1b = identity
        if FOUR_ROWS and n03:
            g2 = ((rnd(s01 * y03, 19 + t01 - t03), 0), (rnd(s23 * y03, 19 + t23 - t03), 0))
        else:
            g2 = identity
        g3 = ((rnd(s03 * y04, 19 + t03 - t04), 0), (rnd(s_nv * y04, 23 + t_nv - t04), 0))

        rows = [list(row) for row in stored]
        noise_row = [(0, 0)] * (N_STREAM + N_RX)
        columns = [c for c in range(N_STREAM + N_RX) if c != k]
        for column in columns:
            rows[0][column], rows[1][column] = rotate(*g1a, rows[0][column], rows[1][column])
            if FOUR_ROWS:
                rows[2][column], rows[3][column] = rotate(*g1b, rows[2][column], rows[3][column])
        if FOUR_ROWS:
            for column in columns:
                rows[0][column], rows[2][column] = rotate(*g2, rows[0][column], rows[2][column])
        for column in columns:
            rows[0][column], noise_row[column] = rotate(*g3, rows[0][column], noise_row[column])
        for row in rows[1:] + [noise_row]:
            row[k] = (0, 0)
        rows[0][k] = (0, 0)

        finished.append(rows[0])
        stored = rows[1:] + [noise_row]
        r_diag.append(rnd(s04, t04 + 1))

        if k < N_STREAM - 2:
            for j in range(k + 1, N_STREAM):
                element = rows[0][j]
                norms[j] = max(norms[j] - element[0] ** 2 - element[1] ** 2, 0)

    def narrow(value):
        nonlocal overflow
        rounded = rnd(value, 2)
        clamped = sat(rounded, 16)
        overflow |= clamped != rounded
        return clamped

    r_off = [[0, 0] for _ in range(N_OFFDIAG)]
    for i in range(N_STREAM):
        for j in range(i + 1, N_STREAM):
            r_off[offdiag_index(i, j)] = [narrow(finished[i][j][0]), narrow(finished[i][j][1])]
    qh = [[[narrow(finished[i][N_STREAM + c][0]), narrow(finished[i][N_STREAM + c][1])] for c in range(N_RX)] for i in range(N_STREAM)]
    return {
        "r_diag": r_diag,
        "r_off": r_off,
        "qh": qh,
        "perm": order,
        "inv_noise": list(inv_noise_recip(y_nv, t_nv)),
        "overflow": overflow,
    }


def qr_tones(h, nv):
    """Scalar QR over T tones. h: (T, N_RX, N_STREAM, 2) ints, nv: (T,). Returns Records and overflow flags."""
    h = np.asarray(h, dtype=np.int64)
    out = [qr_tone(h[t].tolist(), int(nv[t])) for t in range(h.shape[0])]
    records = Records(*(np.array([o[name] for o in out]) for name in Records.FIELDS))
    return records, np.array([o["overflow"] for o in out])


# vectorized over tones
def _vrotate(c, s, x, y):
    """c, s: (T, 2) broadcast over columns; x, y: (T, C, 2). Returns x', y' and saturation masks."""
    cr, ci = c[:, None, 0], c[:, None, 1]
    sr, si = s[:, None, 0], s[:, None, 1]
    xr, xi, yr, yi = x[..., 0], x[..., 1], y[..., 0], y[..., 1]
    parts = [
        cr * xr + ci * xi + sr * yr + si * yi,
        cr * xi - ci * xr + sr * yi - si * yr,
        -sr * xr + si * xi + cr * yr - ci * yi,
        -sr * xi - si * xr + cr * yi + ci * yr,
    ]
    out, flags = [], []
    for value in parts:
        clamped, flag = vsat(vrnd(value, 16), ELEMENT_W)
        out.append(clamped)
        flags.append(flag)
    flag = np.any(np.stack(flags), axis=0).any(axis=1)
    return np.stack(out[:2], axis=-1), np.stack(out[2:], axis=-1), flag


def qr(h, nv):
    """Sorted MMSE QR of T tones. h: (T, N_RX, N_STREAM, 2) ints h[t, r, c], nv: (T,). Returns Records and overflow."""
    h = np.asarray(h, dtype=np.int64)
    tones = h.shape[0]
    nv_eff = np.maximum(np.asarray(nv, dtype=np.int64), 1)
    y_nv, s_nv, t_nv = vrsqrt(nv_eff, 18)
    noise = 4096 * nv_eff
    overflow = np.zeros(tones, dtype=bool)

    width = N_STREAM + N_RX
    stored = np.zeros((tones, N_RX, width, 2), dtype=np.int64)
    stored[:, :, :N_STREAM, :] = 16 * h
    for r in range(N_RX):
        stored[:, r, N_STREAM + r, 0] = 65536
    norms = 256 * (h * h).sum(axis=(1, 3)) + noise[:, None]
    order = np.tile(np.arange(N_STREAM), (tones, 1))
    finished = np.zeros((tones, N_STREAM, width, 2), dtype=np.int64)
    r_diag = np.zeros((tones, N_STREAM), dtype=np.int64)
    identity = np.zeros((tones, 2), dtype=np.int64)
    identity[:, 0] = 65536
    zero = np.zeros((tones, 2), dtype=np.int64)

    for k in range(N_STREAM):
        if k < N_STREAM - 1:
            tail = norms[:, k:]
            pick = k + np.argmin(tail, axis=1)
            index = np.tile(np.arange(N_STREAM), (tones, 1))
            # p first, then the other positions k..3 in their previous order
            for position in range(k + 1, N_STREAM):
                index[:, position] = np.where(position <= pick, position - 1, position)
            index[:, k] = pick
            norms = np.take_along_axis(norms, index, axis=1)
            order = np.take_along_axis(order, index, axis=1)
            gather = np.concatenate([index, np.tile(np.arange(N_STREAM, width), (tones, 1))], axis=1)
            stored = np.take_along_axis(stored, gather[:, None, :, None], axis=2)
            finished = np.take_along_axis(finished, gather[:, None, :, None], axis=2)

        a = stored[:, :, k, :]
        m = (a * a).sum(axis=2)
        roots = column_norms(m.T, noise, vrsqrt)
        n01, n23, n03, (y01, s01, t01), (y23, s23, t23), (y03, s03, t03), (y04, s04, t04) = roots

        def coefficient(element, y, t):
            return vrnd(element * y[:, None], (20 - t)[:, None])

        def real(value):
            return np.stack([value, np.zeros_like(value)], axis=1)

        g1a_c = np.where((n01 > 0)[:, None], coefficient(a[:, 0], y01, t01), identity)
        g1a_s = np.where((n01 > 0)[:, None], coefficient(a[:, 1], y01, t01), zero)
        g3_c = real(vrnd(s03 * y04, 19 + t03 - t04))
        g3_s = real(vrnd(s_nv * y04, 23 + t_nv - t04))

        columns = np.array([c for c in range(width) if c != k])
        rows = stored.copy()
        noise_row = np.zeros((tones, width, 2), dtype=np.int64)
        x, y, f1 = _vrotate(g1a_c, g1a_s, rows[:, 0, columns], rows[:, 1, columns])
        rows[:, 0, columns], rows[:, 1, columns] = x, y
        overflow |= f1
        if FOUR_ROWS:
            g1b_c = np.where((n23 > 0)[:, None], coefficient(a[:, 2], y23, t23), identity)
            g1b_s = np.where((n23 > 0)[:, None], coefficient(a[:, 3], y23, t23), zero)
            g2_c = np.where((n03 > 0)[:, None], real(vrnd(s01 * y03, 19 + t01 - t03)), identity)
            g2_s = np.where((n03 > 0)[:, None], real(vrnd(s23 * y03, 19 + t23 - t03)), zero)
            x, y, f2 = _vrotate(g1b_c, g1b_s, rows[:, 2, columns], rows[:, 3, columns])
            rows[:, 2, columns], rows[:, 3, columns] = x, y
            x, y, f3 = _vrotate(g2_c, g2_s, rows[:, 0, columns], rows[:, 2, columns])
            rows[:, 0, columns], rows[:, 2, columns] = x, y
            overflow |= f2 | f3
        x, y, f4 = _vrotate(g3_c, g3_s, rows[:, 0, columns], noise_row[:, columns])
        rows[:, 0, columns], noise_row[:, columns] = x, y
        overflow |= f4
        rows[:, :, k] = 0
        noise_row[:, k] = 0

        finished[:, k] = rows[:, 0]
        stored = np.concatenate([rows[:, 1:], noise_row[:, None]], axis=1)
        r_diag[:, k] = vrnd(s04, t04 + 1)

        if k < N_STREAM - 2:
            element = finished[:, k, k + 1 : N_STREAM]
            norms[:, k + 1 :] = np.maximum(norms[:, k + 1 :] - (element * element).sum(axis=2), 0)

    def narrow(value):
        clamped, flag = vsat(vrnd(value, 2), 16)
        return clamped, flag.reshape(tones, -1).any(axis=1)

    r_off = np.zeros((tones, N_OFFDIAG, 2), dtype=np.int64)
    for i in range(N_STREAM):
        for j in range(i + 1, N_STREAM):
            value, flag = narrow(finished[:, i, j])
            r_off[:, offdiag_index(i, j)] = value
            overflow |= flag
    qh, flag = narrow(finished[:, :, N_STREAM:])
    overflow |= flag
    big = y_nv * y_nv
    inv_noise = np.stack(
        [np.where(big >= 1 << 35, big >> 24, big >> 23), np.where(big >= 1 << 35, 16 - 2 * t_nv, 17 - 2 * t_nv)],
        axis=1,
    )
    return Records(r_diag, r_off, qh, order, inv_noise), overflow
