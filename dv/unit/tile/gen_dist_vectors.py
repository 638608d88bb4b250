#!/usr/bin/env python3
"""Random operands and expected squared distances for the distance datapath testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from bwmodel import fp, sparse  # noqa: E402


def half_patterns(rng, kind, count):
    """FP16 bit patterns of one flavour."""
    if kind == "normal":
        return np.float16(rng.normal(0.0, 1.0, count)).view(np.uint16)
    if kind == "wide":
        # any finite pattern, subnormals and zeros of both signs included
        bits = rng.integers(0, 1 << 16, count).astype(np.uint16)
        return np.where((bits & 0x7C00) == 0x7C00, bits & 0x83FF, bits).astype(np.uint16)
    if kind == "subnormal":
        return (rng.integers(0, 1 << 10, count) | (rng.integers(0, 2, count) << 15)).astype(np.uint16)
    if kind == "large":
        return np.float16(rng.uniform(-60000.0, 60000.0, count)).view(np.uint16)
    raise ValueError(kind)


def word(patterns):
    value = 0
    for lane, bits in enumerate(patterns):
        value |= int(bits) << (16 * lane)
    return value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=400)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    kinds = ("normal", "wide", "subnormal", "large")
    lines = []
    for case in range(args.cases):
        slices = int(rng.integers(1, 9))
        probes = int(rng.integers(4, 11))
        kind = kinds[case % len(kinds)]
        pixel = half_patterns(rng, kind, 32 * slices).reshape(slices, 32)
        refs = [half_patterns(rng, kinds[int(rng.integers(len(kinds)))], 32 * slices).reshape(slices, 32)
                for _ in range(probes)]
        if case % 5 == 0:
            refs[0] = pixel.copy()  # a zero distance
        if case % 7 == 0:
            refs[1][:, ::2] = pixel[:, ::2]  # zero even lanes, the fused square alone
        lines.append(f"C {slices} {probes}")
        for s in range(slices):
            lines.append(f"P {word(pixel[s]):x}")
        for p in range(probes):
            for s in range(slices):
                lines.append(f"R {word(refs[p][s]):x}")
            dist = sparse.feature_distance(fp.f16_from_bits(pixel), fp.f16_from_bits(refs[p]))
            lines.append(f"D {int(fp.f32_bits(dist)):08x}")
    lines.append("E")
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
