from fractions import Fraction

import numpy as np

from . import fp, isa
from .machine import handler
from .spm import Reader, Writer

isa.CLASS_FIELDS[isa.NORM] = [
    ("mode", 102, 1), ("cw", 103, 3), ("pix", 106, 12), ("vec_rsvd", 118, 10),
]
isa.CLASS_FIELDS[isa.ACTIVATION] = [
    ("func", 102, 3), ("f32", 105, 1), ("neg", 106, 1), ("cw", 107, 4),
    ("pix", 111, 12), ("vec_rsvd", 123, 5),
]
isa.CLASS_FIELDS[isa.REDUCE] = [
    ("func", 102, 3), ("axis", 105, 1), ("cw", 106, 4), ("pix", 110, 12),
    ("vec_rsvd", 122, 6),
]

RELU, GELU, SIGMOID, SOFTMAX = 0, 1, 2, 3
SUM, MAX, MEAN, EXPECT, STATS = 0, 1, 2, 3, 4


def _nearest_f32(value):
    """FP32 nearest to a rational, ties to even, by exact comparison."""
    guess = np.float32(float(value))
    candidates = [guess, np.nextafter(guess, np.float32(np.inf)), np.nextafter(guess, np.float32(-np.inf))]
    best = min(candidates, key=lambda c: (abs(Fraction(float(c)) - value),
                                          int(np.array(c).view(np.uint32)) & 1))
    return np.float32(best)


INV = [np.float32(0)] + [_nearest_f32(Fraction(1, n)) for n in range(1, 257)]


# REDUCTION ORDER

def tree(lanes):
    """Pairwise tree over lanes (last axis); NaN-free empty lanes are given as None mask."""
    values, present = lanes
    while values.shape[-1] > 1:
        a, b = values[..., 0::2], values[..., 1::2]
        pa, pb = present[..., 0::2], present[..., 1::2]
        summed = a + b
        values = np.where(pa & pb, summed, np.where(pa, a, b)).astype(np.float32)
        present = pa | pb
    result = np.where(present[..., 0], values[..., 0], np.float32(0)).astype(np.float32)
    return fp.canon32(result)


def lane_accumulate(entries, width):
    """entries (..., n) float32; lane l takes entries l, l + width, ... in order."""
    count = entries.shape[-1]
    shape = entries.shape[:-1] + (width,)
    values = np.zeros(shape, dtype=np.float32)
    present = np.zeros(shape, dtype=bool)
    for e in range(count):
        lane = e % width
        if e < width:
            values[..., lane] = entries[..., e]
        else:
            values[..., lane] = values[..., lane] + entries[..., e]
        present[..., lane] = True
    return values, present


def lane_accumulate_products(left, right, width):
    """Lane accumulation of the products left * right: the first entry of a
    lane is the rounded product and every later one is fused into the lane."""
    left, right = np.broadcast_arrays(np.asarray(left, dtype=np.float32), np.asarray(right, dtype=np.float32))
    count = left.shape[-1]
    shape = left.shape[:-1] + (width,)
    values = np.zeros(shape, dtype=np.float32)
    present = np.zeros(shape, dtype=bool)
    for e in range(count):
        lane = e % width
        if e < width:
            values[..., lane] = fp.mul(left[..., e], right[..., e])
        else:
            values[..., lane] = fp.fma(left[..., e], right[..., e], values[..., lane])
        present[..., lane] = True
    return values, present


def reduce_run(entries, width):
    return tree(lane_accumulate(np.asarray(entries, dtype=np.float32), width))


def reduce_products(left, right, width):
    return tree(lane_accumulate_products(left, right, width))


def vmax(a, b):
    a, b = np.float32(a), np.float32(b)
    if np.isnan(a) or np.isnan(b):
        return np.float32(np.nan)
    if a == b:
        return b if np.signbit(a) else a
    return a if a > b else b


def max_run(values):
    result = values[0]
    for value in values[1:]:
        result = vmax(result, value)
    return np.float32(result)


# NORM

def _norm_check(machine, op):
    return not op.f.vec_rsvd and not op.f.seqf


def _norm_run(machine, op):
    if op.skip:
        return
    f = op.f
    cwd = f.cw + 1
    channels = 32 * cwd
    reader, params = Reader(machine, op, "ra"), Reader(machine, op, "rb")
    writer = Writer(machine, op)
    gamma = np.concatenate([params.f32(f.rb_base + i) for i in range(2 * cwd)])
    beta = np.concatenate([params.f32(f.rb_base + 2 * cwd + i) for i in range(2 * cwd)])
    epsilon = machine.job.f32("EPSILON")
    pixels = f.pix + 1
    x = np.stack([np.concatenate([reader.f16(f.ra_base + pixel * cwd + i) for i in range(cwd)])
                  for pixel in range(pixels)]).astype(np.float32)
    if f.mode == 0:
        mu = fp.mul(reduce_run(x, 32), INV[channels])[:, None]
        d = fp.sub(x, mu)
        squares = reduce_products(d, d, 32)[:, None]
        r = fp.rsqrt(fp.fma(squares, INV[channels], epsilon))
        y = fp.fma(fp.mul(d, r), gamma[None, :], beta[None, :])
    else:
        y = fp.fma(x, gamma[None, :], beta[None, :])
    out = fp.f16_bits(fp.to_f16(y))
    for pixel in range(pixels):
        for i in range(cwd):
            writer.word(f.w_base + pixel * cwd + i, out[pixel, 32 * i:32 * i + 32])


handler(isa.NORM)((_norm_check, _norm_run))


# ACTIVATION

def _act_check(machine, op):
    f = op.f
    return f.func <= SOFTMAX and not f.vec_rsvd and not f.seqf


def softmax(scores):
    """scores: (D,) float32 after negation. Returns probabilities."""
    in_window = ~(np.isneginf(scores))
    if not in_window.any():
        return np.zeros_like(scores)
    m = max_run(scores[in_window])
    e = np.where(in_window, fp.exp(fp.sub(scores, m)), np.float32(0)).astype(np.float32)
    total = reduce_run(e, 16)
    return fp.mul(e, fp.recip(total))


def _act_run(machine, op):
    if op.skip:
        return
    f = op.f
    cwd = f.cw + 1
    reader, writer = Reader(machine, op, "ra"), Writer(machine, op)
    for pixel in range(f.pix + 1):
        base = f.ra_base + pixel * cwd
        if f.func == SOFTMAX:
            s = np.concatenate([reader.f32(base + i) for i in range(cwd)])
            if f.neg:
                s = fp.neg(s)
            p = fp.f32_bits(softmax(s))
            for i in range(cwd):
                writer.word(f.w_base + pixel * cwd + i, p[16 * i:16 * i + 16])
            continue
        for i in range(cwd):
            if f.f32:
                x = reader.f32(base + i).copy()
            else:
                x = reader.f16(base + i).astype(np.float32)
            if f.func == RELU:
                y = np.where(np.signbit(x) & ~np.isnan(x), np.float32(0), x).astype(np.float32)
            elif f.func == GELU:
                y = fp.gelu(x)
            else:
                y = fp.sigmoid(x)
            bits = fp.f32_bits(y) if f.f32 else fp.f16_bits(fp.to_f16(y))
            writer.word(f.w_base + pixel * cwd + i, bits)


handler(isa.ACTIVATION)((_act_check, _act_run))


# REDUCE

def _reduce_check(machine, op):
    f = op.f
    if f.func > STATS or f.vec_rsvd:
        return False
    if f.seqf and f.func != EXPECT:
        return False
    if f.func in (EXPECT, STATS) and f.npix == 0:
        return False
    if f.func != EXPECT and f.cw >= 8:
        # channel data is 1 to 8 FP16 words except for the expectation
        return False
    if f.func == MEAN and f.axis == 1 and f.pix >= 256:
        return False
    return True


def _write_f32_lanes(writer, base, values):
    # A partial last word keeps its other lanes, for the depth expectation too.
    bits = fp.f32_bits(np.asarray(values, dtype=np.float32))
    for start in range(0, len(bits), 16):
        chunk = np.zeros(16, dtype=np.uint32)
        part = bits[start:start + 16]
        chunk[:len(part)] = part
        lanes = None if len(part) == 16 else range(len(part))
        writer.word(base + start // 16, chunk, lanes, lane_bytes=4)


def tile_statistics(features, depths):
    """features (probe, slice, lane) float32, depths (probe,) float32. Returns
    the feature variance, the depth mean and the depth deviation of REDUCE
    function 4 as float32."""
    x = np.asarray(features, dtype=np.float32)
    depth = np.asarray(depths, dtype=np.float32)
    probes, cwd = x.shape[0], x.shape[1]
    total = None
    for s in range(cwd):
        a = x[0, s].copy()  # starts from probe 0 itself
        for p in range(1, probes):
            a = fp.add(a, x[p, s])
        mean = fp.mul(a, INV[probes])
        for p in range(probes):
            dev = fp.sub(x[p, s], mean)
            total = fp.mul(dev, dev) if total is None else fp.fma(dev, dev, total)
    variance = fp.mul(fp.mul(tree((total, np.ones(32, dtype=bool))), INV[probes]), INV[32 * cwd])
    depth_mean = fp.mul(reduce_run(depth, 16), INV[probes])
    deviation = fp.sub(depth, depth_mean)
    spread = fp.mul(reduce_products(deviation, deviation, 16), INV[probes])
    std = np.float32(0) if spread == 0 else fp.mul(spread, fp.rsqrt(spread))
    return np.float32(variance), np.float32(depth_mean), np.float32(std)


def _reduce_run(machine, op):
    f = op.f
    if op.skip:
        if f.seqf:
            for i in range(f.npix):
                machine.commit(op.seq + i, None)
        return
    reader, writer = Reader(machine, op, "ra"), Writer(machine, op)
    cwd = f.cw + 1
    if f.func in (SUM, MAX, MEAN):
        pixels = f.pix + 1
        x = np.stack([np.concatenate([reader.f16(f.ra_base + p * cwd + i) for i in range(cwd)])
                      for p in range(pixels)]).astype(np.float32)
        channels = 32 * cwd
        if f.axis == 0:
            if f.func == MAX:
                results = [max_run(row) for row in x]
            else:
                results = [reduce_run(row, 32) for row in x]
                if f.func == MEAN:
                    results = [fp.mul(value, INV[channels]) for value in results]
        else:
            if f.func == MAX:
                results = [max_run(x[:, c]) for c in range(channels)]
            else:
                # starts from pixel 0 itself, as a lane of the reduction order does
                acc = x[0].copy()
                for p in range(1, pixels):
                    acc = fp.add(acc, x[p])
                results = fp.mul(acc, INV[pixels]) if f.func == MEAN else acc
        _write_f32_lanes(writer, f.w_base, results)
        return
    if f.func == EXPECT:
        job = machine.job
        depth_count = 16 * cwd
        k = np.arange(depth_count, dtype=np.float32)
        d = fp.recip(fp.fma(k, job.f32("INVD_STEP"), job.f32("INVD_BASE")))
        p = np.stack([np.concatenate([reader.f32(f.ra_base + i * cwd + w) for w in range(cwd)])
                      for i in range(f.npix)])
        depths = list(reduce_products(p, d[None, :], 16))
        _write_f32_lanes(writer, f.w_base, depths)
        if f.seqf:
            for i, depth in enumerate(depths):
                machine.commit(op.seq + i, np.float32(depth))
        return

    # tile statistics
    probes = f.npix
    features = Reader(machine, op, "ra")
    x = np.stack([np.stack([features.f16(f.ra_base + p * cwd + s) for s in range(cwd)])
                  for p in range(probes)]).astype(np.float32)  # (probe, slice, lane)
    depth_reader = Reader(machine, op, "rb")
    depth_words = [depth_reader.f32(f.rb_base + w) for w in range((probes + 15) // 16)]
    depth = np.concatenate(depth_words)[:probes].astype(np.float32)
    variance, depth_mean, std = tile_statistics(x, depth)
    word = np.zeros(16, dtype=np.float32)
    word[0], word[1], word[2] = variance, depth_mean, std
    writer.word(f.w_base, fp.f32_bits(word))


handler(isa.REDUCE)((_reduce_check, _reduce_run))
