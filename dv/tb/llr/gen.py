#!/usr/bin/env python3
"""Vectors for the llr testbench: survivor lists, side records and a priori bytes with the beat each must give."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from dv.tb.common.gen_util import Draws, Packer, arguments, put_llr_side, rnd  # noqa: E402

N_STREAM = 4
N_LEVEL = 2 * N_STREAM
K_BEST = 16
LANE_LLR = 12
PM_W = 50
PM_SAT = (1 << PM_W) - 1
AP_SLOT_W = 9
AP_SLOTS = 1 << AP_SLOT_W
AP_PRODUCT_W = 31
AP_PRODUCT_MAX = (1 << AP_PRODUCT_W) - 1
GAIN_A_FRAC = 12
WEIGHT_SHIFT = 8


def bits_per_axis(code, imag):
    if code == 0:
        return 0 if imag else 1
    return [1, 1, 2, 3, 4, 5, 6, 6][code]


def label_bit(symbol, bits, k):
    size = 1 << bits
    index = (symbol + size - 1) // 2
    gray = index ^ (index >> 1)
    return (gray >> (bits - 1 - k)) & 1


def byte_position(level, bits, k):
    return (bits if level % 2 else 0) + k


def signed_byte(value):
    return value - 256 if value & 0x80 else value


def weight(byte, product):
    """Penalty in metric units and hard bit of one a priori byte."""
    value = signed_byte(byte)
    return min(abs(value), 127) * product << WEIGHT_SHIFT, int(value < 0)


def carried_weights(case):
    """Weights of every bit the tone carries, used lanes or not."""
    side = case["side"]
    weights = []
    for level in range(N_LEVEL):
        stream, bits = side["cfg"][level]
        for k in range(bits):
            weights.append(weight(case["apriori"][stream][byte_position(level, bits, k)], side["ap_product"])[0])
    return weights


def best_rank(survivors):
    """Least metric among valid survivors, ties to the lowest index, or None."""
    best = None
    for rank, survivor in enumerate(survivors):
        if survivor["valid"] and (best is None or survivor["pd"] < survivors[best]["pd"]):
            best = rank
    return best


def llr_reference(case):
    survivors = case["survivors"]
    side = case["side"]
    llr = [[0] * LANE_LLR for _ in range(N_STREAM)]
    keep = [[0] * LANE_LLR for _ in range(N_STREAM)]
    clipped = 0
    limited = 0
    best = best_rank(survivors)
    zero = side["no_channel"] or best is None
    clip = side["clip"] if side["clip"] else 1
    mantissa, exponent = side["scale"]

    for level in range(N_LEVEL):
        stream, bits = side["cfg"][level]
        if bits == 0 or not (side["lane_valid"] >> stream) & 1:
            continue
        for k in range(bits):
            position = byte_position(level, bits, k)
            keep[stream][position] = 1
            if zero:
                continue
            best_bit = label_bit(survivors[best]["path"][level], bits, k)
            counter = min((s["pd"] for s in survivors
                           if s["valid"] and label_bit(s["path"][level], bits, k) != best_bit), default=PM_SAT)
            if counter == PM_SAT:
                magnitude = clip
                clipped = 1
                negative = False
            else:
                w, hard = weight(case["apriori"][stream][position], side["ap_product"])
                v = counter - survivors[best]["pd"] - (w if best_bit == hard else -w)
                rounded = rnd(abs(v) * mantissa, exponent + 20)
                limited |= rounded > 127
                magnitude = min(max(rounded, 1), 127)
                negative = v < 0
            llr[stream][position] = magnitude if (best_bit == 0) != negative else -magnitude

    # saturation counts only for tones that carry llrs
    emits = any(any(lane) for lane in keep)
    carried = side["overflow"] or case["tree_overflow"]
    return {
        "overflow": int((emits and not side["no_channel"] and carried) or limited),
        "clipped": clipped,
        "limited": limited,
        "keep": keep,
        "llr": llr,
    }


def model_inputs(case):
    side = case["side"]
    perm = [side["cfg"][2 * (N_STREAM - 1 - column)][0] for column in range(N_STREAM)]
    bits = [b for _, b in side["cfg"]]
    lane_valid = [bool((side["lane_valid"] >> t) & 1) for t in range(N_STREAM)]
    apriori = [[signed_byte(b) for b in lane] for lane in case["apriori"]]
    return perm, bits, lane_valid, apriori


def model_check(cases, beats):
    """Every case with a valid survivor and a channel through the model's per-tone LLR generation, and those at
    the rotate unit's scale exponents (8 to 35) through its vectorized one too. Both must agree with the reference."""
    from dv.model import llr as model_llr

    if not hasattr(model_llr, "llr_tone"):
        sys.exit("the model has no per-tone LLR generation with a priori bytes")
    chosen = [index for index, case in enumerate(cases)
              if not case["side"]["no_channel"] and best_rank(case["survivors"]) is not None]
    wrong = []
    for index in chosen:
        case = cases[index]
        perm, bits, lane_valid, apriori = model_inputs(case)
        survivors = [(s["valid"], s["pd"], s["path"]) for s in case["survivors"]]
        mantissa, exponent = case["side"]["scale"]
        llr, keep, saturated, clipped = model_llr.llr_tone(survivors, bits, perm, mantissa, exponent,
                                                           case["side"]["clip"], lane_valid, apriori,
                                                           case["side"]["ap_product"])
        beat = beats[index]
        if (llr != beat["llr"] or [[int(b) for b in lane] for lane in keep] != beat["keep"]
                or bool(clipped) != bool(beat["clipped"]) or bool(saturated) != bool(beat["limited"])):
            wrong.append(index)

    vector = [index for index in chosen if 8 <= cases[index]["side"]["scale"][1] <= 35]

    class Tree:
        pass

    tree = Tree()
    tree.metric = np.array([[s["pd"] for s in cases[i]["survivors"]] for i in vector], dtype=np.int64)
    tree.valid = np.array([[bool(s["valid"]) for s in cases[i]["survivors"]] for i in vector])
    tree.paths = np.array([[s["path"] if s["valid"] else [0] * N_LEVEL for s in cases[i]["survivors"]]
                           for i in vector], dtype=np.int64)
    inputs = [model_inputs(cases[i]) for i in vector]
    result = model_llr.generate(
        tree, np.array([x[0] for x in inputs], dtype=np.int64), np.array([x[1] for x in inputs], dtype=np.int64),
        np.array([cases[i]["side"]["scale"][0] for i in vector], dtype=np.int64),
        np.array([cases[i]["side"]["scale"][1] for i in vector], dtype=np.int64),
        np.array([cases[i]["side"]["clip"] for i in vector], dtype=np.int64),
        np.array([x[2] for x in inputs], dtype=bool), np.array([x[3] for x in inputs], dtype=np.int64),
        np.array([cases[i]["side"]["ap_product"] for i in vector], dtype=np.int64))
    for row, index in enumerate(vector):
        beat = beats[index]
        if (result.llr[row].tolist() != beat["llr"] or result.keep[row].astype(int).tolist() != beat["keep"]
                or bool(result.clipped[row]) != bool(beat["clipped"])
                or bool(result.saturated[row]) != bool(beat["limited"])):
            wrong.append(index)
    return len(chosen), len(vector), sorted(set(wrong))


def pack_input(case):
    p = Packer()
    for rank in reversed(range(K_BEST)):
        survivor = case["survivors"][rank]
        p.put(survivor["valid"], 1)
        p.put(survivor["pd"], PM_W)
        for level in reversed(range(N_LEVEL)):
            p.put(survivor["path"][level], 7)
    p.put(case["side"]["ap_slot"], AP_SLOT_W)
    p.put(case["side"]["ap_product"], AP_PRODUCT_W)
    put_llr_side(p, case["side"], N_STREAM, N_LEVEL)
    p.put(case["tree_overflow"], 1)
    for stream in reversed(range(N_STREAM)):
        for position in reversed(range(LANE_LLR)):
            p.put(case["apriori"][stream][position], 8)
    assert p.width == K_BEST * (1 + PM_W + 7 * N_LEVEL) + AP_SLOT_W + AP_PRODUCT_W + 75 + 1 + 384
    return p


def pack_beat(beat):
    p = Packer()
    p.put(beat["overflow"], 1)
    p.put(beat["clipped"], 1)
    for stream in reversed(range(N_STREAM)):
        for position in reversed(range(LANE_LLR)):
            p.put(beat["keep"][stream][position], 1)
    for stream in reversed(range(N_STREAM)):
        for position in reversed(range(LANE_LLR)):
            p.put(beat["llr"][stream][position], 8)
    assert p.width == 434
    return p


class Stimulus(Draws):

    def side(self, code=None, streams=None):
        streams = self.integer(1, N_STREAM) if streams is None else streams
        modulation = [self.integer(0, 7) if code is None else code for _ in range(N_STREAM)]
        no_channel = self.chance(0.04)
        perm = list(range(N_STREAM)) if no_channel else [int(v) for v in self.rng.permutation(N_STREAM)]
        cfg = []
        for level in range(N_LEVEL):
            stream = perm[N_STREAM - 1 - level // 2]
            bits = bits_per_axis(modulation[stream], level % 2) if stream < streams else 0
            cfg.append((stream, bits))
        lane_valid = (1 << streams) - 1
        if self.chance(0.08):
            lane_valid = 0
        elif self.chance(0.05):
            lane_valid &= self.integer(0, 15)
        # the rotate unit gives exponents 8 to 35, the unit takes any
        if self.chance(0.05):
            scale = (0, 0)
        elif self.chance(0.7):
            scale = (self.integer(0, 65535), self.integer(8, 35))
        else:
            scale = (self.integer(0, 65535), self.integer(0, 63))
        return {
            "ap_slot": 0,
            "ap_product": self.product(),
            "overflow": int(self.chance(0.1)),
            "no_channel": int(no_channel),
            "lane_valid": lane_valid,
            "clip": self.integer(0, 127),
            "scale": scale,
            "cfg": cfg,
        }

    def product(self):
        mode = self.integer(0, 4)
        if mode == 0:
            return 0
        if mode == 1:
            return AP_PRODUCT_MAX
        if mode == 2:
            # gain_A code times nv_eff, as the rotate unit forms it
            return self.integer(0, (1 << 15) - 1) * self.integer(1, 65535)
        return self.integer(0, 1 << self.integer(0, AP_PRODUCT_W)) & AP_PRODUCT_MAX

    def apriori(self, mode=None):
        mode = self.integer(0, 5) if mode is None else mode
        if mode == 0:
            return [[0] * LANE_LLR for _ in range(N_STREAM)]
        if mode == 1:
            # full strength, the byte -128 included
            return [[int(self.rng.choice([0x7F, 0x81, 0x80, 0x00])) for _ in range(LANE_LLR)] for _ in range(N_STREAM)]
        if mode == 2:
            # sparse small values
            return [[(self.integer(-4, 4) & 0xFF) if self.chance(0.3) else 0 for _ in range(LANE_LLR)]
                    for _ in range(N_STREAM)]
        return [[self.integer(0, 255) for _ in range(LANE_LLR)] for _ in range(N_STREAM)]

    def symbol(self, bits):
        if bits == 0:
            return 0
        size = 1 << bits
        return 2 * self.integer(0, size - 1) - (size - 1)

    def metrics(self, count):
        mode = self.integer(0, 6)
        if mode == 0:
            values = self.rng.integers(0, PM_SAT, size=count, endpoint=True)
        elif mode == 1:
            base = self.integer(0, PM_SAT - 1000)
            values = base + self.rng.integers(0, 4, size=count)
        elif mode == 2:
            values = self.rng.integers(0, 1 << self.integer(0, PM_W - 1), size=count, endpoint=True)
        elif mode == 3:
            values = np.full(count, PM_SAT)
            values[0] = self.integer(0, 3)
        elif mode == 4:
            values = np.full(count, self.integer(0, PM_SAT))
        elif mode == 5:
            # counters at the saturated metric mixed with found ones
            values = self.rng.integers(0, 1 << 40, size=count)
            values[self.rng.random(count) < 0.4] = PM_SAT
        else:
            return self.targeted(count)
        return [int(v) for v in values]

    def targeted(self, count):
        # log-uniform differences above one base, so every width of delta occurs
        base = self.integer(0, 1 << self.integer(0, PM_W - 2))
        return [base] + [base + self.integer(0, 1 << self.integer(0, PM_W - 2)) for _ in range(count - 1)]

    def paths(self, side, count):
        best_path = [self.symbol(bits) for _, bits in side["cfg"]]
        paths = []
        for rank in range(K_BEST):
            path = []
            for level, (_, bits) in enumerate(side["cfg"]):
                # later levels agree more often, as a real list does near the root
                if rank == 0 or self.chance(0.3 + 0.08 * level):
                    path.append(best_path[level])
                else:
                    path.append(self.symbol(bits))
            if rank >= count:
                path = [self.integer(0, 127) for _ in range(N_LEVEL)]
            paths.append(path)
        return paths

    def survivors(self, side, count=None, metrics=None):
        if count is None:
            count = self.integer(1, K_BEST)
            if self.chance(0.3):
                count = self.integer(1, 3)
            if self.chance(0.02):
                count = 0
        metrics = self.metrics(K_BEST) if metrics is None else metrics
        paths = self.paths(side, count)
        survivors = []
        for rank in range(K_BEST):
            valid = rank < count
            survivors.append({
                "valid": int(valid),
                "pd": metrics[rank] if valid else self.integer(0, PM_SAT),
                "path": paths[rank],
            })
        return survivors

    def case(self, code=None, streams=None, count=None, apriori=None):
        side = self.side(code, streams)
        return {
            "survivors": self.survivors(side, count),
            "side": side,
            "tree_overflow": int(self.chance(0.05)),
            "apriori": self.apriori(apriori),
        }


def penalty(case, path):
    """The tree's a priori penalty of one path, sum of w over the bits that disagree with the hard bits."""
    side = case["side"]
    total = 0
    for level in range(N_LEVEL):
        stream, bits = side["cfg"][level]
        for k in range(bits):
            w, hard = weight(case["apriori"][stream][byte_position(level, bits, k)], side["ap_product"])
            total += w * (label_bit(path[level], bits, k) != hard)
    return total


def as_tree(stim, case, euclidean):
    """Metrics the tree gives, euclidean part plus penalty, saturated, in a random emission order."""
    survivors = case["survivors"]
    count = sum(s["valid"] for s in survivors)
    for rank in range(count):
        survivors[rank]["pd"] = min(euclidean[rank] + penalty(case, survivors[rank]["path"]), PM_SAT)
    order = list(stim.rng.permutation(count)) + list(range(count, K_BEST))
    case["survivors"] = [survivors[int(rank)] for rank in order]


def settle(case):
    """Keep the input legal: valid survivors first, sorted unless some carried bit has weight."""
    survivors = case["survivors"]
    valid = [s for s in survivors if s["valid"]]
    invalid = [s for s in survivors if not s["valid"]]
    if not any(carried_weights(case)):
        valid.sort(key=lambda s: s["pd"])
    case["survivors"] = valid + invalid


def path_bits(case, path):
    """Label bits of one valid path as (level, k) -> bit."""
    return {(level, k): label_bit(path[level], bits, k)
            for level, (_, bits) in enumerate(case["side"]["cfg"]) for k in range(bits)}


def best_bits(case):
    return path_bits(case, case["survivors"][best_rank(case["survivors"])]["path"])


def full_case(stim, code=None):
    case = stim.case(code=code, streams=4, count=K_BEST)
    case["side"]["no_channel"] = 0
    case["side"]["lane_valid"] = 0xF
    return case


def build_cases(stim, count):
    cases = []

    # every constellation and stream count, with and without a priori bytes
    for code in range(8):
        for streams in range(1, N_STREAM + 1):
            for repeat in range(8):
                cases.append(stim.case(code, streams, apriori=0 if repeat < 3 else None))

    # one survivor only: every llr takes the clip value, whatever the bytes
    for clip in (0, 1, 64, 127):
        case = stim.case(code=6, streams=4, count=1)
        case["side"]["no_channel"] = 0
        case["side"]["lane_valid"] = 0xF
        case["side"]["clip"] = clip
        cases.append(case)

    # all survivors at one metric: magnitude 1 without bytes
    for _ in range(8):
        case = full_case(stim, stim.integer(0, 7))
        case["side"]["scale"] = (65535, 0)
        case["apriori"] = stim.apriori(0)
        metric = stim.integer(0, PM_SAT - 1)
        for survivor in case["survivors"]:
            survivor["pd"] = metric
        cases.append(case)

    # largest difference at the largest scale: magnitude 127
    for _ in range(8):
        case = full_case(stim, stim.integer(0, 7))
        case["side"]["scale"] = (65535, 0)
        for rank, survivor in enumerate(case["survivors"]):
            survivor["pd"] = 0 if rank == 0 else PM_SAT - 1
        cases.append(case)

    # zero gain
    for _ in range(8):
        case = stim.case()
        case["side"]["scale"] = (0, 0)
        cases.append(case)

    # every counter-hypothesis at the saturated metric: clip values
    for _ in range(16):
        case = full_case(stim)
        for rank, survivor in enumerate(case["survivors"]):
            survivor["pd"] = stim.integer(0, 1 << 45) if rank == 0 else PM_SAT
        cases.append(case)

    # magnitudes 0 to 130 and rounding ties, each difference placed exactly for its scale
    for repeat in range(600):
        case = full_case(stim, stim.integer(2, 7))
        side = case["side"]
        exponent = stim.integer(0, 63)
        if stim.chance(0.5):
            # a power-of-two mantissa makes an exact half reachable
            mantissa = 1 << stim.integer(0, 15)
        else:
            mantissa = stim.integer(1, 65535)
        side["scale"] = (mantissa, exponent)
        best = stim.integer(0, 1 << stim.integer(0, PM_W - 8))
        targets = []
        for _ in range(K_BEST - 1):
            half = 2 * stim.integer(0, 130) + 1
            targets.append(max((half << (exponent + 19)) // mantissa + stim.integer(-1, 1), 0))
        case["survivors"][0]["pd"] = best
        mode = repeat % 3
        # weights reach about 2^45, larger targets go without bytes
        if max(targets) >= 1 << 44:
            mode = 0
        if mode == 0:
            case["apriori"] = stim.apriori(0)
            offsets = targets
        else:
            # one weight on every bit, hard bits equal to the best's (s = +1) or opposite (s = -1)
            agree = mode == 1
            largest = max(targets)
            magnitude = stim.integer(largest // ((AP_PRODUCT_MAX - 1) << WEIGHT_SHIFT) + 1, 127) if agree else \
                stim.integer(1, 127)
            if agree:
                side["ap_product"] = stim.integer(largest // (magnitude << WEIGHT_SHIFT) + 1, AP_PRODUCT_MAX)
            else:
                side["ap_product"] = stim.integer(0, max(min(targets), 1) // (magnitude << WEIGHT_SHIFT))
            w = magnitude * side["ap_product"] << WEIGHT_SHIFT
            bits = path_bits(case, case["survivors"][0]["path"])
            case["apriori"] = [[0] * LANE_LLR for _ in range(N_STREAM)]
            for (level, k), bit in bits.items():
                stream, axis_bits = side["cfg"][level]
                hard = bit if agree else 1 - bit
                case["apriori"][stream][byte_position(level, axis_bits, k)] = (-magnitude if hard else magnitude) & 0xFF
            # v = delta - w reaches both signs, v = delta + w needs delta of at least 0
            if agree:
                offsets = [w + (t if stim.chance(0.5) else -t) for t in targets]
            else:
                offsets = [max(t - w, 0) for t in targets]
        for survivor, offset in zip(case["survivors"][1:], offsets):
            survivor["pd"] = min(best + offset, PM_SAT - 1)
        cases.append(case)

    # tree-like metrics: euclidean part plus the penalty of each path, survivors in emission order
    for _ in range(600):
        case = full_case(stim) if stim.chance(0.7) else stim.case()
        valid_count = sum(s["valid"] for s in case["survivors"])
        base = stim.integer(0, 1 << stim.integer(0, 44))
        euclidean = [base + stim.integer(0, 1 << stim.integer(0, 44)) for _ in range(valid_count)]
        if stim.chance(0.3):
            # no channel evidence
            euclidean = [base] * valid_count
        as_tree(stim, case, euclidean)
        cases.append(case)

    # Saturating a posteriori values: strong channel evidence for the best's
    # bits and full a priori bytes that agree, so the a posteriori value is
    # far above 127 while the extrinsic value is the channel's part only.
    for _ in range(200):
        case = full_case(stim)
        side = case["side"]
        nv_bits = stim.integer(0, 14)
        gain_bits = stim.integer(0, 4)
        nv = 1 << nv_bits
        gain = 1 << gain_bits
        # a consistent loop: gain_A is the inverse of the llr gain, and the scale is gain / sigma^2
        side["ap_product"] = ((1 << GAIN_A_FRAC) >> gain_bits) * nv
        side["scale"] = (1 << 15, nv_bits - gain_bits + 15)
        bits = path_bits(case, case["survivors"][0]["path"])
        case["apriori"] = [[0] * LANE_LLR for _ in range(N_STREAM)]
        for (level, k), bit in bits.items():
            stream, axis_bits = side["cfg"][level]
            case["apriori"][stream][byte_position(level, axis_bits, k)] = (-127 if bit else 127) & 0xFF
        valid_count = sum(s["valid"] for s in case["survivors"])
        sigma2 = nv << 20
        euclidean = [0] + [stim.integer(0, 60) * sigma2 // gain for _ in range(valid_count - 1)]
        as_tree(stim, case, euclidean)
        cases.append(case)

    # Damped gain: gain_A half the inverse llr gain, bytes of +-100 and
    # no channel evidence, where the tree's own penalty leaves an extrinsic
    # value near 0.
    for _ in range(200):
        case = full_case(stim)
        side = case["side"]
        nv_bits = stim.integer(0, 14)
        gain_bits = stim.integer(0, 4)
        side["ap_product"] = ((1 << GAIN_A_FRAC) >> (gain_bits + 1)) << nv_bits
        side["scale"] = (1 << 15, nv_bits - gain_bits + 15)
        case["apriori"] = [[int(stim.rng.choice([100, 156, 0])) for _ in range(LANE_LLR)] for _ in range(N_STREAM)]
        valid_count = sum(s["valid"] for s in case["survivors"])
        base = stim.integer(0, 1 << 30)
        euclidean = [base + (stim.integer(0, 3) if stim.chance(0.5) else 0) for _ in range(valid_count)]
        as_tree(stim, case, euclidean)
        cases.append(case)

    # ties on the least metric between survivors with different labels: the lowest index is the best
    for _ in range(100):
        case = full_case(stim)
        metric = stim.integer(0, 1 << 40)
        for survivor in case["survivors"]:
            survivor["pd"] = metric + (stim.integer(1, 1 << 30) if stim.chance(0.5) else 0)
        cases.append(case)

    while len(cases) < count:
        cases.append(stim.case())

    # slots as an acceptance count, with skipped tones between some
    slot = stim.integer(0, AP_SLOTS - 1)
    for case in cases:
        settle(case)
        case["side"]["ap_slot"] = slot
        slot = (slot + 1 + (stim.integer(1, 3) if stim.chance(0.1) else 0)) % AP_SLOTS
    return cases


def main():
    args = arguments(__doc__, 7000)

    stim = Stimulus(args.seed)
    cases = build_cases(stim, args.count)
    beats = [llr_reference(case) for case in cases]
    checked, vectorized, wrong = model_check(cases, beats)
    if wrong or not checked or not vectorized:
        sys.exit(f"the model disagrees on {len(wrong)} cases, the first {wrong[:10]}")

    args.out.mkdir(parents=True, exist_ok=True)
    clipped = 0
    weighted = 0
    negative = 0
    magnitudes = np.zeros(128, dtype=int)
    with open(args.out / "inputs.hex", "w") as input_file, open(args.out / "expect.hex", "w") as expect_file:
        for case, beat in zip(cases, beats):
            clipped += beat["clipped"]
            weighted += any(carried_weights(case))
            for stream in range(N_STREAM):
                for position in range(LANE_LLR):
                    if beat["keep"][stream][position]:
                        magnitudes[abs(beat["llr"][stream][position])] += 1
            input_file.write(f"{pack_input(case).value:x}\n")
            expect_file.write(f"{pack_beat(beat).value:x}\n")
            negative += extrinsic_flips(case, beat)
    assert all(magnitudes[1:128]), [m for m in range(1, 128) if not magnitudes[m]]
    assert negative > 0
    (args.out / "count.txt").write_text(f"{len(cases)}\n")
    print(f"{len(cases)} cases, {weighted} with a priori weight, {checked} checked against the model's per-tone and "
          f"{vectorized} against its vectorized LLR generation, "
          f"{clipped} with a clipped llr, {negative} llrs against the best's bit, llr magnitudes 0: {magnitudes[0]}, "
          f"1: {magnitudes[1]}, 2..126: {magnitudes[2:127].sum()}, 127: {magnitudes[127]}")


def extrinsic_flips(case, beat):
    """Kept llrs whose sign disagrees with the best survivor's bit, which only a negative v gives."""
    if case["side"]["no_channel"] or best_rank(case["survivors"]) is None:
        return 0
    flips = 0
    for (level, k), bit in best_bits(case).items():
        stream, bits = case["side"]["cfg"][level]
        value = beat["llr"][stream][byte_position(level, bits, k)]
        if beat["keep"][stream][byte_position(level, bits, k)] and (value < 0) != bool(bit):
            flips += 1
    return flips


if __name__ == "__main__":
    main()
