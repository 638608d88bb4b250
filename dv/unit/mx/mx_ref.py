import argparse
import os
import sys

import numpy as np
import softfloatpy as sf

WORDS = 7168
MEM_WORDS = 8192
OPC_CONV = 0x01
OPC_GEMM = 0x02
FAULT_ILLEGAL = 1 << 0
FAULT_RANGE = 1 << 1


# INSTRUCTION FIELDS
def put(value, pos, width, field):
    assert 0 <= field < (1 << width), (field, width)
    return value | (field << pos)


def common(opc, ra, rb, w, xuse=0):
    d = put(0, 0, 6, opc)
    d = put(d, 13, 1, xuse)
    d = put(d, 16, 13, ra[0])
    d = put(d, 29, 13, ra[1])
    d = put(d, 42, 13, rb[0])
    d = put(d, 55, 13, rb[1])
    d = put(d, 68, 13, w[0])
    d = put(d, 81, 13, w[1])
    return d


def conv_desc(p, ra, rb, w):
    d = common(OPC_CONV, ra, rb, w, xuse=p.get("xuse", 1))
    d = put(d, 102, 2, p["mode"])
    d = put(d, 104, 3, p["k"])
    d = put(d, 107, 1, p["s2"])
    d = put(d, 108, 2, p["pad"])
    d = put(d, 110, 3, p["cw"] - 1)
    d = put(d, 113, 3, p["ow"] - 1)
    d = put(d, 116, 1, p["sb"])
    d = put(d, 117, 1, p["relu"])
    d = put(d, 118, 4, p["ring"])
    d = put(d, 122, 4, p.get("wring", 0))
    d = put(d, 126, 1, p.get("wsync", 0))
    d = put(d, 127, 1, p.get("wcold", 0))
    d = put(d, 128 + 72, 8, p["iw"] - 1)
    d = put(d, 128 + 80, 8, p["ih"] - 1)
    d = put(d, 128 + 88, 8, p["ox0"])
    d = put(d, 128 + 96, 8, p["oy0"])
    d = put(d, 128 + 104, 8, p["tw"] - 1)
    d = put(d, 128 + 112, 8, p["th"] - 1)
    d = put(d, 128 + 120, 2, p.get("wfirst", 0))
    return d


def gemm_desc(p, ra, rb, w):
    d = common(OPC_GEMM, ra, rb, w, xuse=p.get("xuse", 0))
    d = put(d, 102, 2, p["mode"])
    d = put(d, 104, 1, p["int8"])
    d = put(d, 105, 1, p["sb"])
    d = put(d, 106, 1, p["relu"])
    d = put(d, 107, 4, p["kw"] - 1)
    d = put(d, 111, 4, p["nw"] - 1)
    d = put(d, 115, 12, p["m"] - 1)
    d = put(d, 127, 1, p.get("rsvd", 0))
    if p["mode"] == 3:
        d = put(d, 128 + 0, 1, p["ctx"])
        d = put(d, 128 + 1, 3, p["heads"] - 1)
        d = put(d, 128 + 4, 6, p["tail"])
        d = put(d, 128 + 10, 13, p["astr"])
        d = put(d, 128 + 23, 13, p["bstr"])
        d = put(d, 128 + 36, 13, p["wstr"])
    return d


# SCRATCHPAD ACCESS
class Spm:
    def __init__(self, mem):
        self.mem = mem  # (MEM_WORDS, 64) uint8
        self.fault = 0

    def read(self, rng, off):
        base, length = rng
        if off < 0 or off >= length or base + off >= WORDS:
            self.fault |= FAULT_RANGE
            return np.zeros(64, np.uint8)
        return self.mem[base + off].copy()

    def write(self, rng, off, data, strb):
        base, length = rng
        if off < 0 or off >= length or base + off >= WORDS:
            self.fault |= FAULT_RANGE
            return
        self.mem[base + off][strb] = data[strb]


def f16_lanes(word):
    return word.view(np.float16).astype(np.float32)


def i8_pairs(word):
    return word.view(np.int8).astype(np.int64)


def sigma_of(d):
    return np.float32(1 / np.sqrt(np.float64(d)))


def _sf32(value):
    return sf.Float32.from_bytes(int(value).to_bytes(4, "big"))


def _fma_bits(a, b, c):
    return int.from_bytes(sf.f32_mul_add(_sf32(a), _sf32(b), _sf32(c)).to_bytes(), "big")


sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
_fma_vector = np.frompyfunc(_fma_bits, 3, 1)


def fma32(a, b, c):
    """round32(a b + c) with one rounding, elementwise over broadcast float32 arrays."""
    a, b, c = np.broadcast_arrays(*(np.asarray(x, np.float32).view(np.uint32) for x in (a, b, c)))
    return np.asarray(_fma_vector(a, b, c), np.uint32).view(np.float32)


def drain(spm, acc, p, rb, sb, relu, is_int, sigma=None):
    """acc: (P, N) float32 or int64; returns FP16 bit patterns (P, N)."""
    if is_int:
        v = ((acc + 2**31) % 2**32 - 2**31).astype(np.int32).astype(np.float32)
    else:
        v = acc.astype(np.float32)
    if sigma is not None:
        with np.errstate(all="ignore"):
            v = (v * sigma).astype(np.float32)
    n = v.shape[1]
    ow = n // 32
    if sb:
        scale = np.zeros(n, np.float32)
        bias = np.zeros(n, np.float32)
        for ch in range(n):
            sw = spm.read(rb, rb[1] - 4 * ow + ch // 16).view(np.float32)
            bw = spm.read(rb, rb[1] - 2 * ow + ch // 16).view(np.float32)
            scale[ch] = sw[ch % 16]
            bias[ch] = bw[ch % 16]
        v = fma32(v, scale[None, :], bias[None, :])
    if relu:
        v = np.where(np.signbit(v) & ~np.isnan(v), np.float32(0), v).astype(np.float32)
    with np.errstate(all="ignore"):
        h = v.astype(np.float16).view(np.uint16)
    h = np.where(np.isnan(v), np.uint16(0x7E00), h)
    return h


def write_outputs(spm, w, h, ow, npix, lanes=32):
    last = np.repeat(np.arange(32) < lanes, 2)
    for pix in range(npix):
        for g in range(ow):
            data = h[pix, 32 * g:32 * g + 32].astype(np.uint16).view(np.uint8)
            spm.write(w, pix * ow + g, data, last if g == ow - 1 else np.ones(64, bool))


def accumulate(acts, wgts, is_int, masks=None):
    """acts: list of (P,) arrays per term, wgts: list of (N,) arrays per term, masks: the
    pixels for which a term is one (all pixels when None)."""
    p = acts[0].shape[0]
    n = wgts[0].shape[0]
    if masks is None:
        masks = [None] * len(acts)
    if is_int:
        acc = np.zeros((p, n), np.int64)
        for a, b, m in zip(acts, wgts, masks):
            prod = a[:, None] * b[None, :]
            acc += prod if m is None else np.where(m[:, None], prod, 0)
        return acc
    acc = np.zeros((p, n), np.float32)
    with np.errstate(all="ignore"):
        for a, b, m in zip(acts, wgts, masks):
            total = (acc + (a[:, None] * b[None, :]).astype(np.float32)).astype(np.float32)
            acc = total if m is None else np.where(m[:, None], total, acc).astype(np.float32)
    return acc


def run_conv(spm, p, ra, rb, w, stream=None):
    """stream: the weight words of a CONV with the ring handshake, in L order."""
    k, s, pad = p["k"], 2 if p["s2"] else 1, p["pad"]
    cw, ow = p["cw"], p["ow"]
    iw, ih, tw, th = p["iw"], p["ih"], p["tw"], p["th"]
    is_int = p["mode"] & 1
    deconv = p["mode"] & 2
    ring = p["ring"]
    wring = p.get("wring", 0)
    npix = tw * th
    acts, wgts, masks = [], [], []
    for ky in range(k):
        for kx in range(k):
            t = ky * k + kx
            # input words per pixel of the tile for this tap
            words = []
            mask = np.ones(npix, bool)
            for pix in range(npix):
                u, v = pix % tw, pix // tw
                if deconv:
                    xs = p["ox0"] + u + pad - kx
                    ys = p["oy0"] + v + pad - ky
                    if xs % 2 or ys % 2:
                        mask[pix] = False
                        words.append(None)
                        continue
                    x, y = xs // 2, ys // 2
                else:
                    x = s * (p["ox0"] + u) + kx - pad
                    y = s * (p["oy0"] + v) + ky - pad
                if x < 0 or x >= iw or y < 0 or y >= ih:
                    words.append(None)
                    continue
                slot = y % (1 << (ring - 1)) if ring else y
                words.append([spm.read(ra, (slot * iw + x) * cw + si) for si in range(cw)])
            for si in range(cw):
                if stream is not None:
                    wwords = [[stream[((g * k * k + t) * cw + si) * 32 + c] for g in range(ow)]
                              for c in range(32)]
                elif wring:
                    ring_words = 1 << (wring + 3)
                    first = p.get("wfirst", 0) * ring_words // 4
                    wwords = [[spm.read(rb, ((((g * k * k + t) * cw + si) * 32 + c) + first) % ring_words)
                               for g in range(ow)] for c in range(32)]
                else:
                    wwords = [[spm.read(rb, ((t * cw + si) * 32 + c) * ow + g) for g in range(ow)]
                              for c in range(32)]
                for c in range(32):
                    wrow = np.concatenate(wwords[c])
                    if is_int:
                        wv = wrow.view(np.int8).astype(np.int64)
                        for half in range(2):
                            a = np.array([0 if wd is None else int(wd[si].view(np.int8)[2 * c + half])
                                          for wd in words], np.int64)
                            acts.append(a)
                            wgts.append(wv[half::2])
                            masks.append(mask)
                    else:
                        wv = wrow.view(np.float16).astype(np.float32)
                        a = np.array([0.0 if wd is None else wd[si].view(np.float16)[c]
                                      for wd in words], np.float32)
                        acts.append(a)
                        wgts.append(wv)
                        masks.append(mask)
    acc = accumulate(acts, wgts, is_int, masks)
    h = drain(spm, acc, p, rb, p["sb"], p["relu"], is_int)
    write_outputs(spm, w, h, ow, npix)


def lane_value(word, lane, half):
    """FP16 lane as float32, or one INT8 byte of a 16-bit lane (half 0 low, 1 high)."""
    if half is None:
        return np.float32(word.view(np.float16)[lane])
    return int(word.view(np.int8)[2 * lane + half])


def run_gemm(spm, p, ra, rb, w, mode=None, k_len=None, n_lanes=32, sigma=None):
    """k_len: sequence length of a context GEMM, terms at or past it are left out."""
    mode = p["mode"] if mode is None else mode
    is_int = p["int8"]
    kw, nw, m = p["kw"], p["nw"], p["m"]
    n = 32 * nw
    mwd = (m + 31) // 32
    dtype = np.int64 if is_int else np.float32
    acts, wgts = [], []
    arows = None
    if mode != 1:
        arows = [[spm.read(ra, mm * kw + s) for s in range(kw)] for mm in range(m)]
    for s in range(kw):
        if mode == 2:
            bt = [spm.read(rb, nn * kw + s) for nn in range(n)]
        for c in range(32):
            pair = 32 * s + c
            if mode == 1:
                acol = np.concatenate([spm.read(ra, pair * mwd + ms) for ms in range(mwd)])
            if mode != 2:
                brow = np.concatenate([spm.read(rb, pair * nw + ns) for ns in range(nw)])
            for half in ((0, 1) if is_int else (None,)):
                k = (64 * s + 2 * c + half) if is_int else pair
                if k_len is not None and k >= k_len:
                    continue
                if mode == 1:
                    a = [lane_value(acol, mm, half) for mm in range(m)]
                else:
                    a = [lane_value(arows[mm][s], c, half) for mm in range(m)]
                if mode == 2:
                    b = [lane_value(bt[nn], c, half) for nn in range(n)]
                else:
                    b = [lane_value(brow, nn, half) for nn in range(n)]
                acts.append(np.array(a, dtype))
                wgts.append(np.array(b, dtype))
    acc = accumulate(acts, wgts, is_int)
    h = drain(spm, acc, p, rb, p["sb"], p["relu"], is_int, sigma)
    write_outputs(spm, w, h, nw, m, n_lanes)


def head_range(rng, h, stride):
    base, length = rng
    if base + h * stride >= 1 << 13:
        return (base, 0)
    return (base + h * stride, max(0, length - h * stride))


def run_attention(spm, p, ra, rb, w):
    kw, nw, is_int = p["kw"], p["nw"], p["int8"]
    per_word = 64 if is_int else 32
    tail = p["tail"]
    for h in range(p["heads"]):
        hra = head_range(ra, h, p["astr"])
        hrb = head_range(rb, h, p["bstr"])
        hw = head_range(w, h, p["wstr"])
        if p["ctx"]:
            k_len = per_word * (kw - 1) + tail if tail else None
            run_gemm(spm, p, hra, hrb, hw, mode=0, k_len=k_len)
        else:
            run_gemm(spm, p, hra, hrb, hw, mode=2, n_lanes=tail if tail else 32,
                     sigma=sigma_of(per_word * kw))


def run_op(mem, op):
    if op["skip"]:
        return 0
    spm = Spm(mem)
    if op.get("illegal"):
        return FAULT_ILLEGAL
    if op["cls"] == "conv":
        run_conv(spm, op["p"], op["ra"], op["rb"], op["w"], op.get("stream"))
    elif op["p"]["mode"] == 3:
        run_attention(spm, op["p"], op["ra"], op["rb"], op["w"])
    else:
        run_gemm(spm, op["p"], op["ra"], op["rb"], op["w"])
    return spm.fault


# CASE GENERATION
def rand_f16(rng, n, scale=1.0):
    v = (rng.standard_normal(n) * scale).astype(np.float16)
    return v.view(np.uint8)


def fill(rng, mem, base, words, kind):
    for i in range(words):
        if kind == "int8":
            mem[base + i] = rng.integers(-128, 128, 64).astype(np.int8).view(np.uint8)
        elif kind == "int8edge":
            # mostly -128 so that sums come near 2^24 and past it, with odd low bits
            mem[base + i] = rng.choice([-128, -128, -128, 127, -127, 1], 64).astype(np.int8).view(np.uint8)
        elif kind == "f32":
            mem[base + i] = (rng.standard_normal(16).astype(np.float32)).view(np.uint8)
        else:
            mem[base + i] = rand_f16(rng, 32)


def conv_case(rng, dim, big=False, deconv=False):
    mode = (int(rng.integers(0, 2)) if not big else 0) | (2 if deconv else 0)
    k = int(rng.integers(1, 8)) if not big else 3
    s2 = int(rng.integers(0, 2)) if not big else 0
    if deconv:
        k = int(rng.integers(2, 5))
        s2 = 1
    pad = int(rng.integers(0, 4)) if not big else 1
    cw = int(rng.integers(1, 3)) if not big else 4
    ow = int(rng.integers(1, 3)) if not big else 1
    tw = int(rng.integers(1, 10)) if not big else 32
    th = int(rng.integers(1, 6)) if not big else 32
    ox0 = int(rng.integers(0, 4))
    oy0 = int(rng.integers(0, 4))
    iw = int(rng.integers(4, 24)) if not big else 32
    ih = int(rng.integers(4, 24)) if not big else 32
    if big:
        ox0 = oy0 = 0
    if deconv and rng.integers(0, 3) == 0:
        # rows of a parity class longer than one pixel block
        tw = int(rng.integers(60, 100))
        th = int(rng.integers(1, 3))
        iw = max(iw, (ox0 + tw) // 2 + 2)
    ring = int(rng.choice([0, 4, 5])) if not big else 0
    if ring:
        ih_store = 1 << (ring - 1)
    else:
        ih_store = ih
    wring = int(rng.choice([0, 0, 2, 4, 6])) if not big else 0
    p = dict(mode=mode, k=k, s2=s2, pad=pad, cw=cw, ow=ow, sb=int(rng.integers(0, 2)) if not big else 1,
             relu=int(rng.integers(0, 2)) if not big else 1, ring=ring, wring=wring, iw=iw, ih=ih,
             ox0=ox0, oy0=oy0, tw=tw, th=th)
    ra_len = ih_store * iw * cw
    w_store = (1 << (wring + 3)) if wring else k * k * cw * 32 * ow
    rb_len = w_store + (4 * ow if p["sb"] else 0)
    w_len = tw * th * ow
    return p, ra_len, rb_len, w_len


def gemm_case(rng, dim):
    mode = int(rng.integers(0, 3))
    is_int = int(rng.integers(0, 2))
    kw = int(rng.integers(1, 4))
    nw = int(rng.integers(1, 3))
    m = int(rng.integers(1, 80))
    p = dict(mode=mode, int8=is_int, sb=int(rng.integers(0, 2)), relu=int(rng.integers(0, 2)),
             kw=kw, nw=nw, m=m)
    mwd = (m + 31) // 32
    ra_len = 32 * kw * mwd if mode == 1 else m * kw
    rb_len = (32 * nw * kw if mode == 2 else 32 * kw * nw) + (4 * nw if p["sb"] else 0)
    w_len = m * nw
    return p, ra_len, rb_len, w_len


def attn_case(rng, dim):
    ctx = int(rng.integers(0, 2))
    is_int = int(rng.integers(0, 2))
    heads = int(rng.choice([1, 3, 8]))
    kw = int(rng.integers(1, 5)) if heads < 8 else int(rng.integers(1, 3))
    nw = int(rng.integers(1, 3))
    m = int(rng.integers(1, 40))
    tail = int(rng.integers(0, 64 if (is_int and ctx) else 32))
    p = dict(mode=3, xuse=1, int8=is_int, sb=int(rng.integers(0, 2)), relu=int(rng.integers(0, 2)),
             kw=kw, nw=nw, m=m, ctx=ctx, heads=heads, tail=tail)
    a_head = m * kw
    b_head = 32 * nw * kw
    w_head = m * nw
    p["astr"] = a_head + int(rng.integers(0, 3))
    p["bstr"] = b_head + int(rng.integers(0, 3))
    p["wstr"] = w_head + int(rng.integers(0, 3))
    ra_len = p["astr"] * (heads - 1) + a_head
    rb_len = p["bstr"] * (heads - 1) + b_head + (4 * nw if p["sb"] else 0)
    w_len = p["wstr"] * (heads - 1) + w_head
    return p, ra_len, rb_len, w_len


def f16_of(value):
    return np.float16(value).view(np.uint16)


def drain_triples(rng, count):
    """Accumulators x = hi + lo (exact sums of two FP16 values), scales and biases whose FP16
    result differs between the fused drain and a rounded product followed by a rounded sum. The
    first triple is the FP16 tie of the specification."""
    triples = [(np.float16(1.0), np.float16(2.0**-11), np.float32(1.0), np.float32(2.0**-30))]
    while len(triples) < count:
        hi = np.float16(rng.uniform(0.5, 2.0) * rng.choice([-1, 1]))
        lo = np.float16(np.float32(hi) * np.float32(2.0 ** -int(rng.integers(11, 14))) * rng.uniform(0.5, 1.0))
        x = np.float32(hi) + np.float32(lo)
        if np.float64(x) != np.float64(hi) + np.float64(lo):
            continue
        scale = np.float32(rng.uniform(0.5, 2.0))
        product = np.float64(x) * np.float64(scale)
        target = product * (1 + rng.uniform(-2.5, 0.5))
        if abs(target) < 2.0**-8:
            continue
        step = 2.0 ** (np.floor(np.log2(abs(target))) - 10)
        tie = (np.floor(target / step) + 0.5) * step
        bias = np.float32(tie - product)
        if rng.integers(0, 2):
            bias = np.nextafter(bias, np.float32(rng.choice([-1, 1]) * np.inf), dtype=np.float32)
        fused = f16_of(fma32(x, scale, bias)[()])
        with np.errstate(all="ignore"):
            unfused = f16_of(np.float32(np.float32(x * scale) + bias))
        if fused != unfused:
            triples.append((hi, lo, scale, bias))
    return triples


def drain_case(rng, mem, alloc):
    """Directed drain operations: an FP16 GEMM whose row m and channel m meet at triple m, and an
    INT8 7x7 convolution over 256 channels of one pixel whose INT32 sums lie above 2^24."""
    ops = []
    m = 32
    triples = drain_triples(rng, m)
    p = dict(mode=0, int8=0, sb=1, relu=0, kw=1, nw=1, m=m)
    ra = (place(alloc, m), m)
    rb = (place(alloc, 36), 36)
    w = (place(alloc, m), m)
    for row, (hi, lo, _, _) in enumerate(triples):
        word = np.zeros(32, np.float16)
        word[0], word[1] = hi, lo
        mem[ra[0] + row] = word.view(np.uint8)
    for k in range(32):
        mem[rb[0] + k] = np.zeros(32, np.float16).view(np.uint8)
    mem[rb[0] + 0] = np.ones(32, np.float16).view(np.uint8)
    mem[rb[0] + 1] = np.ones(32, np.float16).view(np.uint8)
    scale = np.array([t[2] for t in triples], np.float32)
    bias = np.array([t[3] for t in triples], np.float32)
    for half in range(2):
        mem[rb[0] + 32 + half] = scale[16 * half:16 * half + 16].view(np.uint8)
        mem[rb[0] + 34 + half] = bias[16 * half:16 * half + 16].view(np.uint8)
    ops.append(dict(cls="gemm", p=p, ra=ra, rb=rb, w=w, skip=False, tag=0))

    # Channel 0 sums 2^24 + 2^13 + 1, which rounds to the tie 2^24 + 2^13 in FP32, so with a
    # scale of 2^-20 the output is 16 + 2^-7, a tie in FP16 that gives 0x4C00. The exact sum
    # would give 0x4C01. Channel 1 sums 2^24 + 2^13 + 3 and gives 0x4C01. The others are random.
    p = dict(mode=1, k=7, s2=0, pad=0, cw=4, ow=1, sb=1, relu=0, ring=0, wring=0, iw=7, ih=7,
             ox0=0, oy0=0, tw=1, th=1)
    terms = 49 * 256
    ra = (place(alloc, 49 * 4), 49 * 4)
    rb = (place(alloc, 49 * 4 * 32 + 4), 49 * 4 * 32 + 4)
    w = (place(alloc, 1), 1)
    acts = np.zeros(terms, np.int64)
    acts[:1024] = -128
    acts[1024:1026] = 64
    acts[1026] = 1
    acts[1027] = 3
    acts[1028:] = rng.choice([-128, -127, 127, 5, 0], terms - 1028)
    weights = rng.choice([-128, -127, 127, 3, -1], (terms, 32)).astype(np.int64)
    weights[:, 0] = 0
    weights[:1026, 0] = acts[:1026]
    weights[1026, 0] = 1
    weights[:, 1] = weights[:, 0]
    weights[1026, 1] = 0
    weights[1027, 1] = 1
    for t in range(49):
        for s in range(4):
            chans = acts[(t * 4 + s) * 64:(t * 4 + s + 1) * 64]
            mem[ra[0] + t * 4 + s] = chans.astype(np.int8).view(np.uint8)
            for c in range(32):
                lanes = np.zeros(64, np.int64)
                lanes[0::2] = weights[(t * 4 + s) * 64 + 2 * c]
                lanes[1::2] = weights[(t * 4 + s) * 64 + 2 * c + 1]
                mem[rb[0] + (t * 4 + s) * 32 + c] = lanes.astype(np.int8).view(np.uint8)
    scale = np.full(32, 2.0**-20, np.float32)
    scale[2:] = rng.uniform(-1, 1, 30).astype(np.float32) * np.float32(2.0**-22)
    bias = np.zeros(32, np.float32)
    bias[2:] = rng.standard_normal(30).astype(np.float32)
    base = rb[0] + rb[1] - 4
    mem[base] = scale[:16].view(np.uint8)
    mem[base + 1] = scale[16:].view(np.uint8)
    mem[base + 2] = bias[:16].view(np.uint8)
    mem[base + 3] = bias[16:].view(np.uint8)
    ops.append(dict(cls="conv", p=p, ra=ra, rb=rb, w=w, skip=False, tag=1))
    return ops


def place(alloc, length):
    base = alloc[0]
    alloc[0] += length
    assert alloc[0] <= WORDS, "case does not fit"
    return base


def ring_case(rng, mem, dim, n_ops, cold=False):
    """CONVs with the weight ring handshake over one shared ring, after one CONV that reads a
    resident ring from a nonzero WFIRST. Returns the operations, the ring (base, slot words,
    chunks loaded before the first ring CONV) and the chunks that the testbench loads as slots
    are released: from 4 on, or every chunk when the first ring CONV starts the ring cold."""
    alloc = [0]
    ops = []
    # resident ring read from a later quarter
    p, ra_len, rb_len, w_len = conv_case(rng, dim)
    wring = int(rng.choice([2, 4, 6]))
    p.update(mode=int(rng.integers(0, 2)), wring=wring, wfirst=int(rng.integers(1, 4)))
    rb_len = (1 << (wring + 3)) + (4 * p["ow"] if p["sb"] else 0)
    ops.append(dict(cls="conv", p=p, ra=(place(alloc, ra_len), ra_len), rb=(place(alloc, rb_len), rb_len),
                    w=(place(alloc, w_len), w_len), skip=False, tag=0))
    # the handshake ring
    wring = int(rng.choice([4, 5, 6]))
    q = 1 << (wring + 1)
    fits = [(k, cw) for k in (1, 2, 3) for cw in (1, 2) if k * k * cw * 32 <= 3 * q]
    ring_len = 4 * q + 16
    ring = (place(alloc, ring_len), ring_len)
    chunks = 0
    for i in range(n_ops):
        k, cw = fits[int(rng.integers(0, len(fits)))]
        ow = int(rng.integers(2, 5))
        tw = int(rng.integers(1, 9))
        th = int(rng.integers(1, 4 * dim // tw + 3))
        iw, ih = tw + k, th + k
        p = dict(mode=int(rng.integers(0, 2)), k=k, s2=0, pad=int(rng.integers(0, k)), cw=cw, ow=ow,
                 sb=int(rng.integers(0, 2)), relu=int(rng.integers(0, 2)), ring=0, wring=wring,
                 wsync=1, wcold=int(cold and i == 0), wfirst=chunks % 4, iw=iw, ih=ih, ox0=0, oy0=0,
                 tw=tw, th=th)
        ra_len, w_len = ih * iw * cw, tw * th * ow
        op = dict(cls="conv", p=p, ra=(place(alloc, ra_len), ra_len), rb=(ring[0], 4 * q + 4 * ow),
                  w=(place(alloc, w_len), w_len), skip=False, tag=(i + 1) % 8, base=chunks)
        chunks += -(-ow * k * k * cw * 32 // q)
        ops.append(op)
    stream = np.zeros((chunks * q, 64), np.uint8)
    for op in ops:
        is_int = op["p"]["mode"] & 1
        fill(rng, mem, op["ra"][0], op["ra"][1], "int8" if is_int else "f16")
        if "base" in op:
            words = op["p"]["ow"] * op["p"]["k"] ** 2 * op["p"]["cw"] * 32
            fill(rng, stream, op["base"] * q, words, "int8" if is_int else "f16")
            op["stream"] = stream[op["base"] * q:op["base"] * q + words]
        else:
            fill(rng, mem, op["rb"][0], op["rb"][1], "int8" if is_int else "f16")
            if op["p"]["sb"]:
                fill(rng, mem, op["rb"][0] + op["rb"][1] - 4 * op["p"]["ow"], 4 * op["p"]["ow"], "f32")
    preload = 0 if cold else 4
    if cold:
        # a slot read before its ring load lands would see NaN weights
        mem[ring[0]:ring[0] + 4 * q] = np.frombuffer(bytes([0x01, 0x7E]) * 32, np.uint8)
    for n in range(min(preload, chunks)):
        mem[ring[0] + n * q:ring[0] + (n + 1) * q] = stream[n * q:(n + 1) * q]
    fill(rng, mem, ring[0] + 4 * q, 16, "f32")
    return ops, (ring[0], q, preload), stream[preload * q:]


def make_case(seed, dim, kind, n_ops):
    rng = np.random.default_rng(seed)
    mem = np.zeros((MEM_WORDS, 64), np.uint8)
    ops = []
    alloc = [0]
    if kind in ("ring", "cold"):
        ops, ring, feed = ring_case(rng, mem, dim, n_ops, kind == "cold")
        return mem, ops, ring, feed
    if kind == "drain":
        return mem, drain_case(rng, mem, alloc), None, None
    if kind == "gemm1":
        # plain FP16 GEMMs of one K word, so every pass is one group and the drain sets the pace
        for i in range(n_ops):
            p = dict(mode=0, int8=0, sb=0, relu=0, kw=1, nw=2, m=1024)
            ra = (place(alloc, 1024), 1024)
            rb = (place(alloc, 64), 64)
            w = (place(alloc, 2048), 2048)
            fill(rng, mem, ra[0], ra[1], "f16")
            fill(rng, mem, rb[0], rb[1], "f16")
            ops.append(dict(cls="gemm", p=p, ra=ra, rb=rb, w=w, skip=False, tag=i))
        return mem, ops, None, None
    if kind == "perf":
        # one 32-channel output group of a 3x3 128 to 128 convolution, issued once per group
        p, ra_len, rb_len, w_len = conv_case(rng, dim, True)
        ra = (place(alloc, ra_len), ra_len)
        rb = (place(alloc, rb_len), rb_len)
        w = (place(alloc, w_len), w_len)
        fill(rng, mem, ra[0], ra_len, "f16")
        fill(rng, mem, rb[0], rb_len, "f16")
        fill(rng, mem, rb[0] + rb_len - 4, 4, "f32")
        return mem, [dict(cls="conv", p=p, ra=ra, rb=rb, w=w, skip=False, tag=i) for i in range(n_ops)], None, None
    for i in range(n_ops):
        big = False
        while True:
            cls = "conv" if (kind in ("conv", "deconv") or (kind == "mixed" and rng.integers(0, 2))) else "gemm"
            if kind == "edge":
                cls = "conv" if i % 2 else "gemm"
                if cls == "conv":
                    p, ra_len, rb_len, w_len = conv_case(rng, dim)
                    p.update(mode=1, k=7, s2=0, pad=3, cw=1, ow=1, ring=0, wring=0, tw=3, th=2,
                             iw=8, ih=8)
                    ra_len, rb_len = 8 * 8, 49 * 32 + (4 if p["sb"] else 0)
                    w_len = 6
                else:
                    p, ra_len, rb_len, w_len = gemm_case(rng, dim)
                    p.update(mode=int(rng.integers(0, 3)), int8=1, kw=16, nw=1, m=int(rng.integers(1, 20)))
                    mwd = (p["m"] + 31) // 32
                    ra_len = 32 * 16 * mwd if p["mode"] == 1 else p["m"] * 16
                    rb_len = 32 * 16 + (4 if p["sb"] else 0)
                    w_len = p["m"]
            elif cls == "conv":
                p, ra_len, rb_len, w_len = conv_case(rng, dim, big, kind == "deconv")
            elif kind == "attn":
                p, ra_len, rb_len, w_len = attn_case(rng, dim)
            else:
                p, ra_len, rb_len, w_len = gemm_case(rng, dim)
            if alloc[0] + ra_len + rb_len + w_len + 8 <= WORDS:
                break
            alloc = [0]
            mem[:] = 0
            ops = []
        is_int = (cls == "conv" and p["mode"] & 1) or (cls != "conv" and p["int8"])
        ra = (place(alloc, ra_len), ra_len)
        rb = (place(alloc, rb_len), rb_len)
        w = (place(alloc, w_len), w_len)
        int_kind = "int8edge" if kind == "edge" else "int8"
        fill(rng, mem, ra[0], ra_len, int_kind if is_int else "f16")
        fill(rng, mem, rb[0], rb_len, int_kind if is_int else "f16")
        if p["sb"]:
            n_sb = 4 * (p["ow"] if cls == "conv" else p["nw"])
            fill(rng, mem, rb[0] + rb_len - n_sb, n_sb, "f32")
        op = dict(cls=cls, p=p, ra=ra, rb=rb, w=w, skip=False, tag=i % 8)
        if kind == "fault" and i % 3 == 1:
            # shorten a range so that part of the operation falls outside it
            which = rng.integers(0, 3)
            if which == 0:
                op["ra"] = (ra[0], max(1, ra[1] // 2))
            elif which == 1:
                op["rb"] = (rb[0], max(1, rb[1] - 7))
            else:
                op["w"] = (w[0], max(1, w[1] // 2))
        if kind == "fault" and i % 3 == 2:
            if rng.integers(0, 2):
                op["skip"] = True
            else:
                op["illegal"] = True
                if cls == "conv":
                    p["wcold"] = 1  # without WSYNC
                else:
                    p["rsvd"] = 1
        ops.append(op)
    return mem, ops, None, None


def desc_of(op):
    if op["cls"] == "conv":
        return conv_desc(op["p"], op["ra"], op["rb"], op["w"])
    return gemm_desc(op["p"], op["ra"], op["rb"], op["w"])


def write_hex(path, mem):
    with open(path, "w") as f:
        for row in mem:
            f.write(row[::-1].tobytes().hex() + "\n")


def read_hex(path):
    rows = []
    with open(path) as f:
        for line in f:
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            rows.append(np.frombuffer(bytes.fromhex(line.rjust(128, "0")), np.uint8)[::-1])
    return np.array(rows, np.uint8)


def cmd_gen(args):
    os.makedirs(args.out, exist_ok=True)
    mem, ops, ring, feed = make_case(args.seed, args.dim, args.kind, args.ops)
    write_hex(os.path.join(args.out, "mem_in.hex"), mem)
    ring_file = os.path.join(args.out, "ring.txt")
    if os.path.exists(ring_file):
        os.remove(ring_file)
    if ring is not None:
        # the ring's words after the run depend on where the releases fell, so they are not compared
        write_hex(os.path.join(args.out, "ring_feed.hex"), feed)
        with open(ring_file, "w") as f:
            f.write("%d %d %d %d\n" % (ring[0], ring[1], len(feed) // ring[1], ring[2]))
    exp = mem.copy()
    faults = []
    for op in ops:
        faults.append(run_op(exp, op))
    write_hex(os.path.join(args.out, "mem_exp.hex"), exp)
    with open(os.path.join(args.out, "ops.hex"), "w") as f:
        for op in ops:
            word = (int(op["skip"]) << 259) | (op["tag"] << 256) | desc_of(op)
            f.write("%065x\n" % word)
    with open(os.path.join(args.out, "nops.txt"), "w") as f:
        f.write("%d\n" % len(ops))
    with open(os.path.join(args.out, "ret_exp.txt"), "w") as f:
        for op, fault in zip(ops, faults):
            f.write("%d %d\n" % (op["tag"], fault))
    return 0


def cmd_check(args):
    exp = read_hex(os.path.join(args.out, "mem_exp.hex"))
    got = read_hex(os.path.join(args.out, "mem_out.hex"))
    errors = 0
    with open(os.path.join(args.out, "ret_exp.txt")) as f:
        rexp = [tuple(map(int, line.split())) for line in f if line.strip()]
    with open(os.path.join(args.out, "ret.txt")) as f:
        rgot = [tuple(map(int, line.split())) for line in f if line.strip()]
    if args.aborted:
        rexp = rexp[1:]
    if rexp != rgot:
        print("retire mismatch: expected %s got %s" % (rexp, rgot))
        errors += 1
    skip_rows = set()
    if args.aborted:
        # the aborted operation's writes are unspecified
        ops_hex = open(os.path.join(args.out, "ops.hex")).read().split()
        d0 = int(ops_hex[0], 16)
        wb, wl = (d0 >> 68) & 0x1FFF, (d0 >> 81) & 0x1FFF
        skip_rows = set(range(wb, wb + wl))
    ring_file = os.path.join(args.out, "ring.txt")
    if os.path.exists(ring_file):
        base, q = map(int, open(ring_file).read().split()[:2])
        skip_rows |= set(range(base, base + 4 * q))
    bad = [r for r in np.nonzero((exp[:WORDS] != got[:WORDS]).any(axis=1))[0] if r not in skip_rows]
    if bad:
        errors += 1
        r = bad[0]
        print("%d words differ, first at %d" % (len(bad), r))
        print(" expected %s" % exp[r].view(np.uint16)[:8])
        print(" got      %s" % got[r].view(np.uint16)[:8])
    print("check: %s" % ("pass" if errors == 0 else "FAIL"))
    return 1 if errors else 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("cmd", choices=["gen", "check"])
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--dim", type=int, default=8)
    ap.add_argument("--kind", default="mixed")
    ap.add_argument("--ops", type=int, default=4)
    ap.add_argument("--aborted", action="store_true")
    args = ap.parse_args()
    sys.exit(cmd_gen(args) if args.cmd == "gen" else cmd_check(args))


if __name__ == "__main__":
    main()
