import numpy as np

from . import isa

DATA_BASE = 0x12_3400_0000
MAP_BASE = 0x03_0000_0000

SPM_PROBABILITIES = 0x000
SPM_REFERENCE = 0x040
SPM_DEPTHS = 0x100
SPM_RESULTS = 0x400
SPM_CACHE = 0xC00
SPM_BUSY_IN = 0x1000
SPM_BUSY_OUT = 0x1600
BUSY_WORDS = 0x600
MAP_SIDE = 16


def restart_steps(setup, case):
    """Depth commits and lookups of one job in the order of case["steps"], for jobs that run
    back to back without a reset. ["reduce", NPIX] is a depth expectation with SEQF,
    ["bad_reduce", NPIX] the same with a reserved bit set, which the vector unit retires as
    illegal without commits, ["sample", NPIX] and ["cost", NPIX] a BILINEAR with SEQF in
    either mode, ["busy", WORDS] a ReLU over WORDS words that holds the vector unit, ["table"]
    the hyperplane-table load and ["frame"] a FENCE with FRAME. The inputs depend only on the
    seed, and every result is stored."""
    from .progs import _load_words, _store_words, load, write_sampling_map

    rng = setup.rng
    r = setup.registers
    r.set("LAG", case.get("lag", 8))
    r.set("VIEWS", 2)
    r.set("MAP_SIZE", (MAP_SIDE << 16) | MAP_SIDE)
    r.set("CHANNELS", 32)
    r.set("HYPS", 16)
    r.set("SIG_K", 8)
    if "ham_thresh" in case:
        r.set("HAM_THRESH", case["ham_thresh"])
    r.set("INVD_BASE", 0.25)
    r.set("INVD_STEP", 0.05)
    r.set("INVD_SCALE", 20.0)
    r.set("INVD_OFFSET", -5.0)
    for i, value in enumerate((1, 0, 0, 0, 1, 0, 0, 0, 1)):
        r.set(f"HOMO_M{i}_V1", float(value))
    p = setup.program

    # INPUTS
    table = rng.normal(0, 1, 8 * 32).astype(np.float16)
    setup.memory.write(DATA_BASE, table.tobytes(), track=False)
    setup.region(DATA_BASE, 512, "hyperplane table")
    probabilities = np.zeros((64, 16), dtype=np.float32)
    probabilities[np.arange(64), rng.integers(0, 16, 64)] = 1.0
    _load_words(setup, p, SPM_PROBABILITIES, 64, DATA_BASE + 0x1000, "probabilities",
                probabilities.view(np.float16))
    _load_words(setup, p, SPM_REFERENCE, 64, DATA_BASE + 0x2000, "reference features")
    _load_words(setup, p, SPM_DEPTHS, 64, DATA_BASE + 0x3000, "depth words before")
    batches = sum(step[0] in ("sample", "cost") for step in case["steps"])
    if batches:
        _load_words(setup, p, SPM_RESULTS, 64 * batches, DATA_BASE + 0x4000, "result words before")
    image = rng.normal(0, 1, (MAP_SIDE, MAP_SIDE, 32)).astype(np.float16)
    vstr = 4 * ((MAP_SIDE // 2 + 3) // 4) * ((MAP_SIDE // 2 + 1) // 2)
    size = write_sampling_map(setup.memory, MAP_BASE + 512 * vstr, image)
    setup.region(MAP_BASE + 512 * vstr, size, "sampled map view 1")
    slot = dict(dram_base=MAP_BASE, dram_bytes=2 * 512 * vstr, vstr=vstr, k0=0, kn=0)
    if any(step[0] == "busy" for step in case["steps"]):
        _load_words(setup, p, SPM_BUSY_IN, BUSY_WORDS, DATA_BASE + 0x8_0000, "busy input")

    # STEPS
    reduces = bilinears = 0
    for step in case["steps"]:
        kind = step[0]
        if kind in ("reduce", "bad_reduce"):
            npix = step[1]
            p.op(isa.REDUCE, ra_base=SPM_PROBABILITIES, ra_len=npix, w_base=SPM_DEPTHS + 4 * reduces,
                 w_len=(npix + 15) // 16, npix=npix, seqf=1, func=3, cw=0,
                 vec_rsvd=1 if kind == "bad_reduce" else 0,
                 note=f"REDUCE {reduces + 1}, NPIX {npix}" + (", reserved bit" if kind == "bad_reduce" else ""))
            reduces += 1
        elif kind in ("sample", "cost"):
            npix = step[1]
            p.op(isa.BILINEAR, slot=slot, ra_base=SPM_REFERENCE, ra_len=64, rb_base=SPM_CACHE, rb_len=1024,
                 w_base=SPM_RESULTS + 64 * bilinears, w_len=npix, npix=npix, seqf=1,
                 mode=1 if kind == "cost" else 0, x0=8 * (bilinears % 2), y0=8 * (bilinears // 2 % 2), rw=7,
                 note=f"BILINEAR {bilinears + 1} ({kind}), NPIX {npix}")
            bilinears += 1
        elif kind == "busy":
            words = step[1]
            assert words <= BUSY_WORDS and words % 16 == 0
            p.op(isa.ACTIVATION, ra_base=SPM_BUSY_IN, ra_len=words, w_base=SPM_BUSY_OUT, w_len=words,
                 func=0, cw=15, pix=words // 16 - 1, note=f"ACTIVATION over {words} words")
        elif kind == "table":
            load(p, 0, 0, DATA_BASE, 512, 512, table=1)
        elif kind == "frame":
            p.fence(frame=1)
        else:
            raise ValueError(f"unknown step {kind}")
    assert reduces <= 16 and bilinears <= 8, "results would leave their scratchpad regions"

    # RESULTS
    out = DATA_BASE + 0x10_0000
    if reduces:
        _store_words(setup, p, SPM_DEPTHS, 4 * reduces, out, "depths")
    if bilinears:
        _store_words(setup, p, SPM_RESULTS, 64 * bilinears, out + 0x1_0000, "bilinear results")
    p.fence(end=1)
    setup.place()
