import argparse
from pathlib import Path

import numpy as np


def rnd(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def arguments(description, count):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=count)
    return parser.parse_args()


class Packer:
    """Builds a packed vector field by field, most significant first."""

    def __init__(self):
        self.value = 0
        self.width = 0

    def put(self, value, width):
        self.value = (self.value << width) | (value & ((1 << width) - 1))
        self.width += width


class Draws:
    """Random integers and chances from one seeded generator."""

    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)

    def integer(self, low, high):
        return int(self.rng.integers(low, high + 1))

    def chance(self, probability):
        return bool(self.rng.random() < probability)


def put_llr_side(packer, side, streams, levels):
    """The side record that the rotate unit hands to the llr unit."""
    packer.put(side["overflow"], 1)
    packer.put(side["no_channel"], 1)
    packer.put(side["lane_valid"], streams)
    packer.put(side["clip"], 7)
    packer.put(side["scale"][1], 6)
    packer.put(side["scale"][0], 16)
    for level in reversed(range(levels)):
        packer.put(side["cfg"][level][0], 2)
        packer.put(side["cfg"][level][1], 3)
