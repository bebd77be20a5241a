import itertools

import numpy as np

from dv.model.pkg import GRAY_TABLE, K_BEST, N_LEVEL, N_RX, N_STREAM, bits_per_axis, symbol_energy
from dv.model.record import offdiag_index


def complex_channel(h):
    h = np.asarray(h)
    return h[..., 0] + 1j * h[..., 1]


def sigma_lsb(nv):
    return 4.0 * np.sqrt(np.maximum(np.asarray(nv, dtype=np.float64), 1.0))


def extended(h, nv):
    """[H; sigma I] per tone, in LSB. h: (T, 4, 4, 2) or complex (T, 4, 4)."""
    hc = complex_channel(h) if np.asarray(h).shape[-1] == 2 and not np.iscomplexobj(h) else np.asarray(h)
    tones = hc.shape[0]
    ext = np.zeros((tones, N_RX + N_STREAM, N_STREAM), dtype=complex)
    ext[:, :N_RX] = hc
    ext[:, N_RX:] = sigma_lsb(nv)[:, None, None] * np.eye(N_STREAM)
    return ext


def sorted_order(ext):
    """Weakest-first column order with downdated norms, ties to the lower index (float)."""
    a = np.array(ext, dtype=complex)
    tones, _, streams = a.shape
    order = np.tile(np.arange(streams), (tones, 1))
    norms = np.einsum("trc,trc->tc", a.conj(), a).real
    q = np.zeros_like(a)
    position = np.arange(streams)[None, :]
    for k in range(streams):
        # the pick moves to position k and the columns from k up to it move one place on
        pick = k + np.argmin(norms[:, k:], axis=1)
        index = np.where((position > k) & (position <= pick[:, None]), position - 1, position)
        index[:, k] = pick
        a = np.take_along_axis(a, index[:, None, :], axis=2)
        q = np.take_along_axis(q, index[:, None, :], axis=2)
        order = np.take_along_axis(order, index, axis=1)
        norms = np.take_along_axis(norms, index, axis=1)
        q[:, :, k] = a[:, :, k] / np.linalg.norm(a[:, :, k], axis=1)[:, None]
        for j in range(k + 1, streams):
            r_kj = np.einsum("tr,tr->t", q[:, :, k].conj(), a[:, :, j])
            a[:, :, j] -= r_kj[:, None] * q[:, :, k]
            norms[:, j] -= np.abs(r_kj) ** 2
    return order


def numpy_qr(h, nv, perm=None):
    """NumPy QR of the sorted extended channel. Returns R (T, 4, 4) in LSB, Q^H (T, 4, 8) and perm."""
    ext = extended(h, nv)
    if perm is None:
        perm = sorted_order(ext)
    perm = np.asarray(perm)
    q, r = np.linalg.qr(np.take_along_axis(ext, perm[:, None, :], axis=2))
    diagonal = np.diagonal(r, axis1=1, axis2=2)
    phase = diagonal / np.abs(diagonal)
    r = r / phase[:, :, None]
    q = q * phase[:, None, :]
    return r, q.conj().transpose(0, 2, 1), perm


def record_r(records):
    """R in LSB and the top Q^H block from fixed-point records."""
    tones = len(records)
    r = np.zeros((tones, N_STREAM, N_STREAM), dtype=complex)
    for i in range(N_STREAM):
        r[:, i, i] = records.r_diag[:, i] / 4.0
        for j in range(i + 1, N_STREAM):
            element = records.r_off[:, offdiag_index(i, j)]
            r[:, i, j] = (element[:, 0] + 1j * element[:, 1]) / 4.0
    qh = (records.qh[..., 0] + 1j * records.qh[..., 1]) / 2.0**14
    return r, qh


def qr_error_db(records, h, nv):
    """Per tone: ||R - R_np|| / ||H_ext|| and ||Q1^H - Q1^H_np|| / 2 in dB, with NumPy on the model's order."""
    r_np, qh_np, _ = numpy_qr(h, nv, records.perm)
    r_fx, qh_fx = record_r(records)
    ext = extended(h, nv)
    norm_ext = np.linalg.norm(ext, axis=(1, 2))
    r_err = np.linalg.norm(r_fx - r_np, axis=(1, 2)) / norm_ext
    q_err = np.linalg.norm(qh_fx - qh_np[:, :, :N_RX], axis=(1, 2)) / 2.0
    return 20 * np.log10(np.maximum(r_err, 1e-300)), 20 * np.log10(np.maximum(q_err, 1e-300))


# constellations
def pam_points(bits):
    pam = 1 << bits
    return np.arange(-(pam - 1), pam, 2) if bits else np.array([0])


def axis_labels(bits):
    points = pam_points(bits)
    if not bits:
        return np.zeros((1, 0), dtype=np.int64)
    index = (points + (1 << bits) - 1) // 2
    gray = np.array([GRAY_TABLE[i] for i in index])
    return np.array([[(g >> (bits - 1 - k)) & 1 for k in range(bits)] for g in gray], dtype=np.int64)


def stream_points(modulation):
    """Normalized points of one stream and their label bits (real axis bits first)."""
    re_bits, im_bits = bits_per_axis(modulation, False), bits_per_axis(modulation, True)
    kmod = 1.0 / np.sqrt(symbol_energy(modulation))
    points, labels = [], []
    for (re, re_label), (im, im_label) in itertools.product(
        zip(pam_points(re_bits), axis_labels(re_bits)), zip(pam_points(im_bits), axis_labels(im_bits))
    ):
        points.append(kmod * (re + 1j * im))
        labels.append(np.concatenate([re_label, im_label]))
    return np.array(points), np.array(labels, dtype=np.int64)


def labelled_points(modulation):
    """Points of one stream indexed by their label (real axis bits first, b_0 most significant)."""
    points, labels = stream_points(modulation)
    width = labels.shape[1]
    code = (labels * (1 << np.arange(width - 1, -1, -1))).sum(axis=1)
    ordered = np.zeros(len(points), dtype=complex)
    ordered[code] = points
    return ordered, width


def apriori_natural(ap_bytes, gain_a):
    """A priori LLRs in natural units from port bytes and gain_A codes (Q3.12): min(|L|, 127) keeps its sign."""
    ap_bytes = np.clip(np.asarray(ap_bytes, dtype=np.float64), -127, 127)
    gain = np.asarray(gain_a, dtype=np.float64) / 4096.0
    return ap_bytes * gain.reshape(gain.shape + (1,) * (ap_bytes.ndim - gain.ndim))


def _apriori(ap, tones, streams, width):
    """A priori LLRs (T, >= streams, >= width) cut to the candidates, zeros when there are none."""
    if ap is None:
        return np.zeros((tones, streams, width))
    return np.asarray(ap, dtype=np.float64)[:, :streams, :width]


def exhaustive_direct(h, y, nv, modulation, streams=N_STREAM, ap=None):
    """Brute-force max-log over every candidate vector, for small sizes only. With a priori LLRs ap
    (natural units, positive favours 0) each bit against the sign of its L_A adds |L_A|, and the
    result is extrinsic."""
    h = np.asarray(h)[:, :, :streams]
    points, labels = stream_points(modulation)
    count, width = labels.shape
    grid = np.array(list(itertools.product(range(count), repeat=streams)), dtype=np.int64)
    x = points[grid].T
    bits = labels[grid].reshape(len(grid), streams * width).astype(bool)
    ap = _apriori(ap, h.shape[0], streams, width).reshape(h.shape[0], streams * width)
    residual = np.asarray(y)[:, :, None] - h @ x
    sigma2 = sigma_lsb(nv) ** 2
    penalty = np.where(bits[None] != (ap < 0)[:, None, :], np.abs(ap)[:, None, :], 0.0).sum(axis=2)
    metric = (np.abs(residual) ** 2).sum(axis=1) / sigma2[:, None] + penalty
    one = np.where(bits[None], metric[:, :, None], np.inf).min(axis=1)
    zero = np.where(~bits[None], metric[:, :, None], np.inf).min(axis=1)
    return (one - zero - ap).reshape(-1, streams, width)


def exhaustive_maxlog(h, y, nv, modulation, streams=N_STREAM, chunk=256, ap=None):
    """Exact max-log LLRs Delta / sigma^2 over every candidate (positive favours 0).

    h: complex (T, 4, >= streams), y: complex (T, 4), one constellation for all streams.
    The candidates of streams 1 .. S-1 are enumerated, and stream 0, which only the first
    row of R holds, is minimized per axis in closed form. Returns (T, streams, bits).
    ap (T, >= streams, >= bits) are a priori LLRs in natural units: a bit against the sign of
    its L_A adds |L_A| to the metric, and the result is extrinsic (a posteriori minus L_A).
    """
    h = np.asarray(h)[:, :, :streams]
    y = np.asarray(y)
    tones = h.shape[0]
    points, width = labelled_points(modulation)
    re_bits = bits_per_axis(modulation, False)
    count = len(points)
    others = streams - 1
    grid = np.array(list(itertools.product(range(count), repeat=others)), dtype=np.int64).reshape(count**others, others)
    x_rest = points[grid]
    sigma2 = sigma_lsb(nv) ** 2
    out = np.zeros((tones, streams, width))
    ap = _apriori(ap, tones, streams, width)

    # penalty of every label of every stream in LSB^2, a bit against the sign of L_A costs |L_A| sigma^2
    codes = np.arange(count)
    label_bits = (codes[:, None] >> (width - 1 - np.arange(width))[None, :]) & 1
    label_penalty = np.where(label_bits[None, None] != (ap < 0)[:, :, None, :], np.abs(ap)[:, :, None, :], 0.0).sum(axis=3)
    label_penalty = label_penalty * sigma2[:, None, None]

    # per-axis points of stream 0 and their label bits
    re_points = np.unique(points.real)
    im_points = np.unique(points.imag)
    re_labels = [[(int(c) >> (width - 1 - k)) & 1 for k in range(re_bits)] for c in [np.flatnonzero(np.isclose(points.real, v))[0] for v in re_points]]
    im_labels = [[(int(c) >> (width - 1 - re_bits - k)) & 1 for k in range(width - re_bits)] for c in [np.flatnonzero(np.isclose(points.imag, v))[0] for v in im_points]]
    re_labels = np.array(re_labels, dtype=bool).reshape(len(re_points), re_bits)
    im_labels = np.array(im_labels, dtype=bool).reshape(len(im_points), width - re_bits)

    def axis_terms(center, scale, axis_points, axis_labels, prior, sigma):
        # prior (T, bits) of the axis, its penalty enters every value of the axis
        cost = []
        for value, value_labels in zip(axis_points, axis_labels):
            extra = np.where(value_labels[None, :] != (prior < 0), np.abs(prior), 0.0).sum(axis=1) * sigma
            cost.append((center - scale[:, None] * value) ** 2 + extra[:, None])

        def lowest(select):
            return np.minimum.reduce([c for c, keep in zip(cost, select) if keep])

        best = lowest([True] * len(cost))
        constrained = [(lowest(~axis_labels[:, k]), lowest(axis_labels[:, k])) for k in range(axis_labels.shape[1])]
        return best, constrained

    for start in range(0, tones, chunk):
        part = slice(start, min(start + chunk, tones))
        q, r = np.linalg.qr(h[part])
        z = np.einsum("tki,tk->ti", q.conj(), y[part])
        diag = np.real(np.einsum("tii->ti", r))
        sign = np.where(diag < 0, -1.0, 1.0)
        r = r * sign[:, :, None]
        z = z * sign
        rest = np.zeros((r.shape[0], len(grid)))
        for row in range(1, streams):
            c = z[:, row][:, None] - np.einsum("tj,gj->tg", r[:, row, row:], x_rest[:, row - 1 :])
            rest += np.abs(c) ** 2
        for row in range(1, streams):
            rest += label_penalty[part, row][:, grid[:, row - 1]]
        c0 = z[:, 0][:, None] - (np.einsum("tj,gj->tg", r[:, 0, 1:], x_rest) if others else 0)
        c0 = np.broadcast_to(c0, rest.shape)
        r00 = r[:, 0, 0].real
        re_best, re_con = axis_terms(c0.real, r00, re_points, re_labels, ap[part, 0, :re_bits], sigma2[part])
        im_best, im_con = axis_terms(c0.imag, r00, im_points, im_labels, ap[part, 0, re_bits:], sigma2[part])
        total = rest + re_best + im_best
        shaped = total.reshape((-1,) + (count,) * others)
        for stream in range(1, streams):
            reduce = tuple(a for a in range(1, others + 1) if a != stream)
            marginal = shaped.min(axis=reduce) if reduce else shaped
            for k in range(width):
                bit = ((codes >> (width - 1 - k)) & 1).astype(bool)
                one = marginal[:, bit].min(axis=1)
                zero = marginal[:, ~bit].min(axis=1)
                out[part, stream, k] = (one - zero) / sigma2[part] - ap[part, stream, k]
        rest_re = rest + re_best
        rest_im = rest + im_best
        for k, (zero, one) in enumerate(re_con):
            out[part, 0, k] = ((rest_im + one).min(axis=1) - (rest_im + zero).min(axis=1)) / sigma2[part] - ap[part, 0, k]
        for k, (zero, one) in enumerate(im_con):
            out[part, 0, re_bits + k] = ((rest_re + one).min(axis=1) - (rest_re + zero).min(axis=1)) / sigma2[part] - ap[part, 0, re_bits + k]
    return out


def _level_metrics(metric, path, level, z, r, penalty, points):
    """Path metrics (N, M) of every child of N nodes at one level, whose paths hold the levels above it."""
    interference = (r[:, level, level + 1 :] * points[path[:, level + 1 :]]).sum(axis=1)
    center = z[:, level] - interference
    step = np.abs(center[:, None] - r[:, level, level][:, None] * points[None, :]) ** 2
    return metric[:, None] + step + penalty[:, level]


def _least_metric_paths(h, y, ap, points, labels, beam):
    """Point indices (T, S) of the least metric per tone, in the given column order, with h and y over sigma."""
    tones, _, streams = h.shape
    count, width = labels.shape
    q, r = np.linalg.qr(h)
    z = np.einsum("tki,tk->ti", q.conj(), y)
    against = labels[None, None, :, :] != (ap < 0)[:, :, None, :]
    penalty = np.where(against, np.abs(ap)[:, :, None, :], 0.0).sum(axis=3)

    # beam search for a candidate, whose metric bounds every partial path of the least one
    tone = np.arange(tones)
    metric = np.zeros(tones)
    path = np.zeros((tones, streams), dtype=np.int64)
    for level in range(streams - 1, -1, -1):
        children = _level_metrics(metric, path, level, z[tone], r[tone], penalty[tone], points)
        kept = children.shape[0] // tones
        flat = children.reshape(tones, kept * count)
        keep = min(beam, flat.shape[1])
        pick = np.argpartition(flat, keep - 1, axis=1)[:, :keep]
        parent = (np.arange(tones)[:, None] * kept + pick // count).ravel()
        metric = np.take_along_axis(flat, pick, axis=1).ravel()
        path = path[parent].copy()
        path[:, level] = (pick % count).ravel()
        tone = np.repeat(np.arange(tones), keep)
    bound = metric.reshape(tones, -1).min(axis=1)
    bound = bound * (1 + 1e-9) + 1e-9

    # every partial path within the bound, which the least metric's path never leaves
    tone = np.arange(tones)
    metric = np.zeros(tones)
    path = np.zeros((tones, streams), dtype=np.int64)
    for level in range(streams - 1, -1, -1):
        children = _level_metrics(metric, path, level, z[tone], r[tone], penalty[tone], points)
        node, child = np.nonzero(children <= bound[tone][:, None])
        metric = children[node, child]
        path = path[node].copy()
        path[:, level] = child
        tone = tone[node]
    order = np.lexsort((metric, tone))
    first = order[np.r_[True, tone[order][1:] != tone[order][:-1]]]
    if not np.array_equal(tone[first], np.arange(tones)):
        raise RuntimeError("the exact search lost the beam's candidate of a tone")
    return path[first]


def exhaustive_decisions(h, y, nv, modulation, streams=N_STREAM, ap=None, chunk=1024, beam=K_BEST):
    """Label bits (T, streams, bits) of the candidate with the least max-log metric (Euclidean distance over
    sigma^2 plus the a priori penalty), which are the signs of exhaustive max-log's a posteriori LLRs.

    h: complex (T, rows, >= streams), y: complex (T, rows), ap as for exhaustive_maxlog. A beam search
    bounds the metric, and a breadth-first search keeps every partial path within that bound, so the least
    metric is found exactly at a fraction of the cost of visiting every candidate. The strongest column is
    detected first.
    """
    h = np.asarray(h)[:, :, :streams]
    y = np.asarray(y)
    tones = h.shape[0]
    points, labels = stream_points(modulation)
    width = labels.shape[1]
    ap = _apriori(ap, tones, streams, width)
    sigma = sigma_lsb(nv) * np.ones(tones)
    out = np.zeros((tones, streams, width), dtype=np.int64)
    for start in range(0, tones, chunk):
        part = slice(start, min(start + chunk, tones))
        rows = np.arange(part.stop - part.start)
        hp = h[part] / sigma[part, None, None]
        order = np.argsort((np.abs(hp) ** 2).sum(axis=1), axis=1, kind="stable")
        hp = np.take_along_axis(hp, order[:, None, :], axis=2)
        path = _least_metric_paths(hp, y[part] / sigma[part, None], ap[part][rows[:, None], order], points, labels, beam)
        out[part][rows[:, None], order] = labels[path]
    return out


def kbest(h, y, nv, modulation, streams=N_STREAM, k_best=K_BEST, perm=None, ap=None):
    """Float K-best on the sorted MMSE real tree. modulation (T, 4) per original stream.

    Returns LLRs (T, 4, 12) as Delta / sigma^2 with +-inf where no counter-hypothesis survives,
    a mask of used LLR slots, and the best path (T, 8) of odd integers. ap (T, 4, 12) are a priori
    LLRs in natural units in the LLR port's layout: a child whose label bit is against the sign of
    its L_A adds |L_A| sigma^2 to the path metric, every level keeps its K least path metrics, and
    the LLRs are extrinsic.
    """
    hc = np.asarray(h)
    y = np.asarray(y)
    tones = hc.shape[0]
    modulation = np.broadcast_to(np.asarray(modulation, dtype=np.int64), (tones, N_STREAM))
    streams = np.broadcast_to(np.asarray(streams, dtype=np.int64), (tones,))
    r, qh, perm = numpy_qr(hc, nv, perm)
    sigma2 = sigma_lsb(nv) ** 2
    z = np.einsum("tik,tk->ti", qh[:, :, :N_RX], y)
    rows = np.arange(tones)
    column_mod = np.take_along_axis(modulation, perm, axis=1)
    kmod = 1.0 / np.sqrt(np.vectorize(symbol_energy)(column_mod))
    reff = r * kmod[:, None, :]
    level_bits = np.zeros((tones, N_LEVEL), dtype=np.int64)
    for level in range(N_LEVEL):
        column = N_STREAM - 1 - level // 2
        axis_bits = np.vectorize(lambda m: bits_per_axis(m, level % 2 == 1))(column_mod[:, column])
        level_bits[:, level] = np.where(perm[:, column] < streams, axis_bits, 0)
    ap = np.zeros((tones, N_STREAM, 12)) if ap is None else np.asarray(ap, dtype=np.float64)
    gray = np.array(GRAY_TABLE)

    distance = np.zeros((tones, k_best))
    valid = np.zeros((tones, k_best), dtype=bool)
    valid[:, 0] = True
    paths = np.zeros((tones, k_best, N_LEVEL), dtype=np.int64)
    for level in range(N_LEVEL):
        column = N_STREAM - 1 - level // 2
        imag = level % 2
        interference = np.zeros((tones, k_best), dtype=complex)
        for j in range(column + 1, N_STREAM):
            s_j = paths[:, :, 2 * (N_STREAM - 1 - j)] + 1j * paths[:, :, 2 * (N_STREAM - 1 - j) + 1]
            interference += reff[:, column, j][:, None] * s_j
        b = z[:, column][:, None] - interference
        b = b.imag if imag else b.real
        rr = reff[:, column, column].real[:, None, None]
        pam = 1 << level_bits[:, level]
        # the grid spans the widest PAM of the level, and a single-symbol axis keeps only slot 0, set to symbol 0
        width = int(pam.max())
        grid = np.arange(1 - width, width, 2)[None, None, :]
        single = (pam == 1)[:, None, None]
        inside = np.where(single, grid == 1 - width, np.abs(grid) <= (pam - 1)[:, None, None])
        points = np.where(single, 0, grid)
        cost = (b[:, :, None] - rr * points) ** 2

        # a priori penalty of every point of the axis, bytes k or n + k of the column's stream lane
        bits = level_bits[:, level]
        stream = perm[:, column]
        index = np.clip((grid[0, 0][None, :] + (1 << bits)[:, None] - 1) // 2, 0, 63)
        penalty = np.zeros((tones, points.shape[2]))
        for k in range(int(bits.max(initial=0))):
            prior = ap[rows, stream, np.minimum(bits * imag + k, 11)]
            bit = (gray[index] >> np.maximum(bits - 1 - k, 0)[:, None]) & 1
            against = bit != (prior < 0)[:, None]
            penalty += np.where((k < bits)[:, None] & against, np.abs(prior)[:, None], 0.0)
        cost = cost + (penalty * sigma2[:, None])[:, None, :]
        cost = np.where(inside & valid[:, :, None], cost, np.inf)
        position = np.argsort(np.argsort(cost, axis=2, kind="stable"), axis=2)
        cost = np.where(position < k_best, cost, np.inf)
        total = distance[:, :, None] + cost
        parent = np.broadcast_to(np.arange(k_best)[None, :, None], total.shape)
        flat_total = total.reshape(tones, -1)
        order = np.lexsort((position.reshape(tones, -1), parent.reshape(tones, -1), flat_total))[:, :k_best]
        chosen_parent = order // total.shape[2]
        symbol = np.broadcast_to(points, total.shape).reshape(tones, -1)[rows[:, None], order]
        distance = flat_total[rows[:, None], order]
        valid = np.isfinite(distance)
        paths = paths[rows[:, None], chosen_parent].copy()
        paths[:, :, level] = np.where(valid, symbol, 0)
        distance = np.where(valid, distance, 0.0)

    llr = np.zeros((tones, N_STREAM, 12))
    used = np.zeros((tones, N_STREAM, 12), dtype=bool)
    for level in range(N_LEVEL):
        column = N_STREAM - 1 - level // 2
        stream = perm[:, column]
        bits = level_bits[:, level]
        offset = level_bits[:, level - 1] if level % 2 else np.zeros(tones, dtype=np.int64)
        pam = 1 << bits
        index = np.clip((paths[:, :, level] + pam[:, None] - 1) // 2, 0, 63)
        for k in range(int(bits.max(initial=0))):
            active = k < bits
            bit = (gray[index] >> np.maximum(bits - 1 - k, 0)[:, None]) & 1
            differs = (bit != bit[:, :1]) & valid
            found = differs.any(axis=1)
            counter = np.argmax(differs, axis=1)
            magnitude = np.where(found, (distance[rows, counter] - distance[:, 0]) / sigma2, np.inf)
            value = np.where(bit[:, 0] == 0, magnitude, -magnitude) - ap[rows, stream, offset + k]
            llr[rows[active], stream[active], (offset + k)[active]] = value[active]
            used[rows[active], stream[active], (offset + k)[active]] = True
    return llr, used, paths[:, 0]
