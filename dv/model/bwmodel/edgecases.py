import struct

import numpy as np

from . import isa, scene

MAP_BASE = 0x03_0000_0000
DATA_BASE = 0x12_3400_0000
OUTPUT_BASE = 0x05_0000_0000

SPM_REFERENCE = 0x000
SPM_COST = 0x080
SPM_SAMPLES = 0x100
SPM_CACHE = 0xC00
SPM_DEPTHS = 0x30
SPM_RAW = 0x40


def register_value(value):
    """A float, or a string naming the bits ("0x7F7FFFFF") or a special value ("-0", "nan")."""
    if isinstance(value, str):
        if value.startswith("0x"):
            return int(value, 16)
        return struct.unpack("<I", struct.pack("<f", float(value)))[0]
    return float(value)


# TAPS OUTSIDE THE MAP

def bilinear_outside(setup, case):
    """Pixel (0, 0) sampled through one homography per view, with M00, M01, M10,
    M11, M20 and M21 zero, so u = M02 + B0 inv and w = M12 + B1 inv. The job's
    inverse depth is the hypothesis index itself. The sample and the cost
    BILINEAR run in one job over the same views."""
    from . import progs

    rng = setup.rng
    r = setup.registers
    width = height = case.get("size", 8)
    channels = case.get("channels", 64)
    hyps = 16
    specs = case["views"]
    views = len(specs) + 1
    slices = channels // 32
    r.set("VIEWS", views)
    r.set("MAP_SIZE", (height << 16) | width)
    r.set("CHANNELS", channels)
    r.set("HYPS", hyps)
    r.set("INVD_BASE", 0.0)
    r.set("INVD_STEP", 1.0)

    # every map is filled, so a wrapped tap would read nonzero data
    qwl, qhl = ((width + 1) // 2 + 3) // 4, ((height + 1) // 2 + 1) // 2
    vstr = 4 * slices * qwl * qhl
    maps = {}
    for view, spec in enumerate(specs, start=1):
        image = rng.normal(0, 1, (height, width, channels)).astype(np.float16)
        maps[view] = image
        base = MAP_BASE + 512 * vstr * view
        size = progs.write_sampling_map(setup.memory, base, image)
        setup.region(base, size, f"sampled map view {view}")
        # case keys name the matrix entry by row and column (m12 is M[1][2])
        values = {"m02": 0.0, "m12": 0.5, "m22": 1.0}
        values.update(spec)
        for row in range(3):
            for column in range(3):
                value = register_value(values.get(f"m{row}{column}", 0.0))
                r.set(f"HOMO_M{3 * row + column}_V{view}", value)
            r.set(f"HOMO_B{row}_V{view}", register_value(values.get(f"b{row}", 0.0)))
    setup.extra["maps"] = maps

    p = setup.program
    reference = rng.normal(0, 1, (1, channels)).astype(np.float16)
    setup.extra["reference"] = reference
    progs._load_words(setup, p, SPM_REFERENCE, slices, DATA_BASE, "reference features", reference.reshape(-1))
    slot = dict(dram_base=MAP_BASE, dram_bytes=512 * vstr * views, vstr=vstr, k0=0, kn=hyps - 1)

    # sample mode, every hypothesis
    sample_words = (views - 1) * hyps * slices
    p.op(isa.BILINEAR, slot=slot, rb_base=SPM_CACHE, rb_len=1024, w_base=SPM_SAMPLES, w_len=sample_words,
         npix=1, mode=0, note="BILINEAR sample")

    # cost mode
    p.op(isa.BILINEAR, slot=slot, ra_base=SPM_REFERENCE, ra_len=slices, rb_base=SPM_CACHE, rb_len=1024,
         w_base=SPM_COST, w_len=hyps // 16, npix=1, mode=1, note="BILINEAR cost")

    samples = DATA_BASE + 0x10_0000
    costs = DATA_BASE + 0x20_0000
    progs._store_words(setup, p, SPM_SAMPLES, sample_words, samples, "samples")
    progs._store_words(setup, p, SPM_COST, hyps // 16, costs, "scores")
    setup.extra["samples"] = samples
    setup.extra["scores"] = costs
    p.fence(end=1)
    setup.place()


# TILES CUT SHORT

def _raw_rows(rng, count):
    rows = np.zeros((count, 64), dtype=np.float16)
    for i in range(count):
        rows[i, 0:4] = rng.normal(size=4)
        rows[i, 4:7] = rng.uniform(0.001, 0.5, 3) * rng.choice([-1, 1], 3)
        rows[i, 7] = rng.normal(0, 3)
        rows[i, 8:56] = rng.normal(0, 1, 48)
    return rows


def tile_cut(setup, case):
    """Full-path tiles of an 8 x 8 map at T = 4. Each entry of the case's
    "tiles" list is a tile and its EMITs as [NPIX, LAST] pairs, all of batch 0.
    The output tables are filled beforehand and compared whole, so an entry
    written for a pixel that was never converted shows."""
    from . import progs

    rng = setup.rng
    r = setup.registers
    degree = case.get("sh_degree", 3)
    r.set("MAP_SIZE", (8 << 16) | 8)
    r.set("TILE", 2)
    r.set("SH_DEGREE", degree)
    r.set("REF_INV_FX", float(np.float32(1 / 60.0)))
    r.set("REF_INV_FY", float(np.float32(1 / 58.0)))
    r.set("REF_CX", 4.0)
    r.set("REF_CY", 3.5)
    rotation = scene.Rotation.from_euler("xyz", [0.2, -0.1, 0.3]).as_matrix()
    for i, value in enumerate(rotation.reshape(-1)):
        r.set(f"REF_ROT{i}", float(value))
    for i, value in enumerate(-2.5 * rotation[:, 2]):
        r.set(f"REF_TRANS{i}", float(value))
    lines = (1, 1, 2, 3)[degree]
    rec_base, tile_tab, pix_tab = OUTPUT_BASE, OUTPUT_BASE + 0x8000, OUTPUT_BASE + 0x9000
    for name, address in (("REC_BASE", rec_base), ("TILE_TAB_BASE", tile_tab), ("PIX_TAB_BASE", pix_tab)):
        r.set(name + "_LO", address & 0xFFFFFFFF)
        r.set(name + "_HI", address >> 32)
    records = sum(npix for tile in case["tiles"] for npix, last in tile[2:])
    setup.fill(tile_tab, 8 * 4, "tile table")
    setup.fill(pix_tab, 4 * 64, "pixel table")
    setup.checked += [(tile_tab, 8 * 4), (pix_tab, 4 * 64)]
    setup.region(rec_base, 64 * lines * records, "records")

    # depths and raw rows of one batch of 16 pixels
    count = 16
    rows = _raw_rows(rng, count)
    depths = rng.uniform(2.0, 3.0, count).astype(np.float32)
    source = DATA_BASE
    setup.memory.write(source, rows.tobytes(), track=False)
    setup.memory.write(source + 0x1000, depths.tobytes(), track=False)
    setup.region(source, rows.nbytes, "raw rows")
    setup.region(source + 0x1000, depths.nbytes, "depths")
    p = setup.program
    progs.load(p, SPM_RAW, 2 * count, source, rows.nbytes, rows.nbytes)
    progs.load(p, SPM_DEPTHS, 1, source + 0x1000, depths.nbytes, depths.nbytes, stream=1)

    # path before the first BEGIN, and BEGINs skipped on the Full path
    skipped = case.get("skipped_begin", False)
    if skipped:
        markers = OUTPUT_BASE + 0xA000
        setup.fill(source + 0x2000, 64, "marker")
        setup.fill(markers, 128, "predicated stores")
        setup.checked.append((markers, 128))
        progs.load(p, 0x10, 1, source + 0x2000, 64, 64, stream=2)
        progs.store(p, 0x10, 1, markers, 64, 64, pmask=4, stream=2)
        progs.store(p, 0x10, 1, markers + 0x40, 64, 64, pmask=3, stream=3)
        p.op(isa.PATH_BEGIN, tx=5, ty=0, pmask=1, note="PATH.BEGIN outside the map, skipped")

    slot = dict(dram_base=OUTPUT_BASE, dram_bytes=0xA000)
    for tx, ty, *emits in case["tiles"]:
        p.op(isa.PATH_BEGIN, tx=tx, ty=ty, note=f"PATH.BEGIN ({tx}, {ty})")
        if skipped:
            p.op(isa.PATH_BEGIN, tx=(tx + 1) % 2, ty=(ty + 1) % 2, pmask=3, note="PATH.BEGIN skipped")
        for npix, last in emits:
            p.op(isa.PATH_EMIT, slot=slot, ra_base=SPM_DEPTHS, ra_len=1, rb_base=SPM_RAW, rb_len=2 * count,
                 npix=npix, batch=0, last=last, note=f"PATH.EMIT NPIX {npix}" + (" LAST" if last else ""))
    p.fence(end=1)
    setup.place()
