"""Tile geometry, probe set and pixel queue written from the path-selection spec."""

import math
import os
import sys

import numpy as np

CELL_ORDER = {
    2: [(0, 0), (1, 1), (1, 0), (0, 1)],
    3: [(1, 1), (1, 0), (0, 1), (2, 1), (1, 2), (0, 0), (2, 0), (0, 2), (2, 2)],
}


def probe_count(side):
    return 4 + math.ceil(2 * math.log2(side / 4))


def geometry(tx, ty, side, width, height):
    x0, y0 = tx * side, ty * side
    w = min(side, width - x0)
    h = min(side, height - y0)
    tiles_across = -(-width // side)
    return {
        "x0": x0, "y0": y0, "w": w, "h": h,
        "index": ty * tiles_across + tx,
        "slot": ty * side * width + tx * side * h,
    }


def probes(geo, side):
    w, h = geo["w"], geo["h"]
    extra = probe_count(side) - 4
    cands = [(0, 0), (w - 1, 0), (0, h - 1), (w - 1, h - 1)]
    if extra:
        grid = math.ceil(math.sqrt(extra))
        for i, j in CELL_ORDER[grid][:extra]:
            a0, a1 = i * w // grid, (i + 1) * w // grid
            b0, b1 = j * h // grid, (j + 1) * h // grid
            if a1 == a0 or b1 == b0:
                continue
            cands.append(((a0 + a1 - 1) // 2, (b0 + b1 - 1) // 2))
    out = []
    for cand in cands:
        if cand not in out:
            out.append(cand)
    return out


def queue(geo, side):
    """Tile-local (x, y) in queue order."""
    first = probes(geo, side)
    rest = [(x, y) for y in range(geo["h"]) for x in range(geo["w"])
            if (x, y) not in first]
    return first + rest


def slot(geo, x, y):
    return geo["slot"] + y * geo["w"] + x


def f32_lt(a, b):
    """IEEE a < b on FP32 bit patterns."""
    import numpy as np
    fa = np.array(a, dtype=np.uint32).view(np.float32)
    fb = np.array(b, dtype=np.uint32).view(np.float32)
    return bool(fa < fb)


def decide(var_bits, std_bits, tau_f, tau_d, has_saes=True):
    if not has_saes:
        return 2
    if f32_lt(var_bits, tau_f):
        return 0
    if f32_lt(std_bits, tau_d):
        return 1
    return 2


# L0 AND L1 EMISSION

def _model():
    root = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model")
    if root not in sys.path:
        sys.path.insert(0, root)
    from bwmodel import fp, gaussian
    return fp, gaussian


def _f(bits):
    fp, _ = _model()
    return fp.f32_from_bits(bits)


def _b(value):
    fp, _ = _model()
    return int(fp.f32_bits(value))


def f_add(a, b):
    fp, _ = _model()
    return _b(fp.add(_f(a), _f(b)))


def f_mul(a, b):
    fp, _ = _model()
    return _b(fp.mul(_f(a), _f(b)))


def fma(a, b, c):
    """RNE(a b + c) with one rounding, elementwise."""
    fp, _ = _model()
    return fp.fma(a, b, c)


def f_fma(a, b, c):
    return _b(fma(_f(a), _f(b), _f(c)))


def f_exp(a):
    fp, _ = _model()
    return int(fp.exp_bits(a))


def f_recip(a):
    fp, _ = _model()
    return int(fp.recip_bits(a))


def f_neg(a):
    return a ^ 0x80000000


def f_abs(a):
    return a & 0x7FFFFFFF


def f_half(a):
    fp, _ = _model()
    return int(fp.f16_bits(fp.to_f16(_f(a))))


ONE = 0x3F800000


def _vec(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


def _bits(values):
    fp, _ = _model()
    return [int(v) for v in np.atleast_1d(fp.f32_bits(np.asarray(values, dtype=np.float32)))]


def feature_distance(pixel, probes):
    """Squared distance of one pixel to every probe, lanes then tree then slices.

    pixel: S slices of 32 FP16 patterns; probes: a list of the same per probe.
    The first tree level squares lane 2j, rounds it and fuses the square of
    lane 2j + 1 into it. NumPy float32 rounds every other operation to
    nearest even, so the vector form gives the bits of the lane order.
    """
    fp, _ = _model()
    pix = fp.to_f32(fp.f16_from_bits(np.asarray(pixel, dtype=np.uint16)))
    ref = fp.to_f32(fp.f16_from_bits(np.asarray(probes, dtype=np.uint16)))
    with np.errstate(all="ignore"):
        t = (pix[None, :, :] + (-ref)).astype(np.float32)
        even, odd = t[:, :, 0::2], t[:, :, 1::2]
        lanes = fma(odd, odd, (even * even).astype(np.float32))
        while lanes.shape[2] > 1:
            lanes = (lanes[:, :, 0::2] + lanes[:, :, 1::2]).astype(np.float32)
        total = lanes[:, 0, 0]
        for s in range(1, lanes.shape[1]):
            total = (total + lanes[:, s, 0]).astype(np.float32)
    return total


def sparse_tile(level1, stats, betas, camera, probes, pixels):
    """Soft assignment and representatives of one L0 or L1 tile.

    stats: (V, mean, std) bits; betas: (beta_x, beta_f, beta_d, epsilon) bits.
    probes: dicts with x, y (global), slot, depth, feat, rec (pos, cov, opacity, sh).
    pixels: absorbed pixels in queue order, dicts with x, y, slot, feat.
    Returns (aliases as (slot, winner) in order, representative records, weights).
    """
    _, gaussian = _model()
    f32 = np.float32
    var, mean, std = (_vec(v) for v in stats)
    beta_x, beta_f, beta_d, epsilon = betas
    count = len(probes)
    k_x = _vec(f_recip(f_mul(beta_x, beta_x)))
    k_f = _vec(f_recip(f_mul(beta_f, beta_f)))
    offsets = np.zeros(count, dtype=f32)
    if level1:
        g = f_recip(f_fma(beta_d, _bits(std)[0], epsilon))
        offsets = _vec([f_mul(f_abs(f_add(p["depth"], f_neg(_bits(mean)[0]))), g) for p in probes])
    probe_x = np.array([p["x"] for p in probes])
    probe_y = np.array([p["y"] for p in probes])
    probe_depth = _vec([p["depth"] for p in probes])
    probe_pos = _vec([p["rec"]["pos"] for p in probes])  # probes x 3
    probe_feat = [p["feat"] for p in probes]
    weight = np.ones(count, dtype=f32)
    first = np.zeros((count, 3), dtype=f32)
    second = np.zeros((count, 6), dtype=f32)
    mixing = np.zeros((count, count), dtype=f32)
    pairs = ((0, 0), (0, 1), (0, 2), (1, 1), (1, 2), (2, 2))
    aliases, weights = [], []
    np.seterr(all="ignore")
    for pixel in pixels:
        n = ((pixel["x"] - probe_x) ** 2 + (pixel["y"] - probe_y) ** 2).astype(f32)
        d = feature_distance(pixel["feat"], probe_feat)
        e = fma(d, k_f, ((var * n).astype(f32) * k_x).astype(f32))
        z = (e + offsets).astype(f32) if level1 else e.astype(f32)
        z_min = z[0]
        for value in z[1:]:
            if value < z_min:
                z_min = value
        shifted = _bits(-(z - z_min).astype(f32))
        k = _vec([f_exp(v) for v in shifted])
        total = k[0]
        for value in k[1:]:
            total = f32(total + value)
        c = _vec(f_recip(_bits(total)[0]))
        r = (k * c).astype(f32)
        winner = 0
        for p in range(1, count):
            if r[winner] < r[p]:
                winner = p
        depth = f32(r[0] * probe_depth[0])
        for p in range(1, count):
            depth = fma(r[p], probe_depth[p], depth)
        world = _vec([int(v) for v in gaussian.position(pixel["x"], pixel["y"], _bits(depth)[0], camera)])
        delta = (world[None, :] - probe_pos).astype(f32)
        weight = (weight + r).astype(f32)
        t = (r[:, None] * delta).astype(f32)
        first = (first + t).astype(f32)
        for j, (a, b) in enumerate(pairs):
            second[:, j] = fma(t[:, a], delta[:, b], second[:, j])
        mixing = fma(r[:, None], r[None, :], mixing)
        aliases.append((pixel["slot"], winner))
        weights.append(_bits(r))
    records = []
    fp, _ = _model()
    attributes = []
    for probe in probes:
        rec = probe["rec"]
        own = [rec["opacity"]] + list(rec["sh32"])
        attributes.append(_vec(own))
    attributes = np.array(attributes, dtype=f32)  # probes x 49
    for p, probe in enumerate(probes):
        rec = probe["rec"]
        c = _vec(f_recip(_bits(weight[p])[0]))
        m = (first[p] * c).astype(f32)
        pos = (_vec(rec["pos"]) + m).astype(f32)
        cov = []
        for j, (a, b) in enumerate(pairs):
            spread = fma(-m[a], m[b], f32(second[p, j] * c))
            cov.append(f32(_vec(rec["cov"][j]) + spread))
        value = attributes[p].copy()
        for q in range(count):
            value = fma(mixing[p, q], attributes[q], value)
        value = (value * c).astype(f32)
        opacity = value[0]
        if f32(1.0) < opacity:
            opacity = f32(1.0)
        elif opacity < f32(0.0):
            opacity = f32(0.0)
        sh = [int(h) for h in fp.f16_bits(fp.to_f16(value[1:]))]
        records.append(dict(pos=_bits(pos), cov=_bits(cov), opacity=_bits(opacity)[0], sh=sh))
    return aliases, records, weights


def sh32_bits(rec):
    word = 0
    for j, v in enumerate(rec["sh32"]):
        word |= (v & 0xFFFFFFFF) << (32 * j)
    return word


def record_bits(rec):
    word = 0
    for j, v in enumerate(list(rec["pos"]) + list(rec["cov"]) + [rec["opacity"]]):
        word |= (v & 0xFFFFFFFF) << (32 * j)
    for j, h in enumerate(rec["sh"]):
        word |= (h & 0xFFFF) << (320 + 16 * j)
    return word
