import numpy as np

from dv.model.pkg import (
    A_LIMIT,
    B_W,
    BITS_AXIS_MAX,
    BITS_IM,
    BITS_RE,
    GRAY_NP,
    GRAY_TABLE,
    K_BEST,
    LLR_MAX,
    N_LEVEL,
    N_STREAM,
    PD_SAT,
    PD_W,
    PM_SAT,
    PM_W,
    WEIGHT_SHIFT,
    vsat,
    vusat,
)
from dv.model.record import offdiag_index

INVALID_KEY = np.int64(1) << 62
# penalty tables keep all 64 PAM indices at every build, as the gray table does
PAM_TABLE = 64
RAY_NEAR, RAY_TOWARD, RAY_AWAY = 0, 1, 2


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


def r2x8(r_diag):
    """8R^2 as the enumerator hands it to the merge, PD_SAT for R >= 2^20."""
    r_diag = np.asarray(r_diag, dtype=np.int64)
    return np.where(r_diag >= A_LIMIT, PD_SAT, vusat(8 * r_diag * r_diag, PD_W))


# a priori penalty
def apriori_setup(ap_bytes, product, bits):
    """level_apriori_t of levels: ap_bytes (..., 6) signed bytes of the axis, product (...) P, bits (...).

    Returns hard (..., 6) and weight (..., 6), both 0 past the level's bits.
    """
    ap_bytes = np.asarray(ap_bytes, dtype=np.int64)
    bits = np.asarray(bits, dtype=np.int64)
    carried = np.arange(BITS_AXIS_MAX) < bits[..., None]
    magnitude = np.minimum(np.abs(ap_bytes), LLR_MAX)
    hard = np.where(carried, ap_bytes < 0, False).astype(np.int64)
    weight = np.where(carried, magnitude * np.asarray(product, dtype=np.int64)[..., None] << WEIGHT_SHIFT, 0)
    return hard, weight


def penalty_table(hard, weight, bits):
    """A(s) by PAM index (..., 64): hard and weight (..., 6), bits (...)."""
    bits = np.asarray(bits, dtype=np.int64)[..., None]
    index = np.arange(PAM_TABLE)
    table = np.zeros(np.broadcast(bits, index).shape, dtype=np.int64)
    if not np.any(weight):
        return table
    labels = GRAY_NP[index] & ((np.int64(1) << bits) - 1)
    for k in range(BITS_AXIS_MAX):
        bit = (labels >> np.maximum(bits - 1 - k, 0)) & 1
        table += np.where((k < bits) & (bit != hard[..., k : k + 1]), weight[..., k : k + 1], 0)
    return table


def symbol_inside(symbol, bits):
    pam = np.left_shift(np.int64(1), bits)
    return (bits > 0) & (symbol % 2 == 1) & (np.abs(symbol) <= pam - 1)


def penalty(symbol, table, bits):
    """A(s) of symbols (T, ...) from per-tone tables (T, 64) and bits broadcast to the symbols; 0 outside."""
    symbol = np.asarray(symbol, dtype=np.int64)
    bits = np.broadcast_to(np.asarray(bits, dtype=np.int64), symbol.shape)
    pam = np.left_shift(np.int64(1), bits)
    inside = symbol_inside(symbol, bits)
    index = np.where(inside, (symbol + pam - 1) // 2, 0)
    flat = index.reshape(symbol.shape[0], -1)
    found = np.take_along_axis(table, flat, axis=1).reshape(symbol.shape)
    return np.where(inside, found, 0)


def madd(metric, term):
    """metric + term saturated to PM_W bits, with PM_SAT sticky."""
    metric = np.asarray(metric, dtype=np.int64)
    return np.where(metric == PM_SAT, PM_SAT, np.clip(metric + term, 0, PM_SAT))


# child lists, vectorized over (T, P)
def child_lists(metric, parent_valid, b, r_diag, inv_mantissa, inv_exponent, bits, table=None, k_best=K_BEST):
    """Three-ray child list of every parent and its first k_best emissions in list order.

    metric, parent_valid, b (T, P); r_diag, inv_mantissa, inv_exponent, bits broadcast to them (T, 1);
    table (T, 64) the level's penalties by PAM index, None for no a priori information.
    """
    metric = np.asarray(metric, dtype=np.int64)
    shape = np.broadcast(metric, b, r_diag, bits).shape
    r = np.broadcast_to(np.asarray(r_diag, dtype=np.int64), shape)
    level_bits_ = np.broadcast_to(np.asarray(bits, dtype=np.int64), shape)
    pam = np.left_shift(np.int64(1), level_bits_)
    used = level_bits_ > 0
    apriori = table is not None and bool(np.any(table))
    s0, e0 = center(b, r_diag, inv_mantissa, inv_exponent, bits)
    s0 = np.broadcast_to(s0, shape)
    e0 = np.broadcast_to(e0, shape)
    up = np.where(e0 >= 0, 1, -1)
    a = np.minimum(np.abs(e0), A_LIMIT)
    clamp = np.abs(e0) >= A_LIMIT
    large = r >= A_LIMIT
    rr = r * r
    saturated = (metric == PM_SAT) | clamp
    e_near = np.where(saturated, PM_SAT, vusat(metric + a * a, PM_W))
    e_toward = np.where(saturated | large, PM_SAT, vusat(metric + a * a - 4 * r * a + 4 * rr, PM_W))
    e_away = np.where(saturated | large, PM_SAT, vusat(metric + a * a + 4 * r * a + 4 * rr, PM_W))
    step_r2x8 = r2x8(r)
    cap = k_best - 1

    def pen(symbol):
        if not apriori:
            return np.zeros(symbol.shape, dtype=np.int64)
        return penalty(symbol, table, level_bits_.reshape(shape + (1,) * (symbol.ndim - len(shape))))

    # ray states: front metric, delta and symbol before each emission, as many steps as the longest ray of the batch
    # needs and at least the two that the compact form reads
    directions = (("toward", up), ("away", -up))
    counts = {name: np.where(used, np.minimum((pam - 1 - direction * s0) // 2, cap), 0) for name, direction in directions}
    steps = min(cap, max(2, max(int(count.max(initial=0)) for count in counts.values())))
    rays = {}
    for (name, direction), first_metric, delta in zip(
        directions,
        (e_toward, e_away),
        (np.where(large, PD_SAT, vusat(12 * rr - 4 * r * a, PD_W)), np.where(large, PD_SAT, vusat(12 * rr + 4 * r * a, PD_W))),
    ):
        symbols = s0[..., None] + 2 * direction[..., None] * np.arange(1, steps + 2)
        penalties = pen(symbols)
        front = madd(first_metric, penalties[..., 0])
        deltas = np.minimum(delta[..., None] + step_r2x8[..., None] * np.arange(steps + 1), PD_SAT)

        # the steps in closed form: every exact front is D + distance + A(s) >= 0, so madd only saturates, and
        # saturation, like an infinite increment, holds for the rest of the ray
        terms = deltas[..., :steps] + penalties[..., 1:] - penalties[..., :steps]
        sums = front[..., None] + np.concatenate([np.zeros(shape + (1,), dtype=np.int64), np.cumsum(terms, axis=-1)], axis=-1)
        infinite = np.concatenate([np.zeros(shape + (1,), dtype=bool), np.logical_or.accumulate(deltas[..., :steps] == PD_SAT, axis=-1)], axis=-1)
        stuck = infinite | (np.maximum.accumulate(sums, axis=-1) >= PM_SAT) | (front == PM_SAT)[..., None]
        metrics = np.where(stuck, PM_SAT, sums)
        rays[name] = {"metric": metrics, "delta": deltas, "symbol": symbols, "count": counts[name], "step": 2 * direction}

    near_metric = madd(e_near, pen(s0))

    # list order: least front, ties near, toward, away, which is a sort by (running maximum of the ray, ray, position)
    position = np.arange(steps)
    candidates_metric = np.concatenate([near_metric[..., None], rays["toward"]["metric"][..., :steps], rays["away"]["metric"][..., :steps]], axis=-1)
    candidates_symbol = np.concatenate([s0[..., None], rays["toward"]["symbol"][..., :steps], rays["away"]["symbol"][..., :steps]], axis=-1)
    candidates_ray = np.concatenate([[RAY_NEAR], np.full(steps, RAY_TOWARD), np.full(steps, RAY_AWAY)])
    candidates_position = np.concatenate([[0], position, position])
    candidates_valid = np.concatenate(
        [np.ones(shape + (1,), dtype=bool), position < counts["toward"][..., None], position < counts["away"][..., None]], axis=-1
    )
    running = np.concatenate(
        [
            near_metric[..., None],
            np.maximum.accumulate(rays["toward"]["metric"][..., :steps], axis=-1),
            np.maximum.accumulate(rays["away"]["metric"][..., :steps], axis=-1),
        ],
        axis=-1,
    )
    key = np.where(candidates_valid, (running << 8) | (candidates_ray << 6) | candidates_position, INVALID_KEY)
    order = np.argsort(key, axis=-1)[..., :k_best]
    emitted_key = np.take_along_axis(key, order, axis=-1)
    emitted_metric = np.take_along_axis(candidates_metric, order, axis=-1)
    emitted_symbol = np.take_along_axis(candidates_symbol, order, axis=-1)
    emitted_ray = candidates_ray[order]
    missing = k_best - order.shape[-1]
    if missing > 0:
        pad = np.zeros(shape + (missing,), dtype=np.int64)
        emitted_key = np.concatenate([emitted_key, pad + INVALID_KEY], axis=-1)
        emitted_metric = np.concatenate([emitted_metric, pad], axis=-1)
        emitted_symbol = np.concatenate([emitted_symbol, pad], axis=-1)
        emitted_ray = np.concatenate([emitted_ray, pad + RAY_NEAR], axis=-1)
    emitted_valid = (emitted_key < INVALID_KEY) & np.asarray(parent_valid, dtype=bool)[..., None]

    # child_list_t after the first two emissions
    first_two = emitted_ray[..., :2]
    second_exists = emitted_key[..., 1] < INVALID_KEY
    taken_toward = (first_two[..., 0] == RAY_TOWARD).astype(np.int64) + ((first_two[..., 1] == RAY_TOWARD) & second_exists)
    taken_away = (first_two[..., 0] == RAY_AWAY).astype(np.int64) + ((first_two[..., 1] == RAY_AWAY) & second_exists)
    near_taken = (first_two[..., 0] == RAY_NEAR) | ((first_two[..., 1] == RAY_NEAR) & second_exists)
    valid = np.broadcast_to(np.asarray(parent_valid, dtype=bool), shape)
    out = {
        "valid": valid,
        "up": (up > 0).astype(np.int64),
        "head_valid": valid,
        "head_metric": emitted_metric[..., 0],
        "head_symbol": emitted_symbol[..., 0],
        "next_valid": valid & second_exists,
        "next_metric": emitted_metric[..., 1],
        "next_symbol": emitted_symbol[..., 1],
        "nearest_valid": valid & ~near_taken,
        "nearest_metric": near_metric,
        "nearest_symbol": s0,
    }
    for name, taken in (("toward", taken_toward), ("away", taken_away)):
        ray_state = rays[name]
        for field in ("metric", "delta", "symbol"):
            out[f"{name}_{field}"] = np.take_along_axis(ray_state[field], taken[..., None], axis=-1)[..., 0]
        out[f"{name}_count"] = ray_state["count"] - taken
    decreasing = (np.diff(emitted_metric, axis=-1) < 0) & emitted_valid[..., 1:]
    out.update(
        {
            "symbol": s0,
            "error": e0,
            "r2x8": step_r2x8,
            "emitted_metric": emitted_metric,
            "emitted_symbol": emitted_symbol,
            "emitted_valid": emitted_valid,
            "unsorted": decreasing.any(axis=-1),
            "rays": rays,
        }
    )
    return out


# compared fields of child_list_t, the others are unspecified
CHILD_LIST_FIELDS = (
    "valid", "up", "head_valid", "head_metric", "head_symbol", "next_valid", "next_metric", "next_symbol",
    "nearest_valid", "nearest_metric", "nearest_symbol",
    "toward_metric", "toward_delta", "toward_symbol", "toward_count",
    "away_metric", "away_delta", "away_symbol", "away_count",
)


def child_list_mask(lists):
    """Which fields of child lists (dicts of arrays or of ints) are specified: a dict of bool arrays."""
    valid = np.asarray(lists["valid"], dtype=bool)
    mask = {name: valid for name in CHILD_LIST_FIELDS}
    mask["valid"] = np.ones_like(valid)
    for name in ("next", "nearest"):
        live = valid & np.asarray(lists[f"{name}_valid"], dtype=bool)
        mask[f"{name}_metric"] = live
        mask[f"{name}_symbol"] = live
    for name in ("toward", "away"):
        live = valid & (np.asarray(lists[f"{name}_count"]) != 0)
        for field in ("metric", "delta", "symbol"):
            mask[f"{name}_{field}"] = live
    return mask


def child_list_mismatches(expected, actual):
    """Names of the specified child list fields where actual differs from expected, with the count of lists."""
    mask = child_list_mask(expected)
    bad = {}
    for name in CHILD_LIST_FIELDS:
        differs = (np.asarray(expected[name]) != np.asarray(actual[name])) & mask[name]
        if differs.any():
            bad[name] = int(np.count_nonzero(differs))
    return bad


def merge(lists, k_best=K_BEST):
    """K merge steps over the emissions of (T, P) lists. Returns parent, symbol, metric, valid (T, K) in emission order."""
    metric = lists["emitted_metric"]
    valid = lists["emitted_valid"]
    tones, parents, length = metric.shape
    index_w = max(k_best - 1, 1).bit_length()

    # the least head first, ties to the lowest list: a sort by (running maximum of the list, list, position)
    running = np.maximum.accumulate(np.where(valid, metric, PM_SAT), axis=-1)
    list_index = np.arange(parents)[None, :, None]
    position = np.arange(length)[None, None, :]
    key = np.where(valid, (running << (2 * index_w)) | (list_index << index_w) | position, INVALID_KEY)
    key = key.reshape(tones, parents * length)
    take = min(k_best, key.shape[1])
    part = np.argpartition(key, take - 1, axis=1)[:, :take]
    part_key = np.take_along_axis(key, part, axis=1)
    order = np.argsort(part_key, axis=1)
    chosen = np.take_along_axis(part, order, axis=1)
    chosen_key = np.take_along_axis(part_key, order, axis=1)
    return (
        chosen // length,
        np.take_along_axis(lists["emitted_symbol"].reshape(tones, -1), chosen, axis=1),
        np.take_along_axis(metric.reshape(tones, -1), chosen, axis=1),
        chosen_key < INVALID_KEY,
    )


class TreeResult:
    def __init__(self, metric, valid, paths, b_saturated, unsorted, levels=None):
        self.metric = metric
        self.valid = valid
        self.paths = paths
        self.b_saturated = b_saturated
        self.unsorted = unsorted
        self.levels = levels

    @property
    def distance(self):
        return self.metric


def run_tree(z, r_diag, r_off, inv_mantissa, inv_exponent, bits, tables=None, k_best=K_BEST, keep_levels=False):
    """K-best search of T tones. z (T, 4, 2), r_diag (T, 4), r_off (T, 6, 2), inverse (T, 4), bits (T, 8).

    tables (T, 8, 64): penalties by PAM index per level, None for no a priori information.
    """
    tones = z.shape[0]
    metric = np.zeros((tones, k_best), dtype=np.int64)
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
            metric,
            valid,
            b,
            r_diag[:, column][:, None],
            inv_mantissa[:, column][:, None],
            inv_exponent[:, column][:, None],
            bits[:, level][:, None],
            None if tables is None else tables[:, level],
            k_best,
        )
        unsorted |= (lists["unsorted"] & valid).any(axis=1)
        parent, symbol, new_metric, new_valid = merge(lists, k_best)
        paths = np.take_along_axis(paths, parent[:, :, None], axis=1).copy()
        paths[:, :, level] = np.where(new_valid, symbol, 0)
        new_metric = np.where(new_valid, new_metric, 0)
        if keep_levels:
            lists.pop("rays")
            levels.append({"b": b, "lists": lists, "parent_valid": valid.copy(), "parent": parent, "symbol": symbol, "metric": new_metric.copy(), "valid": new_valid})
        metric, valid = new_metric, new_valid
    return TreeResult(metric, valid, paths, b_saturated, unsorted, levels if keep_levels else None)


# per-tone search on python ints, each list and the merge stepped literally
def setup_tone(ap_bytes, product, bits):
    """level_apriori_t of one level on python ints: ap_bytes the axis's bytes (up to 6), product P, bits n."""
    hard, weight = [0] * BITS_AXIS_MAX, [0] * BITS_AXIS_MAX
    for k in range(bits):
        value = int(ap_bytes[k])
        hard[k] = 1 if value < 0 else 0
        weight[k] = min(abs(value), LLR_MAX) * int(product) * (1 << WEIGHT_SHIFT)
    return {"bits": bits, "hard": hard, "weight": weight}


def penalty_tone(symbol, setup):
    bits = setup["bits"] if setup else 0
    top = (1 << bits) - 1
    if not setup or bits == 0 or symbol % 2 == 0 or abs(symbol) > top:
        return 0
    label = GRAY_TABLE[(symbol + top) // 2]
    total = 0
    for k in range(bits):
        if (label >> (bits - 1 - k)) & 1 != setup["hard"][k]:
            total += setup["weight"][k]
    return total


def metric_add(metric, term):
    if metric == PM_SAT:
        return PM_SAT
    return min(max(metric + term, 0), PM_SAT)


class ListState:
    """One child list: the nearest symbol while pending and two rays, emitted in list order."""

    def __init__(self, metric, b, r_diag, inv_mantissa, inv_exponent, bits, setup=None, k_best=K_BEST):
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
        clamp = abs(e0) >= A_LIMIT
        large = r_diag >= A_LIMIT
        stuck = metric == PM_SAT or clamp
        cap = k_best - 1
        self.setup = setup
        self.up = up
        self.r2x8 = PD_SAT if large else min(8 * r_diag * r_diag, PD_SAT)
        near = PM_SAT if stuck else min(metric + a * a, PM_SAT)
        self.nearest = {"pending": True, "metric": metric_add(near, penalty_tone(s0, setup)), "symbol": s0}
        self.rays = []
        for sign, centre in ((1, -4 * r_diag * a), (-1, 4 * r_diag * a)):
            step = 2 * up * sign
            symbol = s0 + step
            front = PM_SAT if stuck or large else min(max(metric + a * a + centre + 4 * r_diag * r_diag, 0), PM_SAT)
            self.rays.append(
                {
                    "metric": metric_add(front, penalty_tone(symbol, setup)),
                    "delta": PD_SAT if large else min(max(12 * r_diag * r_diag + centre, 0), PD_SAT),
                    "symbol": symbol,
                    "step": step,
                    "count": min((pam - 1 - step // 2 * s0) // 2, cap) if bits else 0,
                }
            )

    @classmethod
    def from_child_list(cls, lst, r2x8_value, setup=None):
        """The list state of a child_list_t (dict of ints) past its head and next, for the merge's list advance."""
        state = cls.__new__(cls)
        state.setup = setup
        state.up = 1 if lst["up"] else -1
        state.r2x8 = r2x8_value
        state.nearest = {"pending": bool(lst["nearest_valid"]), "metric": lst["nearest_metric"], "symbol": lst["nearest_symbol"]}
        state.rays = []
        for name, sign in (("toward", 1), ("away", -1)):
            state.rays.append(
                {
                    "metric": lst[f"{name}_metric"],
                    "delta": lst[f"{name}_delta"],
                    "symbol": lst[f"{name}_symbol"],
                    "step": 2 * state.up * sign,
                    "count": lst[f"{name}_count"],
                }
            )
        return state

    def emit(self):
        """The next child (metric, symbol) in list order, or None when the list is exhausted."""
        toward, away = self.rays
        toward_ok, away_ok = toward["count"] > 0, away["count"] > 0
        near = self.nearest
        if near["pending"] and (not toward_ok or near["metric"] <= toward["metric"]) and (not away_ok or near["metric"] <= away["metric"]):
            near["pending"] = False
            return near["metric"], near["symbol"]
        if toward_ok and (not away_ok or toward["metric"] <= away["metric"]):
            ray = toward
        elif away_ok:
            ray = away
        else:
            return None
        child = (ray["metric"], ray["symbol"])
        after = ray["symbol"] + ray["step"]
        if ray["delta"] == PD_SAT:
            ray["metric"] = PM_SAT
        else:
            ray["metric"] = metric_add(ray["metric"], ray["delta"] + penalty_tone(after, self.setup) - penalty_tone(ray["symbol"], self.setup))
        ray["delta"] = min(ray["delta"] + self.r2x8, PD_SAT)
        ray["symbol"] = after
        ray["count"] -= 1
        return child

    def compact(self, valid=True):
        """Emit the first two children and give the list as child_list_t (a dict of ints)."""
        head = self.emit()
        second = self.emit()
        out = {
            "valid": int(valid),
            "up": int(self.up > 0),
            "head_valid": int(valid),
            "head_metric": head[0],
            "head_symbol": head[1],
            "next_valid": int(valid and second is not None),
            "next_metric": second[0] if second else 0,
            "next_symbol": second[1] if second else 0,
            "nearest_valid": int(valid and self.nearest["pending"]),
            "nearest_metric": self.nearest["metric"],
            "nearest_symbol": self.nearest["symbol"],
        }
        for name, ray in zip(("toward", "away"), self.rays):
            for field in ("metric", "delta", "symbol", "count"):
                out[f"{name}_{field}"] = ray[field]
        return out


def merge_lists(lists, k_best=K_BEST):
    """K literal merge steps. lists: per parent (valid, child_list_t dict, ListState past head and next).

    Returns K survivors (valid, list index, metric, symbol) in emission order.
    """
    heads = []
    for valid, lst, state in lists:
        queue = []
        if valid and lst["head_valid"]:
            queue.append((lst["head_metric"], lst["head_symbol"]))
            if lst["next_valid"]:
                queue.append((lst["next_metric"], lst["next_symbol"]))
        heads.append((queue, state))
    out = []
    for _ in range(k_best):
        live = [index for index, (queue, _) in enumerate(heads) if queue]
        if not live:
            out.append((False, 0, 0, 0))
            continue
        pick = min(live, key=lambda index: (heads[index][0][0][0], index))
        queue, state = heads[pick]
        metric, symbol = queue.pop(0)
        out.append((True, pick, metric, symbol))
        if len(queue) == 1:
            child = state.emit()
            if child is not None:
                queue.append(child)
    return out


def search_tone(z, r_diag, r_off, inv_mantissa, inv_exponent, bits, setups=None, k_best=K_BEST, keep_levels=False):
    """One tone: z [[re, im]] * 4, r_diag [4], r_off [[re, im]] * 6, inverse [4], bits [8] as python ints.

    setups: level_apriori_t per level (dicts of setup_tone), None for no a priori information.
    Returns the valid survivors as (metric, path) in emission order, and the levels' child lists on request.
    """
    survivors = [(0, [0] * N_LEVEL)]
    levels = []
    for level in range(N_LEVEL):
        column = level_column(level)
        imag = level % 2
        setup = setups[level] if setups else None
        lists = []
        for metric, path in survivors:
            total = 0
            for j in range(column + 1, N_STREAM):
                r_re, r_im = r_off[offdiag_index(column, j)]
                s_re, s_im = path[2 * (N_STREAM - 1 - j)], path[2 * (N_STREAM - 1 - j) + 1]
                total += r_re * s_im + r_im * s_re if imag else r_re * s_re - r_im * s_im
            b = min(max(z[column][imag] - total, -(1 << (B_W - 1))), (1 << (B_W - 1)) - 1)
            state = ListState(metric, b, r_diag[column], inv_mantissa[column], inv_exponent[column], bits[level], setup, k_best)
            lists.append((True, state.compact(), state))
        chosen = []
        for valid, index, metric, symbol in merge_lists(lists, k_best):
            if valid:
                path = list(survivors[index][1])
                path[level] = symbol
                chosen.append((metric, path))
        if keep_levels:
            levels.append([lst for _, lst, _ in lists])
        survivors = chosen
    return (survivors, levels) if keep_levels else survivors


# unit-level entry points on python ints
def residual_tone(level, z_part, row_off, path):
    """b of one parent and its saturation: row_off [(re, im)] holds column j > i at j - i - 1, path [8] symbols."""
    column = level_column(level)
    imag = level % 2
    total = 0
    for j in range(column + 1, N_STREAM):
        r_re, r_im = row_off[j - column - 1]
        s_re, s_im = path[2 * (N_STREAM - 1 - j)], path[2 * (N_STREAM - 1 - j) + 1]
        total += r_re * s_im + r_im * s_re if imag else r_re * s_re - r_im * s_im
    low, high = -(1 << (B_W - 1)), (1 << (B_W - 1)) - 1
    value = z_part - total
    return min(max(value, low), high), not low <= value <= high


def enum_tone(level, row, parents, k_best=K_BEST):
    """One level of one tone as the enumerator sees it.

    row: dict with bits, z (the row's part), r_diag, r_off [(re, im)] by j - i - 1, inv_mantissa, inv_exponent,
    ap_llr [6] and ap_product. parents: [(valid, metric, path)].
    Returns child_list_t dicts, the list states past head and next, level_apriori_t, 8R^2, b and its saturation.
    """
    setup = setup_tone(row.get("ap_llr", [0] * BITS_AXIS_MAX), row.get("ap_product", 0), row["bits"])
    out = {"lists": [], "states": [], "setup": setup, "b": [], "b_saturated": []}
    for valid, metric, path in parents:
        b, saturated = residual_tone(level, row["z"], row["r_off"], path)
        state = ListState(metric, b, row["r_diag"], row["inv_mantissa"], row["inv_exponent"], row["bits"], setup, k_best)
        out["lists"].append(state.compact(bool(valid)))
        out["states"].append(state)
        out["b"].append(b)
        out["b_saturated"].append(saturated)
    out["r2x8"] = int(r2x8(row["r_diag"]))
    return out


def kbest_tone(lists, setup, r2x8_value, k_best=K_BEST):
    """The merge of one level from child_list_t dicts, level_apriori_t and 8R^2.

    Returns K survivors (valid, list index, metric, symbol) in emission order.
    """
    entries = [(bool(lst["valid"]), lst, ListState.from_child_list(lst, r2x8_value, setup)) for lst in lists]
    return merge_lists(entries, k_best)
