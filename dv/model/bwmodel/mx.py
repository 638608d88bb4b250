import numpy as np

from . import fp, isa
from .machine import WORD, handler
from .spm import Reader, Writer

isa.CLASS_FIELDS[isa.CONV] = [
    ("int8", 102, 1), ("deconv", 103, 1), ("ksize", 104, 3), ("stride2", 107, 1), ("pad", 108, 2),
    ("cinw", 110, 3), ("coutw", 113, 3), ("sb", 116, 1), ("relu", 117, 1),
    ("ring", 118, 4), ("wring", 122, 4), ("wsync", 126, 1), ("wcold", 127, 1),
]
isa.SLOT_FIELDS[isa.CONV] = [
    ("inw", 72, 8), ("inh", 80, 8), ("ox0", 88, 8), ("oy0", 96, 8),
    ("otw", 104, 8), ("oth", 112, 8), ("wfirst", 120, 2), ("conv_xrsvd", 122, 6),
]
isa.CLASS_FIELDS[isa.GEMM] = [
    ("mode", 102, 2), ("int8", 104, 1), ("sb", 105, 1), ("relu", 106, 1),
    ("kw", 107, 4), ("nw", 111, 4), ("mm", 115, 12), ("gemm_rsvd", 127, 1),
]
isa.SLOT_FIELDS[isa.GEMM] = [
    ("ctx", 0, 1), ("heads", 1, 3), ("tail", 4, 6), ("astr", 10, 13), ("bstr", 23, 13),
    ("wstr", 36, 13), ("attn_rsvd", 49, 79),
]

PLAIN, A_TRANSPOSED, B_TRANSPOSED, ATTENTION = 0, 1, 2, 3


def _read_block(reader, words):
    """Raw bytes of a list of words, (len(words), 64), zero where suppressed."""
    return reader.block(np.asarray(words, dtype=np.int64).reshape(-1))


def sigma_bits(d):
    return int(fp.f32_bits(np.float32(1 / np.sqrt(np.float64(d)))))


def _drain(op, reader, acc, out_words, relu, sb, sigma=None):
    """acc: (pixels, 32 OW) float32. Returns FP16 outputs of the same shape."""
    if sigma is not None:
        acc = fp.mul(acc, fp.f32_from_bits(np.uint32(sigma)))
    if sb:
        rb_end = op.f.rb_base + op.f.rb_len
        scale_words = [rb_end - 4 * out_words + i for i in range(2 * out_words)]
        bias_words = [rb_end - 2 * out_words + i for i in range(2 * out_words)]
        scale = _read_block(reader, scale_words).view(np.float32).reshape(-1)
        bias = _read_block(reader, bias_words).view(np.float32).reshape(-1)
        acc = fp.fma(acc, scale[None, :], bias[None, :])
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


def _pair_lanes(raw, rows, words):
    """INT8 words of pair-index lanes, (rows, 64 words) bytes, to (2 rows, 32 words) values:
    lane j of row p holds element 2p in its low byte and 2p + 1 in its high byte."""
    values = raw.view(np.int8).reshape(rows, 32 * words, 2)
    return np.transpose(values, (0, 2, 1)).reshape(2 * rows, 32 * words)


def _write_rows(op, out, base, words, count=None):
    """FP16 outputs (rows, 32 words) to rows of words from base. Lanes at or
    beyond count in a row are not written."""
    writer = Writer(op.machine, op)
    bits = fp.f16_bits(out)
    for row in range(out.shape[0]):
        for g in range(words):
            lanes = None
            if count is not None and 32 * (g + 1) > count:
                lanes = range(max(0, count - 32 * g))
            writer.word(base + row * words + g, bits[row, 32 * g:32 * g + 32], lanes=lanes)


# CONV

def _conv_check(machine, op):
    f, s = op.f, op.slot
    if s is None or f.ksize == 0 or f.ring > 9 or f.wring > 8 or (f.wcold and not f.wsync) or s.conv_xrsvd:
        return False
    if f.deconv and (not f.stride2 or not 2 <= f.ksize <= 4):
        return False
    if s.wfirst and not f.wring:
        return False
    if f.wsync and (f.wring < 4 or f.deconv or 32 * f.ksize ** 2 * (f.cinw + 1) > 3 * ring_quarter(f.wring)):
        return False
    return True


def ring_quarter(wring):
    return 1 << (wring + 1)


def _conv_weights(op, reader, k, cw, ow):
    """Weight words as (tap, input word, pair, 32 OW) raw bytes."""
    f = op.f
    words, stream = [], []
    quarter = ring_quarter(f.wring)
    offset = op.slot.wfirst * quarter
    for t in range(k * k):
        for w in range(cw):
            for c in range(32):
                for g in range(ow):
                    if f.wring:
                        index = ((g * k * k + t) * cw + w) * 32 + c
                        words.append(f.rb_base + (index + offset) % (4 * quarter))
                        stream.append(index)
                    else:
                        words.append(f.rb_base + ((t * cw + w) * 32 + c) * ow + g)
    raw = _read_block(reader, words)
    if f.wsync:
        # Word L is word L mod Q of chunk N + L / Q, whatever the slot holds now.
        inside = reader.inside(np.asarray(words))
        for row, index in enumerate(stream):
            if inside[row]:
                chunk = op.ring_source(op.ring_first + index // quarter)
                raw[row] = chunk[WORD * (index % quarter):WORD * (index % quarter + 1)]
    return raw.reshape(k * k, cw, 32, ow * WORD)


# ARRAY CYCLES

ARRAY_SIZES = (8, 32)
GROUP_CYCLES = 128


def count_passes(machine, words, pixels, groups):
    """Array cycles of passes over output words of 32 channels and pixels in
    blocks of 4 DIM, each pass taking the given number of groups."""
    for dim in ARRAY_SIZES:
        passes = words * (32 // dim) * -(-pixels // (4 * dim))
        machine.counters[f"mx_active_dim{dim}"] += passes * groups * GROUP_CYCLES


def _count_conv(machine, f, s, k, cw, ow, tw, th):
    if not f.deconv:
        count_passes(machine, ow, tw * th, k * k * cw)
        return
    # one output row of one parity class at a time, with the taps of that class
    for v in range(th):
        big_y = s.oy0 + v
        for parity in (0, 1):
            pixels = sum(1 for u in range(tw) if (s.ox0 + u) % 2 == parity)
            taps = sum(1 for t in range(k * k)
                       if (parity + f.pad - t % k) % 2 == 0 and (big_y + f.pad - t // k) % 2 == 0)
            if pixels and taps:
                count_passes(machine, ow, pixels, taps * cw)


def _conv_terms(f, s, k, pixels):
    """Per pixel the list of (tap, x, y) terms in order."""
    stride, pad = (2 if f.stride2 else 1), f.pad
    out = []
    for u, v in pixels:
        big_x, big_y = s.ox0 + u, s.oy0 + v
        terms = []
        for t in range(k * k):
            ky, kx = divmod(t, k)
            if f.deconv:
                if (big_x + pad - kx) % 2 or (big_y + pad - ky) % 2:
                    continue
                terms.append((t, (big_x + pad - kx) // 2, (big_y + pad - ky) // 2))
            else:
                terms.append((t, stride * big_x + kx - pad, stride * big_y + ky - pad))
        out.append(terms)
    return out


def _conv_run(machine, op):
    if op.skip:
        return
    op.machine = machine
    f, s = op.f, op.slot
    k = f.ksize
    iw, ih, cw, ow = s.inw + 1, s.inh + 1, f.cinw + 1, f.coutw + 1
    tw, th = s.otw + 1, s.oth + 1
    _count_conv(machine, f, s, k, cw, ow, tw, th)
    acts = Reader(machine, op, "ra")
    weights = Reader(machine, op, "rb")
    raw_weights = _conv_weights(op, weights, k, cw, ow)
    if f.int8:
        pairs = raw_weights.reshape(k * k, cw, 32, ow * 32, 2).view(np.int8)
        tap_weights = np.stack([pairs[..., 0], pairs[..., 1]], axis=3).reshape(k * k, cw * 64, ow * 32)
    else:
        tap_weights = raw_weights.view(np.float16).reshape(k * k, cw * 32, ow * 32)

    pixels = [(u, v) for v in range(th) for u in range(tw)]
    terms = _conv_terms(f, s, k, pixels)
    acc = np.zeros((len(pixels), ow * 32), dtype=np.float32)
    # pixels with the same tap list accumulate together
    classes = {}
    for index, pixel_terms in enumerate(terms):
        classes.setdefault(tuple(t for t, x, y in pixel_terms), []).append(index)
    for taps, members in classes.items():
        raw_acts = np.zeros((len(members), len(taps), cw, WORD), dtype=np.uint8)
        for row, index in enumerate(members):
            for column, (t, x, y) in enumerate(terms[index]):
                if not (0 <= x < iw and 0 <= y < ih):
                    continue  # padding is not read
                slot = y % (1 << (f.ring - 1)) if f.ring else y
                base = f.ra_base + (slot * iw + x) * cw
                raw_acts[row, column] = acts.block(base + np.arange(cw))
        tap_list = list(taps)
        if f.int8:
            a = raw_acts.view(np.int8).reshape(len(members), -1)
            b = tap_weights[tap_list].reshape(-1, ow * 32)
            acc[members] = _accumulate_int8(a, b)
        else:
            a = raw_acts.view(np.float16).reshape(len(members), -1)
            b = tap_weights[tap_list].reshape(-1, ow * 32)
            acc[members] = _accumulate_f16(a, b)

    out = _drain(op, weights, acc, ow, f.relu, f.sb)
    _write_rows(op, out, f.w_base, ow)


handler(isa.CONV)((_conv_check, _conv_run))


# GEMM

def _gemm_check(machine, op):
    f = op.f
    if f.gemm_rsvd:
        return False
    if f.mode == ATTENTION:
        s = op.slot
        if s is None or s.attn_rsvd or (s.tail >= 32 and not f.int8):
            return False
    return True


def _operand_a(f, reader, base, m, kk, mode):
    kwd, mwd = f.kw + 1, (m + 31) // 32
    if mode == A_TRANSPOSED:
        rows = kk // 2 if f.int8 else kk
        raw = _read_block(reader, [base + row * mwd + w for row in range(rows) for w in range(mwd)])
        if f.int8:
            return _pair_lanes(raw, rows, mwd)[:, :m].T
        return raw.view(np.float16).reshape(kk, 32 * mwd)[:, :m].T
    raw = _read_block(reader, [base + row * kwd + w for row in range(m) for w in range(kwd)])
    return raw.view(np.int8 if f.int8 else np.float16).reshape(m, kk)


def _operand_b(f, reader, base, n, kk, mode):
    kwd, nwd = f.kw + 1, f.nw + 1
    if mode == B_TRANSPOSED:
        raw = _read_block(reader, [base + col * kwd + w for col in range(n) for w in range(kwd)])
        return raw.view(np.int8 if f.int8 else np.float16).reshape(n, kk).T
    rows = kk // 2 if f.int8 else kk
    raw = _read_block(reader, [base + row * nwd + w for row in range(rows) for w in range(nwd)])
    if f.int8:
        return _pair_lanes(raw, rows, nwd)[:, :n]
    return raw.view(np.float16).reshape(kk, 32 * nwd)[:, :n]


def _product(f, a, b):
    if f.int8:
        return _accumulate_int8(a, b)
    return _accumulate_f16(np.ascontiguousarray(a), np.ascontiguousarray(b))


def _gemm_run(machine, op):
    if op.skip:
        return
    op.machine = machine
    f = op.f
    kwd, nwd, m = f.kw + 1, f.nw + 1, f.mm + 1
    kk = (64 if f.int8 else 32) * kwd
    # Every head is its own sequence of passes over whole words. A TAIL is
    # taken to save no array cycles, because the specification counts groups.
    heads = op.slot.heads + 1 if f.mode == ATTENTION else 1
    for head in range(heads):
        count_passes(machine, nwd, m, kwd)
    a_reader = Reader(machine, op, "ra")
    b_reader = Reader(machine, op, "rb")
    if f.mode != ATTENTION:
        a = _operand_a(f, a_reader, f.ra_base, m, kk, f.mode)
        b = _operand_b(f, b_reader, f.rb_base, 32 * nwd, kk, f.mode)
        out = _drain(op, b_reader, _product(f, a, b), nwd, f.relu, f.sb)
        _write_rows(op, out, f.w_base, nwd)
        return

    s = op.slot
    tail = s.tail
    for head in range(s.heads + 1):
        a_base, b_base, w_base = f.ra_base + head * s.astr, f.rb_base + head * s.bstr, f.w_base + head * s.wstr
        if not s.ctx:
            # Keys past the sequence length are neither read nor written, and
            # an INT8 TAIL of 32 or more is taken as a full last word.
            length = min(32 * (nwd - 1) + tail, 32 * nwd) if tail else 32 * nwd
            a = _operand_a(f, a_reader, a_base, m, kk, PLAIN)
            b = _operand_b(f, b_reader, b_base, length, kk, B_TRANSPOSED)
            acc = np.zeros((m, 32 * nwd), dtype=np.float32)
            acc[:, :length] = _product(f, a, b)
            out = _drain(op, b_reader, acc, nwd, f.relu, f.sb, sigma=sigma_bits(kk))
            _write_rows(op, out, w_base, nwd, count=length)
        else:
            word = 64 if f.int8 else 32
            length = word * (kwd - 1) + tail if tail else word * kwd
            a = _operand_a(f, a_reader, a_base, m, kk, PLAIN)[:, :length]
            b = _operand_b(f, b_reader, b_base, 32 * nwd, kk, PLAIN)[:length]
            out = _drain(op, b_reader, _product(f, a, b), nwd, f.relu, f.sb)
            _write_rows(op, out, w_base, nwd)


handler(isa.GEMM)((_gemm_check, _gemm_run))
