import numpy as np

from . import abortcases, edgecases, faultcases, fusedcases, isa, mxcases, regs, restartcases, scene, shdirected, \
    sparsecases, stallfree, stresscases
from .mem import Memory
from .path import Tile

RING_BASE = 0x40_0000_0000
DATA_BASE = 0x12_3400_0000


class Setup:
    """Initial state of a case: memory, register writes, program and notes."""

    def __init__(self, name, seed):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.memory = Memory()
        self.registers = regs.RegisterFile()
        self.program = isa.Program()
        self.regions = []  # (start, end, label) for explain
        self.checked = []  # (start, length) compared whole after the job
        self.meta = {}
        self.extra = {}
        self.ring = None
        # Stall cycles no timing can avoid, as multiples of the read and write latency and the
        # number of separate waits they come from.
        self.stall_min = None
        self.stall_exact = None

    def region(self, start, length, label):
        self.regions.append((start, start + length, label))

    def fill(self, address, length, label=None):
        data = self.rng.integers(0, 256, length, dtype=np.uint8).tobytes()
        self.memory.write(address, data, track=False)
        if label:
            self.region(address, length, label)
        return data

    def place(self, base=RING_BASE, size=256, head=0, extra=None):
        words = list(self.program.words) + list(extra or [])
        for i, word in enumerate(words):
            address = base + 16 * ((head + i) % size)
            self.memory.write(address, isa.to_bytes(word), track=False)
        tail = (head + len(words)) % size
        r = self.registers
        r.write(regs.RING_BASE_LO, base & 0xFFFFFFFF)
        r.write(regs.RING_BASE_HI, base >> 32)
        r.write(regs.RING_SIZE, size)
        r.write(regs.RING_HEAD, head)
        r.write(regs.RING_TAIL, tail)
        r.write(regs.IRQ_ENABLE, 0x3)
        self.ring = (base, size, head, len(words))
        self.region(base, 16 * size, "ring")


def dma_slot(base, length, xcnt, ycnt=0, dy=0, dz=0, sz=0):
    return dict(dram_base=base, dram_bytes=length, xcnt=xcnt, ycnt=ycnt, dy=dy, dz=dz, sz=sz)


def load(program, spm_base, spm_len, dram, length, nx, ny=1, nz=1, dy=0, dz=0,
         sx=1, sy=0, sz=0, block=0, stream=0, pmask=0, table=0):
    slot = dma_slot(dram, length, nx - 1, ny - 1, dy, dz, sz)
    return program.op(isa.DMA_LOAD, slot=slot, w_base=spm_base, w_len=spm_len,
                      zcnt=nz - 1, sx=sx, sy=sy, block=block, stream=stream,
                      pmask=pmask, table=table)


def store(program, spm_base, spm_len, dram, length, nx, ny=1, nz=1, dy=0, dz=0,
          sx=1, sy=0, sz=0, block=0, stream=0, pmask=0):
    slot = dma_slot(dram, length, nx - 1, ny - 1, dy, dz, sz)
    return program.op(isa.DMA_STORE, slot=slot, ra_base=spm_base, ra_len=spm_len,
                      zcnt=nz - 1, sx=sx, sy=sy, block=block, stream=stream,
                      pmask=pmask)


# DIRECTED PROGRAMS

def fence_only(setup, case):
    setup.program.fence(end=1)
    setup.place(head=case.get("head", 0))

    # A FENCE waiting for work in flight is not an issue stall.
    setup.stall_exact = 0


def dma_roundtrip(setup, case):
    p = setup.program
    source = DATA_BASE + 0x1003
    dest = DATA_BASE + 0x2_0000 + 0x25

    # 3D load: 3 planes of 5 rows of 150 bytes, unaligned
    nx, ny, nz, dy, dz = 150, 5, 3, 4, 2
    length = 512 * dz * (nz - 1) + 64 * dy * (ny - 1) + nx
    setup.fill(source, length, "source block")
    load(p, 0x100, 60, source, length, nx, ny, nz, dy=dy, dz=dz, sx=1, sy=3, sz=20, stream=1)

    # the same block back to memory with another row stride
    store_length = 512 * 4 * (nz - 1) + 64 * 5 * (ny - 1) + nx
    store(p, 0x100, 60, dest, store_length, nx, ny, nz, dy=5, dz=4, sx=1, sy=3, sz=20, stream=2)
    setup.region(dest, store_length, "store block")
    setup.stall_min = (1, 0, 1)

    # 1D odd length through the weight region
    single = DATA_BASE + 0x4_0007
    setup.fill(single, 1000, "source row")
    load(p, 0x1000, 16, single, 1000, 1000, stream=3)
    store(p, 0x1000, 16, DATA_BASE + 0x5_0031, 1000, 1000, stream=0)
    setup.region(DATA_BASE + 0x5_0031, 1000, "store row")

    # parity-split block layout, one 6x5 quarter plane of 2 slices
    blocks = DATA_BASE + 0x8_0000
    qw, qh, slices = 6, 5, 2
    qwl, qhl = (qw + 3) // 4, (qh + 1) // 2
    block_bytes = 512 * qwl * qhl * slices
    setup.fill(blocks, block_bytes, "parity-split source")
    load(p, 0x1800, qw * qh * slices, blocks, block_bytes, qw, qh, slices,
         dy=8 * qwl, dz=qwl * qhl, sx=slices, sy=slices * qw, sz=1, block=1, stream=1)
    store(p, 0x1800, qw * qh * slices, DATA_BASE + 0x9_0000, block_bytes, qw, qh, slices,
          dy=8 * qwl, dz=qwl * qhl, sx=slices, sy=slices * qw, sz=1, block=1, stream=2)
    setup.region(DATA_BASE + 0x9_0000, block_bytes, "parity-split store")

    p.fence(end=1)
    setup.place(head=case.get("head", 0), size=case.get("ring_size", 256))


def store_then_load(setup, case):
    p = setup.program
    source = DATA_BASE + 0x100
    buffer = DATA_BASE + 0x1_0040
    dest = DATA_BASE + 0x2_0000
    length = 64 * 40
    setup.fill(source, length, "source")
    setup.fill(buffer, length, "old buffer contents")
    load(p, 0x200, 40, source, length, length)
    store(p, 0x200, 40, buffer, length, length, stream=1)
    load(p, 0x400, 40, buffer, length, length, stream=2)
    store(p, 0x400, 40, dest, length, length, stream=3)
    setup.region(dest, length, "copy of buffer")
    p.fence(end=1)
    setup.place()

    # Each operation reads what the one before it writes, so three waits follow one another.
    setup.stall_min = (2, 1, 3)


def illegal_opcode(setup, case):
    p = setup.program
    source = DATA_BASE
    setup.fill(source, 256, "source")
    load(p, 0, 4, source, 256, 256)
    p.raw(isa.put_bits(0, 0, 6, case.get("opcode", 0x07)), "illegal opcode")
    p.fence(end=1)
    setup.place()


def fetch_error(setup, case):
    p = setup.program
    source = DATA_BASE
    setup.fill(source, 128, "source")
    load(p, 0, 2, source, 128, 128)
    store(p, 0, 2, DATA_BASE + 0x1000, 128, 128)
    setup.region(DATA_BASE + 0x1000, 128, "store")
    p.fence(end=1)
    # garbage past the end, sharing no beat with the FENCE
    pad = [] if len(p) % 2 == 0 else [isa.encode(isa.FENCE, end=1)]
    garbage = pad + [0xFFFF_FFFF_FFFF_FFFF_FFFF_FFFF_FFFF_FFC7] * 6
    setup.place(extra=garbage)
    base, size, head, count = setup.ring
    first = base + 16 * (head + len(p) + len(pad))
    setup.memory.errors.append((first, first + 16 * 6, "R", case.get("resp", "SLVERR")))
    if case.get("decoded"):
        # move the error onto the beat of the FENCE itself
        fence = base + 16 * (head + len(p) - 1)
        setup.memory.errors[-1] = (fence & ~31, (fence & ~31) + 32, "R", case.get("resp", "SLVERR"))


def dma_fault(setup, case):
    p = setup.program
    source = DATA_BASE + 0x1000
    setup.fill(source, 1024, "source")
    load(p, 0, 16, source, 1024, 1024)
    kind = case.get("fault", "range")
    if kind == "range":
        store(p, 0, 16, DATA_BASE + 0x4000, 512, 1024)
    elif kind == "spm_range":
        store(p, 0, 8, DATA_BASE + 0x4000, 1024, 1024)
    else:
        target = DATA_BASE + 0x8000
        setup.fill(target, 1024, "faulting source")
        setup.memory.errors.append((target + 512, target + 1024, "R" if kind.startswith("read") else "W",
                                    "DECERR" if kind.endswith("decerr") else "SLVERR"))
        if kind.startswith("read"):
            load(p, 0x40, 16, target, 1024, 1024)
        else:
            store(p, 0, 16, target, 1024, 1024)
    p.fence(end=1)
    setup.place()


def bad_params(setup, case):
    for name, value in case.get("params", {}).items():
        setup.registers.set(name, value)
    setup.program.fence(end=1)
    setup.place(head=case.get("head", 5))


DIRECTED = {
    "fence_only": fence_only,
    "dma_roundtrip": dma_roundtrip,
    "store_then_load": store_then_load,
    "illegal_opcode": illegal_opcode,
    "fetch_error": fetch_error,
    "dma_fault": dma_fault,
    "bad_params": bad_params,
}


def build(case):
    setup = Setup(case["name"], case.get("seed", 1))
    if case["program"] not in DIRECTED:
        raise KeyError(f"unknown program {case['program']}")
    if case["program"] != "bad_params":
        for name, value in case.get("params", {}).items():
            setup.registers.set(name, value)
    DIRECTED[case["program"]](setup, case)
    _case_errors(setup, case)
    return setup


# ENCODER PROGRAM

INPUT_BASE = 0x01_0000_0000
WEIGHT_BASE = 0x01_8000_0000
REF_FEATURES = 0x02_0000_0000
MAP_BASE = 0x03_0000_0000
OUTPUT_BASE = 0x05_0000_0000

SPM_RING = 0x000
SPM_TILE_ROWS = 0x000
SPM_GATHER = 0x400
SPM_COST = 0x800
SPM_CACHE = 0xC00
CACHE_WORDS = 1024
SPM_WEIGHTS = 0x1000
SPM_PROB = 0x1800
BAND = 4
RING_FIELD = 4  # 8 input rows
RING_ROWS = 1 << (RING_FIELD - 1)


def f16_bytes(values):
    return np.asarray(values, dtype=np.float32).astype(np.float16).tobytes()


def f32_bytes(values):
    return np.asarray(values, dtype=np.float32).tobytes()


class Layout:
    def __init__(self, case):
        self.width = case["width"]
        self.height = case["height"]
        self.channels = case["channels"]
        self.slices = self.channels // 32
        self.views = case["views"]
        self.hyps = case["hyps"]
        self.side = case["tile"]
        self.degree = case["sh_degree"]
        self.sig_k = case.get("sig_k", 16)
        s, w = self.slices, self.width
        self.host_features = case.get("host_features", False)
        self.band_words = BAND * w * s
        self.spm_a = RING_ROWS * w * s
        self.spm_b = self.spm_a + self.band_words
        self.spm_c = self.spm_b + self.band_words
        if not self.host_features:
            assert self.spm_c + self.band_words <= 0x1000, "band buffers exceed the feature region"
            assert self.width % 2 == 0 and self.height % BAND == 0

        # weight region, without the feature layers when the host writes the features
        layers = 0 if self.host_features else 1
        self.conv1_words = 9 * s * 32 * s * layers
        self.norm_words = 4 * s * layers
        self.conv2_words = (32 * s * s + 4 * s) * layers
        self.head_words = 32 * s * 2 + 8
        self.spm_conv1 = SPM_WEIGHTS
        self.spm_norm = self.spm_conv1 + self.conv1_words
        self.spm_conv2 = self.spm_norm + self.norm_words
        self.spm_head = self.spm_conv2 + self.conv2_words
        self.spm_raw = 0x1600
        self.spm_depth = 0x1700
        self.spm_stats = 0x1710
        assert self.spm_head + self.head_words <= self.spm_raw

        # sampling layout
        qw, qh = (self.width + 1) // 2, (self.height + 1) // 2
        self.qwl, self.qhl = (qw + 3) // 4, (qh + 1) // 2
        self.qw, self.qh = qw, qh
        self.view_lines = 4 * s * self.qhl * self.qwl
        self.vstr = self.view_lines
        self.map_bytes = 512 * self.vstr * self.views

        self.pixels = self.width * self.height
        self.lines = (1, 1, 2, 3)[self.degree]
        self.rec_base = OUTPUT_BASE
        self.tile_tab = OUTPUT_BASE + ((64 * self.lines * self.pixels + 0xFFF) & ~0xFFF)
        tiles = ((self.width + self.side - 1) // self.side) * ((self.height + self.side - 1) // self.side)
        self.pix_tab = self.tile_tab + ((8 * tiles + 0xFFF) & ~0xFFF)
        self.output_end = self.pix_tab + 4 * self.pixels

    def input_base(self, view):
        return INPUT_BASE + view * self.pixels * self.slices * 64

    def view_base(self, view):
        return MAP_BASE + 512 * self.vstr * view


def _camera_registers(setup, layout, cameras, hyps, near, far):
    r = setup.registers
    ref = cameras[0]
    r.set("REF_INV_FX", float(np.float32(1 / ref.focal)))
    r.set("REF_INV_FY", float(np.float32(1 / ref.focal)))
    r.set("REF_CX", float(ref.cx))
    r.set("REF_CY", float(ref.cy))
    for i, value in enumerate(ref.rotation.reshape(-1)):
        r.set(f"REF_ROT{i}", float(value))
    for i, value in enumerate(ref.centre):
        r.set(f"REF_TRANS{i}", float(value))
    for view in range(1, layout.views):
        matrix, offset = scene.homography(ref, cameras[view])
        for i, value in enumerate(matrix.reshape(-1)):
            r.set(f"HOMO_M{i}_V{view}", float(value))
        for i, value in enumerate(offset):
            r.set(f"HOMO_B{i}_V{view}", float(value))
    base = np.float32(1 / far)
    step = np.float32((1 / near - 1 / far) / (hyps - 1))
    r.set("INVD_BASE", float(base))
    r.set("INVD_STEP", float(step))
    r.set("INVD_SCALE", float(np.float32(1 / float(step))))
    r.set("INVD_OFFSET", float(np.float32(-float(base) / float(step))))


def _weights(setup, layout, rng):
    s = layout.slices
    c = layout.channels
    conv1 = rng.normal(0, 1 / np.sqrt(9 * c), (9, s, 32, s * 32))
    norm = np.concatenate([rng.uniform(0.8, 1.2, c), rng.normal(0, 0.1, c)])
    conv2 = rng.normal(0, 1 / np.sqrt(c), (s, 32, s * 32))
    conv2_scale = rng.uniform(0.8, 1.2, c)
    conv2_bias = rng.normal(0, 0.1, c)
    head = rng.normal(0, 1 / np.sqrt(c), (c, 64))
    head_scale = np.ones(64)
    head_bias = np.zeros(64)
    head_scale[0:4], head_bias[0] = 0.3, 1.0
    head_scale[4:7], head_bias[4:7] = 0.02, 0.05
    head_scale[7], head_bias[7] = 1.0, 0.5
    head_scale[8:], head_bias[8:11] = 0.3, 0.2

    blob = bytearray()
    if not layout.host_features:
        blob += f16_bytes(conv1.reshape(-1))
        blob += f32_bytes(norm)
        blob += f16_bytes(conv2.reshape(-1))
        blob += f32_bytes(np.concatenate([conv2_scale, conv2_bias]))
    blob += f16_bytes(head.reshape(-1))
    blob += f32_bytes(np.concatenate([head_scale, head_bias]))
    expected = 64 * (layout.conv1_words + layout.norm_words + layout.conv2_words + layout.head_words)
    assert len(blob) == expected
    blob += bytes(-len(blob) % 1024)
    setup.memory.write(WEIGHT_BASE, bytes(blob), track=False)
    setup.region(WEIGHT_BASE, len(blob), "weights")
    table = rng.normal(0, 1, layout.sig_k * layout.channels)
    table_address = WEIGHT_BASE + ((len(blob) + 0xFFF) & ~0xFFF)
    setup.memory.write(table_address, f16_bytes(table), track=False)
    setup.region(table_address, 2 * len(table), "hyperplane table")
    return table_address, 2 * len(table)


def _feature_phase(setup, layout):
    p = setup.program
    s, w, h = layout.slices, layout.width, layout.height
    row_bytes = 64 * w * s
    for view in range(layout.views):
        source = layout.input_base(view)
        for top in range(0, h, BAND):
            # input rows through the ring, split where the ring wraps
            rows = list(range(max(0, top - 1), min(h, top + BAND + 1)))
            runs = []
            for y in rows:
                if runs and y % RING_ROWS != 0:
                    runs[-1].append(y)
                else:
                    runs.append([y])
            for run in runs:
                first = run[0]
                load(p, SPM_RING + (first % RING_ROWS) * w * s, len(run) * w * s,
                     source + first * row_bytes, len(run) * row_bytes, row_bytes, len(run),
                     dy=w * s, sx=1, sy=w * s, stream=view % 4)
            conv1 = dict(inw=w - 1, inh=h - 1, ox0=0, oy0=top, otw=w - 1, oth=BAND - 1)
            p.op(isa.CONV, slot=conv1, ra_base=SPM_RING, ra_len=RING_ROWS * w * s,
                 rb_base=layout.spm_conv1, rb_len=layout.conv1_words,
                 w_base=layout.spm_a, w_len=layout.band_words,
                 ksize=3, pad=1, cinw=s - 1, coutw=s - 1, relu=1, ring=RING_FIELD)
            p.op(isa.NORM, ra_base=layout.spm_a, ra_len=layout.band_words,
                 rb_base=layout.spm_norm, rb_len=layout.norm_words,
                 w_base=layout.spm_b, w_len=layout.band_words, mode=0, cw=s - 1, pix=BAND * w - 1)
            conv2 = dict(inw=w - 1, inh=BAND - 1, ox0=0, oy0=0, otw=w - 1, oth=BAND - 1)
            p.op(isa.CONV, slot=conv2, ra_base=layout.spm_b, ra_len=layout.band_words,
                 rb_base=layout.spm_conv2, rb_len=layout.conv2_words,
                 w_base=layout.spm_c, w_len=layout.band_words,
                 ksize=1, cinw=s - 1, coutw=s - 1, sb=1)
            if view == 0:
                store(p, layout.spm_c, layout.band_words, REF_FEATURES + top * row_bytes,
                      BAND * row_bytes, row_bytes, BAND, dy=w * s, sx=1, sy=w * s, stream=0)
                continue
            qwl, qhl = layout.qwl, layout.qhl
            for g in range(4):
                gx, gy = g & 1, g >> 1
                start = layout.view_base(view) + 512 * ((g * s) * qhl + top // 4) * qwl
                length = 512 * qwl * qhl * (s - 1) + 64 * 8 * qwl
                store(p, layout.spm_c + s * (w * gy + gx), layout.band_words, start, length,
                      layout.qw, BAND // 2, s, dy=8 * qwl, dz=qwl * qhl, sx=2 * s, sy=2 * s * w,
                      sz=1, block=1, stream=1 + g % 3)


def _tile_phase(setup, layout, case, tiles):
    p = setup.program
    s, w = layout.slices, layout.width
    hyps = layout.hyps
    row_bytes = 64 * w * s
    predicate = case.get("predicate", False)
    emit_slot = dict(dram_base=layout.rec_base, dram_bytes=layout.output_end - layout.rec_base)
    bilinear_slot = dict(dram_base=MAP_BASE, dram_bytes=layout.map_bytes, vstr=layout.vstr)
    frame_every = case.get("frame_every", 0)
    traffic = stresscases.Traffic(setup, layout) if case.get("traffic") else None

    def side_traffic():
        if traffic is not None:
            traffic.step()

    for number, (tx, ty) in enumerate(tiles):
        if frame_every and number and number % frame_every == 0:
            for _ in range(case.get("frame_fences", 1)):
                p.fence(frame=1)
        tile = Tile(layout.width, layout.height, layout.side, tx, ty)
        p.op(isa.PATH_BEGIN, tx=tx, ty=ty, note=f"PATH.BEGIN tile {tile.index}")
        band_rows = min(tile.h, 1024 // (tile.w * s))
        count = tile.w * tile.h
        batches = (count + 63) // 64

        def load_band(first):
            rows = min(band_rows, tile.h - first)
            y = tile.y0 + first
            load(p, SPM_TILE_ROWS, rows * tile.w * s,
                 REF_FEATURES + (y * w + tile.x0) * s * 64,
                 64 * w * s * (rows - 1) + 64 * tile.w * s, 64 * tile.w * s, rows,
                 dy=w * s, sx=1, sy=tile.w * s, stream=0)
            return rows * tile.w * s

        if band_rows == tile.h:
            tile_words = load_band(0)
        for batch in range(batches):
            n = min(64, count - 64 * batch)
            mask = 4 if predicate and batch > 0 else 0
            gathered = 2 + n * s
            if band_rows == tile.h:
                p.op(isa.PATH_GATHER, ra_base=SPM_TILE_ROWS, ra_len=tile_words,
                     w_base=SPM_GATHER, w_len=gathered, npix=n, batch=batch)
            else:
                # several bands of rows, each GATHER fills the pixels of its band
                rows = sorted({y - tile.y0 for x, y in tile.queue[64 * batch:64 * batch + n]})
                for first in sorted({row - row % band_rows for row in rows}):
                    words = load_band(first)
                    p.op(isa.PATH_GATHER, ra_base=SPM_TILE_ROWS, ra_len=words,
                         w_base=SPM_GATHER, w_len=gathered, npix=n, batch=batch, row0=first)
            side_traffic()
            cost_words = n * hyps // 16
            p.op(isa.BILINEAR, slot=bilinear_slot, pmask=mask, ra_base=SPM_GATHER, ra_len=gathered,
                 rb_base=SPM_CACHE, rb_len=CACHE_WORDS, w_base=SPM_COST, w_len=cost_words,
                 npix=n, seqf=1, mode=1, list=1, note=f"BILINEAR tile {tile.index} batch {batch}")
            p.op(isa.ACTIVATION, pmask=mask, ra_base=SPM_COST, ra_len=cost_words,
                 w_base=SPM_PROB, w_len=cost_words, func=3, cw=hyps // 16 - 1, pix=n - 1)
            p.op(isa.REDUCE, pmask=mask, ra_base=SPM_PROB, ra_len=cost_words,
                 w_base=layout.spm_depth, w_len=(n + 15) // 16, npix=n, seqf=1,
                 func=3, cw=hyps // 16 - 1)
            if batch == 0:
                probes = len(tile.probes)
                p.op(isa.REDUCE, ra_base=SPM_GATHER + 2, ra_len=probes * s,
                     rb_base=layout.spm_depth, rb_len=(probes + 15) // 16,
                     w_base=layout.spm_stats, w_len=1, npix=probes, func=4, cw=s - 1)
                p.op(isa.PATH_DECIDE, ra_base=layout.spm_stats, ra_len=1)
                side_traffic()
            p.op(isa.GEMM, pmask=mask, ra_base=SPM_GATHER + 2, ra_len=n * s,
                 rb_base=layout.spm_head, rb_len=layout.head_words,
                 w_base=layout.spm_raw, w_len=2 * n, kw=s - 1, nw=1, mm=n - 1, sb=1)
            # W names the gathered batch, which an L0 or L1 EMIT reads for the absorbed pixels
            p.op(isa.PATH_EMIT, slot=emit_slot, ra_base=layout.spm_depth, ra_len=(n + 15) // 16,
                 rb_base=layout.spm_raw, rb_len=2 * n, w_base=SPM_GATHER, w_len=gathered,
                 npix=n, batch=batch,
                 last=int(batch == batches - 1), note=f"PATH.EMIT tile {tile.index} batch {batch}")
            side_traffic()


def encoder(setup, case):
    layout = Layout(case)
    rng = setup.rng
    r = setup.registers
    r.set("VIEWS", layout.views)
    r.set("MAP_SIZE", (layout.height << 16) | layout.width)
    r.set("CHANNELS", layout.channels)
    r.set("HYPS", layout.hyps)
    r.set("WINDOW", case.get("window", 1))
    r.set("TILE", layout.side.bit_length() - 1)
    r.set("SIG_K", layout.sig_k)
    r.set("SH_DEGREE", layout.degree)
    r.set("LAG", case.get("lag", 64))
    r.set("HAM_THRESH", case.get("ham_thresh", 2))
    r.set("EPSILON", 1e-5)
    # the bandwidths reset to zero, which gives infinite scales on every L0 and L1 tile
    for name, value in (("BETA_X", 4.0), ("BETA_F", 2.0), ("BETA_D", 1.0)):
        if name not in case.get("params", {}):
            r.set(name, value)
    for name in ("TAU_F", "TAU_D"):
        if name.lower() in case:
            r.set(name, float(case[name.lower()]))
    r.set("REC_BASE_LO", layout.rec_base & 0xFFFFFFFF)
    r.set("REC_BASE_HI", layout.rec_base >> 32)
    r.set("TILE_TAB_BASE_LO", layout.tile_tab & 0xFFFFFFFF)
    r.set("TILE_TAB_BASE_HI", layout.tile_tab >> 32)
    r.set("PIX_TAB_BASE_LO", layout.pix_tab & 0xFFFFFFFF)
    r.set("PIX_TAB_BASE_HI", layout.pix_tab >> 32)

    world = scene.Scene(rng, layout.channels, case.get("scene", "planar"))
    cameras = scene.make_cameras(rng, layout.views, layout.width, layout.height)
    _camera_registers(setup, layout, cameras, layout.hyps, case.get("near", 1.2), case.get("far", 4.0))
    for view, camera in enumerate(cameras):
        features, depth = world.features(camera, rng)
        if view == 0:
            setup.meta["true_depth_mean"] = f"{float(np.mean(depth)):.4f}"
        if layout.host_features:
            # features go straight to where the encoder layers would put them
            if view == 0:
                setup.memory.write(REF_FEATURES, features.tobytes(), track=False)
            else:
                write_sampling_map(setup.memory, layout.view_base(view), features)
            continue
        setup.memory.write(layout.input_base(view), features.tobytes(), track=False)
        setup.region(layout.input_base(view), features.nbytes, f"input features view {view}")
    table_address, table_bytes = _weights(setup, layout, rng)

    p = setup.program
    load(p, 0, 0, table_address, table_bytes, table_bytes, table=1)
    weight_rows = (layout.spm_head + layout.head_words - SPM_WEIGHTS + 15) // 16
    load(p, SPM_WEIGHTS, 16 * weight_rows, WEIGHT_BASE, 1024 * weight_rows, 1024, weight_rows,
         dy=16, sx=1, sy=16, stream=2)
    if not layout.host_features:
        _feature_phase(setup, layout)
    side = layout.side
    columns = (layout.width + side - 1) // side
    rows = (layout.height + side - 1) // side
    tiles = case.get("tiles", "all")
    if tiles == "all":
        tiles = [(tx, ty) for ty in range(rows) for tx in range(columns)]
    _tile_phase(setup, layout, case, [tuple(t) for t in tiles])
    p.fence(end=1)

    setup.region(REF_FEATURES, layout.pixels * layout.slices * 64, "reference features")
    for view in range(1, layout.views):
        setup.region(layout.view_base(view), 512 * layout.vstr, f"sampled map view {view}")
    setup.region(layout.rec_base, 64 * layout.lines * layout.pixels, "records")
    setup.region(layout.tile_tab, layout.pix_tab - layout.tile_tab, "tile table")
    setup.region(layout.pix_tab, 4 * layout.pixels, "pixel table")
    if "write_error" in case:
        error = case["write_error"]
        start = layout.rec_base + error["offset"]
        setup.memory.errors.append((start, start + error["length"], "W", error["resp"]))
    setup.meta["tile_side"] = side
    setup.meta["map"] = f"{layout.width}x{layout.height}"
    setup.place(size=case.get("ring_size", 65536))


DIRECTED["encoder"] = encoder


# SAMPLER PROGRAMS

def write_sampling_map(memory, base, features):
    """features (H, W, C) float16 into the sampling layout at base."""
    height, width, channels = features.shape
    slices = channels // 32
    qw, qh = (width + 1) // 2, (height + 1) // 2
    qwl, qhl = (qw + 3) // 4, (qh + 1) // 2
    image = bytearray(512 * 4 * slices * qhl * qwl)
    for y in range(height):
        for x in range(width):
            g = 2 * (y % 2) + (x % 2)
            qx, qy = x // 2, y // 2
            for s in range(slices):
                line = ((g * slices + s) * qhl + qy // 2) * qwl + qx // 4
                offset = 512 * line + 64 * (4 * (qy % 2) + (qx % 4))
                image[offset:offset + 64] = features[y, x, 32 * s:32 * s + 32].tobytes()
    memory.write(base, bytes(image), track=False)
    return len(image)


def bilinear_sample(setup, case):
    rng = setup.rng
    r = setup.registers
    width, height, channels, views = case["width"], case["height"], case["channels"], case["views"]
    hyps = case.get("hyps", 16)
    r.set("VIEWS", views)
    r.set("MAP_SIZE", (height << 16) | width)
    r.set("CHANNELS", channels)
    r.set("HYPS", hyps)
    r.set("INVD_BASE", 0.25)
    r.set("INVD_STEP", 0.05)
    slices = channels // 32
    maps = {}
    size = None
    for view in range(1, views):
        image = rng.normal(0, 1, (height, width, channels)).astype(np.float16)
        maps[view] = image
        qwl, qhl = ((width + 1) // 2 + 3) // 4, ((height + 1) // 2 + 1) // 2
        vstr = 4 * slices * qwl * qhl
        size = write_sampling_map(setup.memory, MAP_BASE + 512 * vstr * view, image)
        setup.region(MAP_BASE + 512 * vstr * view, size, f"sampled map view {view}")
        angle = rng.uniform(-0.2, 0.2)
        matrix = np.array([[np.cos(angle), -np.sin(angle), rng.uniform(-3, 3)],
                           [np.sin(angle), np.cos(angle), rng.uniform(-3, 3)],
                           [0.0, 0.0, 1.0]]) * rng.uniform(0.8, 1.2)
        offset = np.array([rng.uniform(-8, 8), rng.uniform(-4, 4), rng.uniform(-0.1, 0.1)])
        if case.get("projective"):
            # every entry random, the last row kept near (0, 0, 1) so that most points lie in front
            matrix = np.eye(3) + rng.normal(0, 0.1, (3, 3))
            matrix[2] = [rng.normal(0, 0.01), rng.normal(0, 0.01), rng.uniform(0.8, 1.2)]
            matrix[0:2, 2] = rng.uniform(-3, 3, 2)
        for i, value in enumerate(matrix.reshape(-1)):
            r.set(f"HOMO_M{i}_V{view}", float(value))
        for i, value in enumerate(offset):
            r.set(f"HOMO_B{i}_V{view}", float(value))
    setup.extra["maps"] = maps
    p = setup.program
    k0, kn = case.get("k0", 3), case.get("kn", 4)
    x0, y0, columns, npix = case.get("x0", 2), case.get("y0", 1), case.get("columns", 8), case.get("npix", 16)
    slot = dict(dram_base=MAP_BASE, dram_bytes=case.get("map_bytes", 512 * vstr * views), vstr=vstr, k0=k0, kn=kn)
    if case.get("mode", 0) == 0:
        out_words = npix * (views - 1) * (kn + 1) * slices
        p.op(isa.BILINEAR, slot=slot, rb_base=0xC00, rb_len=1024, w_base=0x100, w_len=out_words,
             npix=npix, mode=0, x0=x0, y0=y0, rw=columns - 1)
    else:
        reference = rng.normal(0, 1, (npix, channels)).astype(np.float16)
        setup.extra["reference"] = reference
        _load_words(setup, p, 0x000, npix * slices, DATA_BASE + 0x20_0000, "reference features",
                    reference.reshape(-1))
        out_words = npix * hyps // 16
        p.op(isa.BILINEAR, slot=slot, ra_base=0, ra_len=npix * slices, rb_base=0xC00, rb_len=1024,
             w_base=0x100, w_len=out_words, npix=npix, mode=1, x0=x0, y0=y0, rw=columns - 1)
    dest = DATA_BASE + 0x10_0000
    store(p, 0x100, out_words, dest, 64 * out_words, 64 * out_words if out_words <= 256 else 64 * 16,
          1 if out_words <= 256 else (out_words + 15) // 16, dy=16, sx=1, sy=16)
    setup.region(dest, 64 * out_words, "samples")
    setup.extra["samples"] = dest
    p.fence(end=1)
    setup.place()


def lag_violation(setup, case):
    r = setup.registers
    r.set("LAG", case.get("lag", 4))
    p = setup.program
    table = DATA_BASE
    setup.fill(table, 2 * 16 * 32, "hyperplane table")
    load(p, 0, 0, table, 2 * 16 * 32, 2 * 16 * 32, table=1)
    features = DATA_BASE + 0x1000
    setup.fill(features, 64 * 8, "reference features")
    load(p, 0x000, 8, features, 64 * 8, 64 * 8)
    slot = dict(dram_base=MAP_BASE, dram_bytes=0x10000, vstr=16)
    npix = case.get("npix", 8)
    p.op(isa.BILINEAR, slot=slot, ra_base=0, ra_len=8, rb_base=0xC00, rb_len=64, w_base=0x100, w_len=npix,
         npix=npix, seqf=1, mode=1, rw=7)
    p.fence(end=1)
    setup.place()


def commit_steps(setup, case):
    """Depth commits and lookups in the order of case["steps"]. ["reduce", NPIX] is a depth
    expectation with SEQF over one-hot probabilities (["reduce", NPIX, PMASK] with a predicate),
    ["bilinear", NPIX] a sample-mode BILINEAR with SEQF, ["table"] the hyperplane-table load,
    ["frame"] a FENCE with FRAME, and ["opcode", OPC] or ["activation", FUNC] an illegal
    instruction. Every result is stored."""
    rng = setup.rng
    r = setup.registers
    width = height = 16
    r.set("LAG", case.get("lag", 64))
    r.set("VIEWS", 2)
    r.set("MAP_SIZE", (height << 16) | width)
    r.set("CHANNELS", 32)
    r.set("HYPS", 16)
    r.set("SIG_K", 8)
    r.set("INVD_BASE", 0.25)
    r.set("INVD_STEP", 0.05)
    r.set("INVD_SCALE", 20.0)
    r.set("INVD_OFFSET", -5.0)
    for i, value in enumerate((1, 0, 0, 0, 1, 0, 0, 0, 1)):
        r.set(f"HOMO_M{i}_V1", float(value))
    p = setup.program

    # inputs
    table = rng.normal(0, 1, 8 * 32).astype(np.float16)
    setup.memory.write(DATA_BASE, table.tobytes(), track=False)
    setup.region(DATA_BASE, 512, "hyperplane table")
    probabilities = np.zeros((64, 16), dtype=np.float32)
    probabilities[np.arange(64), rng.integers(0, 16, 64)] = 1.0
    _load_words(setup, p, 0x000, 64, DATA_BASE + 0x1000, "probabilities", probabilities.view(np.float16))
    _load_words(setup, p, 0x040, 64, DATA_BASE + 0x2000, "reference features")
    _load_words(setup, p, 0x100, 64, DATA_BASE + 0x3000, "depth words before")
    image = rng.normal(0, 1, (height, width, 32)).astype(np.float16)
    vstr = 4 * ((width // 2 + 3) // 4) * ((height // 2 + 1) // 2)
    size = write_sampling_map(setup.memory, MAP_BASE + 512 * vstr, image)
    setup.region(MAP_BASE + 512 * vstr, size, "sampled map view 1")
    slot = dict(dram_base=MAP_BASE, dram_bytes=2 * 512 * vstr, vstr=vstr, k0=0, kn=0)

    reduces = bilinears = 0
    for step in case["steps"]:
        kind = step[0]
        if kind == "reduce":
            npix, pmask = step[1], step[2] if len(step) > 2 else 0
            p.op(isa.REDUCE, ra_base=0x000, ra_len=npix, w_base=0x100 + 4 * reduces, w_len=(npix + 15) // 16,
                 npix=npix, seqf=1, func=3, cw=0, pmask=pmask, note=f"REDUCE {reduces + 1}, NPIX {npix}")
            reduces += 1
        elif kind == "bilinear":
            npix = step[1]
            p.op(isa.BILINEAR, slot=slot, ra_base=0x040, ra_len=64, rb_base=0xC00, rb_len=1024,
                 w_base=0x400 + 64 * bilinears, w_len=npix, npix=npix, seqf=1, mode=0,
                 x0=8 * (bilinears % 2), y0=8 * (bilinears // 2 % 2), rw=7,
                 note=f"BILINEAR {bilinears + 1}, NPIX {npix}")
            bilinears += 1
        elif kind == "table":
            load(p, 0, 0, DATA_BASE, 512, 512, table=1)
        elif kind == "frame":
            p.fence(frame=1)
        elif kind == "opcode":
            p.raw(isa.put_bits(0, 0, 6, step[1]), "illegal opcode")
        elif kind == "activation":
            p.op(isa.ACTIVATION, ra_base=0x000, ra_len=1, w_base=0x700, w_len=1, func=step[1])
        else:
            raise ValueError(f"unknown step {kind}")
    assert reduces <= 16 and bilinears <= 8, "results would leave their scratchpad regions"

    # results
    out = DATA_BASE + 0x10_0000
    if reduces:
        _store_words(setup, p, 0x100, 4 * reduces, out, "depths")
    if bilinears:
        _store_words(setup, p, 0x400, 64 * bilinears, out + 0x1_0000, "samples")
    p.fence(end=1)
    setup.place()


def dropped_commits(setup, case):
    """Cost-mode lookups around a depth expectation that the vector unit rejects, in the order
    of case["steps"]. ["cost", NPIX] is a cost-mode BILINEAR with SEQF and a W range of its own,
    ["reserved", NPIX] a REDUCE of function 3 with SEQF and reserved bit 127 set, ["reduce", NPIX]
    the same REDUCE without the reserved bit, ["table"] the hyperplane-table load and ["frame"] a
    FENCE with FRAME. The job registers stay at reset except the map, SIG_K and LAG, and nothing
    but the table is loaded, unless case["project"] sets an identity homography that samples the
    map. With case["scores"] each REDUCE reads the scores of the BILINEAR before it, and with
    case["shared_slot"] every BILINEAR uses the parameter slot of the first, so that no SET
    separates it from the REDUCE before it."""
    rng = setup.rng
    r = setup.registers
    width, height = case.get("map", [8, 2])
    r.set("MAP_SIZE", (height << 16) | width)
    r.set("VIEWS", 2)
    r.set("CHANNELS", 32)
    r.set("HYPS", 16)
    r.set("SIG_K", 8)
    r.set("LAG", case.get("lag", 8))
    if case.get("project"):
        r.set("INVD_BASE", 0.25)
        r.set("INVD_STEP", 0.05)
        r.set("INVD_SCALE", 20.0)
        r.set("INVD_OFFSET", -5.0)
        for i, value in enumerate((1, 0, 0, 0, 1, 0, 0, 0, 1)):
            r.set(f"HOMO_M{i}_V1", float(value))
    p = setup.program

    # inputs
    table = rng.normal(0, 1, 8 * 32).astype(np.float16)
    setup.memory.write(DATA_BASE, table.tobytes(), track=False)
    setup.region(DATA_BASE, 512, "hyperplane table")
    image = rng.normal(0, 1, (height, width, 32)).astype(np.float16)
    vstr = 4 * (((width + 1) // 2 + 3) // 4) * (((height + 1) // 2 + 1) // 2)
    size = write_sampling_map(setup.memory, MAP_BASE + 512 * vstr, image)
    setup.region(MAP_BASE + 512 * vstr, size, "sampled map view 1")
    # The sampler can fetch lines for a BILINEAR that the model never reaches.
    setup.checked.append((MAP_BASE + 512 * vstr, size))
    slot = dict(dram_base=MAP_BASE, dram_bytes=2 * 512 * vstr, vstr=vstr, k0=0, kn=0)

    costs = reduces = 0
    scores = None
    for step in case["steps"]:
        kind = step[0]
        if kind == "cost":
            npix = step[1]
            columns = min(npix, width)
            scores = (0x100 + 64 * costs, npix)
            fields = dict(ra_base=0x000, ra_len=npix, rb_base=0x400, rb_len=64, w_base=scores[0],
                          w_len=npix, npix=npix, seqf=1, mode=1, rw=columns - 1)
            note = f"BILINEAR {costs + 1}, NPIX {npix}"
            if case.get("shared_slot") and costs:
                p.op(isa.BILINEAR, xuse=1, xslot=first_slot, note=note, **fields)
            else:
                first_slot = p.next_slot
                p.op(isa.BILINEAR, slot=slot, note=note, **fields)
            costs += 1
        elif kind in ("reserved", "reduce"):
            npix = step[1]
            source = scores if case.get("scores") and scores else (0x040, npix)
            reserved = 0x20 if kind == "reserved" else 0
            p.op(isa.REDUCE, ra_base=source[0], ra_len=source[1], w_base=0x080 + 4 * reduces,
                 w_len=(npix + 15) // 16, npix=npix, seqf=1, func=3, cw=0, vec_rsvd=reserved,
                 note=f"REDUCE {reduces + 1}, NPIX {npix}" + (", reserved bit" if reserved else ""))
            reduces += 1
        elif kind == "table":
            load(p, 0, 0, DATA_BASE, 512, 512, table=1)
        elif kind == "frame":
            p.fence(frame=1)
        else:
            raise ValueError(f"unknown step {kind}")
    assert costs <= 8 and reduces <= 16, "results would leave their scratchpad regions"
    p.fence(end=1)
    setup.place()


DIRECTED["bilinear_sample"] = bilinear_sample
DIRECTED["lag_violation"] = lag_violation
DIRECTED["commit_steps"] = commit_steps
DIRECTED["dropped_commits"] = dropped_commits


# COMPUTE CLASSES

def _load_words(setup, p, spm_base, words, address, label, values=None):
    data = values if values is not None else setup.rng.normal(0, 1, 32 * words).astype(np.float16)
    raw = np.frombuffer(np.ascontiguousarray(data).tobytes(), dtype=np.uint8)
    assert len(raw) == 64 * words
    rows = (words + 15) // 16
    padded = raw.tobytes() + bytes(1024 * rows - len(raw)) if words > 256 else raw.tobytes()
    setup.memory.write(address, padded, track=False)
    setup.region(address, 64 * words, label)
    if words <= 256:
        load(p, spm_base, words, address, 64 * words, 64 * words)
    else:
        load(p, spm_base, 16 * rows, address, 1024 * rows, 1024, rows, dy=16, sx=1, sy=16)
    return data


def _store_words(setup, p, spm_base, words, address, label):
    rows = (words + 15) // 16
    if words <= 256:
        store(p, spm_base, words, address, 64 * words, 64 * words, stream=1)
    else:
        store(p, spm_base, 16 * rows, address, 1024 * rows, 1024, rows, dy=16, sx=1, sy=16, stream=1)
    setup.region(address, 64 * words, label)


def compute_mix(setup, case):
    rng = setup.rng
    p = setup.program
    setup.registers.set("EPSILON", 1e-3)
    source = DATA_BASE
    out = DATA_BASE + 0x10_0000

    # CONV 3x3 stride 2, pad 1, 64 to 32 channels, with scale and bias and ReLU
    width, height = 9, 7
    _load_words(setup, p, 0x000, width * height * 2, source, "conv input")
    weights = rng.normal(0, 0.2, 9 * 2 * 32 * 32).astype(np.float16)
    scale_bias = np.concatenate([rng.uniform(0.5, 1.5, 32), rng.normal(0, 0.1, 32)]).astype(np.float32)
    blob = np.concatenate([np.frombuffer(weights.tobytes(), dtype=np.uint8),
                           np.frombuffer(scale_bias.tobytes(), dtype=np.uint8)])
    _load_words(setup, p, 0x1000, 9 * 2 * 32 + 4, source + 0x1_0000, "conv weights", blob.view(np.float16))
    out_w, out_h = 5, 4
    conv = dict(inw=width - 1, inh=height - 1, ox0=0, oy0=0, otw=out_w - 1, oth=out_h - 1)
    p.op(isa.CONV, slot=conv, ra_base=0, ra_len=width * height * 2, rb_base=0x1000, rb_len=9 * 64 + 4,
         w_base=0x200, w_len=out_w * out_h, ksize=3, stride2=1, pad=1, cinw=1, coutw=0, sb=1, relu=1)
    _store_words(setup, p, 0x200, out_w * out_h, out, "conv output")

    # INT8 GEMM, M 20, K 128, N 64
    a = rng.integers(-128, 128, 20 * 128, dtype=np.int8)
    b = rng.integers(-128, 128, 64 * 64 * 2, dtype=np.int8)
    _load_words(setup, p, 0x300, 40, source + 0x2_0000, "int8 A", a.view(np.float16))
    _load_words(setup, p, 0x1300, 128, source + 0x3_0000, "int8 B", b.view(np.float16))
    p.op(isa.GEMM, ra_base=0x300, ra_len=40, rb_base=0x1300, rb_len=128, w_base=0x400, w_len=40,
         int8=1, kw=1, nw=1, mm=19)
    _store_words(setup, p, 0x400, 40, out + 0x1000, "int8 GEMM output")

    # NORM LayerNorm and folded BatchNorm over 12 pixels of 64 channels
    _load_words(setup, p, 0x500, 24, source + 0x4_0000, "norm input")
    params = np.concatenate([rng.uniform(0.5, 1.5, 64), rng.normal(0, 0.2, 64)]).astype(np.float32)
    _load_words(setup, p, 0x1400, 8, source + 0x5_0000, "norm parameters", params.view(np.float16))
    p.op(isa.NORM, ra_base=0x500, ra_len=24, rb_base=0x1400, rb_len=8, w_base=0x540, w_len=24,
         mode=0, cw=1, pix=11)
    p.op(isa.NORM, ra_base=0x500, ra_len=24, rb_base=0x1400, rb_len=8, w_base=0x580, w_len=24,
         mode=1, cw=1, pix=11)
    _store_words(setup, p, 0x540, 24, out + 0x2000, "LayerNorm output")
    _store_words(setup, p, 0x580, 24, out + 0x3000, "BatchNorm output")

    # ACTIVATION: ReLU, GELU and sigmoid in FP16 and FP32, softmax with a window
    data = (rng.normal(0, 4, 32 * 8)).astype(np.float16)
    data[:6] = np.array([0.0, -0.0, np.inf, -np.inf, np.nan, 65504.0], dtype=np.float16)
    _load_words(setup, p, 0x600, 8, source + 0x6_0000, "activation input FP16", data)
    data32 = rng.normal(0, 6, 16 * 8).astype(np.float32)
    _load_words(setup, p, 0x610, 8, source + 0x7_0000, "activation input FP32", data32.view(np.float16))
    scores = rng.normal(0, 3, 16 * 8).astype(np.float32)
    scores[20:40] = -np.inf
    scores[64:96] = -np.inf
    scores[96:128] = 1.5  # a flat cost volume
    scores[100] = 1.75
    _load_words(setup, p, 0x620, 8, source + 0x8_0000, "softmax scores", scores.view(np.float16))
    for number, (func, f32, base) in enumerate([(0, 0, 0x600), (1, 0, 0x600), (2, 0, 0x600),
                                                 (0, 1, 0x610), (1, 1, 0x610), (2, 1, 0x610)]):
        p.op(isa.ACTIVATION, ra_base=base, ra_len=8, w_base=0x640 + 8 * number, w_len=8,
             func=func, f32=f32, cw=3, pix=1)
    p.op(isa.ACTIVATION, ra_base=0x620, ra_len=8, w_base=0x670, w_len=8, func=3, cw=1, pix=3)
    p.op(isa.ACTIVATION, ra_base=0x620, ra_len=8, w_base=0x678, w_len=8, func=3, neg=1, cw=1, pix=3)
    _store_words(setup, p, 0x640, 64, out + 0x4000, "activation outputs")

    # REDUCE sum, max and mean over channels and over pixels, the partial words cleared first
    _load_words(setup, p, 0x700, 24, source + 0x9_0000, "zeros", np.zeros(32 * 24, dtype=np.float16))
    for number, (func, axis) in enumerate([(0, 0), (1, 0), (2, 0), (0, 1), (1, 1), (2, 1)]):
        p.op(isa.REDUCE, ra_base=0x500, ra_len=24, w_base=0x700 + 4 * number, w_len=4,
             func=func, axis=axis, cw=1, pix=11)
    _store_words(setup, p, 0x700, 24, out + 0x5000, "reduce outputs")
    p.fence(end=1)
    setup.place()


DIRECTED["compute_mix"] = compute_mix


# PATH DECISIONS

def decide_paths(setup, case):
    r = setup.registers
    r.set("MAP_SIZE", (16 << 16) | 16)
    r.set("TILE", 2)
    r.set("TAU_F", 0.5)
    r.set("TAU_D", 0.25)
    nan, inf = float("nan"), float("inf")
    statistics = [(0.25, 0.0), (0.5, 0.1), (0.5, 0.25), (nan, 0.0), (0.1, nan), (inf, inf), (-0.0, 9.0),
                  (0.4999999, 0.2499999)]
    p = setup.program
    source = DATA_BASE
    words = np.zeros((len(statistics), 16), dtype=np.float32)
    for i, (variance, deviation) in enumerate(statistics):
        words[i, 0], words[i, 1], words[i, 2] = variance, 1.5, deviation
    setup.memory.write(source, words.tobytes(), track=False)
    setup.region(source, words.nbytes, "statistics words")
    markers = np.arange(3 * 32, dtype=np.float16).reshape(3, 32) + 1
    setup.memory.write(source + 0x1000, markers.tobytes(), track=False)
    load(p, 0x10, 3, source + 0x1000, 3 * 64, 3 * 64)
    load(p, 0x20, len(statistics), source, words.nbytes, words.nbytes, stream=1)
    out = DATA_BASE + 0x10_0000
    for i in range(len(statistics)):
        p.op(isa.PATH_BEGIN, tx=i % 4, ty=i // 4)
        slot_base = out + 0x400 * i
        # before DECIDE the path is Full
        store(p, 0x12, 1, slot_base, 64, 64, pmask=4, stream=2)
        store(p, 0x10, 1, slot_base + 0x40, 64, 64, pmask=3, stream=3)
        p.op(isa.PATH_DECIDE, ra_base=0x20 + i, ra_len=1)
        for path in range(3):
            store(p, 0x10 + path, 1, slot_base + 0x100 + 0x80 * path, 64, 64, pmask=1 << path, stream=path)
        setup.checked.append((slot_base, 0x400))
        setup.region(slot_base, 0x400, f"tile {i} markers")
    p.fence(end=1)
    setup.place()


# DIRECTED GAUSSIANS

def gaussian_directed(setup, case):
    r = setup.registers
    r.set("MAP_SIZE", (8 << 16) | 8)
    r.set("TILE", 2)
    r.set("SH_DEGREE", case.get("sh_degree", 3))
    if "quat_thresh" in case:
        r.set("QUAT_THRESH", case["quat_thresh"])
    r.set("REF_INV_FX", float(np.float32(1 / 60.0)))
    r.set("REF_INV_FY", float(np.float32(1 / 58.0)))
    r.set("REF_CX", 4.0)
    r.set("REF_CY", 3.5)
    rotation = scene.Rotation.from_euler("xyz", [0.3, -0.2, 0.1]).as_matrix()
    for i, value in enumerate(rotation.reshape(-1)):
        r.set(f"REF_ROT{i}", float(value))
    # the camera sits 2.5 from the origin, so the surface passes close to it
    centre = -2.5 * rotation[:, 2] + np.array([0.01, -0.02, 0.03])
    for i, value in enumerate(centre):
        r.set(f"REF_TRANS{i}", float(value))
    rec_base, tile_tab, pix_tab = OUTPUT_BASE, OUTPUT_BASE + 0x4000, OUTPUT_BASE + 0x5000
    for name, address in (("REC_BASE", rec_base), ("TILE_TAB_BASE", tile_tab), ("PIX_TAB_BASE", pix_tab)):
        r.set(name + "_LO", address & 0xFFFFFFFF)
        r.set(name + "_HI", address >> 32)

    rng = setup.rng
    quaternions = [[1.312, -0.446, -1.087, 0.9707], [1, 0, 0, 0], [0.5, 0.5, -0.5, 0.5],
                   [0.001, 0.0, 0.0, 0.0], [3.0, -40.0, 0.25, 7.0], [-1, 0, 0, 1e-3],
                   [0.2, 0.9, -0.3, 0.1], [1e-3, 1e-3, 0, 0]]
    quaternions += [list(rng.normal(size=4)) for _ in range(8)]
    extra = [[float(v) for v in q] for q in case.get("extra_quaternions", [])]
    if extra:
        quaternions[-len(extra):] = extra
    count = len(quaternions)
    rows = np.zeros((count, 64), dtype=np.float16)
    for i, q in enumerate(quaternions):
        rows[i, 0:4] = q
        rows[i, 4:7] = rng.uniform(0.001, 0.5, 3) * rng.choice([-1, 1], 3)
        rows[i, 7] = rng.normal(0, 3)
        if i == 0:
            rows[i, 8:56] = rng.uniform(-1.7, 1.7, 48)
        elif i == 1:
            rows[i, 8:56] = rng.choice([-1, 1], 48) * 10.0 ** rng.uniform(-7, 4.8, 48)
        else:
            rows[i, 8:56] = rng.normal(0, 1, 48)
    depths = np.array([2.5 + 0.01 * i for i in range(count)], dtype=np.float32)
    depths[2] = 2.4999
    source = DATA_BASE
    setup.memory.write(source, rows.tobytes(), track=False)
    setup.memory.write(source + 0x1000, depths.tobytes(), track=False)
    setup.region(source, rows.nbytes, "raw rows")
    setup.region(source + 0x1000, depths.nbytes, "depths")
    p = setup.program
    load(p, 0x40, 2 * count, source, rows.nbytes, rows.nbytes)
    load(p, 0x30, (count + 15) // 16, source + 0x1000, depths.nbytes, depths.nbytes, stream=1)
    p.op(isa.PATH_BEGIN, tx=0, ty=0)
    slot = dict(dram_base=OUTPUT_BASE, dram_bytes=case.get("emit_bytes", 0x6000))
    rb_len = 2 * count - case.get("rb_short", 0)
    p.op(isa.PATH_EMIT, slot=slot, ra_base=0x30, ra_len=(count + 15) // 16, rb_base=0x40, rb_len=rb_len,
         npix=count, batch=0, last=1)
    p.fence(end=1)
    lines = (1, 1, 2, 3)[case.get("sh_degree", 3)]
    setup.region(rec_base, 64 * lines * 16, "records")
    setup.region(tile_tab, 8, "tile_table")
    setup.region(pix_tab, 64, "pixel_table")
    setup.place()


DIRECTED["decide_paths"] = decide_paths
DIRECTED["gaussian_directed"] = gaussian_directed


# RANDOM HAZARDS

def hazard_mix(setup, case):
    """Random loads, stores and compute operations on shared ranges, so most
    pairs of neighbouring operations meet in the scratchpad or in memory."""
    rng = setup.rng
    p = setup.program
    buffer = DATA_BASE
    buffer_bytes = 0x4000
    pools = [(0x000, 256), (0x1000, 256)]
    values = rng.normal(0, 1, buffer_bytes // 2).astype(np.float16)
    setup.memory.write(buffer, values.tobytes(), track=False)
    setup.region(buffer, buffer_bytes, "shared buffer")
    for base, words in pools:
        _load_words(setup, p, base, words, buffer + 0x8000 + 64 * base, f"scratchpad image {base:#x}")

    def pick(words):
        base, size = pools[rng.integers(0, 2)]
        start = int(rng.integers(0, size - words + 1))
        return base + start

    def disjoint(*ranges):
        for i, (a, la) in enumerate(ranges):
            for b, lb in ranges[i + 1:]:
                if a < b + lb and b < a + la:
                    return False
        return True

    count = 0
    while count < case.get("operations", 60):
        kind = rng.choice(["load", "store", "gemm", "act", "reduce", "norm"])
        if kind in ("load", "store"):
            length = int(rng.integers(1, 1025))
            offset = int(rng.integers(0, buffer_bytes - length))
            words = (length + 63) // 64
            spm = pick(words)
            if kind == "load":
                load(p, spm, words, buffer + offset, length, length, stream=int(rng.integers(0, 4)))
            else:
                store(p, spm, words, buffer + offset, length, length, stream=int(rng.integers(0, 4)))
        elif kind == "gemm":
            m = int(rng.integers(1, 40))
            a, b, w = pick(m), pick(32), pick(m)
            if not disjoint((a, m), (b, 32), (w, m)):
                continue
            p.op(isa.GEMM, ra_base=a, ra_len=m, rb_base=b, rb_len=32, w_base=w, w_len=m, kw=0, nw=0, mm=m - 1,
                 relu=int(rng.integers(0, 2)))
        elif kind == "act":
            n = int(rng.integers(1, 48))
            a, w = pick(n), pick(n)
            if not disjoint((a, n), (w, n)):
                continue
            p.op(isa.ACTIVATION, ra_base=a, ra_len=n, w_base=w, w_len=n, func=int(rng.choice([0, 1, 2])),
                 cw=0, pix=n - 1)
        elif kind == "reduce":
            n = int(rng.integers(1, 64))
            a, w = pick(n), pick((n + 15) // 16)
            if not disjoint((a, n), (w, (n + 15) // 16)):
                continue
            p.op(isa.REDUCE, ra_base=a, ra_len=n, w_base=w, w_len=(n + 15) // 16, func=int(rng.integers(0, 3)),
                 axis=0, cw=0, pix=n - 1)
        else:
            n = int(rng.integers(1, 32))
            a, b, w = pick(n), pick(4), pick(n)
            if not disjoint((a, n), (b, 4), (w, n)):
                continue
            p.op(isa.NORM, ra_base=a, ra_len=n, rb_base=b, rb_len=4, w_base=w, w_len=n, mode=1, cw=0, pix=n - 1)
        count += 1
    for base, words in pools:
        _store_words(setup, p, base, words, buffer + 0x2_0000 + 64 * base, f"final scratchpad {base:#x}")
    p.fence(end=1)
    setup.checked.append((buffer, buffer_bytes))
    setup.place(size=1024)


DIRECTED["hazard_mix"] = hazard_mix


# SINGLE OPERATIONS

def op_list(setup, case):
    """Random FP16 words loaded into the scratchpad, then the listed operations
    as written, then stores of the listed scratchpad ranges."""
    p = setup.program
    source = DATA_BASE + 0x40_0000
    for address, length in case.get("data", []):
        setup.fill(int(address, 0), length, f"data {address}")
    for number, (base, words) in enumerate(case.get("fill", [])):
        _load_words(setup, p, base, words, source + 0x1_0000 * number, f"fill {base:#x}")
    for entry in case.get("ops", []):
        opc = getattr(isa, entry["op"])
        fields = dict(entry.get("fields", {}))
        slot = entry.get("slot")
        if slot is not None:
            slot = {key: int(value, 0) if isinstance(value, str) else value for key, value in slot.items()}
        p.op(opc, slot=slot, note=entry.get("note", entry["op"]), **fields)
    out = DATA_BASE + 0x100_0000
    for number, (base, words) in enumerate(case.get("store", [])):
        _store_words(setup, p, base, words, out + 0x1_0000 * number, f"result {base:#x}")
    p.fence(end=1)
    setup.place()


DIRECTED["op_list"] = op_list
DIRECTED["sh_near_zero"] = shdirected.sh_near_zero
DIRECTED["sparse_tile"] = sparsecases.sparse_tile
DIRECTED["mx_conv"] = mxcases.mx_conv
DIRECTED["mx_gemm"] = mxcases.mx_gemm
DIRECTED["mx_attention"] = mxcases.mx_attention
DIRECTED["stall_free"] = stallfree.stall_free
DIRECTED["mx_drain"] = fusedcases.mx_drain
DIRECTED["mx_int8_drain"] = fusedcases.mx_int8_drain
DIRECTED["stats_paths"] = fusedcases.stats_paths
DIRECTED["vec_fused"] = fusedcases.vec_fused
DIRECTED["bilinear_outside"] = edgecases.bilinear_outside
DIRECTED["tile_cut"] = edgecases.tile_cut
DIRECTED["fault_lookups"] = faultcases.fault_lookups
DIRECTED["restart_steps"] = restartcases.restart_steps
DIRECTED["retire_at_abort"] = abortcases.retire_at_abort
DIRECTED["spm_contention"] = stresscases.spm_contention
DIRECTED["vec_chain"] = stresscases.vec_chain
DIRECTED["smp_busy"] = stresscases.smp_busy


def _case_errors(setup, case):
    for start, length, direction, resp in case.get("errors", []):
        start = int(start, 0) if isinstance(start, str) else start
        setup.memory.errors.append((start, start + length, direction, resp))


# MEASUREMENT PROGRAMS

def mx_stream(setup, case):
    """3x3 FP16 convolution, 128 to 128 channels, over a 32x32 output tile. The
    weights are loaded once and the input rows stream through two rings of four
    rows, so the loads for one band of two output rows run under the previous
    band's CONV. No weight ring is used."""
    rng = setup.rng
    p = setup.program
    side, slices, band = 32, 4, 2
    ring_rows = 4
    row_words = side * slices
    row_bytes = 64 * row_words
    weight_words = 9 * slices * 32 * slices
    rings = (weight_words, weight_words + ring_rows * row_words)
    outputs = (rings[1] + ring_rows * row_words, rings[1] + ring_rows * row_words + band * row_words)
    assert outputs[1] + band * row_words <= isa.SPM_WORDS

    source = INPUT_BASE
    features = rng.normal(0, 1, (side, side, 32 * slices)).astype(np.float16)
    setup.memory.write(source, features.tobytes(), track=False)
    setup.region(source, features.nbytes, "input map")
    weights = rng.normal(0, 1 / np.sqrt(9 * 32 * slices), 32 * weight_words).astype(np.float16)
    setup.memory.write(WEIGHT_BASE, weights.tobytes(), track=False)
    setup.region(WEIGHT_BASE, weights.nbytes, "weights")
    out = OUTPUT_BASE
    setup.region(out, side * row_bytes, "output map")

    # weights in pieces of at most 256 rows of 1 KB
    rows = weight_words // 16
    for first in range(0, rows, 144):
        count = min(144, rows - first)
        load(p, 16 * first, 16 * count, WEIGHT_BASE + 1024 * first, 1024 * count, 1024, count,
             dy=16, sx=1, sy=16, stream=0)

    def load_band(number):
        ring = rings[number % 2]
        wanted = range(max(0, band * number - 1), min(side, band * number + band + 1))
        runs = []
        for y in wanted:
            if runs and y % ring_rows != 0:
                runs[-1].append(y)
            else:
                runs.append([y])
        for run in runs:
            load(p, ring + (run[0] % ring_rows) * row_words, len(run) * row_words,
                 source + run[0] * row_bytes, len(run) * row_bytes, row_bytes, len(run),
                 dy=row_words, sx=1, sy=row_words, stream=2 + number % 2)

    bands = side // band
    load_band(0)
    load_band(1)
    for number in range(bands):
        ring, buffer = rings[number % 2], outputs[number % 2]
        slot = dict(inw=side - 1, inh=side - 1, ox0=0, oy0=band * number, otw=side - 1, oth=band - 1)
        p.op(isa.CONV, slot=slot, ra_base=ring, ra_len=ring_rows * row_words, rb_base=0,
             rb_len=weight_words, w_base=buffer, w_len=band * row_words, ksize=3, pad=1,
             cinw=slices - 1, coutw=slices - 1, ring=3, note=f"CONV band {number}")
        store(p, buffer, band * row_words, out + band * number * row_bytes, band * row_bytes,
              row_bytes, band, dy=row_words, sx=1, sy=row_words, stream=1)
        if number + 2 < bands:
            load_band(number + 2)
    p.fence(end=1)
    setup.place()


def mx_stream_ring(setup, case):
    """3x3 FP16 convolution, 128 to 128 channels, over a 32x32 output tile, as
    one CONV per band of four output rows that covers all four output-channel
    groups. The weights stream through the weight ring with the load handshake,
    so every band reloads them while it runs. The input rows of the next band go
    to the other of two rings of eight rows."""
    rng = setup.rng
    p = setup.program
    side, slices, band = 32, 4, 4
    ring_rows = 8
    row_words = side * slices
    row_bytes = 64 * row_words
    weight_words = 9 * slices * 32 * slices
    wring = 8
    quarter = (1 << (wring + 3)) // 4
    chunks = weight_words // quarter
    # The ring fills the weight region, so that the ring loads meet the weight reads and not the
    # activation reads, which must come one a cycle.
    weight_ring = 4096
    rings = (0, ring_rows * row_words)
    outputs = (2 * ring_rows * row_words, 2 * ring_rows * row_words + band * row_words)
    assert outputs[1] + band * row_words <= weight_ring and weight_words % quarter == 0

    source = INPUT_BASE
    features = rng.normal(0, 1, (side, side, 32 * slices)).astype(np.float16)
    setup.memory.write(source, features.tobytes(), track=False)
    setup.region(source, features.nbytes, "input map")
    weights = rng.normal(0, 1 / np.sqrt(9 * 32 * slices), 32 * weight_words).astype(np.float16)
    # word ((t CW + s) 32 + c) OW + g of the resident layout, reordered to the ring's
    # ((g K^2 + t) CW + s) 32 + c
    stream = weights.reshape(9, slices, 32, slices, 32).transpose(3, 0, 1, 2, 4).copy()
    setup.memory.write(WEIGHT_BASE, stream.tobytes(), track=False)
    setup.region(WEIGHT_BASE, stream.nbytes, "weight stream")
    out = OUTPUT_BASE
    setup.region(out, side * row_bytes, "output map")

    # A chunk goes as two rows of 16 KB, the longest a row can be, so that few rows are in
    # flight for a load engine to track.
    def weight_load(slot, chunk, wsync, stream=0):
        row_words = 256
        rows = quarter // row_words
        dram = dma_slot(WEIGHT_BASE + 64 * quarter * chunk, 64 * quarter, 64 * row_words - 1, rows - 1,
                        row_words)
        p.op(isa.DMA_LOAD, slot=dram, w_base=weight_ring + slot * quarter, w_len=quarter, sx=1,
             sy=row_words, stream=stream, wsync=wsync, note=f"weight chunk {chunk} to slot {slot}")

    def load_band(number):
        ring = rings[number % 2]
        wanted = range(max(0, band * number - 1), min(side, band * number + band + 1))
        runs = []
        for y in wanted:
            if runs and y % ring_rows != 0:
                runs[-1].append(y)
            else:
                runs.append([y])
        for run in runs:
            load(p, ring + (run[0] % ring_rows) * row_words, len(run) * row_words,
                 source + run[0] * row_bytes, len(run) * row_bytes, row_bytes, len(run),
                 dy=row_words, sx=1, sy=row_words, stream=2 + number % 2)

    def store_band(number):
        buffer = outputs[number % 2]
        store(p, buffer, band * row_words, out + band * number * row_bytes, band * row_bytes,
              row_bytes, band, dy=row_words, sx=1, sy=row_words, stream=1)

    # The first CONV starts the ring cold, so ring load j brings chunk j of the segment into slot
    # j mod 4 and the array starts once chunk 0 is in. The stream restarts at every band. Each
    # band's loads follow its CONV directly, as the decode rules ask, and reach one chunk into
    # the next band, so that a band never starts on a chunk still in flight.
    bands = side // band
    load_band(0)
    loads = 0
    for number in range(bands):
        ring, buffer = rings[number % 2], outputs[number % 2]
        slot = dict(inw=side - 1, inh=side - 1, ox0=0, oy0=band * number, otw=side - 1, oth=band - 1,
                    wfirst=(number * chunks) % 4)
        p.op(isa.CONV, slot=slot, ra_base=ring, ra_len=ring_rows * row_words, rb_base=weight_ring,
             rb_len=4 * quarter, w_base=buffer, w_len=band * row_words, ksize=3, pad=1,
             cinw=slices - 1, coutw=slices - 1, ring=4, wring=wring, wsync=1, wcold=int(number == 0),
             note=f"CONV band {number}")
        while loads < (number + 1) * chunks + (1 if number + 1 < bands else 0):
            weight_load(loads % 4, loads % chunks, 1)
            loads += 1
        if number > 0:
            store_band(number - 1)
        if number + 1 < bands:
            load_band(number + 1)
    store_band(bands - 1)
    p.fence(end=1)
    # about 300 entries with the parameter SETs of every load
    setup.place(size=512)


def record_stream(setup, case):
    """One tile of T = 32 on the Full path: 1,024 Gaussians in 16 EMITs from rows
    loaded beforehand, so the record writes set the pace."""
    r = setup.registers
    side = 32
    degree = case.get("sh_degree", 3)
    r.set("MAP_SIZE", (side << 16) | side)
    r.set("TILE", 5)
    r.set("SH_DEGREE", degree)
    r.set("REF_INV_FX", float(np.float32(1 / 40.0)))
    r.set("REF_INV_FY", float(np.float32(1 / 40.0)))
    r.set("REF_CX", 16.0)
    r.set("REF_CY", 16.0)
    for i, value in enumerate(np.eye(3).reshape(-1)):
        r.set(f"REF_ROT{i}", float(value))
    pixels = side * side
    lines = (1, 1, 2, 3)[degree]
    rec_base = OUTPUT_BASE
    tile_tab = rec_base + 64 * lines * pixels
    pix_tab = tile_tab + 0x1000
    for name, address in (("REC_BASE", rec_base), ("TILE_TAB_BASE", tile_tab), ("PIX_TAB_BASE", pix_tab)):
        r.set(name + "_LO", address & 0xFFFFFFFF)
        r.set(name + "_HI", address >> 32)

    rng = setup.rng
    rows = np.zeros((pixels, 64), dtype=np.float16)
    rows[:, 0:4] = rng.normal(size=(pixels, 4)) + np.array([2.0, 0, 0, 0])
    rows[:, 4:7] = rng.uniform(0.001, 0.5, (pixels, 3)) * rng.choice([-1, 1], (pixels, 3))
    rows[:, 7] = rng.normal(0, 3, pixels)
    rows[:, 8:56] = rng.normal(0, 1, (pixels, 48))
    depths = rng.uniform(1.5, 3.5, pixels).astype(np.float32)
    source = DATA_BASE
    setup.memory.write(source, rows.tobytes(), track=False)
    setup.memory.write(source + 0x10_0000, depths.tobytes(), track=False)
    setup.region(source, rows.nbytes, "raw rows")
    setup.region(source + 0x10_0000, depths.nbytes, "depths")
    p = setup.program
    raw_spm, depth_spm = 0x100, 0x1000
    load(p, raw_spm, 2 * pixels, source, rows.nbytes, 1024, rows.nbytes // 1024, dy=16, sx=1, sy=16)
    load(p, depth_spm, pixels // 16, source + 0x10_0000, depths.nbytes, depths.nbytes, stream=1)
    p.op(isa.PATH_BEGIN, tx=0, ty=0)
    slot = dict(dram_base=rec_base, dram_bytes=pix_tab + 4 * pixels - rec_base)
    batches = pixels // 64
    for batch in range(batches):
        p.op(isa.PATH_EMIT, slot=slot, ra_base=depth_spm + 4 * batch, ra_len=4,
             rb_base=raw_spm + 128 * batch, rb_len=128, npix=64, batch=batch,
             last=int(batch == batches - 1), note=f"PATH.EMIT batch {batch}")
    p.fence(end=1)
    setup.region(rec_base, 64 * lines * pixels, "records")
    setup.region(tile_tab, 8, "tile table")
    setup.region(pix_tab, 4 * pixels, "pixel table")
    setup.place()


DIRECTED["mx_stream"] = mx_stream
DIRECTED["mx_stream_ring"] = mx_stream_ring
DIRECTED["record_stream"] = record_stream


def smp_stream(setup, case):
    """Cost volumes of several 8x8 pixel blocks back to back, with the cameras of
    the scene generator, so the sampler runs with realistic tap reuse."""
    rng = setup.rng
    r = setup.registers
    width, height, channels, views, hyps = (case[key] for key in ("width", "height", "channels", "views", "hyps"))
    slices = channels // 32
    r.set("VIEWS", views)
    r.set("MAP_SIZE", (height << 16) | width)
    r.set("CHANNELS", channels)
    r.set("HYPS", hyps)
    world = scene.Scene(rng, channels, case.get("scene", "planar"))
    cameras = scene.make_cameras(rng, views, width, height)

    class Views:
        pass

    shape = Views()
    shape.views = views
    _camera_registers(setup, shape, cameras, hyps, case.get("near", 1.2), case.get("far", 4.0))
    qwl, qhl = ((width + 1) // 2 + 3) // 4, ((height + 1) // 2 + 1) // 2
    vstr = 4 * slices * qwl * qhl
    reference = None
    for view, camera in enumerate(cameras):
        features, depth = world.features(camera, rng)
        if view == 0:
            reference = features
            continue
        size = write_sampling_map(setup.memory, MAP_BASE + 512 * vstr * view, features)
        setup.region(MAP_BASE + 512 * vstr * view, size, f"sampled map view {view}")

    p = setup.program
    slot = dict(dram_base=MAP_BASE, dram_bytes=512 * vstr * views, vstr=vstr)
    blocks = case.get("blocks", [[8, 8], [16, 8], [8, 16], [16, 16]])
    out_words = 64 * hyps // 16
    cache_base, cache_words = case.get("cache", [0xC00, 1024])
    out_base = case.get("out_base", 0x1000)
    ref_base = case.get("ref_base", 0)
    for number, (x0, y0) in enumerate(blocks):
        block = np.ascontiguousarray(reference[y0:y0 + 8, x0:x0 + 8]).reshape(-1)
        _load_words(setup, p, ref_base + 0x100 * number, 64 * slices, DATA_BASE + 0x10_0000 * number,
                    f"reference block {number}", block)
    for number, (x0, y0) in enumerate(blocks):
        p.op(isa.BILINEAR, slot=slot, ra_base=ref_base + 0x100 * number, ra_len=64 * slices, rb_base=cache_base,
             rb_len=cache_words, w_base=out_base + out_words * number, w_len=out_words, npix=64, mode=1, x0=x0,
             y0=y0, rw=7, note=f"BILINEAR block {number}")
    for number in range(len(blocks)):
        _store_words(setup, p, out_base + out_words * number, out_words, OUTPUT_BASE + 0x10_0000 * number,
                     f"cost volume {number}")
    p.fence(end=1)
    setup.place()


DIRECTED["smp_stream"] = smp_stream


# OVERLAP RULE

OVERLAP_MAP_WIDTH = 32
OVERLAP_MAP_HEIGHT = 32


def _overlap_operation(setup, kind, ra, rb, w, extra, note=""):
    """One operation of the class with the given ranges, each (base, words) or None."""
    p = setup.program
    fields = {}
    for name, span in (("ra", ra), ("rb", rb), ("w", w)):
        if span is not None:
            fields[name + "_base"], fields[name + "_len"] = span
    slot = None
    if kind == "CONV":
        fields.update(ksize=1, cinw=0, coutw=0)
        slot = dict(inw=3, inh=3, ox0=0, oy0=0, otw=3, oth=3)
    elif kind == "GEMM":
        fields.update(kw=0, nw=0, mm=15)
    elif kind == "NORM":
        fields.update(mode=1, cw=1, pix=0)
    elif kind == "ACTIVATION":
        fields.update(func=0, cw=0, pix=15)
    elif kind == "REDUCE":
        fields.update(func=0, axis=0, cw=0, pix=15)
    elif kind == "BILINEAR":
        slot = dict(dram_base=MAP_BASE, dram_bytes=512 * setup.meta["vstr"] * 2, vstr=setup.meta["vstr"])
        fields.update(npix=16, mode=1, x0=4, y0=5, rw=15)
    elif kind == "PATH_GATHER":
        fields.update(npix=16, batch=0, row0=0)
    fields.update(extra)
    return p.op(getattr(isa, kind), slot=slot, note=f"{kind} {note}".strip(), **fields)


def overlap(setup, case):
    """An operation of one class between two legal ones of the same class. The
    middle one takes the ranges of the case, the others ranges of their own."""
    kind = case["class"]
    p = setup.program
    rng = setup.rng
    defaults = {
        "CONV": (16, 32, 16), "GEMM": (16, 32, 16), "NORM": (2, 8, 2), "ACTIVATION": (16, None, 16),
        "REDUCE": (16, None, 1), "BILINEAR": (16, 64, 16), "PATH_GATHER": (16, None, 18),
    }[kind]

    if kind == "BILINEAR":
        r = setup.registers
        r.set("INVD_BASE", 0.25)
        r.set("INVD_STEP", 0.05)
        for i, value in enumerate([1.02, 0.03, 0.5, -0.02, 0.98, -0.4, 0.0, 0.0, 1.0]):
            r.set(f"HOMO_M{i}_V1", value)
        for i, value in enumerate([-1.5, 0.75, 0.02]):
            r.set(f"HOMO_B{i}_V1", value)
        qwl, qhl = ((OVERLAP_MAP_WIDTH + 1) // 2 + 3) // 4, ((OVERLAP_MAP_HEIGHT + 1) // 2 + 1) // 2
        vstr = 4 * qwl * qhl
        image = rng.normal(0, 1, (OVERLAP_MAP_HEIGHT, OVERLAP_MAP_WIDTH, 32)).astype(np.float16)
        size = write_sampling_map(setup.memory, MAP_BASE + 512 * vstr, image)
        setup.region(MAP_BASE + 512 * vstr, size, "sampled map view 1")
        setup.meta["vstr"] = vstr

    # inputs of every operation
    _load_words(setup, p, 0x000, 1024, DATA_BASE, "scratchpad image")
    _load_words(setup, p, 0x1000, 2048, DATA_BASE + 0x10_0000, "neighbour image")
    if kind == "PATH_GATHER":
        p.op(isa.PATH_BEGIN, tx=0, ty=0)

    def own(base):
        return [None if words is None else (base + 0x100 * number, words) for number, words in enumerate(defaults)]

    first, last = own(0x1000), own(0x1400)
    given = [case.get(name) for name in ("ra", "rb", "w")]
    middle = [tuple(span) if span is not None else None for span in given]
    _overlap_operation(setup, kind, *first, {})
    _overlap_operation(setup, kind, *middle, case.get("fields", {}), "under test")
    _overlap_operation(setup, kind, *last, {})

    if case.get("store"):
        outputs = [first[2], last[2]] + ([middle[2]] if middle[2] is not None and middle[2][1] else [])
        for number, (base, words) in enumerate(outputs):
            _store_words(setup, p, base, words, OUTPUT_BASE + 0x1_0000 * number, f"result {base:#x}")
    p.fence(end=1)
    setup.place()


DIRECTED["overlap"] = overlap
