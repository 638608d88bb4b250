"""Directed and random depth-cache cases with expected windows from the reference model."""

import argparse
import os

import numpy as np

from dcache_model import DepthCache, bits, f32, fma32_bits, fp_ref, signature

ONE = 0x3C00
MINUS_ONE = 0xBC00


class Phase:
    def __init__(self, flush, sig_k, channels, lag, ham, hyps, log2r, scale, offset):
        self.flush = flush  # 0 job start, 1 frame start
        self.cfg = dict(sig_k=sig_k, channels=channels, lag=lag, ham=ham, hyps=hyps, log2r=log2r,
                        scale=bits(scale), offset=bits(offset))
        self.table = None
        self.pixels = []  # (lookup features or None for null, depth bits, commit null)

    def identity_table(self):
        c, k = self.cfg["channels"], self.cfg["sig_k"]
        table = [0] * (k * c)
        for i in range(k):
            table[i * c + i] = ONE
        self.table = table

    def random_table(self, rng):
        c, k = self.cfg["channels"], self.cfg["sig_k"]
        self.table = list(np.float16(rng.normal(size=k * c)).view(np.uint16))

    def sig_features(self, sig, rng):
        c = self.cfg["channels"]
        feat = list(np.float16(rng.normal(size=c)).view(np.uint16))
        for i in range(self.cfg["sig_k"]):
            feat[i] = ONE if (sig >> i) & 1 else MINUS_ONE
        return feat

    def add(self, features, depth, commit_null=False):
        self.pixels.append((features, bits(depth), commit_null))


def solve(phase):
    cfg = phase.cfg
    model = DepthCache(cfg["hyps"], cfg["log2r"], cfg["lag"], cfg["ham"], cfg["scale"], cfg["offset"])
    lookups, commits = [], {}
    for n, (feat, depth, cnull) in enumerate(phase.pixels):
        if feat is None:
            lookups.append((n, 0, True))
        else:
            lookups.append((n, signature(phase.table, feat, cfg["sig_k"], cfg["channels"]), False))
        commits[n] = (depth, cnull)
    return model.run(lookups, commits)


def depth_for(x, rng):
    return np.float32(1.0) / np.float32(x) if x > 0 else np.float32(rng.uniform(0.5, 2.0))


def split_positions(scale, offset, count, rng):
    """Depths whose hypothesis position lies on the other side of an integer when the product
    is rounded before the offset is added, one for each of `count` integers."""
    depths = []
    for k in rng.permutation(np.arange(8, 56)):
        centre = np.float32(np.float32(scale) / np.float32(k - offset))
        for direction in (np.float32(np.inf), np.float32(0)):
            z = centre
            for _ in range(256):
                r = fp_ref.recip(bits(z))
                fused = f32(fma32_bits(r, bits(scale), bits(offset)))
                rounded = np.float32(np.float32(f32(r) * np.float32(scale)) + np.float32(offset))
                if np.floor(np.float64(fused)) != np.floor(np.float64(rounded)):
                    depths.append(z)
                    break
                z = np.nextafter(z, direction, dtype=np.float32)
            if depths and depths[-1] == z:
                break
        if len(depths) == count:
            return depths
    raise ValueError("too few split positions")


def build(seed):
    rng = np.random.default_rng(seed)
    phases = []

    # Random features and table, clustered so that lookups hit, with null lookups and commits.
    p = Phase(0, 16, 64, 4, 3, 64, 2, np.float32(1.0), np.float32(0.0))
    p.random_table(rng)
    centres = [np.float16(rng.normal(size=64)) for _ in range(6)]
    for _ in range(160):
        if rng.random() < 0.08:
            p.pixels.append((None, bits(np.float32(0.1)), bool(rng.random() < 0.5)))
            continue
        feat = centres[rng.integers(6)] + np.float16(rng.normal(scale=0.2, size=64))
        p.add(list(np.float16(feat).view(np.uint16)), depth_for(rng.uniform(1, 70), rng), rng.random() < 0.05)
    phases.append(p)

    # The smallest K over four slices, so that each running sum comes back after K cycles.
    p = Phase(0, 8, 128, 2, 2, 64, 2, np.float32(1.0), np.float32(0.0))
    p.random_table(rng)
    centres = [np.float16(rng.normal(size=128)) for _ in range(4)]
    for _ in range(40):
        feat = centres[rng.integers(4)] + np.float16(rng.normal(scale=0.2, size=128))
        p.add(list(np.float16(feat).view(np.uint16)), depth_for(rng.uniform(1, 60), rng))
    phases.append(p)

    # Eviction order: fill 64 entries, touch a pattern, then evict with new signatures.
    p = Phase(0, 16, 32, 1, 0, 128, 1, np.float32(1.0), np.float32(0.0))
    p.identity_table()
    sigs = [int(s) for s in rng.choice(1 << 16, size=96, replace=False)]
    for i in range(64):
        p.add(p.sig_features(sigs[i], rng), depth_for(i + 1.25, rng))
    for i in [5, 0, 63, 17, 5, 40, 2]:
        p.add(p.sig_features(sigs[i], rng), depth_for(i + 1.25, rng), commit_null=True)
    for i in range(64, 80):
        p.add(p.sig_features(sigs[i], rng), depth_for(i - 63.5, rng))
    for i in range(80):
        p.add(p.sig_features(sigs[i], rng), depth_for(3.0, rng), commit_null=True)
    phases.append(p)

    # Windows at fractional, half and integer positions and near both ends (D = 64, R = 8).
    for scale, offset in [(1.0, 0.3), (1.0, 0.7), (1.0, 0.0), (1.0, 0.5), (-1.0, 63.5), (1.0, -5.0),
                          (-1.0, 3.0)]:
        p = Phase(0, 8, 32, 1, 0, 64, 3, np.float32(scale), np.float32(offset))
        p.identity_table()
        for j in range(8):
            feat = p.sig_features(j + 1, rng)
            p.add(feat, np.float32(2.0**-j))
            p.add(feat, np.float32(1.0), commit_null=True)
        phases.append(p)

    # Positions that the fused multiply-add puts on the other side of an integer than a rounded
    # product followed by a rounded sum would (D = 64, R = 8).
    for scale, offset in [(37.37, -0.3), (101.9, 0.77)]:
        p = Phase(0, 8, 32, 1, 0, 64, 3, np.float32(scale), np.float32(offset))
        p.identity_table()
        for j, depth in enumerate(split_positions(scale, offset, 8, rng)):
            feat = p.sig_features(j + 1, rng)
            p.add(feat, depth)
            p.add(feat, np.float32(1.0), commit_null=True)
        phases.append(p)

    # Lag applied exactly, with few signatures so each commit changes later windows.
    for lag in [1, 2, 64, 128]:
        p = Phase(0, 12, 32, lag, 1, 256, 2, np.float32(1.0), np.float32(0.0))
        p.identity_table()
        pool = [int(s) for s in rng.choice(1 << 12, size=6, replace=False)]
        for _ in range(lag + 150):
            p.add(p.sig_features(pool[rng.integers(6)], rng), depth_for(rng.uniform(0.5, 255), rng))
        phases.append(p)

    # Full cache, then a frame flush, then the fill order after the flush.
    p = Phase(0, 16, 32, 1, 0, 128, 1, np.float32(1.0), np.float32(0.0))
    p.identity_table()
    first = [int(s) for s in rng.choice(1 << 16, size=130, replace=False)]
    for i in range(64):
        p.add(p.sig_features(first[i], rng), depth_for(i + 1.5, rng))
    for i in range(64):
        p.add(p.sig_features(first[63 - i], rng), depth_for(i + 1.5, rng), commit_null=True)
    phases.append(p)
    p2 = Phase(1, 16, 32, 1, 0, 128, 1, np.float32(1.0), np.float32(0.0))
    p2.table = p.table
    for i in range(64, 130):
        p2.add(p2.sig_features(first[i], rng), depth_for(i - 63.5, rng))
    for i in range(64, 130):
        p2.add(p2.sig_features(first[i], rng), depth_for(2.0, rng), commit_null=True)
    phases.append(p2)

    # Ties in the minimum tree go to the lower entry index.
    for order in [(0b0011, 0b0101), (0b0101, 0b0011)]:
        p = Phase(0, 8, 32, 1, 2, 64, 2, np.float32(1.0), np.float32(0.0))
        p.identity_table()
        p.add(p.sig_features(order[0], rng), depth_for(10.5, rng))
        p.add(p.sig_features(order[1], rng), depth_for(40.5, rng))
        p.add(p.sig_features(0b0001, rng), depth_for(1.0, rng), commit_null=True)
        p.add(p.sig_features(0b0111, rng), depth_for(1.0, rng), commit_null=True)
        phases.append(p)
    return phases


def write(phases, out):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "cfg.txt"), "w") as f:
        for i, p in enumerate(phases):
            c = p.cfg
            f.write(f"{p.flush:x} {c['sig_k']:x} {c['channels']:x} {c['lag']:x} {c['ham']:x} {c['hyps']:x} "
                    f"{c['log2r']:x} {c['scale']:08x} {c['offset']:08x} {len(p.pixels):x}\n")
    with open(os.path.join(out, "table.txt"), "w") as f:
        for i, p in enumerate(phases):
            words = (len(p.table) + 15) // 16
            for w in range(words):
                vals = list(p.table[16 * w:16 * w + 16]) + [0] * 16
                f.write(f"{i:x} {w:x} " + "".join(f"{int(v):04x}" for v in reversed(vals[:16])) + "\n")
    with open(os.path.join(out, "slices.txt"), "w") as f, open(os.path.join(out, "commits.txt"), "w") as g, \
            open(os.path.join(out, "expect.txt"), "w") as h:
        for i, p in enumerate(phases):
            slices = p.cfg["channels"] // 32
            for n, (feat, depth, cnull) in enumerate(p.pixels):
                if feat is None:
                    f.write(f"{i:x} 1 1 {n:x} " + "0" * 128 + "\n")
                else:
                    for s in range(slices):
                        data = "".join(f"{int(v):04x}" for v in reversed(feat[32 * s:32 * s + 32]))
                        f.write(f"{i:x} 0 {int(s == slices - 1)} {n:x} {data}\n")
                g.write(f"{i:x} {int(cnull)} {n:x} {depth:08x}\n")
            for hit, start in solve(p):
                h.write(f"{i:x} {hit} {start:x}\n")


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    write(build(args.seed), args.out)
