import numpy as np

from . import isa

OUTPUT_OFFSET = 0x100_0000


class Space:
    """Scratchpad words handed out in order, and their system-memory images."""

    def __init__(self, setup, base=0):
        from . import progs

        self.progs = progs
        self.setup = setup
        self.next = base
        self.source = progs.DATA_BASE
        self.count = 0

    def take(self, words):
        base = self.next
        self.next += words
        assert self.next <= isa.SPM_WORDS, "scratchpad overflow"
        return base

    def load(self, data, label):
        raw = np.frombuffer(np.ascontiguousarray(data).tobytes(), dtype=np.uint8)
        words = (len(raw) + 63) // 64
        raw = np.concatenate([raw, np.zeros(64 * words - len(raw), dtype=np.uint8)])
        base = self.take(words)
        address = self.source + 0x10_0000 * self.count
        self.count += 1
        self.setup.memory.write(address, raw.tobytes(), track=False)
        self.setup.region(address, len(raw), label)
        # one 2D load covers at most 256 rows of 16 words
        for first in range(0, words, 4096):
            part = min(4096, words - first)
            rows = (part + 15) // 16
            if rows * 16 != part:
                self.setup.memory.write(address + 64 * (first + part), bytes(64 * (16 * rows - part)), track=False)
            self.progs.load(self.setup.program, base + first, 16 * rows, address + 64 * first, 1024 * rows, 1024,
                            rows, dy=16, sx=1, sy=16)
        return base, words

    def store(self, base, words, label):
        address = self.source + OUTPUT_OFFSET + 0x10_0000 * self.count
        self.count += 1
        self.progs._store_words(self.setup, self.setup.program, base, words, address, label)


def _int8(rng, shape, extreme=False):
    # mostly -128, so products share a sign and sums grow past 2^24
    if extreme:
        return rng.choice(np.array([-128, -128, -128, -127, 127], dtype=np.int8), size=shape)
    return rng.integers(-128, 128, size=shape, dtype=np.int8)


def _fp16(rng, shape, scale=1.0):
    return (rng.normal(0, scale, size=shape)).astype(np.float16)


def _scale_bias(rng, channels, scale=None):
    scales = rng.uniform(0.5, 1.5, channels) if scale is None else np.full(channels, scale)
    return np.concatenate([scales, rng.normal(0, 0.1, channels)]).astype(np.float32)


# CONV, DECONVOLUTION AND WEIGHT RING

def conv_weights(rng, k, cw, ow, int8, extreme=False):
    """Weight words in the plain order, (K^2, CW, 32, OW, 32 lanes) as raw 16-bit lanes."""
    shape = (k * k, cw, 32, ow, 32)
    if int8:
        return _int8(rng, shape + (2,), extreme).view(np.uint16).reshape(shape)
    return _fp16(rng, shape, 0.2).view(np.uint16)


def ring_order(weights, ring_words):
    """Weight words stored at (L mod R), L = ((g K^2 + t) CW + s) 32 + c."""
    taps, cw, pairs, ow, lanes = weights.shape
    image = np.zeros((ring_words, lanes), dtype=np.uint16)
    for g in range(ow):
        for t in range(taps):
            for s in range(cw):
                for c in range(pairs):
                    index = ((g * taps + t) * cw + s) * pairs + c
                    image[index % ring_words] = weights[t, s, c, g]
    return image


def mx_conv(setup, case):
    rng, p = setup.rng, setup.program
    space = Space(setup)
    k, pad, int8 = case["ksize"], case.get("pad", 0), case.get("int8", 0)
    deconv, wring = case.get("deconv", 0), case.get("wring", 0)
    iw, ih, cw, ow = case["iw"], case["ih"], case.get("cw", 1), case.get("ow", 1)
    sb, relu = case.get("sb", 0), case.get("relu", 0)
    extreme = case.get("extreme", False)
    stride2 = 1 if deconv else case.get("stride2", 0)
    out_w, out_h = (2 * iw, 2 * ih) if deconv else case.get("out", (iw, ih))
    ox0, oy0 = case.get("origin", (0, 0))
    tw, th = case.get("tile", (out_w - ox0, out_h - oy0))

    if int8:
        image = _int8(rng, (ih, iw, cw, 64), extreme)
    else:
        image = _fp16(rng, (ih, iw, cw, 32))
    ra, ra_len = space.load(image, "input map")
    weights = conv_weights(rng, k, cw, ow, int8, extreme)
    if case.get("wsync"):
        _conv_streamed(setup, case, space, image, weights, ra, ra_len)
        return
    blob = ring_order(weights, 1 << (wring + 3)) if wring else weights
    blob = np.frombuffer(blob.tobytes(), dtype=np.uint8)
    if sb:
        values = _scale_bias(rng, 32 * ow, case.get("scale"))
        tail = np.zeros((4 * ow, 16), dtype=np.float32)
        tail[:2 * ow] = values[:32 * ow].reshape(2 * ow, 16)
        tail[2 * ow:] = values[32 * ow:].reshape(2 * ow, 16)
        blob = np.concatenate([blob, np.frombuffer(tail.tobytes(), dtype=np.uint8)])
    rb, rb_len = space.load(blob, "weights")
    w_len = tw * th * ow
    w = space.take(w_len)
    slot = dict(inw=iw - 1, inh=ih - 1, ox0=ox0, oy0=oy0, otw=tw - 1, oth=th - 1)
    p.op(isa.CONV, slot=slot, ra_base=ra, ra_len=ra_len, rb_base=rb, rb_len=rb_len, w_base=w, w_len=w_len,
         int8=int8, deconv=deconv, ksize=k, stride2=stride2, pad=pad, cinw=cw - 1, coutw=ow - 1, sb=sb,
         relu=relu, wring=wring, note=case.get("note", "CONV"))
    space.store(w, w_len, "output tile")
    p.fence(end=1)
    setup.place()


def _ring_load(setup, slot_base, words, address, label):
    from . import progs

    rows = (words + 15) // 16
    slot = progs.dma_slot(address, 64 * words, 1023, rows - 1, 16)
    setup.program.op(isa.DMA_LOAD, slot=slot, w_base=slot_base, w_len=words, sx=1, sy=16, stream=2,
                     wsync=1, note=label)


def _conv_streamed(setup, case, space, image, weights, ra, ra_len):
    """CONVs with the weight ring handshake: chunks 0 to 3 are loaded first,
    every later chunk by a ring load while the CONVs run. The tile rows are
    split over case["convs"] CONVs, each reading the whole weight stream. With
    case["wcold"] the first CONV starts the ring empty and ring load j brings
    chunk j. With case["cut_at"] an instruction that ends the job goes in once
    that many ring loads are placed (-1 places it before the first CONV). It is
    an illegal opcode, or with case["cut_op"] "load" an ordinary DMA load,
    which only the ring rules make illegal."""
    from . import progs

    rng, p = setup.rng, setup.program
    k, pad, wring = case["ksize"], case.get("pad", 0), case["wring"]
    iw, ih, cw, ow = case["iw"], case["ih"], case.get("cw", 1), case.get("ow", 1)
    sb, relu, int8 = case.get("sb", 0), case.get("relu", 0), case.get("int8", 0)
    ring_words = 1 << (wring + 3)
    quarter = ring_words // 4
    stream = ring_order(weights, weights.size // 32)
    chunks = -(-len(stream) // quarter)
    padded = np.zeros((chunks * quarter, 32), dtype=np.uint16)
    padded[:len(stream)] = stream

    rb_len = ring_words + (4 * ow if sb else 0)
    rb = space.take(rb_len)
    source = progs.DATA_BASE + 0x80_0000
    setup.memory.write(source, padded.tobytes(), track=False)
    setup.region(source, padded.nbytes, "weight stream")
    cold = case.get("wcold", 0)
    preload = 0 if cold else 4
    first = min(preload, chunks) * quarter
    if first:
        progs.load(p, rb, first, source, 64 * first, 1024, first // 16, dy=16, sx=1, sy=16)
    if sb:
        values = _scale_bias(rng, 32 * ow, case.get("scale"))
        tail = np.zeros((4 * ow, 16), dtype=np.float32)
        tail[:2 * ow] = values[:32 * ow].reshape(2 * ow, 16)
        tail[2 * ow:] = values[32 * ow:].reshape(2 * ow, 16)
        address = source + 0x40_0000
        setup.memory.write(address, tail.tobytes(), track=False)
        setup.region(address, tail.nbytes, "scale and bias")
        progs.load(p, rb + ring_words, 4 * ow, address, tail.nbytes, tail.nbytes)

    w_len = iw * ih * ow
    w = space.take(w_len)
    convs = case.get("convs", 1)
    bounds = [ih * part // convs for part in range(convs + 1)]
    loads = 0
    cut_at = case.get("cut_at")
    spare = space.take(16) if case.get("cut_op") == "load" else None

    def cut(placed):
        nonlocal cut_at
        if cut_at is None or placed != cut_at:
            return
        cut_at = None
        if spare is None:
            p.raw(isa.put_bits(0, 0, 6, 0x07), "illegal opcode")
        else:
            progs.load(p, spare, 16, source, 1024, 1024)

    cut(-1)
    for part in range(convs):
        if part:
            cut(loads)
        oy0, th = bounds[part], bounds[part + 1] - bounds[part]
        slot = dict(inw=iw - 1, inh=ih - 1, ox0=0, oy0=oy0, otw=iw - 1, oth=th - 1, wfirst=(part * chunks) % 4)
        p.op(isa.CONV, slot=slot, ra_base=ra, ra_len=ra_len, rb_base=rb, rb_len=rb_len,
             w_base=w + oy0 * iw * ow, w_len=th * iw * ow, int8=int8, ksize=k, pad=pad, cinw=cw - 1,
             coutw=ow - 1, sb=sb, relu=relu, wring=wring, wsync=1, wcold=int(cold and part == 0),
             note=f"CONV ring part {part}")
        # ring load j brings chunk j + 4 of the stream (j when cold), which restarts at every CONV
        while loads + preload < (part + 1) * chunks:
            chunk = (loads + preload) % chunks
            words = min(quarter, len(stream) - chunk * quarter)
            cut(loads)
            _ring_load(setup, rb + (loads % 4) * quarter, words, source + 64 * quarter * chunk,
                       f"DMA_LOAD ring {loads}")
            loads += 1
    cut(loads)
    space.store(w, w_len, "output tile")
    p.fence(end=1)
    setup.place()


# GEMM IN EVERY LAYOUT

def gemm_layouts(a, b, int8):
    """Images of A (M x K) and B (K x N) in the plain and transposed layouts."""
    m, kk = a.shape
    n = b.shape[1]
    mwd = (m + 31) // 32
    if int8:
        pairs = kk // 2
        a_t = np.zeros((pairs, 32 * mwd, 2), dtype=np.int8)
        a_t[:, :m, 0], a_t[:, :m, 1] = a[:, 0::2].T, a[:, 1::2].T
        b_plain = np.stack([b[0::2], b[1::2]], axis=2)  # (pairs, N, 2)
        return a, a_t, b_plain, b.T.copy()
    a_t = np.zeros((kk, 32 * mwd), dtype=np.float16)
    a_t[:, :m] = a.T
    return a, a_t, b, b.T.copy()


def mx_gemm(setup, case):
    rng, p = setup.rng, setup.program
    space = Space(setup)
    int8 = case.get("int8", 0)
    m, kw, nw = case["m"], case["kw"], case["nw"]
    kk, n = (64 if int8 else 32) * kw, 32 * nw
    extreme = case.get("extreme", False)
    a = _int8(rng, (m, kk), extreme) if int8 else _fp16(rng, (m, kk))
    b = _int8(rng, (kk, n), extreme) if int8 else _fp16(rng, (kk, n), 0.2)
    plain_a, a_t, plain_b, b_t = gemm_layouts(a, b, int8)
    images = {"a0": space.load(plain_a, "A"), "a1": space.load(a_t, "A transposed"),
              "b0": space.load(plain_b, "B"), "b2": space.load(b_t, "B transposed")}
    for mode in case.get("modes", [0, 1, 2]):
        (ra, ra_len), (rb, rb_len) = images["a1" if mode == 1 else "a0"], images["b2" if mode == 2 else "b0"]
        w_len = m * nw
        w = space.take(w_len)
        p.op(isa.GEMM, ra_base=ra, ra_len=ra_len, rb_base=rb, rb_len=rb_len, w_base=w, w_len=w_len,
             mode=mode, int8=int8, kw=kw - 1, nw=nw - 1, mm=m - 1, note=f"GEMM mode {mode}")
        space.store(w, w_len, f"output mode {mode}")
    p.fence(end=1)
    setup.place()


# ATTENTION

def mx_attention(setup, case):
    """Scores S = Q K^T or context O = P V over several heads, with a sequence
    length that is not a multiple of 32 and a gap between heads."""
    rng, p = setup.rng, setup.program
    space = Space(setup)
    heads, d, length, m = case["heads"], case["d"], case["length"], case["m"]
    int8, ctx, gap = case.get("int8", 0), case.get("ctx", 0), case.get("gap", 1)
    word = 64 if int8 else 32
    if not ctx:
        kwd, nwd = d // word, (length + 31) // 32
        tail = length % 32
        q = [_int8(rng, (m, d)) if int8 else _fp16(rng, (m, d)) for _ in range(heads)]
        keys = [_int8(rng, (32 * nwd, d)) if int8 else _fp16(rng, (32 * nwd, d)) for _ in range(heads)]
        astr, bstr = m * kwd + gap, 32 * nwd * kwd + gap
        a_image = _stack(q, astr, int8)
        b_image = _stack(keys, bstr, int8)
    else:
        kwd, nwd = (length + word - 1) // word, d // 32
        tail = length % word
        probabilities = [_fp16(rng, (m, word * kwd), 0.1) if not int8 else _int8(rng, (m, word * kwd))
                         for _ in range(heads)]
        values = [_fp16(rng, (word * kwd, d)) if not int8 else _int8(rng, (word * kwd, d)) for _ in range(heads)]
        for head in range(heads):
            if not int8:
                # memory beyond the sequence length must not take part
                probabilities[head][:, length:] = np.nan
                values[head][length:] = np.inf
        values = [np.stack([v[0::2], v[1::2]], axis=2) if int8 else v for v in values]
        astr, bstr = m * kwd + gap, (word * kwd // (2 if int8 else 1)) * nwd + gap
        a_image = _stack(probabilities, astr, int8)
        b_image = _stack(values, bstr, int8)
    if case.get("sb", 0):
        values = _scale_bias(rng, 32 * nwd)
        tail_words = np.zeros((4 * nwd, 16), dtype=np.float32)
        tail_words[:2 * nwd] = values[:32 * nwd].reshape(2 * nwd, 16)
        tail_words[2 * nwd:] = values[32 * nwd:].reshape(2 * nwd, 16)
        b_image = np.concatenate([b_image, np.frombuffer(tail_words.tobytes(), dtype=np.uint8)])
    ra, ra_len = space.load(a_image, "A of every head")
    rb, rb_len = space.load(b_image, "B of every head")
    wstr = m * nwd + gap
    w_len = heads * wstr
    # lanes past the sequence and the gaps between heads are not written
    w, _ = space.load(_fp16(rng, (w_len, 32)), "output pattern")
    slot = dict(ctx=ctx, heads=heads - 1, tail=tail, astr=astr, bstr=bstr, wstr=wstr)
    p.op(isa.GEMM, slot=slot, ra_base=ra, ra_len=ra_len, rb_base=rb, rb_len=rb_len, w_base=w, w_len=w_len,
         mode=3, int8=int8, sb=case.get("sb", 0), kw=kwd - 1, nw=nwd - 1, mm=m - 1,
         note="GEMM context" if ctx else "GEMM scores")
    space.store(w, w_len, "outputs of every head")
    p.fence(end=1)
    setup.place()


def _stack(blocks, stride, int8):
    """Head blocks laid out stride words apart, as raw bytes."""
    out = np.zeros(64 * stride * len(blocks), dtype=np.uint8)
    for head, block in enumerate(blocks):
        raw = np.frombuffer(np.ascontiguousarray(block).tobytes(), dtype=np.uint8)
        assert len(raw) <= 64 * stride
        out[64 * stride * head:64 * stride * head + len(raw)] = raw
    return out
