import numpy as np

from . import fp, isa
from .machine import WORD, handler
from .spm import Reader, Writer

isa.CLASS_FIELDS[isa.CONV] = [
    ("mode", 102, 2), ("ksize", 104, 3), ("stride2", 107, 1), ("pad", 108, 2),
    ("cinw", 110, 3), ("coutw", 113, 3), ("sb", 116, 1), ("relu", 117, 1),
    ("ring", 118, 4), ("conv_rsvd", 122, 6),
]
isa.SLOT_FIELDS[isa.CONV] = [
    ("inw", 72, 8), ("inh", 80, 8), ("ox0", 88, 8), ("oy0", 96, 8),
    ("otw", 104, 8), ("oth", 112, 8), ("conv_xrsvd", 120, 8),
]
isa.CLASS_FIELDS[isa.GEMM] = [
    ("mode", 102, 2), ("int8", 104, 1), ("sb", 105, 1), ("relu", 106, 1),
    ("kw", 107, 4), ("nw", 111, 4), ("mm", 115, 12), ("gemm_rsvd", 127, 1),
]

FP16_MODE = 0
INT8_MODE = 1


def _read_block(reader, words):
    """Raw bytes of a list of words, (len(words), 64), zero where suppressed."""
    return reader.block(np.asarray(words, dtype=np.int64).reshape(-1))


def _drain(machine, op, reader, acc, out_words, relu, sb):
    """acc: (pixels, 32 OW) float32. Returns FP16 outputs of the same shape."""
    if sb:
        rb_end = op.f.rb_base + op.f.rb_len
        scale_words = [rb_end - 4 * out_words + i for i in range(2 * out_words)]
        bias_words = [rb_end - 2 * out_words + i for i in range(2 * out_words)]
        scale = _read_block(reader, scale_words).view(np.float32).reshape(-1)
        bias = _read_block(reader, bias_words).view(np.float32).reshape(-1)
        acc = fp.add(fp.mul(acc, scale[None, :]), bias[None, :])
    if relu:
        negative = np.signbit(acc) & ~np.isnan(acc)
        acc = np.where(negative, np.float32(0), acc)
    return fp.to_f16(acc)


def _accumulate_f16(activations, weights):
    """activations (P, T) float16, weights (T, N) float16, terms in order."""
    acc = np.zeros((activations.shape[0], weights.shape[1]), dtype=np.float32)
    a32 = activations.astype(np.float32)
    w32 = weights.astype(np.float32)
    for term in range(activations.shape[1]):
        acc = acc + a32[:, term:term + 1] * w32[term:term + 1, :]
    return fp.canon32(acc)


def _accumulate_int8(activations, weights):
    acc = activations.astype(np.int64) @ weights.astype(np.int64)
    acc = ((acc + (1 << 31)) % (1 << 32)) - (1 << 31)
    return fp.int_to_f32(acc.astype(np.int32))


# CONV

def _conv_check(machine, op):
    f, s = op.f, op.slot
    if s is None or f.mode >= 2 or f.ksize == 0 or f.conv_rsvd or s.conv_xrsvd:
        return False
    return True


def _conv_run(machine, op):
    if op.skip:
        return
    f, s = op.f, op.slot
    k, stride, pad = f.ksize, 2 if f.stride2 else 1, f.pad
    iw, ih, cw, ow = s.inw + 1, s.inh + 1, f.cinw + 1, f.coutw + 1
    tw, th = s.otw + 1, s.oth + 1
    acts = Reader(machine, op, "ra")
    weights = Reader(machine, op, "rb")

    # weights, (tap, word, pair, 32 OW lanes)
    weight_words = [f.rb_base + ((t * cw + w) * 32 + c) * ow + g
                    for t in range(k * k) for w in range(cw) for c in range(32) for g in range(ow)]
    raw_weights = _read_block(weights, weight_words).reshape(k * k, cw, 32, ow * WORD)

    pixels = [(u, v) for v in range(th) for u in range(tw)]
    us = np.array([u for u, v in pixels])[:, None]
    vs = np.array([v for u, v in pixels])[:, None]
    ky, kx = np.divmod(np.arange(k * k), k)
    xs = stride * (s.ox0 + us) + kx[None, :] - pad
    ys = stride * (s.oy0 + vs) + ky[None, :] - pad
    real = (xs >= 0) & (xs < iw) & (ys >= 0) & (ys < ih)
    slots = ys % (1 << (f.ring - 1)) if f.ring else ys
    bases = f.ra_base + (slots * iw + xs) * cw
    # padding taps are not read
    raw_acts = np.zeros((len(pixels), k * k, cw, WORD), dtype=np.uint8)
    if real.any():
        words = bases[real][:, None] + np.arange(cw)[None, :]
        raw_acts[real] = acts.block(words)

    if f.mode == FP16_MODE:
        a = raw_acts.view(np.float16).reshape(len(pixels), -1)
        b = raw_weights.view(np.float16).reshape(k * k * cw * 32, ow * 32)
        acc = _accumulate_f16(a, b)
    else:
        a = raw_acts.view(np.int8).reshape(len(pixels), -1)
        pairs = raw_weights.reshape(k * k, cw, 32, ow * 32, 2).view(np.int8)
        b = np.stack([pairs[..., 0], pairs[..., 1]], axis=3).reshape(k * k * cw * 64, ow * 32)
        acc = _accumulate_int8(a, b)

    out = _drain(machine, op, weights, acc, ow, f.relu, f.sb)
    writer = Writer(machine, op)
    bits = fp.f16_bits(out)
    for index, (u, v) in enumerate(pixels):
        for g in range(ow):
            writer.word(f.w_base + (v * tw + u) * ow + g, bits[index, 32 * g:32 * g + 32])


handler(isa.CONV)((_conv_check, _conv_run))


# GEMM

def _gemm_check(machine, op):
    f = op.f
    if f.mode == 3 or f.gemm_rsvd or (f.int8 and f.mode != 0):
        return False
    return True


def _gemm_run(machine, op):
    if op.skip:
        return
    f = op.f
    kwd, nwd, m = f.kw + 1, f.nw + 1, f.mm + 1
    mwd = (m + 31) // 32
    a_reader = Reader(machine, op, "ra")
    b_reader = Reader(machine, op, "rb")
    n = 32 * nwd

    if f.int8:
        kk = 64 * kwd
        raw_a = _read_block(a_reader, [f.ra_base + row * kwd + w for row in range(m) for w in range(kwd)])
        a = raw_a.view(np.int8).reshape(m, kk)
        raw_b = _read_block(b_reader, [f.rb_base + pair * nwd + w for pair in range(kk // 2) for w in range(nwd)])
        b = raw_b.view(np.int8).reshape(kk // 2, nwd, 32, 2)
        b = np.transpose(b, (0, 3, 1, 2)).reshape(kk, n)
        acc = _accumulate_int8(a, b)
    else:
        kk = 32 * kwd
        if f.mode == 1:
            raw = _read_block(a_reader, [f.ra_base + row * mwd + w for row in range(kk) for w in range(mwd)])
            a = raw.view(np.float16).reshape(kk, 32 * mwd)[:, :m].T
        else:
            raw = _read_block(a_reader, [f.ra_base + row * kwd + w for row in range(m) for w in range(kwd)])
            a = raw.view(np.float16).reshape(m, kk)
        if f.mode == 2:
            raw = _read_block(b_reader, [f.rb_base + col * kwd + w for col in range(n) for w in range(kwd)])
            b = raw.view(np.float16).reshape(n, kk).T
        else:
            raw = _read_block(b_reader, [f.rb_base + row * nwd + w for row in range(kk) for w in range(nwd)])
            b = raw.view(np.float16).reshape(kk, n)
        acc = _accumulate_f16(np.ascontiguousarray(a), np.ascontiguousarray(b))

    out = _drain(machine, op, b_reader, acc, nwd, f.relu, f.sb)
    writer = Writer(machine, op)
    for row in range(m):
        for g in range(nwd):
            writer.word(f.w_base + row * nwd + g, fp.f16_bits(out[row, 32 * g:32 * g + 32]))


handler(isa.GEMM)((_gemm_check, _gemm_run))
