from . import isa

SOURCE = 0x07_0000_0000


def retire_at_abort(setup, case):
    """A short DMA load whose reads all return DECERR, then a long run of BILINEARs that the
    path predicate skips, each with its own output words. The sampler retires one of them
    every few cycles before and after the load faults, so at some memory timings a sampler
    retire falls in the first cycle of the abort."""
    from .progs import MAP_BASE, load
    r = setup.registers
    r.set("VIEWS", 2)
    r.set("MAP_SIZE", (16 << 16) | 16)
    r.set("CHANNELS", 32)
    r.set("HYPS", 16)
    p = setup.program
    words = case.get("load_words", 2)
    setup.fill(SOURCE, 64 * words, "faulting source")
    setup.memory.errors.append((SOURCE, SOURCE + 64 * words, "R", "DECERR"))
    load(p, 0x1800, words, SOURCE, 64 * words, 64 * words, stream=1)
    slot = dict(dram_base=MAP_BASE, dram_bytes=0x10000, vstr=16, k0=0, kn=3)
    fields = dict(rb_base=0xC00, rb_len=1024, w_len=4, npix=1, mode=0, x0=0, y0=0, rw=0, pmask=1)
    number = p.next_slot
    p.op(isa.BILINEAR, slot=slot, w_base=0x100, **fields)
    for index in range(1, case.get("operations", 200)):
        p.op(isa.BILINEAR, xslot=number, xuse=1, w_base=0x100 + 4 * index, **fields)
    p.fence(end=1)
    setup.place(size=1024)
