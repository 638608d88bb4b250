import argparse
import os
import sys

import numpy as np
import softfloatpy as sf

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "common"))
sys.path.insert(0, os.path.join(HERE, "..", "mx"))

import fp_ref  # noqa: E402
from mx_ref import MEM_WORDS, Spm, WORDS, put, common, write_hex, read_hex  # noqa: E402

OPC_NORM = 0x03
OPC_ACT = 0x04
OPC_REDUCE = 0x05
FAULT_ILLEGAL = 1
QNAN32 = 0x7FC00000
NEG_INF = 0xFF800000


# FP32 ON BIT PATTERNS
def canon(bits):
    bits = np.asarray(bits, np.uint32)
    nan = ((bits & 0x7F800000) == 0x7F800000) & ((bits & 0x7FFFFF) != 0)
    return np.where(nan, np.uint32(QNAN32), bits).astype(np.uint32)


def f(bits):
    return np.asarray(bits, np.uint32).view(np.float32)


def add(a, b):
    with np.errstate(all="ignore"):
        return canon((f(a) + f(b)).astype(np.float32).view(np.uint32))


def sub(a, b):
    return add(a, np.asarray(b, np.uint32) ^ np.uint32(0x80000000))


def mul(a, b):
    with np.errstate(all="ignore"):
        return canon((f(a) * f(b)).astype(np.float32).view(np.uint32))


def _sf32(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def fma(a, b, c):
    """r32(a b + c) with one rounding, lane by lane, from softfloat."""
    a, b, c = np.broadcast_arrays(np.atleast_1d(np.asarray(a, np.uint32)), np.asarray(b, np.uint32),
                                  np.asarray(c, np.uint32))
    out = [int.from_bytes(sf.f32_mul_add(_sf32(x), _sf32(y), _sf32(z)).to_bytes(), "big")
           for x, y, z in zip(a.ravel(), b.ravel(), c.ravel())]
    return canon(np.array(out, np.uint32).reshape(a.shape))


def fn(func, a):
    a = np.atleast_1d(np.asarray(a, np.uint32))
    return np.array([func(int(x)) for x in a], np.uint32)


def fmax(a, b):
    a, b = int(a), int(b)
    if fp_ref.is_nan(a) or fp_ref.is_nan(b):
        return QNAN32

    def key(x):
        return -(x & 0x7FFFFFFF) - 1 if x >> 31 else x
    return b if key(b) > key(a) else a


def inv(n):
    return int(np.float32(1.0 / n).view(np.uint32))


def bcast(v, n=32):
    return np.full(n, v, np.uint32)


# REDUCTION ORDER
def lanes_then_tree(words, masks=None, lanes=32, op="add"):
    """words: list of arrays of `lanes` bit patterns; masks: per-word lane validity."""
    acc = [None] * 32
    for w, word in enumerate(words):
        for lane in range(lanes):
            if masks is not None and not masks[w][lane]:
                continue
            v = int(word[lane])
            if acc[lane] is None:
                acc[lane] = int(canon(v))
            elif op == "add":
                acc[lane] = int(add(acc[lane], v))
            else:
                acc[lane] = fmax(acc[lane], v)
    return tree(acc, op)


def lanes_then_tree_fused(a_words, b_words, masks=None, lanes=32):
    """R_L(a, b): each lane starts with its first rounded product and fuses the later ones."""
    acc = [None] * 32
    for w, (wa, wb) in enumerate(zip(a_words, b_words)):
        for lane in range(lanes):
            if masks is not None and not masks[w][lane]:
                continue
            x, y = int(wa[lane]), int(wb[lane])
            acc[lane] = int(mul(x, y)) if acc[lane] is None else int(fma(x, y, acc[lane])[0])
    return tree(acc)


def tree(acc, op="add"):
    acc = list(acc) + [None] * (32 - len(acc))
    for _ in range(5):
        nxt = []
        for i in range(16):
            a, b = acc[2 * i], acc[2 * i + 1]
            if a is None:
                nxt.append(b)
            elif b is None:
                nxt.append(a)
            else:
                nxt.append(int(add(a, b)) if op == "add" else fmax(a, b))
        acc = nxt + [None] * 16
    return 0 if acc[0] is None else acc[0]


# WORD ACCESS
def rd16(spm, rng, off):
    return spm.read(rng, off).view(np.float16).astype(np.float32).view(np.uint32)


def rd32(spm, rng, off):
    return spm.read(rng, off).view(np.uint32).copy()


def wr16(spm, rng, off, bits):
    with np.errstate(all="ignore"):
        h = f(bits).astype(np.float16).view(np.uint16)
    nan = ((bits & 0x7F800000) == 0x7F800000) & ((bits & 0x7FFFFF) != 0)
    h = np.where(nan, np.uint16(0x7E00), h).astype(np.uint16)
    spm.write(rng, off, h.view(np.uint8), np.ones(64, bool))


def wr32(spm, rng, off, bits, lanes=None):
    data = np.asarray(bits, np.uint32).astype(np.uint32).view(np.uint8)
    strb = np.ones(64, bool)
    if lanes is not None:
        strb = np.repeat(np.array(lanes, bool), 4)
    spm.write(rng, off, data, strb)


def relu(bits):
    bits = canon(bits)
    nan = bits == QNAN32
    return np.where((bits >> 31).astype(bool) & ~nan, np.uint32(0), bits).astype(np.uint32)


def sigmoid(bits):
    return fn(fp_ref.recip, add(bcast(fp_ref.ONE32, len(bits)), fn(fp_ref.exp, bits ^ np.uint32(0x80000000))))


def gelu(bits):
    return mul(bits, sigmoid(mul(bits, bcast(fp_ref.GELU_SCALE, len(bits)))))


# CLASSES
def run_norm(spm, op, job):
    p = op["p"]
    cw, npix = p["cw"], p["pix"]
    c = 32 * cw
    ra, rb, w = op["ra"], op["rb"], op["w"]
    gam = [np.concatenate([rd32(spm, rb, 2 * s), rd32(spm, rb, 2 * s + 1)]) for s in range(cw)]
    bet = [np.concatenate([rd32(spm, rb, 2 * cw + 2 * s), rd32(spm, rb, 2 * cw + 2 * s + 1)]) for s in range(cw)]
    for pix in range(npix):
        x = [rd16(spm, ra, pix * cw + s) for s in range(cw)]
        if p["mode"] == 1:
            for s in range(cw):
                wr16(spm, w, pix * cw + s, fma(x[s], gam[s], bet[s]))
            continue
        mu = int(mul(lanes_then_tree(x), inv(c)))
        d = [sub(xs, bcast(mu)) for xs in x]
        q = lanes_then_tree_fused(d, d)
        r = fp_ref.rsqrt(int(fma(q, inv(c), job["eps"])[0]))
        for s in range(cw):
            y = fma(mul(d[s], bcast(r)), gam[s], bet[s])
            wr16(spm, w, pix * cw + s, y)


def run_act(spm, op):
    p = op["p"]
    func, cw, npix = p["func"], p["cw"], p["pix"]
    ra, w = op["ra"], op["w"]
    if func == 3:
        for pix in range(npix):
            s_words = [rd32(spm, ra, pix * cw + s)[:16] for s in range(cw)]
            if p["neg"]:
                s_words = [sw ^ np.uint32(0x80000000) for sw in s_words]
            m = lanes_then_tree(s_words, lanes=16, op="max")
            e = [fn(fp_ref.exp, sub(sw, bcast(m, 16))) for sw in s_words]
            total = lanes_then_tree(e, lanes=16)
            r = fp_ref.recip(total)
            for s in range(cw):
                prob = mul(e[s], bcast(r, 16))
                if m == NEG_INF:
                    prob = np.zeros(16, np.uint32)
                wr32(spm, w, pix * cw + s, prob)
        return
    for i in range(npix * cw):
        x = rd32(spm, ra, i)[:16] if p["f32"] else rd16(spm, ra, i)
        y = {0: relu, 1: gelu, 2: sigmoid}[func](x)
        if p["f32"]:
            wr32(spm, w, i, y)
        else:
            wr16(spm, w, i, y)


def run_reduce(spm, op, job, commits, seq0):
    p = op["p"]
    func, cw = p["func"], p["cw"]
    ra, rb, w = op["ra"], op["rb"], op["w"]
    if func == 3:
        npix = op["npix"]
        d = 16 * cw
        dk = []
        for k in range(d):
            t = fma(int(np.float32(k).view(np.uint32)), job["step"], job["base"])
            dk.append(fp_ref.recip(int(t[0])))
        dk = np.array(dk, np.uint32)
        out = np.zeros(16, np.uint32)
        lanes = [False] * 16
        for pix in range(npix):
            prob = [rd32(spm, ra, pix * cw + s)[:16] for s in range(cw)]
            depth = lanes_then_tree_fused(prob, [dk[16 * s:16 * s + 16] for s in range(cw)], lanes=16)
            out[pix % 16] = depth
            lanes[pix % 16] = True
            if pix % 16 == 15 or pix == npix - 1:
                wr32(spm, w, pix // 16, out, lanes)
                lanes = [False] * 16
            if op["seqf"]:
                commits.append((seq0 + pix, depth, 0))
        return
    if func == 4:
        npix = op["npix"]
        c = 32 * cw
        t_acc = [None] * 32
        for s in range(cw):
            x = [rd16(spm, ra, pix * cw + s) for pix in range(npix)]
            a = x[0].copy()
            for xp in x[1:]:
                a = add(a, xp)
            mean = mul(a, bcast(inv(npix)))
            for xp in x:
                dv = sub(xp, mean)
                first = mul(dv, dv)
                for lane in range(32):
                    if t_acc[lane] is None:
                        t_acc[lane] = int(first[lane])
                    else:
                        t_acc[lane] = int(fma(dv[lane], dv[lane], t_acc[lane])[0])
        var = int(mul(mul(tree(t_acc), inv(npix)), inv(c)))
        nw = (npix + 15) // 16
        dwords = [rd32(spm, rb, i) for i in range(nw)]
        masks = [[16 * i + lane < npix for lane in range(32)] for i in range(nw)]
        dmean = int(mul(lanes_then_tree(dwords, masks, lanes=16), inv(npix)))
        e = [sub(dw, bcast(dmean, 16)) for dw in dwords]
        vv = int(mul(lanes_then_tree_fused(e, e, masks, lanes=16), inv(npix)))
        std = 0 if (vv & 0x7FFFFFFF) == 0 else int(mul(vv, fp_ref.rsqrt(vv)))
        word = np.zeros(16, np.uint32)
        word[0], word[1], word[2] = var, dmean, std
        wr32(spm, w, 0, word)
        return
    npix = p["pix"]
    c = 32 * cw
    if p["axis"] == 0:
        out = np.zeros(16, np.uint32)
        lanes = [False] * 16
        for pix in range(npix):
            x = [rd16(spm, ra, pix * cw + s) for s in range(cw)]
            v = lanes_then_tree(x, op="max" if func == 1 else "add")
            if func == 2:
                v = int(mul(v, inv(c)))
            out[pix % 16] = v
            lanes[pix % 16] = True
            if pix % 16 == 15 or pix == npix - 1:
                wr32(spm, w, pix // 16, out, lanes)
                lanes = [False] * 16
        return
    for s in range(cw):
        x = [rd16(spm, ra, pix * cw + s) for pix in range(npix)]
        a = canon(x[0])
        for xp in x[1:]:
            a = add(a, xp) if func != 1 else np.array([fmax(u, v) for u, v in zip(a, xp)], np.uint32)
        if func == 2:
            a = mul(a, bcast(inv(npix)))
        wr32(spm, w, 2 * s, a[:16])
        wr32(spm, w, 2 * s + 1, a[16:])


def run_op(mem, op, job, commits, seq):
    if op.get("illegal"):
        return FAULT_ILLEGAL
    if op["skip"]:
        if op["cls"] == "reduce" and op["seqf"]:
            for i in range(op["npix"]):
                commits.append((seq + i, 0, 1))
        return 0
    spm = Spm(mem)
    if op["cls"] == "norm":
        run_norm(spm, op, job)
    elif op["cls"] == "act":
        run_act(spm, op)
    else:
        run_reduce(spm, op, job, commits, seq)
    return spm.fault


# DESCRIPTORS
def desc_of(op):
    p = op["p"]
    if op["cls"] == "norm":
        d = common(OPC_NORM, op["ra"], op["rb"], op["w"])
        d = put(d, 102, 1, p["mode"])
        d = put(d, 103, 3, p["cw"] - 1)
        d = put(d, 106, 12, p["pix"] - 1)
        d = put(d, 118, 10, p.get("rsvd", 0))
    elif op["cls"] == "act":
        d = common(OPC_ACT, op["ra"], op["rb"], op["w"])
        d = put(d, 102, 3, p["func"])
        d = put(d, 105, 1, p["f32"])
        d = put(d, 106, 1, p["neg"])
        d = put(d, 107, 4, p["cw"] - 1)
        d = put(d, 111, 12, p["pix"] - 1)
    else:
        d = common(OPC_REDUCE, op["ra"], op["rb"], op["w"])
        d = put(d, 102, 3, p["func"])
        d = put(d, 105, 1, p.get("axis", 0))
        d = put(d, 106, 4, p["cw"] - 1)
        d = put(d, 110, 12, p.get("pix", 1) - 1)
    d = put(d, 94, 7, op.get("npix", 0))
    d = put(d, 101, 1, int(op.get("seqf", False)))
    return d


# CASE GENERATION
def f16_words(rng, n, scale=1.0, special=False):
    v = (rng.standard_normal((n, 32)) * scale).astype(np.float16)
    if special:
        v.flat[rng.integers(0, v.size, 3)] = np.float16(0.0)
        v.flat[rng.integers(0, v.size, 1)] = -np.float16(0.0)
    return v.view(np.uint8).reshape(n, 64)


def f32_words(rng, n, scale=1.0):
    return (rng.standard_normal((n, 16)) * scale).astype(np.float32).view(np.uint8).reshape(n, 64)


def gen_op(rng, cls, alloc, mem):
    def place(length):
        base = alloc[0]
        alloc[0] += length
        return (base, length)
    op = dict(cls=cls, skip=False, seqf=False)
    if cls == "norm":
        cw, pix = int(rng.integers(1, 4)), int(rng.integers(1, 6))
        p = dict(mode=int(rng.integers(0, 2)), cw=cw, pix=pix)
        op["ra"] = place(cw * pix)
        op["rb"] = place(4 * cw)
        op["w"] = place(cw * pix)
        mem[op["ra"][0]:op["ra"][0] + cw * pix] = f16_words(rng, cw * pix, 2.0)
        mem[op["rb"][0]:op["rb"][0] + 4 * cw] = f32_words(rng, 4 * cw)
    elif cls == "act":
        func = int(rng.integers(0, 4))
        f32 = int(rng.integers(0, 2)) if func != 3 else 1
        cw = int(rng.integers(1, 5))
        pix = int(rng.integers(1, 5))
        p = dict(func=func, f32=f32, neg=int(rng.integers(0, 2)) if func == 3 else 0, cw=cw, pix=pix)
        op["ra"] = place(cw * pix)
        op["rb"] = (0, 0)
        op["w"] = place(cw * pix)
        if f32:
            words = f32_words(rng, cw * pix, 4.0)
            if func == 3:
                vals = words.view(np.uint32)
                for pixel in range(pix):
                    # out-of-window hypotheses, and now and then a pixel with none in window
                    start = int(rng.integers(0, 16 * cw))
                    span = int(rng.integers(1, 16 * cw + 1))
                    for k in range(16 * cw):
                        if not (start <= k < start + span) or rng.integers(0, 12) == 0:
                            vals[pixel * cw + k // 16, k % 16] = 0x7F800000 if p["neg"] else NEG_INF
            mem[op["ra"][0]:op["ra"][0] + cw * pix] = words
        else:
            mem[op["ra"][0]:op["ra"][0] + cw * pix] = f16_words(rng, cw * pix, 4.0, special=True)
    else:
        func = int(rng.integers(0, 5))
        p = dict(func=func)
        if func <= 2:
            cw, pix = int(rng.integers(1, 4)), int(rng.integers(1, 40))
            p.update(cw=cw, pix=pix, axis=int(rng.integers(0, 2)))
            op["ra"] = place(cw * pix)
            op["rb"] = (0, 0)
            op["w"] = place(2 * cw if p["axis"] else (pix + 15) // 16)
            mem[op["ra"][0]:op["ra"][0] + cw * pix] = f16_words(rng, cw * pix, 2.0, special=True)
        elif func == 3:
            cw, npix = int(rng.integers(1, 5)), int(rng.integers(1, 40))
            p.update(cw=cw)
            op["npix"] = npix
            op["seqf"] = bool(rng.integers(0, 2))
            op["ra"] = place(cw * npix)
            op["rb"] = (0, 0)
            op["w"] = place((npix + 15) // 16)
            probs = rng.random((npix, 16 * cw)).astype(np.float32)
            probs /= probs.sum(axis=1, keepdims=True)
            mem[op["ra"][0]:op["ra"][0] + cw * npix] = probs.reshape(npix * cw, 16).view(np.uint8)
        else:
            cw, npix = int(rng.integers(1, 4)), int(rng.integers(1, 30))
            p.update(cw=cw)
            op["npix"] = npix
            op["ra"] = place(cw * npix)
            op["rb"] = place((npix + 15) // 16)
            op["w"] = place(1)
            mem[op["ra"][0]:op["ra"][0] + cw * npix] = f16_words(rng, cw * npix, 1.0)
            dep = (rng.random(16 * op["rb"][1]) * 4 + 1).astype(np.float32)
            if rng.integers(0, 4) == 0:
                dep[:] = np.float32(2.5)  # flat depths give a zero deviation
            mem[op["rb"][0]:op["rb"][0] + op["rb"][1]] = dep.view(np.uint8).reshape(-1, 64)
    op["p"] = p
    return op


def perf_ops(rng, alloc, mem):
    """A ReLU to start from, softmax with expectation at D = 128 and 256, and LayerNorm."""
    def place(length):
        base = alloc[0]
        alloc[0] += length
        return (base, length)

    ops = []
    warm = dict(cls="act", skip=False, seqf=False, p=dict(func=0, f32=0, neg=0, cw=1, pix=1))
    warm["ra"], warm["rb"], warm["w"] = place(1), (0, 0), place(1)
    mem[warm["ra"][0]:warm["ra"][0] + 1] = f16_words(rng, 1)
    ops.append(warm)
    for cw in (8, 16):
        soft = dict(cls="act", skip=False, seqf=False, p=dict(func=3, f32=1, neg=0, cw=cw, pix=64))
        soft["ra"], soft["rb"], soft["w"] = place(cw * 64), (0, 0), place(cw * 64)
        words = f32_words(rng, cw * 64, 4.0)
        vals = words.view(np.uint32)
        for pixel in range(64):
            start = int(rng.integers(0, 16 * cw))
            for k in range(start, min(16 * cw, start + 8)):
                vals[pixel * cw + k // 16, k % 16] = NEG_INF
        mem[soft["ra"][0]:soft["ra"][0] + cw * 64] = words
        ops.append(soft)
        expect = dict(cls="reduce", skip=False, seqf=True, npix=64, p=dict(func=3, cw=cw))
        expect["ra"], expect["rb"], expect["w"] = soft["w"], (0, 0), place(4)
        ops.append(expect)
    norm = dict(cls="norm", skip=False, seqf=False, p=dict(mode=0, cw=8, pix=64))
    norm["ra"], norm["rb"], norm["w"] = place(8 * 64), place(32), place(8 * 64)
    mem[norm["ra"][0]:norm["ra"][0] + 8 * 64] = f16_words(rng, 8 * 64, 2.0)
    mem[norm["rb"][0]:norm["rb"][0] + 32] = f32_words(rng, 32)
    ops.append(norm)
    return ops


def inverse_ops(rng, alloc, mem, first):
    """Means over 1 to 256 pixels, 64 per case, so that every entry of the 1/n table is read."""
    src = (alloc[0], 256)
    alloc[0] += 256
    mem[src[0]:src[0] + 256] = f16_words(rng, 256, 2.0)
    ops = []
    for n in range(first, first + 64):
        op = dict(cls="reduce", skip=False, seqf=False, p=dict(func=2, cw=1, pix=n, axis=1))
        op["ra"], op["rb"], op["w"] = (src[0], n), (0, 0), (alloc[0], 2)
        alloc[0] += 2
        ops.append(op)
    return ops


def fused_ops(rng, alloc, mem):
    """LayerNorm over pixels whose channels are all equal (a variance of zero or a few ulp), folded
    BatchNorm, and the sums of products of the expectation and the statistics on random operands."""
    def place(length):
        base = alloc[0]
        alloc[0] += length
        return (base, length)

    ops = []
    for cw, pix in ((3, 4), (1, 3), (2, 2)):
        op = dict(cls="norm", skip=False, seqf=False, p=dict(mode=0, cw=cw, pix=pix))
        op["ra"], op["rb"], op["w"] = place(cw * pix), place(4 * cw), place(cw * pix)
        vals = np.repeat(rng.standard_normal(pix) * 3, 32 * cw).astype(np.float16).reshape(cw * pix, 32)
        mem[op["ra"][0]:op["ra"][0] + cw * pix] = vals.view(np.uint8).reshape(cw * pix, 64)
        mem[op["rb"][0]:op["rb"][0] + 4 * cw] = f32_words(rng, 4 * cw)
        ops.append(op)
    for cls_func in (3, 4, 3, 4):
        op = gen_op(rng, "reduce", alloc, mem)
        while op["p"]["func"] != cls_func:
            op = gen_op(rng, "reduce", alloc, mem)
        ops.append(op)
    op = dict(cls="norm", skip=False, seqf=False, p=dict(mode=1, cw=2, pix=3))
    op["ra"], op["rb"], op["w"] = place(6), place(8), place(6)
    mem[op["ra"][0]:op["ra"][0] + 6] = f16_words(rng, 6, 8.0)
    mem[op["rb"][0]:op["rb"][0] + 8] = f32_words(rng, 8, 4.0)
    ops.append(op)
    return ops


def make_case(seed, kind, n_ops):
    rng = np.random.default_rng(seed)
    mem = np.zeros((MEM_WORDS, 64), np.uint8)
    alloc = [0]
    ops = []
    if kind in ("perf", "inverse", "fused"):
        if kind == "perf":
            ops = perf_ops(rng, alloc, mem)
        elif kind == "fused":
            ops = fused_ops(rng, alloc, mem)
        else:
            ops = inverse_ops(rng, alloc, mem, 1 + 64 * (seed % 4))
        n_ops = 0
        for i, op in enumerate(ops):
            op["tag"] = i % 8
    classes = {"norm": ["norm"], "act": ["act"], "reduce": ["reduce"]}.get(kind, ["norm", "act", "reduce"])
    for i in range(n_ops):
        op = gen_op(rng, classes[int(rng.integers(0, len(classes)))], alloc, mem)
        op["tag"] = i % 8
        if kind == "fault" and i % 3 == 1:
            rng_name = ["ra", "w"][int(rng.integers(0, 2))]
            base, length = op[rng_name]
            op[rng_name] = (base, max(1, length - 1)) if length > 1 else (base, 1)
        if kind == "fault" and i % 3 == 2:
            if rng.integers(0, 2):
                op["skip"] = True
            else:
                op["illegal"] = True
                op["p"]["rsvd"] = 1 if op["cls"] == "norm" else 0
                if op["cls"] != "norm":
                    op["p"]["func"] = 7 if op["cls"] == "reduce" else 5
        ops.append(op)
    assert alloc[0] <= WORDS
    job = dict(base=int(np.float32(0.05).view(np.uint32)), step=int(np.float32(0.013).view(np.uint32)),
               eps=int(np.float32(1e-5).view(np.uint32)))
    return mem, ops, job


def cmd_gen(args):
    os.makedirs(args.out, exist_ok=True)
    mem, ops, job = make_case(args.seed, args.kind, args.ops)
    write_hex(os.path.join(args.out, "mem_in.hex"), mem)
    exp = mem.copy()
    commits = []
    seq = 100 + args.seed
    rets = []
    with open(os.path.join(args.out, "ops.hex"), "w") as fo:
        for op in ops:
            rets.append((op["tag"], run_op(exp, op, job, commits, seq)))
            word = (seq << 260) | (int(op["skip"]) << 259) | (op["tag"] << 256) | desc_of(op)
            fo.write("%070x\n" % word)
            if op["cls"] == "reduce" and op["seqf"]:
                seq += op["npix"]
    write_hex(os.path.join(args.out, "mem_exp.hex"), exp)
    with open(os.path.join(args.out, "nops.txt"), "w") as fo:
        fo.write("%d\n" % len(ops))
    with open(os.path.join(args.out, "job.txt"), "w") as fo:
        fo.write("%08x %08x %08x\n" % (job["base"], job["step"], job["eps"]))
    with open(os.path.join(args.out, "ret_exp.txt"), "w") as fo:
        for t, flt in rets:
            fo.write("%d %d\n" % (t, flt))
    with open(os.path.join(args.out, "commit_exp.txt"), "w") as fo:
        for s, dep, null in commits:
            fo.write("%d %08x %d\n" % (s, dep if not null else 0, null))
    return 0


def cmd_check(args):
    errors = 0
    exp = read_hex(os.path.join(args.out, "mem_exp.hex"))
    got = read_hex(os.path.join(args.out, "mem_out.hex"))

    def lines(name):
        with open(os.path.join(args.out, name)) as fi:
            return [line.split() for line in fi if line.strip()]
    rexp, rgot = lines("ret_exp.txt"), lines("ret.txt")
    if args.aborted:
        rexp = rexp[1:]
    if rexp != rgot:
        print("retire mismatch: expected %s got %s" % (rexp, rgot))
        errors += 1
    cexp = [(int(a), int(b, 16), int(c)) for a, b, c in lines("commit_exp.txt")]
    cgot = [(int(a), int(b, 16), int(c)) for a, b, c in lines("commit.txt")]
    cgot = [(a, 0 if c else b, c) for a, b, c in cgot]
    if not args.aborted and cexp != cgot:
        print("commit mismatch: expected %s got %s" % (cexp[:6], cgot[:6]))
        errors += 1
    skip_rows = set()
    if args.aborted:
        d0 = int(open(os.path.join(args.out, "ops.hex")).read().split()[0], 16)
        wb, wl = (d0 >> 68) & 0x1FFF, (d0 >> 81) & 0x1FFF
        skip_rows = set(range(wb, wb + wl))
    bad = [r for r in np.nonzero((exp[:WORDS] != got[:WORDS]).any(axis=1))[0] if r not in skip_rows]
    if bad:
        errors += 1
        r = bad[0]
        print("%d words differ, first at %d" % (len(bad), r))
        print(" expected %s" % [hex(x) for x in exp[r].view(np.uint32)[:8]])
        print(" got      %s" % [hex(x) for x in got[r].view(np.uint32)[:8]])
    print("check: %s" % ("pass" if errors == 0 else "FAIL"))
    return 1 if errors else 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("cmd", choices=["gen", "check"])
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--kind", default="mixed")
    ap.add_argument("--ops", type=int, default=6)
    ap.add_argument("--aborted", action="store_true")
    args = ap.parse_args()
    sys.exit(cmd_gen(args) if args.cmd == "gen" else cmd_check(args))


if __name__ == "__main__":
    main()
