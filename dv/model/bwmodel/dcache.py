import math

import numpy as np

from . import fp
from .machine import COMMIT_QUEUE, Machine

ENTRIES = 64


def pair_tree(products):
    """Five pairwise FP32 levels over the last axis of 32 exact products."""
    values = np.asarray(products, dtype=np.float32)
    while values.shape[-1] > 1:
        values = values[..., 0::2] + values[..., 1::2]
    return values[..., 0]


def signature(table, features, sig_k, channels):
    """features: (S, 32) float16 of one pixel."""
    slices = channels // 32
    planes = table[:2 * sig_k * channels].view(np.float16).reshape(sig_k, slices, 32).astype(np.float32)
    ref = np.asarray(features, dtype=np.float16).astype(np.float32)
    partial = pair_tree(planes * ref[None, :, :])  # (K, S)
    d = np.zeros(sig_k, dtype=np.float32)
    for s in range(slices):
        d = d + partial[:, s]
    bits = 0
    for k in range(sig_k):
        if d[k] >= 0:
            bits |= 1 << k
    return bits


def hypothesis_floor(depth, job):
    x = fp.fma(fp.recip(np.float32(depth)), job.f32("INVD_SCALE"), job.f32("INVD_OFFSET"))
    x = float(x)
    if math.isnan(x) or x == -math.inf:
        return -2048
    if x == math.inf:
        return 2047
    return int(min(max(math.floor(x), -2048), 2047))


class DepthCache:
    def __init__(self):
        self.reset()

    def reset(self):
        self.valid = [False] * ENTRIES
        self.signature = [0] * ENTRIES
        self.xi = [0] * ENTRIES
        self.rank = [0] * ENTRIES
        self.pending = {}
        self.lookups = {}
        self.applied = -1
        self.fills = []

    def job_start(self, machine):
        self.reset()

    def frame_start(self, machine):
        self.reset()

    # RECENCY

    def touch(self, entry):
        old = self.rank[entry]
        for other in range(ENTRIES):
            if self.valid[other] and other != entry and self.rank[other] < old:
                self.rank[other] += 1
        self.rank[entry] = 0

    def make_valid(self, entry):
        for other in range(ENTRIES):
            if self.valid[other]:
                self.rank[other] += 1
        self.valid[entry] = True
        self.rank[entry] = 0

    # COMMITS

    def commit(self, machine, seq, depth):
        if len(self.pending) >= COMMIT_QUEUE:
            raise RuntimeError(f"commit {seq} finds the queue full")
        self.pending[seq] = depth

    def apply_up_to(self, machine, last):
        for seq in range(self.applied + 1, last + 1):
            if seq not in self.pending:
                raise RuntimeError(f"commit {seq} needed before it was made")
            depth = self.pending.pop(seq)
            self.applied = seq
            key = self.lookups.get(seq)
            if depth is None or key is None or not machine.build.dcache:
                continue
            xi = hypothesis_floor(depth, machine.job)
            same = [e for e in range(ENTRIES) if self.valid[e] and self.signature[e] == key]
            if same:
                entry = same[0]
                self.xi[entry] = xi
                self.touch(entry)
                continue
            invalid = [e for e in range(ENTRIES) if not self.valid[e]]
            if invalid:
                entry = invalid[0]
                self.signature[entry], self.xi[entry] = key, xi
                self.make_valid(entry)
            else:
                entry = self.rank.index(ENTRIES - 1)
                self.signature[entry], self.xi[entry] = key, xi
                self.touch(entry)
            self.fills.append((seq, entry))

    # LOOKUP

    def lookup(self, machine, seq, features):
        """Returns the window start on a hit, else None."""
        job = machine.job
        self.apply_up_to(machine, seq - job.lag)
        if features is None:
            self.lookups[seq] = None
            return None
        key = signature(machine.hyper_table, features, job.sig_k, job.channels)
        self.lookups[seq] = key
        if not machine.build.dcache:
            return None
        best, best_entry = None, None
        for entry in range(ENTRIES):
            if not self.valid[entry]:
                continue
            distance = bin(self.signature[entry] ^ key).count("1")
            if best is None or distance < best:
                best, best_entry = distance, entry
        if best is None or best > job.ham_thresh:
            return None
        self.touch(best_entry)
        machine.counters["dc_hits"] += 1
        window = job.hyps >> job.log2r
        return min(max(self.xi[best_entry] + 1 - window // 2, 0), job.hyps - window)


Machine.unit_types["dcache"] = DepthCache
