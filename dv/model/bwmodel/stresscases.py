import numpy as np

from . import isa, scene
from .path import Tile

STRESS_SOURCE = 0x12_5000_0000
STRESS_RESULT = 0x12_6000_0000
STRESS_RECORDS = 0x05_4000_0000


class Memory:
    """System-memory images and results, each in a 64 KB block of its own."""

    def __init__(self, setup, source=STRESS_SOURCE, result=STRESS_RESULT):
        self.setup = setup
        self.source = source
        self.result = result

    def image(self, data, label, skew=0):
        address = self.source + skew
        self.source += 0x1_0000
        self.setup.memory.write(address, data, track=False)
        self.setup.region(address, len(data), label)
        return address

    def output(self, length, label):
        address = self.result
        self.result += 0x1_0000
        self.setup.region(address, length, label)
        return address


class Banked:
    """Scratchpad words handed out in order. Each range starts at OFFSET words past a
    32-word boundary, so that ranges with the same offset walk the same feature banks
    in step."""

    def __init__(self, start, end):
        self.next = start
        self.end = end

    def take(self, words, offset=0):
        base = (self.next + 31) // 32 * 32 + offset
        self.next = base + words
        assert self.next <= self.end, "scratchpad region overflow"
        return base


def _put(setup, memory, spm, data, label, stream=0, skew=0):
    """Whole words of data from system memory into the scratchpad."""
    from . import progs

    raw = np.frombuffer(np.ascontiguousarray(data).tobytes(), dtype=np.uint8)
    words = (len(raw) + 63) // 64
    raw = np.concatenate([raw, np.zeros(64 * words - len(raw), dtype=np.uint8)]).tobytes()
    address = memory.image(raw, label, skew)
    assert words <= 256
    progs.load(setup.program, spm, words, address, len(raw), len(raw), stream=stream)
    return words


def _get(setup, memory, spm, words, label, stream=1):
    from . import progs

    address = memory.output(64 * words, label)
    progs.store(setup.program, spm, words, address, 64 * words, 64 * words, stream=stream)


def _offsets(rng, mode, count):
    if mode == "same":
        return [int(rng.integers(0, 32))] * count
    if mode == "spread":
        # distinct banks, one per offset
        return [4 * (k // 4 % 4) * 2 + k % 4 for k in range(count)]
    return [int(x) for x in rng.integers(0, 32, count)]


def _raw_rows(rng, count):
    rows = np.zeros((count, 64), dtype=np.float16)
    rows[:, 0:4] = rng.normal(size=(count, 4)) + np.array([1.5, 0, 0, 0])
    rows[:, 4:7] = rng.uniform(0.01, 0.4, (count, 3)) * rng.choice([-1, 1], (count, 3))
    rows[:, 7] = rng.normal(0, 2, count)
    rows[:, 8:56] = rng.normal(0, 1, (count, 48))
    return rows


def _emit_registers(setup, width, height, degree, records):
    r = setup.registers
    r.set("SH_DEGREE", degree)
    r.set("REF_INV_FX", float(np.float32(1 / 44.0)))
    r.set("REF_INV_FY", float(np.float32(1 / 46.0)))
    r.set("REF_CX", width / 2)
    r.set("REF_CY", height / 2)
    rotation = scene.Rotation.from_euler("xyz", [0.2, 0.1, -0.15]).as_matrix()
    for i, value in enumerate(rotation.reshape(-1)):
        r.set(f"REF_ROT{i}", float(value))
    for i, value in enumerate([0.3, -0.1, 0.7]):
        r.set(f"REF_TRANS{i}", value)
    lines = (1, 1, 2, 3)[degree]
    pixels = width * height
    rec_base = records
    tile_tab = rec_base + ((64 * lines * pixels + 0xFFF) & ~0xFFF)
    pix_tab = tile_tab + 0x1000
    for name, address in (("REC_BASE", rec_base), ("TILE_TAB_BASE", tile_tab), ("PIX_TAB_BASE", pix_tab)):
        r.set(name + "_LO", address & 0xFFFFFFFF)
        r.set(name + "_HI", address >> 32)
    setup.region(rec_base, 64 * lines * pixels, "records")
    setup.region(tile_tab, 0x1000, "tile table")
    setup.region(pix_tab, 4 * pixels, "pixel table")
    return dict(dram_base=rec_base, dram_bytes=pix_tab + 4 * pixels - rec_base)


def _sampling_view(setup, rng, width, height, channels):
    """View 1 of a random map behind a mild affine homography, as in the sample cases."""
    from . import progs

    r = setup.registers
    r.set("VIEWS", 2)
    r.set("INVD_BASE", 0.25)
    r.set("INVD_STEP", 0.05)
    slices = channels // 32
    qwl, qhl = ((width + 1) // 2 + 3) // 4, ((height + 1) // 2 + 1) // 2
    vstr = 4 * slices * qwl * qhl
    image = rng.normal(0, 1, (height, width, channels)).astype(np.float16)
    size = progs.write_sampling_map(setup.memory, progs.MAP_BASE + 512 * vstr, image)
    setup.region(progs.MAP_BASE + 512 * vstr, size, "sampled map view 1")
    angle = rng.uniform(-0.2, 0.2)
    matrix = np.array([[np.cos(angle), -np.sin(angle), rng.uniform(-2, 2)],
                       [np.sin(angle), np.cos(angle), rng.uniform(-2, 2)],
                       [0.0, 0.0, 1.0]]) * rng.uniform(0.9, 1.1)
    offset = np.array([rng.uniform(-4, 4), rng.uniform(-2, 2), rng.uniform(-0.05, 0.05)])
    for i, value in enumerate(matrix.reshape(-1)):
        r.set(f"HOMO_M{i}_V1", float(value))
    for i, value in enumerate(offset):
        r.set(f"HOMO_B{i}_V1", float(value))
    return dict(dram_base=progs.MAP_BASE, dram_bytes=2 * 512 * vstr, vstr=vstr)


# SCRATCHPAD CONTENTION

def spm_contention(setup, case):
    """Rounds of nine operations on nine units' lanes at once (DMA load and store, GEMM,
    LayerNorm, softmax, a partial-word REDUCE, a sample-mode BILINEAR, PATH.GATHER and a
    Full-path PATH.EMIT), with every input loaded before a FENCE so that all of them start
    together. The ranges of a round start at the same feature bank, on spread banks or at
    random, and every result is stored after a second FENCE."""
    from . import progs

    rng = setup.rng
    p = setup.program
    r = setup.registers
    width = height = 32
    side = 16
    rounds = case.get("rounds", 4)
    modes = case.get("offsets", ["same", "spread", "random", "same"])[:rounds]
    assert rounds <= side * side // 64
    r.set("MAP_SIZE", (height << 16) | width)
    r.set("CHANNELS", 32)
    r.set("HYPS", 16)
    r.set("TILE", side.bit_length() - 1)
    r.set("EPSILON", 1e-3)
    bilinear_slot = _sampling_view(setup, rng, width, height, 32)
    emit_slot = _emit_registers(setup, width, height, case.get("sh_degree", 1), STRESS_RECORDS)
    memory = Memory(setup)
    features = Banked(0x000, 0x1000)
    weights = Banked(0x1000, 0x1800)
    tiles = Banked(0x1800, 0x1C00)

    # shared inputs: the tile's feature rows and the sampler's tap cache
    tile = Tile(width, height, side, 0, 0)
    tile_rows = features.take(tile.w * tile.h)
    _put(setup, memory, tile_rows, rng.normal(0, 1, (tile.w * tile.h, 32)).astype(np.float16), "tile rows")
    cache = features.take(256)

    # INPUTS
    plan = []
    for number, mode in enumerate(modes):
        offsets = iter(_offsets(rng, mode, 10))
        op = {}
        op["dma_in"] = features.take(16, next(offsets))
        _put(setup, memory, op["dma_in"], rng.normal(0, 1, 16 * 32).astype(np.float16), f"round {number} load target",
             stream=number % 4)
        op["dma_out"] = features.take(16, next(offsets))
        _put(setup, memory, op["dma_out"], rng.normal(0, 1, 16 * 32).astype(np.float16),
             f"round {number} store source", stream=(number + 1) % 4)
        rows = int(rng.integers(24, 41))
        op["gemm"] = (features.take(rows, next(offsets)), weights.take(32), features.take(rows, next(offsets)), rows)
        _put(setup, memory, op["gemm"][0], rng.normal(0, 1, rows * 32).astype(np.float16), f"round {number} GEMM A",
             stream=2)
        _put(setup, memory, op["gemm"][1], rng.normal(0, 0.2, 32 * 32).astype(np.float16),
             f"round {number} GEMM B", stream=3)
        op["norm"] = (features.take(32, next(offsets)), weights.take(8), features.take(32, next(offsets)))
        _put(setup, memory, op["norm"][0], (rng.normal(0, 3, 32 * 32) + rng.normal(0, 2)).astype(np.float16),
             f"round {number} LayerNorm input", stream=0)
        params = np.concatenate([rng.uniform(0.5, 1.5, 64), rng.normal(0, 0.2, 64)]).astype(np.float32)
        _put(setup, memory, op["norm"][1], params, f"round {number} LayerNorm parameters", stream=1)
        scores = rng.normal(0, 3, (8, 64)).astype(np.float32)
        for row in range(8):
            scores[row, rng.integers(0, 64, int(rng.integers(0, 24)))] = -np.inf
        op["softmax"] = (features.take(32, next(offsets)), features.take(32, next(offsets)))
        _put(setup, memory, op["softmax"][0], scores, f"round {number} softmax scores", stream=2)
        op["reduce"] = (features.take(10, next(offsets)), weights.take(1))
        _put(setup, memory, op["reduce"][0], rng.normal(0, 1, 10 * 32).astype(np.float16),
             f"round {number} REDUCE input", stream=3)
        # the REDUCE writes five lanes, so the word must be known beforehand
        _put(setup, memory, op["reduce"][1], rng.normal(0, 1, 16).astype(np.float32),
             f"round {number} REDUCE word", stream=0)
        op["bilinear"] = features.take(64, next(offsets))
        op["gather"] = features.take(66)
        count = min(64, tile.w * tile.h - 64 * number)
        op["emit"] = (tiles.take(4), tiles.take(2 * count), count)
        depths = np.zeros(64, dtype=np.float32)
        depths[:count] = rng.uniform(1.5, 3.5, count)
        _put(setup, memory, op["emit"][0], depths, f"round {number} depths", stream=1)
        _put(setup, memory, op["emit"][1], _raw_rows(rng, count), f"round {number} raw rows", stream=2)
        plan.append(op)
    p.fence()

    # CONTENTION
    p.op(isa.PATH_BEGIN, tx=0, ty=0)
    for number, op in enumerate(plan):
        length = 1000 - 7 * number
        source = memory.image(rng.integers(0, 256, length, dtype=np.uint8).tobytes(), f"round {number} odd load",
                              skew=3 + 16 * number)
        progs.load(p, op["dma_in"], 16, source, length, length, stream=number % 4)
        a, b, w, rows = op["gemm"]
        p.op(isa.GEMM, ra_base=a, ra_len=rows, rb_base=b, rb_len=32, w_base=w, w_len=rows, kw=0, nw=0,
             mm=rows - 1, relu=number % 2, note=f"GEMM round {number}")
        a, b, w = op["norm"]
        p.op(isa.NORM, ra_base=a, ra_len=32, rb_base=b, rb_len=8, w_base=w, w_len=32, mode=0, cw=1, pix=15,
             note=f"NORM round {number}")
        x0, y0 = int(rng.integers(0, width - 8)), int(rng.integers(0, height - 2))
        p.op(isa.BILINEAR, slot=dict(bilinear_slot, k0=int(rng.integers(0, 12)), kn=3), rb_base=cache,
             rb_len=256, w_base=op["bilinear"], w_len=64, npix=16, mode=0, x0=x0, y0=y0, rw=7,
             note=f"BILINEAR round {number}")
        p.op(isa.PATH_GATHER, ra_base=tile_rows, ra_len=tile.w * tile.h, w_base=op["gather"], w_len=66,
             npix=min(64, tile.w * tile.h - 64 * number), batch=number, note=f"PATH.GATHER round {number}")
        a, w = op["softmax"]
        p.op(isa.ACTIVATION, ra_base=a, ra_len=32, w_base=w, w_len=32, func=3, neg=number % 2, cw=3, pix=7,
             note=f"softmax round {number}")
        a, w = op["reduce"]
        p.op(isa.REDUCE, ra_base=a, ra_len=10, w_base=w, w_len=1, func=number % 3, axis=0, cw=1, pix=4,
             note=f"REDUCE round {number}")
        depth, raw, count = op["emit"]
        p.op(isa.PATH_EMIT, slot=emit_slot, ra_base=depth, ra_len=4, rb_base=raw, rb_len=2 * count, npix=count,
             batch=number, last=int(number == len(plan) - 1), note=f"PATH.EMIT round {number}")
        _get(setup, memory, op["dma_out"], 16, f"round {number} stored words", stream=(number + 2) % 4)
    p.fence()

    # RESULTS
    for number, op in enumerate(plan):
        _get(setup, memory, op["dma_in"], 16, f"round {number} loaded words", stream=0)
        _get(setup, memory, op["gemm"][2], op["gemm"][3], f"round {number} GEMM output", stream=1)
        _get(setup, memory, op["norm"][2], 32, f"round {number} LayerNorm output", stream=2)
        _get(setup, memory, op["bilinear"], 64, f"round {number} samples", stream=3)
        _get(setup, memory, op["gather"], 66, f"round {number} gathered batch", stream=0)
        _get(setup, memory, op["softmax"][1], 32, f"round {number} probabilities", stream=1)
        _get(setup, memory, op["reduce"][1], 1, f"round {number} REDUCE word", stream=2)
    p.fence(end=1)
    setup.place(size=1024)


# SIDE TRAFFIC FOR THE ENCODER

class Traffic:
    """Loads, elementwise functions, sums and stores on words the encoder leaves free,
    placed between its tile operations. Six sets of ranges are used in turn, and every
    result goes to a block of system memory of its own."""

    SETS = 6

    def __init__(self, setup, layout, start=0x900, end=0xC00):
        self.setup = setup
        self.memory = Memory(setup, STRESS_SOURCE, STRESS_RESULT)
        self.rng = np.random.default_rng(setup.seed + 7)
        self.count = 0
        assert 0x800 + 4 * layout.hyps <= start, "cost volume reaches the side traffic"
        assert 0x400 + 2 + 64 * layout.slices <= 0x800
        space = Banked(start, end)
        self.sets = [(space.take(32), space.take(32), space.take(2)) for _ in range(self.SETS)]

    def step(self):
        from . import progs

        p = self.setup.program
        rng = self.rng
        source, result, total = self.sets[self.count % self.SETS]
        words = int(rng.integers(4, 33))
        func, f32 = int(rng.integers(0, 3)), int(rng.integers(0, 2))
        data = rng.normal(0, 3, 32 * words).astype(np.float16)
        data[rng.integers(0, len(data), 3)] = np.array([np.inf, -np.inf, -0.0], dtype=np.float16)
        _put(self.setup, self.memory, source, data, f"side input {self.count}", stream=self.count % 4,
             skew=5 + 64 * (self.count % 3))
        p.op(isa.ACTIVATION, ra_base=source, ra_len=words, w_base=result, w_len=words, func=func, f32=f32,
             cw=0, pix=words - 1, note=f"side ACTIVATION {self.count}")
        # a reduction over the pixels of one channel word fills both result words
        p.op(isa.REDUCE, ra_base=source, ra_len=words, w_base=total, w_len=2, func=int(rng.integers(0, 3)),
             axis=1, cw=0, pix=words - 1, note=f"side REDUCE {self.count}")
        _get(self.setup, self.memory, result, words, f"side result {self.count}", stream=(self.count + 1) % 4)
        _get(self.setup, self.memory, total, 2, f"side total {self.count}", stream=(self.count + 2) % 4)
        self.count += 1


# VECTOR CHAIN

def vec_chain(setup, case):
    """Vector operations back to back on ranges of their own, so that groups of several
    operations share the chain, with dependent pairs (softmax then expectation, LayerNorm
    then GELU, BatchNorm then sigmoid) and a store of every result. With "readback" 0 each
    store follows its operation at once, otherwise it follows that many operations later."""
    from . import progs

    rng = setup.rng
    p = setup.program
    r = setup.registers
    r.set("EPSILON", float(np.float32(rng.uniform(1e-5, 1e-3))))
    r.set("INVD_BASE", float(np.float32(rng.uniform(0.1, 0.3))))
    r.set("INVD_STEP", float(np.float32(rng.uniform(0.001, 0.02))))
    lag = case.get("readback", 0)
    memory = Memory(setup)
    space = Banked(0x000, 0x1C00)
    pending = []
    loads = []

    def new(words, label, values):
        base = space.take(words, int(rng.integers(0, 32)))
        _put(setup, memory, base, values, label, stream=len(loads) % 4)
        loads.append(base)
        return base

    def result(words):
        return space.take(words, int(rng.integers(0, 32)))

    def issue(opc, w, words, label, **fields):
        p.op(opc, w_base=w, w_len=words, note=label, **fields)
        pending.append((w, words, label))
        while len(pending) > lag:
            base, count, name = pending.pop(0)
            _get(setup, memory, base, count, name, stream=len(pending) % 4)

    # INPUTS
    inputs = {}
    for number, (cw, pixels) in enumerate(case.get("softmax", [(7, 32), (15, 16), (0, 64), (3, 40)])):
        scores = rng.normal(0, 4, (pixels, 16 * (cw + 1))).astype(np.float32)
        if number == 2:
            # windows of in-range scores, as the depth cache leaves them
            for row in range(pixels):
                start = int(rng.integers(0, 16))
                scores[row, :start] = -np.inf
                scores[row, start + 8:] = -np.inf
            scores[0, :] = -np.inf
            scores[1, :] = 2.5
            scores[2, 3] = np.nan
            scores[3, 5] = np.inf
        inputs[f"softmax{number}"] = (new(pixels * (cw + 1), f"scores {number}", scores), cw, pixels)
    for number, (cw, pixels) in enumerate(case.get("norm", [(7, 16), (0, 64), (3, 24)])):
        data = (rng.normal(0, 1, (pixels, 32 * (cw + 1))) * rng.uniform(0.5, 20) + rng.normal(0, 4))
        params = np.concatenate([rng.uniform(0.5, 1.5, 32 * (cw + 1)), rng.normal(0, 0.3, 32 * (cw + 1))])
        inputs[f"norm{number}"] = (new(pixels * (cw + 1), f"norm input {number}", data.astype(np.float16)),
                                   new(4 * (cw + 1), f"norm parameters {number}", params.astype(np.float32)),
                                   cw, pixels)
    special = rng.normal(0, 4, 32 * 24).astype(np.float16)
    special[:8] = np.array([0.0, -0.0, np.inf, -np.inf, np.nan, 65504.0, -65504.0, 6e-8], dtype=np.float16)
    inputs["elementwise"] = new(24, "elementwise input", special)
    probes = 24
    statistics = (rng.normal(0, 0.5, (probes, 64)) + rng.normal(0, 2)).astype(np.float16)
    probe_depths = np.zeros(32, dtype=np.float32)
    probe_depths[:probes] = rng.uniform(1.0, 3.0, probes)
    inputs["stats"] = (new(2 * probes, "probe features", statistics), new(2, "probe depths", probe_depths))
    p.fence()

    # CHAIN
    for number in range(len(case.get("softmax", [0] * 4))):
        base, cw, pixels = inputs[f"softmax{number}"]
        words = pixels * (cw + 1)
        probabilities = result(words)
        issue(isa.ACTIVATION, probabilities, words, f"softmax {number}", ra_base=base, ra_len=words, func=3,
              neg=number % 2, cw=cw, pix=pixels - 1)
        # a partial last word keeps its other lanes, so it is loaded first
        depth_words = (pixels + 15) // 16
        if pixels % 16:
            depths = new(depth_words, f"depth word {number}", rng.normal(0, 1, 16 * depth_words).astype(np.float32))
        else:
            depths = result(depth_words)
        issue(isa.REDUCE, depths, depth_words, f"expectation {number}", ra_base=probabilities,
              ra_len=words, func=3, cw=cw, npix=min(pixels, 64))
    for number in range(len(case.get("norm", [0] * 3))):
        base, params, cw, pixels = inputs[f"norm{number}"]
        words = pixels * (cw + 1)
        mode = number % 2
        normed = result(words)
        issue(isa.NORM, normed, words, f"{'BatchNorm' if mode else 'LayerNorm'} {number}", ra_base=base,
              ra_len=words, rb_base=params, rb_len=4 * (cw + 1), mode=mode, cw=cw, pix=pixels - 1)
        issue(isa.ACTIVATION, result(words), words, f"{'sigmoid' if mode else 'GELU'} of norm {number}",
              ra_base=normed, ra_len=words, func=2 if mode else 1, cw=cw, pix=pixels - 1)
        # the sums over channels fill part of their last word, which is loaded first
        sums = (pixels + 15) // 16
        partial = new(sums, f"sum word {number}", rng.normal(0, 1, 16 * sums).astype(np.float32))
        issue(isa.REDUCE, partial, sums, f"channel {('sum', 'max', 'mean')[number % 3]} of norm {number}",
              ra_base=normed, ra_len=words, func=number % 3, axis=0, cw=cw, pix=pixels - 1)
        issue(isa.REDUCE, result(2 * (cw + 1)), 2 * (cw + 1), f"pixel mean of norm {number}",
              ra_base=base, ra_len=words, func=2, axis=1, cw=cw, pix=pixels - 1)
    base = inputs["elementwise"]
    for func in range(3):
        for f32 in range(2):
            issue(isa.ACTIVATION, result(24), 24, f"function {func} F32 {f32}", ra_base=base, ra_len=24,
                  func=func, f32=f32, cw=3, pix=5)
    features, depths = inputs["stats"]
    issue(isa.REDUCE, result(1), 1, "tile statistics", ra_base=features, ra_len=2 * probes, rb_base=depths,
          rb_len=2, func=4, cw=1, npix=probes)
    while pending:
        base, count, name = pending.pop(0)
        _get(setup, memory, base, count, name)
    p.fence(end=1)
    setup.place(size=512)


# SAMPLER WITH THE DEPTH CACHE

def smp_busy(setup, case):
    """Cost-mode BILINEARs of 64 listed pixels over every sampled view, each followed by its
    softmax and its depth expectation with commits. Part of each batch repeats pixels of
    batches whose commits the lag lets it see, so those lookups hit, and the rest are new
    pixels, which mostly miss. With "block" set the new pixels come from one block of that
    side, so that their taps share tap-cache lines. With "overlap" set, BILINEAR b + 1 comes before the softmax
    of batch b, so that the sampler has the next batch while the vector unit works."""
    from . import progs

    rng = setup.rng
    r = setup.registers
    p = setup.program
    width, height = case.get("width", 32), case.get("height", 32)
    channels, views, hyps = case.get("channels", 64), case.get("views", 4), case.get("hyps", 32)
    batches, lag = case.get("batches", 4), case.get("lag", 64)
    repeat = case.get("repeat", 0.5)
    slices = channels // 32
    r.set("VIEWS", views)
    r.set("MAP_SIZE", (height << 16) | width)
    r.set("CHANNELS", channels)
    r.set("HYPS", hyps)
    r.set("WINDOW", case.get("window", 2))
    r.set("SIG_K", case.get("sig_k", 16))
    r.set("HAM_THRESH", case.get("ham_thresh", 2))
    r.set("LAG", lag)
    world = scene.Scene(rng, channels, case.get("scene", "planar"))
    cameras = scene.make_cameras(rng, views, width, height)

    class Views:
        pass

    shape = Views()
    shape.views = views
    progs._camera_registers(setup, shape, cameras, hyps, case.get("near", 1.2), case.get("far", 4.0))
    qwl, qhl = ((width + 1) // 2 + 3) // 4, ((height + 1) // 2 + 1) // 2
    vstr = 4 * slices * qwl * qhl
    reference = None
    for view, camera in enumerate(cameras):
        features, depth = world.features(camera, rng)
        if view == 0:
            reference = features
            continue
        size = progs.write_sampling_map(setup.memory, progs.MAP_BASE + 512 * vstr * view, features)
        setup.region(progs.MAP_BASE + 512 * vstr * view, size, f"sampled map view {view}")
    slot = dict(dram_base=progs.MAP_BASE, dram_bytes=512 * vstr * views, vstr=vstr)
    memory = Memory(setup)

    table = rng.normal(0, 1, case.get("sig_k", 16) * channels).astype(np.float16)
    table_address = memory.image(table.tobytes(), "hyperplane table")
    progs.load(p, 0, 0, table_address, table.nbytes, table.nbytes, table=1)

    # pixel lists, each batch repeating pixels of the batches its lookups can see
    lists = []
    for batch in range(batches):
        visible = [pixel for earlier in lists[:max(0, batch - lag // 64)] for pixel in earlier]
        chosen = []
        if visible:
            picks = rng.choice(len(visible), min(len(visible), int(64 * repeat)), replace=False)
            chosen = [visible[i] for i in picks]
        # new pixels from the whole map, or from one small block so that the taps share lines
        side = case.get("block", 0)
        if side:
            left, top = int(rng.integers(0, width - side + 1)), int(rng.integers(0, height - side + 1))
        while len(chosen) < 64:
            if side:
                pixel = (left + int(rng.integers(0, side)), top + int(rng.integers(0, side)))
            else:
                pixel = (int(rng.integers(0, width)), int(rng.integers(0, height)))
            if pixel not in chosen:
                chosen.append(pixel)
        order = rng.permutation(64)
        lists.append([chosen[i] for i in order])

    features = Banked(0x000, 0xC00)
    weights = Banked(0x1000, 0x1800)
    tiles = Banked(0x1800, 0x1C00)
    cost_words = 64 * hyps // 16
    plan = []
    for batch, pixels in enumerate(lists):
        coordinates = np.zeros(64, dtype=np.uint16)
        for i, (x, y) in enumerate(pixels):
            coordinates[i] = x | (y << 8)
        slices_of = np.stack([reference[y, x] for x, y in pixels]).astype(np.float16)
        data = np.concatenate([np.frombuffer(coordinates.tobytes(), dtype=np.uint8),
                               np.frombuffer(slices_of.tobytes(), dtype=np.uint8)])
        ra = features.take(2 + 64 * slices)
        _put(setup, memory, ra, data, f"batch {batch} pixels and features", stream=batch % 4)
        plan.append((ra, weights.take(cost_words), weights.take(cost_words), tiles.take(4)))
    p.fence()

    def bilinear(batch):
        ra, cost, _, _ = plan[batch]
        p.op(isa.BILINEAR, slot=slot, ra_base=ra, ra_len=2 + 64 * slices, rb_base=0xC00, rb_len=1024,
             w_base=cost, w_len=cost_words, npix=64, seqf=1, mode=1, list=1, note=f"BILINEAR batch {batch}")

    def finish(batch):
        _, cost, probabilities, depth = plan[batch]
        p.op(isa.ACTIVATION, ra_base=cost, ra_len=cost_words, w_base=probabilities, w_len=cost_words, func=3,
             cw=hyps // 16 - 1, pix=63, note=f"softmax batch {batch}")
        p.op(isa.REDUCE, ra_base=probabilities, ra_len=cost_words, w_base=depth, w_len=4, npix=64, seqf=1,
             func=3, cw=hyps // 16 - 1, note=f"expectation batch {batch}")

    if case.get("overlap"):
        bilinear(0)
        for batch in range(batches):
            if batch + 1 < batches:
                bilinear(batch + 1)
            finish(batch)
    else:
        for batch in range(batches):
            bilinear(batch)
            finish(batch)
    for batch, (_, cost, probabilities, depth) in enumerate(plan):
        _get(setup, memory, cost, cost_words, f"cost volume {batch}", stream=batch % 4)
        _get(setup, memory, depth, 4, f"depths {batch}", stream=(batch + 1) % 4)
    p.fence(end=1)
    setup.place(size=256)
