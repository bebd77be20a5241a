import math

import numpy as np

from dv.model.pkg import N_OFFDIAG, N_RX, N_STREAM, Q_W, R_W, bl, rnd, sat, vbl, vrnd, vsat
from dv.model.record import Records, offdiag_index

# element and norm formats one bit wider at eight chains
ELEMENT_W = 19 if N_RX > 4 else 18
NORM_W = 35 if N_RX > 4 else 34
SQR_DEPTH = 134 if N_RX > 4 else 122
PAIR_NORM_W = 38

if N_RX not in (2, 4, 8):
    raise ImportError(f"the rotation tree is defined for 2, 4 or 8 receive chains, not {N_RX}")
TREE_STEPS = N_RX.bit_length() - 1


def tree_nodes(step):
    """(base, width) of every node rotated in a step, 1 .. TREE_STEPS."""
    width = 1 << step
    return [(base, width) for base in range(0, N_RX, width)]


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


# pair norms of the rotation tree with their reciprocal roots
def node_norms(m):
    """m: squared magnitudes by local row, ints or arrays over tones. Returns the norm of every node by (base, width)."""
    norms = {(row, 1): m[row] for row in range(N_RX)}
    for step in range(1, TREE_STEPS + 1):
        for base, width in tree_nodes(step):
            half = width // 2
            norms[(base, width)] = norms[(base, half)] + norms[(base + half, half)]
    return norms


def node_roots(norms, root):
    return {node: root(value, PAIR_NORM_W) for node, value in norms.items() if node[1] > 1}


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
            clamped = sat(rounded, ELEMENT_W)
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
    assert max(norms) < 1 << NORM_W
    order = list(range(N_STREAM))
    finished = []
    r_diag = []
    identity = ((65536, 0), (0, 0))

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
        pair = node_norms([x[0] ** 2 + x[1] ** 2 for x in a])
        roots = node_roots(pair, rsqrt)
        rows = [list(row) for row in stored]
        noise_row = [(0, 0)] * (N_STREAM + N_RX)
        columns = [c for c in range(N_STREAM + N_RX) if c != k]

        # tree steps, each on the results of the step before
        for step in range(1, TREE_STEPS + 1):
            for base, width in tree_nodes(step):
                half = width // 2
                y_node, _, t_node = roots[(base, width)]
                if not pair[(base, width)]:
                    coefficients = identity
                elif step == 1:
                    shift = 20 - t_node
                    coefficients = (tuple(rnd(v * y_node, shift) for v in a[base]), tuple(rnd(v * y_node, shift) for v in a[base + 1]))
                else:
                    _, s_left, t_left = roots[(base, half)]
                    _, s_right, t_right = roots[(base + half, half)]
                    coefficients = ((rnd(s_left * y_node, 19 + t_left - t_node), 0), (rnd(s_right * y_node, 19 + t_right - t_node), 0))
                for column in columns:
                    rows[base][column], rows[base + half][column] = rotate(*coefficients, rows[base][column], rows[base + half][column])

        # noise row
        _, s_root, t_root = roots[(0, N_RX)]
        y_all, s_all, t_all = rsqrt(pair[(0, N_RX)] + noise, PAIR_NORM_W)
        coefficients = ((rnd(s_root * y_all, 19 + t_root - t_all), 0), (rnd(s_nv * y_all, 23 + t_nv - t_all), 0))
        for column in columns:
            rows[0][column], noise_row[column] = rotate(*coefficients, rows[0][column], noise_row[column])
        for row in rows[1:] + [noise_row]:
            row[k] = (0, 0)
        rows[0][k] = (0, 0)

        finished.append(rows[0])
        stored = rows[1:] + [noise_row]
        r_diag.append(rnd(s_all, t_all + 1))

        if k < N_STREAM - 2:
            for j in range(k + 1, N_STREAM):
                element = rows[0][j]
                norms[j] = max(norms[j] - element[0] ** 2 - element[1] ** 2, 0)

    def narrow(value, width):
        nonlocal overflow
        rounded = rnd(value, 2)
        clamped = sat(rounded, width)
        overflow |= clamped != rounded
        return clamped

    r_off = [[0, 0] for _ in range(N_OFFDIAG)]
    for i in range(N_STREAM):
        for j in range(i + 1, N_STREAM):
            r_off[offdiag_index(i, j)] = [narrow(part, R_W) for part in finished[i][j]]
    qh = [[[narrow(part, Q_W) for part in finished[i][N_STREAM + c]] for c in range(N_RX)] for i in range(N_STREAM)]
    return {
        "r_diag": r_diag,
        "r_off": r_off,
        "qh": qh,
        "perm": order,
        "inv_noise": list(inv_noise_recip(y_nv, t_nv)),
        "noise_var": nv_eff,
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
    assert tones == 0 or norms.max() < 1 << NORM_W
    order = np.tile(np.arange(N_STREAM), (tones, 1))
    finished = np.zeros((tones, N_STREAM, width, 2), dtype=np.int64)
    r_diag = np.zeros((tones, N_STREAM), dtype=np.int64)
    identity = np.zeros((tones, 2), dtype=np.int64)
    identity[:, 0] = 65536
    zero = np.zeros((tones, 2), dtype=np.int64)

    def real(value):
        return np.stack([value, np.zeros_like(value)], axis=1)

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
        pair = node_norms(m.T)
        roots = node_roots(pair, vrsqrt)
        columns = np.array([c for c in range(width) if c != k])
        rows = stored.copy()
        noise_row = np.zeros((tones, width, 2), dtype=np.int64)

        for step in range(1, TREE_STEPS + 1):
            for base, node_width in tree_nodes(step):
                half = node_width // 2
                y_node, _, t_node = roots[(base, node_width)]
                live = (pair[(base, node_width)] > 0)[:, None]
                if step == 1:
                    shift = (20 - t_node)[:, None]
                    c = vrnd(a[:, base] * y_node[:, None], shift)
                    s = vrnd(a[:, base + 1] * y_node[:, None], shift)
                else:
                    _, s_left, t_left = roots[(base, half)]
                    _, s_right, t_right = roots[(base + half, half)]
                    c = real(vrnd(s_left * y_node, 19 + t_left - t_node))
                    s = real(vrnd(s_right * y_node, 19 + t_right - t_node))
                c = np.where(live, c, identity)
                s = np.where(live, s, zero)
                x, y, flag = _vrotate(c, s, rows[:, base, columns], rows[:, base + half, columns])
                rows[:, base, columns], rows[:, base + half, columns] = x, y
                overflow |= flag

        _, s_root, t_root = roots[(0, N_RX)]
        y_all, s_all, t_all = vrsqrt(pair[(0, N_RX)] + noise, PAIR_NORM_W)
        c = real(vrnd(s_root * y_all, 19 + t_root - t_all))
        s = real(vrnd(s_nv * y_all, 23 + t_nv - t_all))
        x, y, flag = _vrotate(c, s, rows[:, 0, columns], noise_row[:, columns])
        rows[:, 0, columns], noise_row[:, columns] = x, y
        overflow |= flag
        rows[:, :, k] = 0
        noise_row[:, k] = 0

        finished[:, k] = rows[:, 0]
        stored = np.concatenate([rows[:, 1:], noise_row[:, None]], axis=1)
        r_diag[:, k] = vrnd(s_all, t_all + 1)

        if k < N_STREAM - 2:
            element = finished[:, k, k + 1 : N_STREAM]
            norms[:, k + 1 :] = np.maximum(norms[:, k + 1 :] - (element * element).sum(axis=2), 0)

    def narrow(value, field_width):
        clamped, flag = vsat(vrnd(value, 2), field_width)
        return clamped, flag.reshape(tones, -1).any(axis=1)

    r_off = np.zeros((tones, N_OFFDIAG, 2), dtype=np.int64)
    for i in range(N_STREAM):
        for j in range(i + 1, N_STREAM):
            value, flag = narrow(finished[:, i, j], R_W)
            r_off[:, offdiag_index(i, j)] = value
            overflow |= flag
    qh, flag = narrow(finished[:, :, N_STREAM:], Q_W)
    overflow |= flag
    big = y_nv * y_nv
    inv_noise = np.stack(
        [np.where(big >= 1 << 35, big >> 24, big >> 23), np.where(big >= 1 << 35, 16 - 2 * t_nv, 17 - 2 * t_nv)],
        axis=1,
    )
    return Records(r_diag, r_off, qh, order, inv_noise, nv_eff), overflow
