import numpy as np

from . import fp, isa
from .dcache import pair_tree
from .machine import FAULT_RANGE, handler
from .spm import Reader, Writer

isa.CLASS_FIELDS[isa.BILINEAR] = [
    ("mode", 102, 1), ("list", 103, 1), ("x0", 104, 8), ("y0", 112, 8),
    ("rw", 120, 6), ("smp_rsvd", 126, 2),
]
isa.SLOT_FIELDS[isa.BILINEAR] = [
    ("vstr", 72, 24), ("k0", 96, 8), ("kn", 104, 8), ("smp_xrsvd", 112, 16),
]

SAMPLE, COST = 0, 1
CACHE_SIZES = (64, 128, 256, 512, 1024, 2048, 4096)


def _check(machine, op):
    f, s = op.f, op.slot
    if s is None or s.dram_bytes == 0 or s.dram_base % 512:
        return False
    if f.smp_rsvd or s.smp_xrsvd or f.npix == 0:
        return False
    if f.rb_len not in CACHE_SIZES or f.rb_base % 32:
        return False
    ranges = op.ranges()
    cache = ranges["rb"]
    for name in ("ra", "w"):
        if name in ranges and ranges[name][0] < cache[0] + cache[1] and cache[0] < ranges[name][0] + ranges[name][1]:
            return False
    if f.mode == SAMPLE and s.k0 + s.kn >= machine.job.hyps:
        return False
    return True


def pixel_list(machine, op, reader):
    f = op.f
    if not f.list:
        width = f.rw + 1
        return [(f.x0 + p % width, f.y0 + p // width) for p in range(f.npix)], 0
    words = [reader.word(f.ra_base), reader.word(f.ra_base + 1)]
    fields = np.concatenate(words).view(np.uint16)
    return [(int(fields[p]) & 0xFF, int(fields[p]) >> 8) for p in range(f.npix)], 2


def project(machine, view, xs, ys, ks):
    """FP32 sample positions for pixel arrays xs, ys and hypotheses ks (broadcast)."""
    job = machine.job
    m = [job.f32(f"HOMO_M{i}_V{view}") for i in range(9)]
    b = [job.f32(f"HOMO_B{i}_V{view}") for i in range(3)]
    x = np.asarray(xs, dtype=np.float32)
    y = np.asarray(ys, dtype=np.float32)
    inv = fp.fma(np.asarray(ks, dtype=np.float32), job.f32("INVD_STEP"), job.f32("INVD_BASE"))
    q = []
    for i in range(3):
        e = fp.add(fp.fma(m[3 * i + 1], y, fp.mul(m[3 * i], x)), m[3 * i + 2])
        q.append(fp.fma(inv, b[i], e))
    r = fp.recip(q[2])
    return fp.mul(q[0], r), fp.mul(q[1], r), q[2]


class MapView:
    """One sampled view in the sampling layout, decoded whole."""

    def __init__(self, machine, op, view):
        job, slot = machine.job, op.slot
        self.machine, self.op = machine, op
        self.width, self.height = job.width, job.height
        self.slices = job.channels // 32
        qw, qh = (self.width + 1) // 2, (self.height + 1) // 2
        qwl, qhl = (qw + 3) // 4, (qh + 1) // 2
        self.start = slot.dram_base
        self.limit = slot.dram_base + slot.dram_bytes
        view_base = slot.dram_base + 512 * slot.vstr * view

        y, x, s = np.meshgrid(np.arange(self.height), np.arange(self.width), np.arange(self.slices),
                              indexing="ij")
        g = 2 * (y % 2) + (x % 2)
        qx, qy = x // 2, y // 2
        line = ((g * self.slices + s) * qhl + qy // 2) * qwl + qx // 4
        self.line_address = (view_base + 512 * line).astype(np.int64)
        address = self.line_address + 64 * (4 * (qy % 2) + (qx % 4))
        # a line with any byte past the declared range counts as outside
        self.inside = (self.line_address >= self.start) & (self.line_address + 512 <= self.limit)

        self.values = np.zeros((self.height, self.width, self.slices, 32), dtype=np.float16)
        if self.inside.any():
            low = int(address[self.inside].min())
            high = int(address[self.inside].max()) + 64
            block = np.frombuffer(machine.memory.read(low, high - low), dtype=np.uint8)
            offsets = (address - low)[..., None] + np.arange(64)
            raw = np.where(self.inside[..., None], block[np.clip(offsets, 0, high - low - 1)], 0)
            self.values = raw.astype(np.uint8).view(np.float16)

    def use(self, xs, ys):
        """Record the lines behind the pixels used: range and AXI faults."""
        lines = np.unique(self.line_address[ys, xs].reshape(-1))
        inside = np.unique(self.line_address[ys, xs][self.inside[ys, xs]])
        if len(inside) < len(lines):
            self.op.faults.add(FAULT_RANGE)
        memory = self.machine.memory
        for start, end, direction, resp in memory.errors:
            if direction == "R" and ((inside < end) & (inside + 512 > start)).any():
                self.op.faults.add(3 if resp == "DECERR" else 4)


def bilinear_samples(machine, op, view_map, u, w, q2):
    """Interpolated slices, (n, S, 32) float16, in the order of the arithmetic."""
    n = len(u)
    slices = view_map.slices
    x0 = np.floor(u)
    y0 = np.floor(w)
    fu = fp.sub(u, x0)
    fw = fp.sub(w, y0)
    gu = fp.sub(np.float32(1), fu)
    gw = fp.sub(np.float32(1), fw)
    # h products are FP32 operations narrowed to FP16
    weights = [fp.to_f16(fp.mul(gu, gw)), fp.to_f16(fp.mul(fu, gw)),
               fp.to_f16(fp.mul(gu, fw)), fp.to_f16(fp.mul(fu, fw))]
    usable = (q2 > 0) & ~np.isnan(u) & ~np.isnan(w)
    # each row of two neighbours is summed from +0, then the two rows are added
    rows = [np.zeros((n, slices, 32), dtype=np.float32) for _ in range(2)]
    found = np.zeros(n, dtype=bool)
    for (a, b), h in zip([(0, 0), (1, 0), (0, 1), (1, 1)], weights):
        xs = x0 + a
        ys = y0 + b
        inside = usable & (xs >= 0) & (xs < view_map.width) & (ys >= 0) & (ys < view_map.height)
        found |= inside
        values = np.zeros((n, slices, 32), dtype=np.float32)
        if inside.any():
            xi = xs[inside].astype(np.int64)
            yi = ys[inside].astype(np.int64)
            view_map.use(xi, yi)
            values[inside] = view_map.values[yi, xi].astype(np.float32)
        rows[b] = rows[b] + h.astype(np.float32)[:, None, None] * values

    # An infinite or NaN u or w makes NaN weights, which would turn the zero
    # neighbours into a NaN sample. A point with no neighbour in the map is +0.
    samples = fp.to_f16(rows[0] + rows[1])
    samples[~found] = 0
    return samples


def _run(machine, op):
    f, job = op.f, machine.job
    cache = machine.units.get("dcache")
    if op.skip:
        if f.seqf and cache is not None:
            for p in range(f.npix):
                cache.lookup(machine, op.seq + p, None)
        return
    reader = Reader(machine, op, "ra")
    writer = Writer(machine, op)
    pixels, coordinate_words = pixel_list(machine, op, reader)
    slices = job.channels // 32
    views = job.views - 1
    hyps = job.hyps
    need_reference = f.mode == COST or f.seqf
    reference = None
    if need_reference:
        reference = np.stack([np.stack([reader.f16(f.ra_base + coordinate_words + slices * p + s)
                                        for s in range(slices)]) for p in range(len(pixels))])

    # depth-cache lookups in pixel order
    windows = [None] * len(pixels)
    if f.seqf:
        for p in range(len(pixels)):
            machine.counters["dc_lookups"] += 1
            start = cache.lookup(machine, op.seq + p, reference[p]) if cache is not None else None
            windows[p] = start

    if f.mode == COST:
        width = hyps >> job.log2r
        sets = []
        for p in range(len(pixels)):
            if windows[p] is None:
                sets.append(range(hyps))
            else:
                sets.append(range(windows[p], windows[p] + width))
        pairs = [(p, k) for p in range(len(pixels)) for k in sets[p]]
    else:
        pairs = [(p, op.slot.k0 + j) for p in range(len(pixels)) for j in range(op.slot.kn + 1)]
    machine.counters["smp_slices"] += len(pairs) * views * slices

    xs = np.array([pixels[p][0] for p, k in pairs], dtype=np.float32)
    ys = np.array([pixels[p][1] for p, k in pairs], dtype=np.float32)
    ks = np.array([k for p, k in pairs], dtype=np.float32)
    samples = []
    for view in range(1, views + 1):
        u, w, q2 = project(machine, view, xs, ys, ks)
        samples.append(bilinear_samples(machine, op, MapView(machine, op, view), u, w, q2))

    if f.mode == COST:
        ref = reference[[p for p, k in pairs]].astype(np.float32)
        score = np.zeros(len(pairs), dtype=np.float32)
        for view_samples in samples:
            partial = pair_tree(ref * view_samples.astype(np.float32))  # (n, S)
            for s in range(slices):
                score = score + partial[:, s]
        volume = np.full((len(pixels), hyps), -np.inf, dtype=np.float32)
        for index, (p, k) in enumerate(pairs):
            volume[p, k] = score[index]
        bits = fp.f32_bits(volume)
        for p in range(len(pixels)):
            for word in range(hyps // 16):
                writer.word(f.w_base + (hyps // 16) * p + word, bits[p, 16 * word:16 * word + 16])
        return

    count = op.slot.kn + 1
    for index, (p, k) in enumerate(pairs):
        j = k - op.slot.k0
        for view in range(1, views + 1):
            data = fp.f16_bits(samples[view - 1][index])
            for s in range(slices):
                writer.word(f.w_base + slices * (count * (views * p + view - 1) + j) + s, data[s])


handler(isa.BILINEAR)((_check, _run))
