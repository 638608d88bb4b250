import numpy as np

from . import isa
from .path import Tile

SPM_FEATURES = 0x000
SPM_STATISTICS = 0x300
SPM_DEPTHS = 0x310
SPM_RAW = 0x320
SPM_GATHER = 0x400


def _features(rng, tile, channels, noise):
    """Two flat regions split by a diagonal step, plus noise, as FP16 (h, w, C)."""
    ys, xs = np.mgrid[0:tile.h, 0:tile.w]
    left = rng.normal(0, 1, channels)
    right = left + rng.normal(0, 1.5, channels)
    step = (xs + ys >= (tile.w + tile.h) // 2)[..., None]
    values = np.where(step, right, left) + rng.normal(0, noise, (tile.h, tile.w, channels))
    return values.astype(np.float16)


def sparse_tile(setup, case):
    """One tile driven onto L0 or L1 by a loaded statistics word, its
    features gathered batch by batch and emitted with the probe rows."""
    from . import progs

    rng = setup.rng
    width, height = case.get("width", 16), case.get("height", 16)
    side, channels = case.get("tile", 16), case.get("channels", 64)
    degree = case.get("sh_degree", 3)
    level = case.get("level", 0)
    tx, ty = case.get("tx", 0), case.get("ty", 0)
    slices = channels // 32
    tile = Tile(width, height, side, tx, ty)
    count = tile.w * tile.h
    probes = len(tile.probes)

    r = setup.registers
    r.set("MAP_SIZE", (height << 16) | width)
    r.set("CHANNELS", channels)
    r.set("TILE", side.bit_length() - 1)
    r.set("SH_DEGREE", degree)
    for name, value in case.get("bandwidths", {"BETA_X": 4.0, "BETA_F": 3.0, "BETA_D": 1.0,
                                              "EPSILON": 0.01}).items():
        r.set(name, value)
    r.set("REF_INV_FX", float(np.float32(1 / 50.0)))
    r.set("REF_INV_FY", float(np.float32(1 / 52.0)))
    r.set("REF_CX", width / 2)
    r.set("REF_CY", height / 2)
    rotation = progs.scene.Rotation.from_euler("xyz", [0.1, -0.3, 0.05]).as_matrix()
    for i, value in enumerate(rotation.reshape(-1)):
        r.set(f"REF_ROT{i}", float(value))
    for i, value in enumerate([0.4, -0.2, 1.1]):
        r.set(f"REF_TRANS{i}", value)
    output = progs.OUTPUT_BASE
    rec_base, tile_tab, pix_tab = output, output + 0x4000, output + 0x5000
    for name, address in (("REC_BASE", rec_base), ("TILE_TAB_BASE", tile_tab), ("PIX_TAB_BASE", pix_tab)):
        r.set(name + "_LO", address & 0xFFFFFFFF)
        r.set(name + "_HI", address >> 32)

    # inputs
    features = _features(rng, tile, channels, case.get("noise", 0.3))
    depth_spread = 0.05 if level == 1 else 0.5
    depths = (2.0 + rng.uniform(-depth_spread, depth_spread, probes)).astype(np.float32)
    rows = np.zeros((probes, 64), dtype=np.float16)
    for i in range(probes):
        rows[i, 0:4] = rng.normal(size=4)
        rows[i, 4:7] = rng.uniform(0.01, 0.2, 3)
        rows[i, 7] = rng.normal(0, 2)
        rows[i, 8:56] = rng.normal(0, 0.5, 48)
    mean = np.float32(depths.mean())
    deviation = np.float32(depths.std())
    variance = np.float32(case.get("variance", 0.05 if level == 0 else 0.6))
    statistics = np.zeros(16, dtype=np.float32)
    statistics[0:3] = variance, mean, deviation
    depth_word = np.zeros(16, dtype=np.float32)
    depth_word[:probes] = depths

    source = progs.DATA_BASE
    blobs = [(SPM_FEATURES, features.tobytes(), "tile features"), (SPM_STATISTICS, statistics.tobytes(), "statistics"),
             (SPM_DEPTHS, depth_word.tobytes(), "probe depths"), (SPM_RAW, rows.tobytes(), "probe rows")]
    p = setup.program
    for number, (spm, data, label) in enumerate(blobs):
        address = source + 0x10_0000 * number
        setup.memory.write(address, data, track=False)
        setup.region(address, len(data), label)
        words = (len(data) + 63) // 64
        row = min(words, 16)
        lines = (words + row - 1) // row
        setup.memory.write(address + len(data), bytes(64 * row * lines - len(data)), track=False)
        progs.load(p, spm, row * lines, address, 64 * row * lines, 64 * row, lines, dy=row, sy=row,
                   stream=number % 4)

    p.op(isa.PATH_BEGIN, tx=tx, ty=ty)
    batches = (count + 63) // 64
    for batch in range(batches):
        n = min(64, count - 64 * batch)
        gathered = 2 + n * slices
        p.op(isa.PATH_GATHER, ra_base=SPM_FEATURES, ra_len=count * slices, w_base=SPM_GATHER, w_len=gathered,
             npix=n, batch=batch)
        last = int(batch == batches - 1)
        slot = dict(dram_base=output, dram_bytes=0x6000)
        if batch == 0:
            p.op(isa.PATH_DECIDE, ra_base=SPM_STATISTICS, ra_len=1)
            p.op(isa.PATH_EMIT, slot=slot, ra_base=SPM_DEPTHS, ra_len=1, rb_base=SPM_RAW, rb_len=2 * probes,
                 w_base=SPM_GATHER, w_len=gathered, npix=n, batch=0, last=last)
        else:
            p.op(isa.PATH_EMIT, slot=slot, w_base=SPM_GATHER, w_len=gathered, npix=n, batch=batch, last=last)
    p.fence(end=1)
    lines = (1, 1, 2, 3)[degree]
    setup.region(rec_base, 64 * lines * probes, "records")
    setup.region(tile_tab + 8 * tile.index, 8, "tile_table")
    setup.region(pix_tab, 4 * width * height, "pixel_table")
    setup.place()
