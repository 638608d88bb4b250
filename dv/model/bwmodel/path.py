import numpy as np

from . import gaussian, isa, sparse
from .machine import FAULT_ILLEGAL, FAULT_QUAT, FAULT_RANGE, Machine, handler
from .spm import Reader, Writer

isa.CLASS_FIELDS[isa.PATH_BEGIN] = [("tx", 102, 6), ("ty", 108, 6), ("path_rsvd", 114, 14)]
isa.CLASS_FIELDS[isa.PATH_GATHER] = [("batch", 102, 5), ("row0", 107, 5), ("path_rsvd", 112, 16)]
isa.CLASS_FIELDS[isa.PATH_DECIDE] = [("path_rsvd", 102, 26)]
isa.CLASS_FIELDS[isa.PATH_EMIT] = [("batch", 102, 5), ("last", 107, 1), ("path_rsvd", 108, 20)]

L0, L1, FULL = 0, 1, 2

# T: (G, cells in order)
SUBGRID = {
    4: (0, []),
    8: (2, [(0, 0), (1, 1)]),
    16: (2, [(0, 0), (1, 1), (1, 0), (0, 1)]),
    32: (3, [(1, 1), (1, 0), (0, 1), (2, 1), (1, 2), (0, 0)]),
}


class Tile:
    def __init__(self, width, height, side, tx, ty):
        self.side = side
        self.tx, self.ty = tx, ty
        self.x0, self.y0 = tx * side, ty * side
        self.w = min(side, width - self.x0)
        self.h = min(side, height - self.y0)
        self.index = ty * ((width + side - 1) // side) + tx
        self.map_width = width
        self.probes = probe_set(self.x0, self.y0, self.w, self.h, side)
        rest = [(x, y) for y in range(self.y0, self.y0 + self.h) for x in range(self.x0, self.x0 + self.w)
                if (x, y) not in self.probes]
        self.queue = self.probes + rest

    def slot(self, x, y):
        return (self.ty * self.side * self.map_width + self.tx * self.side * self.h
                + (y - self.y0) * self.w + (x - self.x0))


def probe_set(x0, y0, w, h, side):
    candidates = [(x0, y0), (x0 + w - 1, y0), (x0, y0 + h - 1), (x0 + w - 1, y0 + h - 1)]
    grid, cells = SUBGRID[side]
    for i, j in cells:
        a0, a1 = (i * w) // grid, ((i + 1) * w) // grid
        b0, b1 = (j * h) // grid, ((j + 1) * h) // grid
        if a1 == a0 or b1 == b0:
            continue
        candidates.append((x0 + (a0 + a1 - 1) // 2, y0 + (b0 + b1 - 1) // 2))
    probes = []
    for candidate in candidates:
        if candidate not in probes:
            probes.append(candidate)
    return probes


class TileScheduler:
    def __init__(self):
        self.tile = None
        self.records = 0
        self.first = 0
        self.statistics = None
        self.sparse = None

    def job_start(self, machine):
        self.tile = None
        self.records = 0
        self.first = 0
        self.emitted = []  # Full and probe conversions
        self.representatives = []
        self.sparse_tiles = []
        self.statistics = None
        self.sparse = None

    def frame_start(self, machine):
        pass


Machine.unit_types["tile"] = TileScheduler


# PATH.BEGIN

def _skipped(machine, op):
    path = FULL if machine.path is None else machine.path
    return op.f.pmask != 0 and not (op.f.pmask >> path) & 1


def _begin_check(machine, op):
    f, job = op.f, machine.job
    side = 1 << job.log2t
    if f.path_rsvd:
        return False
    # a skipped BEGIN is checked for its reserved field only
    return _skipped(machine, op) or (f.tx * side < job.width and f.ty * side < job.height)


def _begin_run(machine, op):
    if op.skip:
        return
    job = machine.job
    scheduler = machine.units["tile"]
    scheduler.tile = Tile(job.width, job.height, 1 << job.log2t, op.f.tx, op.f.ty)
    scheduler.statistics = None
    scheduler.sparse = None
    machine.path = FULL


handler(isa.PATH_BEGIN)((_begin_check, _begin_run))


# PATH.GATHER

# GATHER, DECIDE and EMIT before the first BEGIN of a job are taken as illegal.

def _gather_check(machine, op):
    return not op.f.path_rsvd and machine.units["tile"].tile is not None


def _gather_run(machine, op):
    if op.skip:
        return
    f, job = op.f, machine.job
    tile = machine.units["tile"].tile
    slices = job.channels // 32
    reader, writer = Reader(machine, op, "ra"), Writer(machine, op)
    band_rows = f.ra_len // (tile.w * slices)
    band_first = tile.y0 + f.row0
    coordinates = np.zeros(64, dtype=np.uint16)
    # A W_LEN below 2 + NPIX S is left to the write check (range violation).
    for i in range(f.npix):
        position = 64 * f.batch + i
        if position >= len(tile.queue):
            op.faults.add(FAULT_RANGE)
            continue
        x, y = tile.queue[position]
        coordinates[i] = x | (y << 8)
        if not band_first <= y < band_first + band_rows:
            continue
        for s in range(slices):
            word = f.ra_base + ((y - band_first) * tile.w + (x - tile.x0)) * slices + s
            writer.word(f.w_base + 2 + i * slices + s, reader.word(word).copy())
    writer.word(f.w_base, coordinates[:32])
    writer.word(f.w_base + 1, coordinates[32:])


handler(isa.PATH_GATHER)((_gather_check, _gather_run))


# PATH.DECIDE

def _decide_check(machine, op):
    return not op.f.path_rsvd and op.f.ra_len >= 1 and machine.units["tile"].tile is not None


def _decide_run(machine, op):
    if op.skip:
        return
    statistics = Reader(machine, op, "ra").f32(op.f.ra_base)
    machine.units["tile"].statistics = [np.float32(v) for v in statistics[:3]]
    job = machine.job
    if not machine.build.saes:
        path = FULL
    elif statistics[0] < job.f32("TAU_F"):
        path = L0
    elif statistics[2] < job.f32("TAU_D"):
        path = L1
    else:
        path = FULL
    machine.path = path
    machine.counters[("tiles_l0", "tiles_l1", "tiles_full")[path]] += 1


handler(isa.PATH_DECIDE)((_decide_check, _decide_run))


# PATH.EMIT

def _emit_check(machine, op):
    return not op.f.path_rsvd and machine.units["tile"].tile is not None


def record_lines(degree):
    return (1, 1, 2, 3)[degree]


def _write(machine, op, address, data):
    machine.memory.write(address, data)
    op.faults.update(machine.memory.error_for(address, len(data), "W"))


def _end_tile(machine, op):
    scheduler, job = machine.units["tile"], machine.job
    entry = scheduler.first.to_bytes(4, "little") + (scheduler.records - scheduler.first).to_bytes(4, "little")
    _write(machine, op, job.tile_tab_base + 8 * scheduler.tile.index, entry)
    scheduler.first = scheduler.records


def _read_row(machine, op, depths, rows, i):
    """Depth bits and raw row of batch pixel i, or None outside the ranges."""
    f = op.f
    depth_word = f.ra_base + i // 16
    raw_words = [f.rb_base + 2 * i, f.rb_base + 2 * i + 1]
    if not depths.inside(depth_word) or not all(rows.inside(w) for w in raw_words):
        op.faults.add(FAULT_RANGE)
        return None
    depth = int(np.frombuffer(depths.word(depth_word).tobytes(), dtype=np.uint32)[i % 16])
    raw = np.concatenate([np.frombuffer(rows.word(w).tobytes(), dtype=np.uint16) for w in raw_words])
    return depth, [int(v) for v in raw]


def _convert(machine, op, x, y, depth, raw):
    record, degenerate = gaussian.convert(x, y, depth, raw, machine.job)
    if degenerate:
        op.faults.add(FAULT_QUAT)
    if not machine.build.sh23:
        record["sh"][12:] = [0] * 36
        record["sh32"][12:] = [0] * 36
    machine.counters["gaussians"] += 1
    return record


def _emit_sparse(machine, op):
    f, job = op.f, machine.job
    scheduler = machine.units["tile"]
    tile = scheduler.tile
    count = len(tile.probes)
    if (f.batch == 0 and f.npix < count) or (f.batch > 0 and scheduler.sparse is None):
        op.faults.add(FAULT_ILLEGAL)
        return
    slices = job.channels // 32
    depths, rows, gathered = Reader(machine, op, "ra"), Reader(machine, op, "rb"), Reader(machine, op, "w")

    def features(i):
        words = [f.w_base + 2 + i * slices + s for s in range(slices)]
        if not all(gathered.inside(w) for w in words):
            op.faults.add(FAULT_RANGE)
            return None
        return np.stack([gathered.f16(w) for w in words])

    first = 0
    if f.batch == 0:
        held = []
        for i in range(count):
            x, y = tile.queue[i]
            row = _read_row(machine, op, depths, rows, i)
            raw = None
            if row is None:
                # the held record is all zero, and so is the probe depth
                depth, record = 0, sparse.zero_record()
            else:
                depth, raw = row
                record = _convert(machine, op, x, y, depth, raw)
            # A probe whose features fall outside W keeps zero features.
            values = features(i)
            if values is None:
                values = np.zeros((slices, 32), dtype=np.float16)
            held.append(sparse.Probe(x, y, depth, record, values, raw))
        scheduler.sparse = sparse.SparseTile(machine.path, held, scheduler.statistics, job)
        scheduler.sparse_tiles.append(scheduler.sparse)
        first = count

    camera = gaussian.camera_of(job)
    for i in range(first, f.npix):
        position = 64 * f.batch + i
        if position >= len(tile.queue):
            op.faults.add(FAULT_RANGE)
            continue
        x, y = tile.queue[position]
        values = features(i)
        if values is None:
            continue
        winner = scheduler.sparse.absorb(x, y, values, camera)
        alias = scheduler.first + winner
        _write(machine, op, job.pix_tab_base + 4 * tile.slot(x, y), alias.to_bytes(4, "little"))

    if f.last:
        lines = record_lines(job.sh_degree)
        for p, probe in enumerate(scheduler.sparse.probes):
            record = scheduler.sparse.representative(p)
            index = scheduler.records
            scheduler.records += 1
            machine.counters["records"] += 1
            _write(machine, op, job.rec_base + 64 * lines * index, gaussian.record_bytes(record, lines))
            _write(machine, op, job.pix_tab_base + 4 * tile.slot(probe.x, probe.y), index.to_bytes(4, "little"))
            scheduler.representatives.append((index, tile.index, probe.x, probe.y, record))
            scheduler.sparse.indices.append(index)
        _end_tile(machine, op)


def _emit_run(machine, op):
    if op.skip:
        return
    if machine.path in (L0, L1):
        _emit_sparse(machine, op)
        return
    f, job = op.f, machine.job
    scheduler = machine.units["tile"]
    tile = scheduler.tile
    depths, rows = Reader(machine, op, "ra"), Reader(machine, op, "rb")
    lines = record_lines(job.sh_degree)
    for i in range(f.npix):
        position = 64 * f.batch + i
        # a position past the tile is handled as in GATHER
        if position >= len(tile.queue):
            op.faults.add(FAULT_RANGE)
            continue
        x, y = tile.queue[position]
        row = _read_row(machine, op, depths, rows, i)
        if row is None:
            continue
        depth, raw = row
        record = _convert(machine, op, x, y, depth, raw)
        index = scheduler.records
        scheduler.records += 1
        machine.counters["records"] += 1
        _write(machine, op, job.rec_base + 64 * lines * index, gaussian.record_bytes(record, lines))
        _write(machine, op, job.pix_tab_base + 4 * tile.slot(x, y), index.to_bytes(4, "little"))
        scheduler.emitted.append((index, tile.index, x, y, record, depth, raw))
    if f.last:
        _end_tile(machine, op)


handler(isa.PATH_EMIT)((_emit_check, _emit_run))
