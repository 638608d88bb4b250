import numpy as np

from . import fp, isa, mxcases

# DRAIN TIES

DRAIN_PIXELS = (8, 4)
DRAIN_TIE_BIASES = [2.0 ** -30, 0.0, -(2.0 ** -30), 2.0 ** -26]
DRAIN_SCALE_STEPS = [-8, -7, -5, -3, -2, -1, 1, 2, 3, 4, 5, 6, 7, 8, 9, 11]


def _drain_design(rng):
    """1x1 CONV of 32 to 32 channels. Every pixel holds 256, 1 and (p + 1) 2^-15
    in its first three channels, so channels 0 to 19 sum an exact accumulator
    next to an FP16 rounding point. Channels 0 to 3 take 1 + (p + 1) 2^-15 with a
    scale of 1 and a bias far below the FP32 ulp, pixel 15 giving 1 + 2^-11.
    Channels 4 to 19 add 256, scale by 1 + j 2^-23 (or 1 - j 2^-24) and take
    256 off again, so the fused and the unfused drain round differently.
    Channels 20 to 31 have random weights, scales and biases."""
    pixels = DRAIN_PIXELS[0] * DRAIN_PIXELS[1]
    image = np.zeros((pixels, 32), dtype=np.float32)
    image[:, 0] = 256.0
    image[:, 1] = 1.0
    image[:, 2] = (np.arange(pixels) + 1) * 2.0 ** -15
    image[:, 3:] = rng.normal(0, 1, (pixels, 29))
    image = image.astype(np.float16)

    weights = np.zeros((32, 32), dtype=np.float32)  # (input, output)
    scale = np.ones(32, dtype=np.float64)
    bias = np.zeros(32, dtype=np.float64)
    weights[1:3, 0:20] = 1.0
    weights[0, 4:20] = 1.0
    bias[0:4] = DRAIN_TIE_BIASES
    for channel, step in zip(range(4, 20), DRAIN_SCALE_STEPS):
        scale[channel] = 1 + step * 2.0 ** -23 if step > 0 else 1 + step * 2.0 ** -24
        bias[channel] = -256.0
    weights[:, 20:] = rng.normal(0, 0.2, (32, 12))
    scale[20:] = rng.uniform(0.5, 1.5, 12)
    bias[20:] = rng.normal(0, 0.1, 12)
    return image, weights.astype(np.float16), scale.astype(np.float32), bias.astype(np.float32)


def _drain_check(image, weights, scale, bias):
    """The design must reach the tie of the written example and outputs where
    a fused and an unfused drain differ after the FP16 rounding."""
    acc = np.zeros((image.shape[0], weights.shape[1]), dtype=np.float32)
    for term in range(image.shape[1]):
        acc = acc + image[:, term:term + 1].astype(np.float32) * weights[term:term + 1, :].astype(np.float32)
    fused = fp.f16_bits(fp.to_f16(fp.fma(acc, scale[None, :], bias[None, :])))
    unfused = fp.f16_bits(fp.to_f16(fp.add(fp.mul(acc, scale[None, :]), bias[None, :])))
    assert float(acc[15, 0]) == 1 + 2.0 ** -11 and int(fused[15, 0]) == 0x3C00
    differ = int((fused != unfused).sum())
    assert differ >= 8, f"only {differ} outputs tell the fused drain from the unfused one"


def mx_drain(setup, case):
    p = setup.program
    space = mxcases.Space(setup)
    image, weights, scale, bias = _drain_design(setup.rng)
    _drain_check(image, weights, scale, bias)
    iw, ih = DRAIN_PIXELS
    ra, ra_len = space.load(image.reshape(ih, iw, 1, 32), "input map")
    blob = weights.reshape(1, 1, 32, 1, 32).view(np.uint16)
    tail = np.concatenate([scale, bias]).reshape(4, 16)
    raw = np.concatenate([np.frombuffer(blob.tobytes(), dtype=np.uint8),
                          np.frombuffer(tail.tobytes(), dtype=np.uint8)])
    rb, rb_len = space.load(raw, "weights, scale and bias")
    w_len = iw * ih
    w = space.take(w_len)
    slot = dict(inw=iw - 1, inh=ih - 1, ox0=0, oy0=0, otw=iw - 1, oth=ih - 1)
    p.op(isa.CONV, slot=slot, ra_base=ra, ra_len=ra_len, rb_base=rb, rb_len=rb_len, w_base=w, w_len=w_len,
         int8=0, ksize=1, pad=0, cinw=0, coutw=0, sb=1, relu=0, note="CONV drain ties")
    space.store(w, w_len, "output tile")
    p.fence(end=1)
    setup.place()


# INT8 DRAIN ABOVE 2^24

INT8_SIDE = 7
INT8_WORDS = 4
INT8_SCALE = 2.0 ** -10


def int8_tie_sums():
    """INT32 sums T = 127 S between 2^25 and 2^26 that lie one away from a
    multiple of 2^15 plus 2^14. Converted to FP32 (an ulp of 4) they round onto
    that point, which the scale 2^-10 turns into a tie of FP16, whereas the
    exact sum lies just off the tie. 2^15 is 2 and 2^14 is 1 modulo 127."""
    sums = []
    for offset in (1, -1):
        multiple = next(m for m in range(1024, 2048) if (2 * m + 1 + offset) % 127 == 0)
        total = multiple * 2 ** 15 + 2 ** 14 + offset
        assert total % 127 == 0
        sums.append(total)
    return sums + [-total for total in sums]


def mx_int8_drain(setup, case):
    """7x7 INT8 CONV of 256 to 32 channels with every activation 127 and a pad
    of 3, so the centre output sums every weight of its channel. Channels 0 to
    3 reach the sums of int8_tie_sums there, with a scale of 2^-10 and a bias
    of +0. The other channels have random extreme weights and scales near
    2^-13."""
    rng = setup.rng
    p = setup.program
    space = mxcases.Space(setup)
    side, words = INT8_SIDE, INT8_WORDS
    image = np.full((side, side, words, 64), 127, dtype=np.int8)
    ra, ra_len = space.load(image, "input map")
    shape = (side * side, words, 32, 1, 32, 2)
    weights = rng.choice(np.array([-128, -128, -127, 127], dtype=np.int8), size=shape)
    for channel, total in enumerate(int8_tie_sums()):
        target = total // 127
        count = np.prod(shape[:3]) * 2
        entries = np.zeros(count, dtype=np.int64)
        full = abs(target) // 127
        entries[:full] = 127
        entries[full] = abs(target) - 127 * full
        entries = np.sign(target) * rng.permutation(entries)
        weights[:, :, :, 0, channel, :] = entries.reshape(shape[:3] + (2,)).astype(np.int8)
        assert int(weights[:, :, :, 0, channel, :].astype(np.int64).sum()) * 127 == total
    scale = np.concatenate([np.full(4, INT8_SCALE), rng.uniform(2.0 ** -14, 2.0 ** -12, 28)])
    bias = np.concatenate([np.zeros(4), rng.normal(0, 0.1, 28)])
    tail = np.concatenate([scale, bias]).astype(np.float32).reshape(4, 16)
    raw = np.concatenate([np.frombuffer(weights.tobytes(), dtype=np.uint8),
                          np.frombuffer(tail.tobytes(), dtype=np.uint8)])
    rb, rb_len = space.load(raw, "weights, scale and bias")
    w_len = side * side
    w = space.take(w_len)
    slot = dict(inw=side - 1, inh=side - 1, ox0=0, oy0=0, otw=side - 1, oth=side - 1)
    p.op(isa.CONV, slot=slot, ra_base=ra, ra_len=ra_len, rb_base=rb, rb_len=rb_len, w_base=w, w_len=w_len,
         int8=1, ksize=side, pad=side // 2, cinw=words - 1, coutw=0, sb=1, relu=0, note="INT8 CONV drain")
    space.store(w, w_len, "output tile")
    p.fence(end=1)
    setup.place()


# PROBE STATISTICS AND PATHS

SPM_MARKERS = 0x10
SPM_FEATURES = 0x100
SPM_DEPTHS = 0x600
SPM_STATISTICS = 0x700
TAU_F = 0.5
TAU_D = 0.25
PATH_NAMES = ("L0", "L1", "Full")  # by the bit of PMASK
# probes, feature kind, depth kind, the path that the scenario must take
STATS_SCENARIOS = [
    (4, "varied", "equal", "L1"),
    (16, "varied", "equal", "L1"),
    (3, "varied", "equal", "L1"),
    (64, "varied", "equal", "L1"),
    (4, "equal", "varied", "L0"),
    (16, "equal", "varied", "L0"),
    (5, "equal", "varied", "L0"),
    (7, "equal", "equal", "L0"),
    (8, "varied", "varied", "Full"),
]


def _stats_inputs(rng, probes, words, features, depths):
    if features == "equal":
        pixel = rng.normal(0, 1, 32 * words).astype(np.float16)
        feature_values = np.tile(pixel, (probes, 1))
    else:
        feature_values = rng.normal(0, 1, (probes, 32 * words)).astype(np.float16)
    if depths == "equal":
        depth_values = np.full(probes, rng.uniform(0.5, 8.0), dtype=np.float32)
    else:
        depth_values = rng.uniform(1.0, 4.0, probes).astype(np.float32)
    return feature_values, depth_values


def stats_paths(setup, case):
    """Per tile, REDUCE writes the statistics of its probes and DECIDE takes
    the path from them. Marker stores predicated on each path show the path."""
    from . import progs

    rng = setup.rng
    r = setup.registers
    r.set("MAP_SIZE", (16 << 16) | 16)
    r.set("TILE", 2)
    r.set("TAU_F", TAU_F)
    r.set("TAU_D", TAU_D)
    p = setup.program
    source = progs.DATA_BASE
    out = progs.DATA_BASE + 0x10_0000
    markers = np.arange(3 * 32, dtype=np.float16).reshape(3, 32) + 1
    setup.memory.write(source, markers.tobytes(), track=False)
    setup.region(source, markers.nbytes, "path markers")
    progs.load(p, SPM_MARKERS, 3, source, 3 * 64, 3 * 64)
    setup.extra["scenarios"] = []
    for i, (probes, features, depths, path) in enumerate(STATS_SCENARIOS):
        words = 1 + i % 2
        feature_values, depth_values = _stats_inputs(rng, probes, words, features, depths)
        depth_words = np.zeros(16 * ((probes + 15) // 16), dtype=np.float32)
        depth_words[:probes] = depth_values
        address = source + 0x4000 * (i + 1)
        feature_base = SPM_FEATURES + 0x80 * i
        progs._load_words(setup, p, feature_base, probes * words, address, f"tile {i} probe features",
                          feature_values.reshape(-1))
        depth_base = SPM_DEPTHS + 4 * i
        progs._load_words(setup, p, depth_base, len(depth_words) // 16, address + 0x2000, f"tile {i} probe depths",
                          depth_words.view(np.float16))
        statistics = SPM_STATISTICS + i
        p.op(isa.REDUCE, ra_base=feature_base, ra_len=probes * words, rb_base=depth_base,
             rb_len=len(depth_words) // 16, w_base=statistics, w_len=1, func=4, cw=words - 1, npix=probes)
        p.op(isa.PATH_BEGIN, tx=i % 4, ty=i // 4)
        p.op(isa.PATH_DECIDE, ra_base=statistics, ra_len=1)
        slot_base = out + 0x400 * i
        for number in range(3):
            progs.store(p, SPM_MARKERS + number, 1, slot_base + 0x100 + 0x80 * number, 64, 64,
                        pmask=1 << number, stream=number)
        progs.store(p, statistics, 1, slot_base, 64, 64, stream=3)
        setup.checked.append((slot_base, 0x400))
        setup.region(slot_base, 0x400, f"tile {i} statistics and markers")
        setup.extra["scenarios"].append((slot_base, path))
    p.fence(end=1)
    setup.place()


# VECTOR REDUCTIONS ON RANDOM OPERANDS

def vec_fused(setup, case):
    """LayerNorm at one and four words a pixel, folded BatchNorm, the depth
    expectation and the tile statistics on random operands, every result
    stored."""
    from . import progs

    rng = setup.rng
    r = setup.registers
    r.set("EPSILON", float(np.float32(rng.uniform(1e-5, 1e-3))))
    r.set("INVD_BASE", float(np.float32(rng.uniform(0.1, 0.3))))
    r.set("INVD_STEP", float(np.float32(rng.uniform(0.001, 0.02))))
    p = setup.program
    source = progs.DATA_BASE
    out = progs.DATA_BASE + 0x10_0000

    # NORM on 16 pixels of one word and 8 pixels of four words
    next_out = 0
    for number, (words, pixels) in enumerate([(1, 16), (4, 8)]):
        base = 0x100 * number
        data = (rng.normal(0, 1, 32 * words * pixels) * rng.uniform(0.5, 20)
                + rng.normal(0, 4)).astype(np.float16)
        progs._load_words(setup, p, base, words * pixels, source + 0x1_0000 * number, f"norm input {number}", data)
        params = np.concatenate([rng.uniform(0.5, 1.5, 32 * words), rng.normal(0, 0.3, 32 * words)]).astype(np.float32)
        params_base = 0x1000 + 0x20 * number
        progs._load_words(setup, p, params_base, 4 * words, source + 0x1_0000 * number + 0x8000,
                          f"norm parameters {number}", params.view(np.float16))
        for mode in range(2):
            w_base = 0x400 + next_out
            p.op(isa.NORM, ra_base=base, ra_len=words * pixels, rb_base=params_base, rb_len=4 * words,
                 w_base=w_base, w_len=words * pixels, mode=mode, cw=words - 1, pix=pixels - 1)
            next_out += words * pixels

    # depth expectation over 16 pixels of 32 and of 128 probabilities
    for number, (words, pixels) in enumerate([(2, 16), (8, 16)]):
        base = 0x200 + 0x80 * number
        logits = rng.normal(0, 2, (pixels, 16 * words))
        probabilities = np.exp(logits) / np.exp(logits).sum(axis=1, keepdims=True)
        progs._load_words(setup, p, base, words * pixels, source + 0x4_0000 + 0x1_0000 * number,
                          f"probabilities {number}", probabilities.astype(np.float32).view(np.float16).reshape(-1))
        w_base = 0x400 + next_out
        p.op(isa.REDUCE, ra_base=base, ra_len=words * pixels, w_base=w_base, w_len=1, func=3, cw=words - 1,
             npix=pixels)
        next_out += 1

    # tile statistics of 20 and of 64 random probes
    for number, (probes, words) in enumerate([(20, 2), (64, 1)]):
        base = 0x300 + 0x40 * number
        feature_values = (rng.normal(0, 0.3, (probes, 32 * words)) + rng.normal(0, 2)).astype(np.float16)
        progs._load_words(setup, p, base, probes * words, source + 0x6_0000 + 0x1_0000 * number,
                          f"probe features {number}", feature_values.reshape(-1))
        depth_words = np.zeros(16 * ((probes + 15) // 16), dtype=np.float32)
        depth_words[:probes] = rng.uniform(1.0, 1.1, probes)
        depth_base = 0x3C0 + 4 * number
        progs._load_words(setup, p, depth_base, len(depth_words) // 16, source + 0x6_8000 + 0x1_0000 * number,
                          f"probe depths {number}", depth_words.view(np.float16))
        w_base = 0x400 + next_out
        p.op(isa.REDUCE, ra_base=base, ra_len=probes * words, rb_base=depth_base, rb_len=len(depth_words) // 16,
             w_base=w_base, w_len=1, func=4, cw=words - 1, npix=probes)
        next_out += 1
    progs._store_words(setup, p, 0x400, next_out, out, "results")
    p.fence(end=1)
    setup.place()
