import numpy as np

from . import isa
from .machine import FAULT_RANGE, WORD, handler

TABLE_BYTES = 512 * 32

isa.CLASS_FIELDS[isa.DMA_LOAD] = isa.CLASS_FIELDS[isa.DMA_STORE] = [
    ("table", 102, 1),
    ("stream", 103, 2),
    ("block", 105, 1),
    ("zcnt", 106, 3),
    ("sx", 109, 5),
    ("sy", 114, 12),
    ("wsync", 126, 1),
    ("dma_rsvd", 127, 1),
]
isa.SLOT_FIELDS[isa.DMA_LOAD] = isa.SLOT_FIELDS[isa.DMA_STORE] = [
    ("xcnt", 72, 14),
    ("ycnt", 86, 8),
    ("dy", 94, 12),
    ("dz", 106, 12),
    ("sz", 118, 10),
]


def _check(machine, op):
    f = op.f
    if op.slot is None or op.slot.dram_bytes == 0:
        return False
    if f.dma_rsvd or f.npix or f.seqf or f.rb_len:
        return False
    s = op.slot
    if op.opc == isa.DMA_LOAD:
        if f.ra_len or (not f.table and f.w_len == 0):
            return False
    else:
        if f.ra_len == 0 or f.w_len or f.table or f.wsync:
            return False
    if f.table:
        if f.block or s.ycnt or f.zcnt or f.w_len or (s.xcnt + 1) % 32:
            return False
    if f.block and s.dy == 0:
        return False
    return True


def _runs(op):
    """Yield (memory address, length, [(byte offset, scratchpad word or None)])."""
    f, s = op.f, op.slot
    nx, ny, nz = s.xcnt + 1, s.ycnt + 1, f.zcnt + 1
    base_word = f.w_base if op.opc == isa.DMA_LOAD else f.ra_base
    for z in range(nz):
        if not f.block:
            for y in range(ny):
                address = s.dram_base + 512 * s.dz * z + 64 * s.dy * y
                words = [(64 * m, base_word + s.sz * z + f.sy * y + f.sx * m)
                         for m in range((nx + 63) // 64)]
                yield address, nx, words
        else:
            for pair in range((ny + 1) // 2):
                address = s.dram_base + 512 * s.dz * z + 64 * s.dy * pair
                words = []
                for j in range(s.dy):
                    col = 4 * (j // 8) + (j % 4)
                    row = 2 * pair + (j // 4) % 2
                    if col >= nx or row >= ny:
                        words.append((64 * j, None))
                    else:
                        words.append((64 * j, base_word + s.sz * z + f.sy * row + f.sx * col))
                yield address, 64 * s.dy, words


def _beats(machine, name, address, length):
    machine.counters[name] += (address + length + 31) // 32 - address // 32


def axi_errors(machine, op, address, length, direction):
    first = address & ~31
    last = (address + length + 31) & ~31
    op.faults.update(machine.memory.error_for(first, last - first, direction))


def _limit(op):
    return op.slot.dram_base + op.slot.dram_bytes


def _load(machine, op):
    f = op.f
    limit = _limit(op)
    if f.table:
        count = (op.slot.xcnt + 1) // 32
        _beats(machine, "axi_read_beats", op.slot.dram_base, 32 * count)
        for word in range(count):
            address = op.slot.dram_base + 32 * word
            data = _read_checked(machine, op, address, 32, limit)
            if word < TABLE_BYTES // 32:
                machine.hyper_table[32 * word:32 * word + 32] = data
            else:
                op.faults.add(FAULT_RANGE)
        return
    w_base, w_len = f.w_base, f.w_len
    for address, length, words in _runs(op):
        _beats(machine, "axi_read_beats", address, length)
        data = _read_checked(machine, op, address, length, limit)
        for offset, word in words:
            if word is None:
                continue
            piece = data[offset:offset + 64]
            if not (w_base <= word < w_base + w_len):
                op.faults.add(FAULT_RANGE)
                continue
            start = word * WORD
            machine.spm[start:start + len(piece)] = piece


def _read_checked(machine, op, address, length, limit):
    # Padding words of a BLOCK load are part of the run, so their bytes are
    # range checked like the rest.
    inside = max(0, min(length, limit - address))
    if inside < length:
        op.faults.add(FAULT_RANGE)
    out = np.zeros(length, dtype=np.uint8)
    if inside:
        out[:inside] = np.frombuffer(machine.memory.read(address, inside), dtype=np.uint8)
        axi_errors(machine, op, address, inside, "R")
    return out


def _store(machine, op):
    f = op.f
    limit = _limit(op)
    ra_base, ra_len = f.ra_base, f.ra_len
    for address, length, words in _runs(op):
        _beats(machine, "axi_write_beats", address, length)
        data = np.zeros(length, dtype=np.uint8)
        for offset, word in words:
            if word is None:
                continue
            if not (ra_base <= word < ra_base + ra_len):
                op.faults.add(FAULT_RANGE)
                continue
            piece = machine.spm[word * WORD:(word + 1) * WORD]
            data[offset:offset + 64] = piece[:min(64, length - offset)]
        inside = max(0, min(length, limit - address))
        if inside < length:
            op.faults.add(FAULT_RANGE)
        if inside:
            machine.memory.write(address, data[:inside].tobytes())
            axi_errors(machine, op, address, inside, "W")


def _run(machine, op):
    # A skipped transfer is taken to make no access at all, as the compute
    # classes state for themselves.
    if op.skip:
        machine.beats_exact = False
        return
    if op.opc == isa.DMA_LOAD:
        _load(machine, op)
    else:
        _store(machine, op)


handler(isa.DMA_LOAD)((_check, _run))
handler(isa.DMA_STORE)((_check, _run))
