"""BILINEAR reference model, written from the BILINEAR section of the interface specification."""

import os
import sys

import numpy as np
import softfloatpy as sf

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "common"))
import fp_ref  # noqa: E402

F32 = np.float32
MINUS_INF = np.uint32(0xFF800000)


def recip(x):
    x = np.asarray(x, dtype=np.float32)
    out = np.array([fp_ref.recip(int(b)) for b in x.view(np.uint32).ravel()], dtype=np.uint32)
    return out.view(np.float32).reshape(x.shape)


def _fma_bits(a, b, c):
    operands = [sf.Float32.from_bytes(int(v).to_bytes(4, "big")) for v in (a, b, c)]
    return int.from_bytes(sf.f32_mul_add(*operands).to_bytes(), "big")


sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
_fma_vector = np.frompyfunc(_fma_bits, 3, 1)


def fma(a, b, c):
    """round32(a b + c) with one rounding, elementwise over broadcast float32 arrays."""
    a, b, c = np.broadcast_arrays(*(np.asarray(x, np.float32).view(np.uint32) for x in (a, b, c)))
    return np.asarray(_fma_vector(a, b, c), np.uint32).view(np.float32)


def project(job, view, xs, ys, k):
    """Sample positions (u, w) and the sign test of q_2 for pixels (xs, ys) at hypothesis k."""
    m, b = job.homo_m[view], job.homo_b[view]
    x = np.asarray(xs).astype(np.float32)
    y = np.asarray(ys).astype(np.float32)
    inv = fma(F32(k), job.invd_step, job.invd_base)
    q = []
    with np.errstate(all="ignore"):
        for i in range(3):
            e = fma(m[i, 1], y, (m[i, 0] * x).astype(np.float32))
            e = (e + m[i, 2]).astype(np.float32)
            q.append(fma(inv, b[i], e))
        r = recip(q[2])
        u = (q[0] * r).astype(np.float32)
        w = (q[1] * r).astype(np.float32)
        valid = (q[2] > 0) & ~np.isnan(u) & ~np.isnan(w)
    return u, w, valid


def fma16(h, f, c):
    """Exact FP16 product plus FP32 with one rounding (exact in float64, see the test notes)."""
    return (h.astype(np.float64) * f.astype(np.float64) + c.astype(np.float64)).astype(np.float32)


def dot_tree(a, b):
    """a, b: (..., 32) float16. Exact products, five pairwise FP32 levels."""
    level = (a.astype(np.float64) * b.astype(np.float64)).astype(np.float32)
    while level.shape[-1] > 1:
        level = (level[..., 0::2] + level[..., 1::2]).astype(np.float32)
    return level[..., 0]


def floor_int(x):
    with np.errstate(invalid="ignore"):
        return np.floor(x.astype(np.float64))


class Job:
    def __init__(self, views, width, height, channels, hyps, log2r, invd_base, invd_step, homo_m, homo_b):
        self.views, self.width, self.height, self.channels = views, width, height, channels
        self.hyps, self.log2r = hyps, log2r
        self.invd_base, self.invd_step = F32(invd_base), F32(invd_step)
        self.homo_m = np.asarray(homo_m, dtype=np.float32).reshape(4, 3, 3)
        self.homo_b = np.asarray(homo_b, dtype=np.float32).reshape(4, 3)

    @property
    def slices(self):
        return self.channels // 32


def tap(job, view, xs, ys, k):
    """Tap corner (x0, y0), the validity of the projection and the four FP16 weights."""
    u, w, valid = project(job, view, xs, ys, k)
    x0 = floor_int(u)
    y0 = floor_int(w)
    with np.errstate(invalid="ignore"):
        fu = (u - np.where(valid, x0, 0).astype(np.float32)).astype(np.float32)
        fw = (w - np.where(valid, y0, 0).astype(np.float32)).astype(np.float32)
    gu = (F32(1) - fu).astype(np.float32)
    gw = (F32(1) - fw).astype(np.float32)
    with np.errstate(all="ignore"):
        h00 = (gu * gw).astype(np.float16)
        h10 = (fu * gw).astype(np.float16)
        h01 = (gu * fw).astype(np.float16)
        h11 = (fu * fw).astype(np.float16)
    return x0, y0, valid, (h00, h10, h01, h11)


def sample_view(job, maps, view, xs, ys, k):
    """Samples view `view` for pixels (xs, ys) at hypothesis k. Returns (n, C) float16."""
    x0, y0, valid, (h00, h10, h01, h11) = tap(job, view, xs, ys, k)

    img = maps[view]  # (H, W, C) float16
    n = len(xs)

    on_map = np.zeros(n, dtype=bool)

    def neighbour(dx, dy):
        nonlocal on_map
        px = x0 + dx
        py = y0 + dy
        with np.errstate(invalid="ignore"):
            inside = valid & (px >= 0) & (px < job.width) & (py >= 0) & (py < job.height)
        on_map = on_map | inside
        out = np.zeros((n, job.channels), dtype=np.float16)
        idx = np.nonzero(inside)[0]
        out[idx] = img[py[idx].astype(int), px[idx].astype(int)]
        return out

    f00, f10, f01, f11 = neighbour(0, 0), neighbour(1, 0), neighbour(0, 1), neighbour(1, 1)
    z = np.zeros((n, job.channels), dtype=np.float32)
    col = lambda h: np.repeat(h[:, None], job.channels, axis=1)  # noqa: E731
    with np.errstate(invalid="ignore"):
        r0 = fma16(col(h10), f10, fma16(col(h00), f00, z))
        r1 = fma16(col(h11), f11, fma16(col(h01), f01, z))
        total = (r0 + r1).astype(np.float32)

    # A point with no neighbour on the map samples as +0, even where its weights are infinite or NaN.
    total[~on_map] = 0
    return total.astype(np.float16)


def bilinear(job, maps, op, ref, windows):
    """op: dict with mode, npix, xs, ys, seqf, k0, kn. ref: (npix, C) float16.
    windows: list of (hit, start) per pixel or None. Returns the result words as {offset: bytes}."""
    npix, s_count, nv = op["npix"], job.slices, job.views - 1
    xs, ys = np.asarray(op["xs"]), np.asarray(op["ys"])
    words = {}
    if op["mode"] == 1:
        nw = job.hyps >> job.log2r
        active = np.ones((npix, job.hyps), dtype=bool)
        if op["seqf"] and windows is not None:
            for p, (hit, start) in enumerate(windows):
                if hit:
                    active[p] = False
                    active[p, start:start + nw] = True
        score = np.zeros((npix, job.hyps), dtype=np.float32)
        for k in range(job.hyps):
            acc = np.zeros(npix, dtype=np.float32)
            for v in range(1, nv + 1):
                smp = sample_view(job, maps, v, xs, ys, k)
                for s in range(s_count):
                    part = dot_tree(ref[:, 32 * s:32 * s + 32], smp[:, 32 * s:32 * s + 32])
                    acc = (acc + part).astype(np.float32)
            score[:, k] = acc
        bits = score.view(np.uint32).copy()
        bits[~active] = MINUS_INF
        for p in range(npix):
            for blk in range(job.hyps // 16):
                words[(job.hyps // 16) * p + blk] = bits[p, 16 * blk:16 * blk + 16].astype("<u4").tobytes()
    else:
        kcount = op["kn"] + 1
        for j in range(kcount):
            k = op["k0"] + j
            for v in range(1, nv + 1):
                smp = sample_view(job, maps, v, xs, ys, k)
                for p in range(npix):
                    for s in range(s_count):
                        offset = s_count * (kcount * (nv * p + v - 1) + j) + s
                        words[offset] = smp[p, 32 * s:32 * s + 32].astype("<f2").tobytes()
    return words


def layout_lines(job, img, view, map_base, view_stride):
    """Sampling layout of one view: returns {address of 64-byte chunk: bytes}."""
    qw, qh = (job.width + 1) // 2, (job.height + 1) // 2
    qwl, qhl = (qw + 3) // 4, (qh + 1) // 2
    out = {}
    for y in range(job.height):
        for x in range(job.width):
            g = 2 * (y % 2) + (x % 2)
            qx, qy = x // 2, y // 2
            for s in range(job.slices):
                line = ((g * job.slices + s) * qhl + qy // 2) * qwl + qx // 4
                addr = map_base + view_stride * view + 512 * line + 64 * (4 * (qy % 2) + (qx % 4))
                out[addr] = img[y, x, 32 * s:32 * s + 32].astype("<f2").tobytes()
    return out
