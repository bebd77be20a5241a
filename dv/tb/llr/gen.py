#!/usr/bin/env python3
"""Vectors for the llr testbench: survivor lists with their side record and the beat each must give."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from dv.tb.common.gen_util import Draws, Packer, arguments, put_llr_side, rnd  # noqa: E402

N_STREAM = 4
N_LEVEL = 2 * N_STREAM
K_BEST = 16
LANE_LLR = 12
PD_W = 40
PD_MAX = (1 << PD_W) - 1


def bits_per_axis(code, imag):
    if code == 0:
        return 0 if imag else 1
    return [1, 1, 2, 3, 4, 5, 6, 6][code]


def label_bit(symbol, bits, k):
    size = 1 << bits
    index = (symbol + size - 1) // 2
    gray = index ^ (index >> 1)
    return (gray >> (bits - 1 - k)) & 1


def llr_model(case):
    survivors = case["survivors"]
    side = case["side"]
    llr = [[0] * LANE_LLR for _ in range(N_STREAM)]
    keep = [[0] * LANE_LLR for _ in range(N_STREAM)]
    clipped = 0
    limited = 0
    best = survivors[0]
    zero = side["no_channel"] or not best["valid"]
    clip = side["clip"] if side["clip"] else 1
    mantissa, exponent = side["scale"]

    for level in range(N_LEVEL):
        stream, bits = side["cfg"][level]
        if bits == 0 or not (side["lane_valid"] >> stream) & 1:
            continue
        for k in range(bits):
            position = (bits if level % 2 else 0) + k
            keep[stream][position] = 1
            if zero:
                continue
            best_bit = label_bit(best["path"][level], bits, k)
            counter = None
            for rank in range(1, K_BEST):
                other = survivors[rank]
                if other["valid"] and label_bit(other["path"][level], bits, k) != best_bit:
                    counter = other
                    break
            if counter is None:
                magnitude = clip
                clipped = 1
            else:
                delta = counter["pd"] - best["pd"]
                rounded = rnd(delta * mantissa, exponent + 20)
                limited |= rounded > 127
                magnitude = min(max(rounded, 1), 127)
            llr[stream][position] = -magnitude if best_bit else magnitude

    # saturation counts only for tones that carry llrs
    emits = any(any(lane) for lane in keep)
    carried = side["overflow"] or case["tree_overflow"]
    return {
        "overflow": int((emits and not side["no_channel"] and carried) or limited),
        "clipped": clipped,
        "keep": keep,
        "llr": llr,
    }


def pack_input(case):
    p = Packer()
    for rank in reversed(range(K_BEST)):
        survivor = case["survivors"][rank]
        p.put(survivor["valid"], 1)
        p.put(survivor["pd"], PD_W)
        for level in reversed(range(N_LEVEL)):
            p.put(survivor["path"][level], 7)
    put_llr_side(p, case["side"], N_STREAM, N_LEVEL)
    p.put(case["tree_overflow"], 1)
    assert p.width == K_BEST * (1 + PD_W + 7 * N_LEVEL) + 75 + 1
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
            "overflow": int(self.chance(0.1)),
            "no_channel": int(no_channel),
            "lane_valid": lane_valid,
            "clip": self.integer(0, 127),
            "scale": scale,
            "cfg": cfg,
        }

    def symbol(self, bits):
        if bits == 0:
            return 0
        size = 1 << bits
        return 2 * self.integer(0, size - 1) - (size - 1)

    def distances(self, count):
        mode = self.integer(0, 5)
        if mode == 0:
            values = self.rng.integers(0, PD_MAX, size=count, endpoint=True)
        elif mode == 1:
            base = self.integer(0, PD_MAX - 1000)
            values = base + self.rng.integers(0, 4, size=count)
        elif mode == 2:
            values = self.rng.integers(0, 1 << self.integer(0, PD_W - 1), size=count, endpoint=True)
        elif mode == 3:
            values = np.full(count, PD_MAX)
            values[0] = self.integer(0, 3)
        elif mode == 4:
            values = np.full(count, self.integer(0, PD_MAX))
        else:
            return self.targeted(count)
        return sorted(int(v) for v in values)

    def targeted(self, count):
        # log-uniform differences above one base, so every width of delta occurs
        base = self.integer(0, 1 << self.integer(0, PD_W - 2))
        return sorted([base] + [base + self.integer(0, 1 << self.integer(0, PD_W - 2)) for _ in range(count - 1)])

    def survivors(self, side, count=None):
        if count is None:
            count = self.integer(1, K_BEST)
            if self.chance(0.3):
                count = self.integer(1, 3)
            if self.chance(0.02):
                count = 0
        distances = self.distances(K_BEST)
        best_path = [self.symbol(bits) for _, bits in side["cfg"]]
        survivors = []
        for rank in range(K_BEST):
            path = []
            for level, (_, bits) in enumerate(side["cfg"]):
                # later levels agree more often, as a real list does near the root
                if self.chance(0.3 + 0.08 * level):
                    path.append(best_path[level])
                else:
                    path.append(self.symbol(bits))
            valid = rank < count
            if not valid:
                path = [self.integer(-64, 63) for _ in range(N_LEVEL)]
            survivors.append({
                "valid": int(valid),
                "pd": distances[rank] if valid else self.integer(0, PD_MAX),
                "path": [s & 0x7F for s in path] if not valid else path,
            })
        survivors[0]["path"] = best_path if count else survivors[0]["path"]
        return survivors

    def case(self, code=None, streams=None, count=None):
        side = self.side(code, streams)
        return {"survivors": self.survivors(side, count), "side": side, "tree_overflow": int(self.chance(0.05))}


def build_cases(stim, count):
    cases = []

    # every constellation and stream count
    for code in range(8):
        for streams in range(1, N_STREAM + 1):
            for _ in range(8):
                cases.append(stim.case(code, streams))

    # one survivor only: every llr takes the clip value
    for clip in (0, 1, 64, 127):
        case = stim.case(code=6, streams=4, count=1)
        case["side"]["no_channel"] = 0
        case["side"]["lane_valid"] = 0xF
        case["side"]["clip"] = clip
        cases.append(case)

    # all survivors at one distance: magnitude 1
    for _ in range(8):
        case = stim.case(code=stim.integer(0, 7), streams=4, count=K_BEST)
        case["side"]["no_channel"] = 0
        case["side"]["scale"] = (65535, 0)
        distance = stim.integer(0, PD_MAX)
        for survivor in case["survivors"]:
            survivor["pd"] = distance
        cases.append(case)

    # largest difference at the largest scale: magnitude 127
    for _ in range(8):
        case = stim.case(code=stim.integer(0, 7), streams=4, count=K_BEST)
        case["side"]["no_channel"] = 0
        case["side"]["scale"] = (65535, 0)
        for rank, survivor in enumerate(case["survivors"]):
            survivor["pd"] = 0 if rank == 0 else PD_MAX
        cases.append(case)

    # zero gain
    for _ in range(8):
        case = stim.case()
        case["side"]["scale"] = (0, 0)
        cases.append(case)

    # magnitudes 0 to 130 and rounding ties, each difference placed exactly for its scale
    for _ in range(400):
        case = stim.case(code=stim.integer(2, 7), streams=4, count=K_BEST)
        side = case["side"]
        side["no_channel"] = 0
        side["lane_valid"] = 0xF
        exponent = stim.integer(0, 63)
        if stim.chance(0.5):
            # a power-of-two mantissa makes an exact half reachable
            mantissa = 1 << stim.integer(0, 15)
        else:
            mantissa = stim.integer(1, 65535)
        side["scale"] = (mantissa, exponent)
        best = stim.integer(0, 1 << stim.integer(0, PD_W - 2))
        distances = [best]
        for _ in range(K_BEST - 1):
            half = 2 * stim.integer(0, 130) + 1
            delta = (half << (exponent + 19)) // mantissa + stim.integer(-1, 1)
            distances.append(min(max(best + delta, best), PD_MAX))
        for survivor, distance in zip(case["survivors"], sorted(distances)):
            survivor["pd"] = distance
        cases.append(case)

    while len(cases) < count:
        cases.append(stim.case())
    return cases


def main():
    args = arguments(__doc__, 7000)

    stim = Stimulus(args.seed)
    cases = build_cases(stim, args.count)
    args.out.mkdir(parents=True, exist_ok=True)
    clipped = 0
    magnitudes = np.zeros(128, dtype=int)
    with open(args.out / "inputs.hex", "w") as input_file, open(args.out / "expect.hex", "w") as expect_file:
        for case in cases:
            beat = llr_model(case)
            clipped += beat["clipped"]
            for stream in range(N_STREAM):
                for position in range(LANE_LLR):
                    if beat["keep"][stream][position]:
                        magnitudes[abs(beat["llr"][stream][position])] += 1
            input_file.write(f"{pack_input(case).value:x}\n")
            expect_file.write(f"{pack_beat(beat).value:x}\n")
    assert all(magnitudes[1:128]), [m for m in range(1, 128) if not magnitudes[m]]
    (args.out / "count.txt").write_text(f"{len(cases)}\n")
    print(f"{len(cases)} cases, {clipped} with a clipped llr, llr magnitudes 0: {magnitudes[0]}, 1: {magnitudes[1]}, "
          f"2..126: {magnitudes[2:127].sum()}, 127: {magnitudes[127]}")


if __name__ == "__main__":
    main()
