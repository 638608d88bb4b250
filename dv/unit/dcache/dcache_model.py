"""Depth-cache reference model, written from the depth cache section of the interface specification."""

import os
import sys

import numpy as np
import softfloatpy as sf

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "common"))
import fp_ref  # noqa: E402

ENTRIES = 64


def f32(bits):
    return np.array(bits, dtype=np.uint32).view(np.float32)[()]


def bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def half_to_f64(h):
    return float(np.array(h, dtype=np.uint16).view(np.float16))


def dot_tree(a_half, b_half):
    """Exact FP16 products, then a five-level pairwise FP32 tree."""
    level = [np.float32(half_to_f64(x) * half_to_f64(y)) for x, y in zip(a_half, b_half)]
    while len(level) > 1:
        level = [np.float32(level[2 * i] + level[2 * i + 1]) for i in range(len(level) // 2)]
    return level[0]


def signature(table, features, sig_k, channels):
    """table: flat FP16 words (k*C + c); features: FP16 words of one pixel."""
    sig = 0
    for k in range(sig_k):
        acc = np.float32(0.0)
        for s in range(channels // 32):
            row = table[k * channels + 32 * s:k * channels + 32 * s + 32]
            acc = np.float32(acc + dot_tree(row, features[32 * s:32 * s + 32]))
        if not np.isnan(acc) and acc >= 0:
            sig |= 1 << k
    return sig


def fma32_bits(a_bits, b_bits, c_bits):
    """round32(a b + c) with one rounding."""
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    operands = [sf.Float32.from_bytes(int(v).to_bytes(4, "big")) for v in (a_bits, b_bits, c_bits)]
    return int.from_bytes(sf.f32_mul_add(*operands).to_bytes(), "big")


def position(depth_bits, scale_bits, offset_bits):
    x = f32(fma32_bits(fp_ref.recip(depth_bits), scale_bits, offset_bits))
    if np.isnan(x):
        return -2048
    if np.isinf(x):
        return 2047 if x > 0 else -2048
    return int(max(-2048, min(2047, np.floor(np.float64(x)))))


class DepthCache:
    def __init__(self, hyps, log2r, lag, ham, scale, offset):
        self.hyps, self.log2r, self.lag, self.ham = hyps, log2r, lag, ham
        self.scale, self.offset = scale, offset
        self.flush()

    def flush(self):
        self.valid = [False] * ENTRIES
        self.sig = [0] * ENTRIES
        self.xi = [0] * ENTRIES
        self.rank = [0] * ENTRIES
        self.lookup_sig = {}

    def touch(self, e, new):
        old = self.rank[e]
        for i in range(ENTRIES):
            if self.valid[i] and i != e and (new or self.rank[i] < old):
                self.rank[i] += 1
        self.rank[e] = 0
        self.valid[e] = True

    def commit(self, seq, depth_bits, null):
        sig = self.lookup_sig.get(seq)
        if null or sig is None:
            return
        xi = position(depth_bits, self.scale, self.offset)
        match = [i for i in range(ENTRIES) if self.valid[i] and self.sig[i] == sig]
        free = [i for i in range(ENTRIES) if not self.valid[i]]
        if match:
            e, new = match[0], False
        elif free:
            e, new = free[0], True
        else:
            e = [i for i in range(ENTRIES) if self.rank[i] == ENTRIES - 1][0]
            new = False
        self.sig[e], self.xi[e] = sig, xi
        self.touch(e, new)

    def lookup(self, seq, sig, null):
        """Returns (hit, start)."""
        self.lookup_sig[seq] = None if null else sig
        if null:
            return 0, 0
        best, index = None, None
        for i in range(ENTRIES):
            if self.valid[i]:
                d = bin(self.sig[i] ^ sig).count("1")
                if best is None or d < best:
                    best, index = d, i
        if best is None or best > self.ham:
            return 0, 0
        self.touch(index, False)
        nw = self.hyps >> self.log2r
        start = self.xi[index] + 1 - nw // 2
        start = min(max(start, 0), self.hyps - nw)
        return 1, start

    def run(self, lookups, commits):
        """lookups: list of (seq, sig, null) in order; commits: dict seq -> (depth, null)."""
        out = []
        for seq, sig, null in lookups:
            if seq >= self.lag:
                m = seq - self.lag
                depth, cnull = commits[m]
                self.commit(m, depth, cnull)
            out.append(self.lookup(seq, sig, null))
        return out
