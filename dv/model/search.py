import numpy as np

from dv.model.pkg import A_LIMIT, B_W, BITS_IM, BITS_RE, K_BEST, N_LEVEL, N_STREAM, PD_SAT, PD_W, vsat, vusat
from dv.model.record import offdiag_index

INVALID_KEY = np.int64(1) << 62


def level_column(level):
    return N_STREAM - 1 - level // 2


def level_bits(records, modulation, streams):
    """Bits per axis of every tree level (T, 8): 0 for unused streams and BPSK imaginary axes."""
    modulation = np.asarray(modulation, dtype=np.int64)
    streams = np.asarray(streams, dtype=np.int64)
    out = np.zeros((len(records), N_LEVEL), dtype=np.int64)
    for level in range(N_LEVEL):
        column = level_column(level)
        stream = records.perm[:, column]
        code = np.take_along_axis(modulation, stream[:, None], axis=1)[:, 0]
        bits = BITS_IM[code] if level % 2 else BITS_RE[code]
        out[:, level] = np.where(stream < streams, bits, 0)
    return out


def interference(level, paths, r_off):
    """I of every parent: paths (T, P, 8), r_off (T, 6, 2). Returns (T, P)."""
    column = level_column(level)
    imag = level % 2
    total = np.zeros(paths.shape[:2], dtype=np.int64)
    for j in range(column + 1, N_STREAM):
        k = offdiag_index(column, j)
        r_re = r_off[:, k, 0][:, None]
        r_im = r_off[:, k, 1][:, None]
        s_re = paths[:, :, 2 * (N_STREAM - 1 - j)]
        s_im = paths[:, :, 2 * (N_STREAM - 1 - j) + 1]
        if imag:
            total += r_re * s_im + r_im * s_re
        else:
            total += r_re * s_re - r_im * s_im
    return total


def residual(level, z, paths, r_off):
    """b = sat(z_i.part - I, 26) per parent, with the saturation mask."""
    column = level_column(level)
    z_part = z[:, column, level % 2][:, None]
    return vsat(z_part - interference(level, paths, r_off), B_W)


def center(b, r_diag, inv_mantissa, inv_exponent, bits):
    """Slice and correction. All arguments broadcast to (T, P). Returns s0, e0."""
    pam = np.left_shift(np.int64(1), bits)
    used = bits > 0
    s0 = 2 * ((b * inv_mantissa) >> (inv_exponent + 13)) + 1
    s0 = np.clip(s0, -(pam - 1), pam - 1)
    s0 = np.where(used, s0, 0)
    e0 = b - r_diag * s0
    direction = np.sign(e0)
    moved = s0 + 2 * direction
    fix = used & (np.abs(e0) > r_diag) & (np.abs(moved) <= pam - 1)
    s0 = np.where(fix, moved, s0)
    e0 = np.where(fix, e0 - 2 * direction * r_diag, e0)
    return s0, e0


def child_lists(distance, b, r_diag, inv_mantissa, inv_exponent, bits, k_best=K_BEST):
    """Compact child list of every parent: distance (T, P), the rest broadcast to it."""
    shape = np.broadcast(distance, b, r_diag, bits).shape
    r = np.broadcast_to(r_diag, shape)
    pam = np.broadcast_to(np.left_shift(np.int64(1), bits), shape)
    used = np.broadcast_to(bits > 0, shape)
    s0, e0 = center(b, r_diag, inv_mantissa, inv_exponent, bits)
    s0 = np.broadcast_to(s0, shape)
    e0 = np.broadcast_to(e0, shape)
    up = np.where(e0 >= 0, 1, -1)
    a = np.minimum(np.abs(e0), A_LIMIT)
    rr = r * r
    out = {
        "symbol": s0,
        "error": e0,
        "distance": vusat(distance + a * a, PD_W),
        "up": up,
        "toward_symbol": s0 + 2 * up,
        "toward_distance": vusat(distance + a * a - 4 * r * a + 4 * rr, PD_W),
        "toward_delta": vusat(12 * rr - 4 * r * a, PD_W),
        "toward_count": np.where(used, np.minimum((pam - 1 - up * s0) // 2, k_best - 1), 0),
        "away_symbol": s0 - 2 * up,
        "away_distance": vusat(distance + a * a + 4 * r * a + 4 * rr, PD_W),
        "away_delta": vusat(12 * rr + 4 * r * a, PD_W),
        "away_count": np.where(used, np.minimum((pam - 1 + up * s0) // 2, k_best - 1), 0),
        "r_diag": r,
    }
    return out


def ray(first_distance, first_delta, first_symbol, step, count, r_diag, length):
    """Children of one ray: (..., length) distances, symbols, valid."""
    step_delta = 8 * r_diag * r_diag
    distances = np.empty(first_distance.shape + (length,), dtype=np.int64)
    dist, delta = first_distance, first_delta
    for index in range(length):
        distances[..., index] = dist
        dist = vusat(dist + delta, PD_W)
        delta = vusat(delta + step_delta, PD_W)
    offsets = np.arange(1, length + 1)
    symbols = first_symbol[..., None] - 2 * step[..., None] + 2 * step[..., None] * offsets
    valid = offsets <= count[..., None]
    return distances, symbols, valid


def expand(lists, k_best=K_BEST):
    """Every child of every list in list order: distance, symbol, position and valid (..., 2K-1)."""
    length = k_best - 1
    up = lists["up"]
    t_dist, t_sym, t_valid = ray(lists["toward_distance"], lists["toward_delta"], lists["toward_symbol"], up, lists["toward_count"], lists["r_diag"], length)
    a_dist, a_sym, a_valid = ray(lists["away_distance"], lists["away_delta"], lists["away_symbol"], -up, lists["away_count"], lists["r_diag"], length)

    # two-ray merge, toward ray first on a tie
    ray_dist = np.concatenate([t_dist, a_dist], axis=-1)
    ray_sym = np.concatenate([t_sym, a_sym], axis=-1)
    ray_valid = np.concatenate([t_valid, a_valid], axis=-1)
    order_key = np.where(ray_valid, (ray_dist << 6) | np.arange(2 * length), INVALID_KEY)
    rank = np.argsort(np.argsort(order_key, axis=-1, kind="stable"), axis=-1)

    distance = np.concatenate([lists["distance"][..., None], ray_dist], axis=-1)
    symbol = np.concatenate([lists["symbol"][..., None], ray_sym], axis=-1)
    valid = np.concatenate([np.ones(up.shape + (1,), dtype=bool), ray_valid], axis=-1)
    position = np.concatenate([np.zeros(up.shape + (1,), dtype=np.int64), rank + 1], axis=-1)

    # the first child must not exceed the first merged ray child
    first_ray = np.where(ray_valid, ray_dist, PD_SAT + 1).min(axis=-1)
    unsorted = lists["distance"] > first_ray
    return distance, symbol, position, valid, unsorted


def select(distance, symbol, position, valid, parent_valid, k_best=K_BEST):
    """K-best over (T, P, C) children. Returns chosen parent, symbol, distance, valid (T, K)."""
    tones, parents, children = distance.shape
    parent_index = np.broadcast_to(np.arange(parents)[None, :, None], distance.shape)
    ok = valid & parent_valid[:, :, None]
    key = np.where(ok, (distance << 12) | (parent_index << 6) | position, INVALID_KEY)
    key = key.reshape(tones, parents * children)
    part = np.argpartition(key, k_best - 1, axis=1)[:, :k_best]
    part_key = np.take_along_axis(key, part, axis=1)
    order = np.argsort(part_key, axis=1)
    chosen = np.take_along_axis(part, order, axis=1)
    chosen_key = np.take_along_axis(part_key, order, axis=1)
    flat_symbol = symbol.reshape(tones, -1)
    flat_distance = distance.reshape(tones, -1)
    return (
        chosen // children,
        np.take_along_axis(flat_symbol, chosen, axis=1),
        np.take_along_axis(flat_distance, chosen, axis=1),
        chosen_key < INVALID_KEY,
    )


class TreeResult:
    def __init__(self, distance, valid, paths, b_saturated, unsorted, levels=None):
        self.distance = distance
        self.valid = valid
        self.paths = paths
        self.b_saturated = b_saturated
        self.unsorted = unsorted
        self.levels = levels


def run_tree(z, r_diag, r_off, inv_mantissa, inv_exponent, bits, k_best=K_BEST, keep_levels=False):
    """K-best search of T tones. z (T, 4, 2), r_diag (T, 4), r_off (T, 6, 2), inverse (T, 4), bits (T, 8)."""
    tones = z.shape[0]
    distance = np.zeros((tones, k_best), dtype=np.int64)
    valid = np.zeros((tones, k_best), dtype=bool)
    valid[:, 0] = True
    paths = np.zeros((tones, k_best, N_LEVEL), dtype=np.int64)
    b_saturated = np.zeros(tones, dtype=bool)
    unsorted = np.zeros(tones, dtype=bool)
    levels = []
    for level in range(N_LEVEL):
        column = level_column(level)
        b, b_sat = residual(level, z, paths, r_off)
        b_saturated |= (b_sat & valid).any(axis=1)
        lists = child_lists(
            distance,
            b,
            r_diag[:, column][:, None],
            inv_mantissa[:, column][:, None],
            inv_exponent[:, column][:, None],
            bits[:, level][:, None],
            k_best,
        )
        child_distance, child_symbol, position, child_valid, list_unsorted = expand(lists, k_best)
        unsorted |= (list_unsorted & valid).any(axis=1)
        parent, symbol, distance, new_valid = select(child_distance, child_symbol, position, child_valid, valid, k_best)
        paths = np.take_along_axis(paths, parent[:, :, None], axis=1).copy()
        paths[:, :, level] = np.where(new_valid, symbol, 0)
        distance = np.where(new_valid, distance, 0)
        if keep_levels:
            levels.append({"b": b, "lists": lists, "parent_valid": valid.copy(), "parent": parent, "symbol": symbol, "distance": distance.copy(), "valid": new_valid})
        valid = new_valid
    return TreeResult(distance, valid, paths, b_saturated, unsorted, levels if keep_levels else None)


# literal per-tone search on python ints, head-of-list merge as the hardware does it
class ListState:
    def __init__(self, distance, b, r_diag, inv_mantissa, inv_exponent, bits, k_best):
        pam = 1 << bits
        if bits:
            s0 = 2 * ((b * inv_mantissa) >> (inv_exponent + 13)) + 1
            s0 = min(max(s0, -(pam - 1)), pam - 1)
        else:
            s0 = 0
        e0 = b - r_diag * s0
        direction = (e0 > 0) - (e0 < 0)
        if bits and abs(e0) > r_diag and abs(s0 + 2 * direction) <= pam - 1:
            s0 += 2 * direction
            e0 -= 2 * direction * r_diag
        up = 1 if e0 >= 0 else -1
        a = min(abs(e0), A_LIMIT)
        cap = k_best - 1
        self.r_diag = r_diag
        self.head = (min(distance + a * a, PD_SAT), s0)
        self.rays = [
            {
                "distance": min(max(distance + a * a - 4 * r_diag * a + 4 * r_diag * r_diag, 0), PD_SAT),
                "delta": min(max(12 * r_diag * r_diag - 4 * r_diag * a, 0), PD_SAT),
                "symbol": s0 + 2 * up,
                "step": 2 * up,
                "count": min((pam - 1 - up * s0) // 2, cap) if bits else 0,
            },
            {
                "distance": min(distance + a * a + 4 * r_diag * a + 4 * r_diag * r_diag, PD_SAT),
                "delta": min(12 * r_diag * r_diag + 4 * r_diag * a, PD_SAT),
                "symbol": s0 - 2 * up,
                "step": -2 * up,
                "count": min((pam - 1 + up * s0) // 2, cap) if bits else 0,
            },
        ]

    def advance(self):
        live = [index for index, ray in enumerate(self.rays) if ray["count"] > 0]
        if not live:
            self.head = None
            return
        pick = min(live, key=lambda index: (self.rays[index]["distance"], index))
        ray = self.rays[pick]
        self.head = (ray["distance"], ray["symbol"])
        ray["distance"] = min(ray["distance"] + ray["delta"], PD_SAT)
        ray["delta"] = min(ray["delta"] + 8 * self.r_diag * self.r_diag, PD_SAT)
        ray["symbol"] += ray["step"]
        ray["count"] -= 1


def search_tone(z, r_diag, r_off, inv_mantissa, inv_exponent, bits, k_best=K_BEST):
    """One tone: z [[re, im]] * 4, r_diag [4], r_off [[re, im]] * 6, inverse [4], bits [8] as python ints.

    Returns the survivors as (distance, path) in order.
    """
    survivors = [(0, [0] * N_LEVEL)]
    for level in range(N_LEVEL):
        column = level_column(level)
        imag = level % 2
        lists = []
        for distance, path in survivors:
            total = 0
            for j in range(column + 1, N_STREAM):
                r_re, r_im = r_off[offdiag_index(column, j)]
                s_re, s_im = path[2 * (N_STREAM - 1 - j)], path[2 * (N_STREAM - 1 - j) + 1]
                total += r_re * s_im + r_im * s_re if imag else r_re * s_re - r_im * s_im
            b = min(max(z[column][imag] - total, -(1 << (B_W - 1))), (1 << (B_W - 1)) - 1)
            lists.append(ListState(distance, b, r_diag[column], inv_mantissa[column], inv_exponent[column], bits[level], k_best))
        chosen = []
        for _ in range(k_best):
            live = [index for index, state in enumerate(lists) if state.head is not None]
            if not live:
                break
            pick = min(live, key=lambda index: (lists[index].head[0], index))
            distance, symbol = lists[pick].head
            path = list(survivors[pick][1])
            path[level] = symbol
            chosen.append((distance, path))
            lists[pick].advance()
        survivors = chosen
    return survivors
