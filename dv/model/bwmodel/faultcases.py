import numpy as np

from . import isa

MAP_BASE = 0x03_0000_0000
DATA_BASE = 0x12_3400_0000
ERROR_BASE = 0x12_3500_0000

SPM_PROB = 0x000
SPM_REFERENCE = 0x400
SPM_DEPTHS = 0x800
SPM_SAMPLES = 0x1000
SPM_CACHE = 0x1800
SPM_LOADED = 0x1A00

SAMPLE_WORDS = SPM_CACHE - SPM_SAMPLES
MAX_REDUCES = 16


# FAULTS WHILE LOOKUPS WAIT

def fault_lookups(setup, case):
    """REDUCEs with SEQF (depth expectation) and BILINEARs with SEQF in the order of
    case["steps"], started together after a FENCE so that the lookups wait on commits that the
    vector unit is still making, then a fault. ["reduce", NPIX, OPTIONS] and ["bilinear", NPIX,
    OPTIONS] take OPTIONS "rsvd" (bits 15:14), "vec_rsvd" or "smp_rsvd" (class reserved bits),
    "overlap" (a REDUCE whose W starts at its RA), "pmask", "mode" ("sample" or "cost", the
    case's "mode" when absent) and "kn" (sample mode). ["load_error", RESP] is a DMA load of an
    address that answers RESP, ["opcode", OPC] an unknown opcode, ["fence"] and ["frame"]
    FENCEs, and ["table"] the hyperplane-table load. The case key "cw" sets the probability
    words of a pixel minus one, which sets how long the vector unit takes over a commit."""
    from . import progs

    rng = setup.rng
    r = setup.registers
    width = height = 16
    cw = case.get("cw", 0)
    hyps = case.get("hyps", 16)
    r.set("LAG", case.get("lag", 8))
    r.set("VIEWS", 2)
    r.set("MAP_SIZE", (height << 16) | width)
    r.set("CHANNELS", 32)
    r.set("HYPS", hyps)
    r.set("SIG_K", case.get("sig_k", 8))
    r.set("HAM_THRESH", case.get("ham_thresh", 2))
    r.set("INVD_BASE", 0.25)
    r.set("INVD_STEP", 0.05)
    r.set("INVD_SCALE", 20.0)
    r.set("INVD_OFFSET", -5.0)
    for i, value in enumerate((1, 0, 0.5, 0, 1, 0.5, 0, 0, 1)):
        r.set(f"HOMO_M{i}_V1", float(value))
    r.set("HOMO_B0_V1", 1.0)
    p = setup.program

    # INPUTS
    table = rng.normal(0, 1, 32 * 32).astype(np.float16)
    setup.memory.write(DATA_BASE, table.tobytes(), track=False)
    setup.region(DATA_BASE, table.nbytes, "hyperplane table")
    progs.load(p, 0, 0, DATA_BASE, table.nbytes, table.nbytes, table=1)
    depth_words = 16 * (cw + 1)
    probabilities = np.zeros((64, depth_words), dtype=np.float32)
    probabilities[np.arange(64), rng.integers(0, min(hyps, depth_words), 64)] = 1.0
    progs._load_words(setup, p, SPM_PROB, 64 * (cw + 1), DATA_BASE + 0x1_0000, "probabilities",
                      probabilities.view(np.float16))
    # every pixel of a batch gets one of a few feature rows, so later lookups hit
    rows = rng.normal(0, 1, (4, 32)).astype(np.float16)
    reference = rows[rng.integers(0, 4, 64)]
    progs._load_words(setup, p, SPM_REFERENCE, 64, DATA_BASE + 0x2_0000, "reference features", reference)
    progs._load_words(setup, p, SPM_DEPTHS, 4 * MAX_REDUCES, DATA_BASE + 0x3_0000, "depth words before")
    image = rng.normal(0, 1, (height, width, 32)).astype(np.float16)
    vstr = 4 * ((width // 2 + 3) // 4) * ((height // 2 + 1) // 2)
    size = progs.write_sampling_map(setup.memory, MAP_BASE + 512 * vstr, image)
    setup.region(MAP_BASE + 512 * vstr, size, "sampled map view 1")
    setup.fill(ERROR_BASE, 256, "error source")
    if case.get("sync", True):
        p.fence()

    # STEPS
    reduces = bilinears = loads = 0
    sample_words = 0
    for step in case["steps"]:
        kind = step[0]
        options = step[2] if len(step) > 2 else {}
        if kind == "reduce":
            npix = step[1]
            w_base = SPM_PROB if options.get("overlap") else SPM_DEPTHS + 4 * reduces
            fields = dict(ra_base=SPM_PROB, ra_len=npix * (cw + 1), w_base=w_base, w_len=(npix + 15) // 16,
                          npix=npix, seqf=1, func=options.get("func", 3), cw=cw, pmask=options.get("pmask", 0),
                          rsvd=options.get("rsvd", 0), vec_rsvd=options.get("vec_rsvd", 0))
            p.op(isa.REDUCE, note=f"REDUCE {reduces + 1}, NPIX {npix}", **fields)
            reduces += 1
        elif kind == "bilinear":
            npix = step[1]
            mode = 1 if options.get("mode", case.get("mode", "cost")) == "cost" else 0
            kn = options.get("kn", 0)
            words = npix * hyps // 16 if mode else npix * (kn + 1)
            slot = dict(dram_base=MAP_BASE, dram_bytes=2 * 512 * vstr, vstr=vstr, k0=0, kn=kn)
            p.op(isa.BILINEAR, slot=slot, ra_base=SPM_REFERENCE, ra_len=64, rb_base=SPM_CACHE, rb_len=512,
                 w_base=SPM_SAMPLES + sample_words, w_len=words, npix=npix, seqf=1, mode=mode,
                 x0=8 * (bilinears % 2), y0=8 * (bilinears // 2 % 2), rw=7, pmask=options.get("pmask", 0),
                 rsvd=options.get("rsvd", 0), smp_rsvd=options.get("smp_rsvd", 0),
                 note=f"BILINEAR {bilinears + 1}, NPIX {npix}")
            bilinears += 1
            sample_words += words
        elif kind == "load_error":
            source = ERROR_BASE + 64 * loads
            setup.memory.errors.append((source, source + 64, "R", step[1]))
            progs.load(p, SPM_LOADED + loads, 1, source, 64, 64, stream=3)
            loads += 1
        elif kind == "opcode":
            p.raw(isa.put_bits(0, 0, 6, step[1]), "illegal opcode")
        elif kind == "table":
            progs.load(p, 0, 0, DATA_BASE, table.nbytes, table.nbytes, table=1)
        elif kind == "fence":
            p.fence()
        elif kind == "frame":
            p.fence(frame=1)
        else:
            raise ValueError(f"unknown step {kind}")
    assert reduces <= MAX_REDUCES and sample_words <= SAMPLE_WORDS and loads <= 4
    assert sample_words <= 256 or sample_words % 16 == 0, "a store of whole rows would read unwritten words"

    # RESULTS
    out = DATA_BASE + 0x10_0000
    if reduces:
        progs._store_words(setup, p, SPM_DEPTHS, 4 * reduces, out, "depths")
    if sample_words:
        progs._store_words(setup, p, SPM_SAMPLES, sample_words, out + 0x1_0000, "samples")
    p.fence(end=1)
    setup.place()
