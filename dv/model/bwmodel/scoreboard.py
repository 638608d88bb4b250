from . import isa

PATH_WRITERS = (isa.PATH_BEGIN, isa.PATH_DECIDE)
PATH_READERS = (isa.PATH_GATHER, isa.PATH_EMIT)


def resources(word, slots):
    """Read and write resources of one operation, as the command processor derives them:
    scratchpad word ranges, system-memory byte ranges and the three pseudo-resources."""
    f = isa.decode(word)
    opc = f.opc
    reads, writes = [], []
    for name in ("ra", "rb"):
        if f[name + "_len"]:
            reads.append(("spm", f[name + "_base"], f[name + "_base"] + f[name + "_len"]))
    if f.w_len:
        writes.append(("spm", f.w_base, f.w_base + f.w_len))
    if f.xuse:
        slot = isa.decode_slot(opc, slots[f.xslot])
        memory = ("dram", slot.dram_base, slot.dram_base + slot.dram_bytes)
        if slot.dram_bytes and opc in (isa.DMA_LOAD, isa.BILINEAR):
            reads.append(memory)
        if slot.dram_bytes and opc in (isa.DMA_STORE, isa.PATH_EMIT):
            writes.append(memory)
    if opc == isa.DMA_LOAD and isa.get_bits(word, 102, 1):
        writes.append(("table", 0, 1))
    if opc == isa.BILINEAR and f.seqf:
        reads.append(("table", 0, 1))
    if opc in PATH_WRITERS:
        writes.append(("path", 0, 1))
    if opc in PATH_READERS or f.pmask:
        reads.append(("path", 0, 1))
    if opc == isa.PATH_EMIT:
        writes.append(("writer", 0, 1))
    return reads, writes


def _meet(first, second):
    return first[0] == second[0] and first[1] < second[2] and second[1] < first[2]


def conflicts(words):
    """Pairs (older, younger) of ring positions whose resources conflict between two FENCEs.
    A FENCE waits for every older operation, so no pair crosses one."""
    slots = [0] * 16
    open_ops = []
    found = []
    for index, word in enumerate(words):
        opc = isa.get_bits(word, 0, 6)
        if opc == isa.SET:
            slot, half, data = isa.get_bits(word, 6, 4), isa.get_bits(word, 10, 1), isa.get_bits(word, 64, 64)
            low, high = slots[slot] & ((1 << 64) - 1), slots[slot] >> 64
            slots[slot] = (data << 64 | low) if half else (high << 64 | data)
            continue
        if opc == isa.FENCE:
            open_ops = []
            continue
        reads, writes = resources(word, slots)
        for older, older_reads, older_writes in open_ops:
            if any(_meet(a, b) for a in reads for b in older_writes) or \
                    any(_meet(a, b) for a in writes for b in older_reads + older_writes):
                found.append((older, index))
        open_ops.append((index, reads, writes))
    return found
