#!/usr/bin/env python3
import argparse
import os

import numpy as np

WIN_BASE = 0x12_3450_0000  # system window of the memory model
WIN_SIZE = 0x40000
SLV_LO = 0x3F000  # window offsets answered with SLVERR
SPM_WORDS = 7168
TABLE_WORDS = 512

F_RANGE = 1 << 1
F_DECERR = 1 << 3
F_SLVERR = 1 << 4

OPC_LOAD = 0x08
OPC_STORE = 0x09


def field(value, lsb, width):
    assert 0 <= value < (1 << width), (value, width)
    return value << lsb


class Op:
    def __init__(self, store, stream, dram_base, dram_len, spm_base, spm_len, nx, ny=1,
                 nz=1, dy=0, dz=0, sx=1, sy=0, sz=0, block=False, table=False, skip=False,
                 wsync=False):
        self.__dict__.update(locals())
        del self.__dict__["self"]

    def desc(self):
        instr = field(OPC_STORE if self.store else OPC_LOAD, 0, 6)
        instr |= field(1, 13, 1)
        if self.store:
            instr |= field(self.spm_base, 16, 13) | field(self.spm_len, 29, 13)
        else:
            instr |= field(self.spm_base, 68, 13) | field(self.spm_len, 81, 13)
        instr |= field(int(self.table), 102, 1) | field(self.stream, 103, 2)
        instr |= field(int(self.block), 105, 1) | field(self.nz - 1, 106, 3)
        instr |= field(self.sx, 109, 5) | field(self.sy, 114, 12)
        instr |= field(int(self.wsync), 126, 1)
        ext = field(self.dram_base, 0, 40) | field(self.dram_len, 40, 32)
        ext |= field(self.nx - 1, 72, 14) | field(self.ny - 1, 86, 8)
        ext |= field(self.dy, 94, 12) | field(self.dz, 106, 12) | field(self.sz, 118, 10)
        return (ext << 128) | instr


def runs(op):
    """(dram address, length, list of (run byte offset, spm word or None)) per run."""
    out = []
    for z in range(op.nz):
        if op.block:
            for p in range((op.ny + 1) // 2):
                addr = op.dram_base + 512 * op.dz * z + 64 * op.dy * p
                words = []
                for j in range(op.dy):
                    col = 4 * (j // 8) + j % 4
                    row = 2 * p + (j // 4) % 2
                    if col >= op.nx or row >= op.ny:
                        words.append(None)
                    else:
                        words.append(op.spm_base + op.sz * z + op.sy * row + op.sx * col)
                out.append((addr, 64 * op.dy, words))
        else:
            for y in range(op.ny):
                addr = op.dram_base + 512 * op.dz * z + 64 * op.dy * y
                nw = (op.nx + 63) // 64
                words = [op.spm_base + op.sz * z + op.sy * y + op.sx * j for j in range(nw)]
                out.append((addr, op.nx, words))
    return out


def axi_fault(lo, hi):
    """Fault bits for the beats covering window bytes lo..hi-1 (absolute addresses)."""
    bits = 0
    b = lo & ~31
    while b < hi:
        off = b - WIN_BASE
        if off < 0 or off >= WIN_SIZE:
            bits |= F_DECERR
        elif off >= SLV_LO:
            bits |= F_SLVERR
        b += 32
    return bits


class Mem:
    def __init__(self, rng):
        self.dram = rng.integers(0, 256, WIN_SIZE, dtype=np.uint8)
        self.dram_care = np.ones(WIN_SIZE, dtype=bool)
        self.spm = rng.integers(0, 256, (SPM_WORDS, 64), dtype=np.uint8)
        self.spm_care = np.ones((SPM_WORDS, 64), dtype=bool)
        self.table = np.zeros((TABLE_WORDS, 32), dtype=np.uint8)

    def rd(self, a):
        if not WIN_BASE <= a < WIN_BASE + WIN_SIZE:
            return 0
        return int(self.dram[a - WIN_BASE])

    def wr(self, a, v):
        if WIN_BASE <= a < WIN_BASE + WIN_SIZE:
            self.dram[a - WIN_BASE] = v


def execute(op, mem):
    if op.skip:
        return 0
    fault = 0
    limit = op.dram_base + op.dram_len
    srange = range(op.spm_base, op.spm_base + op.spm_len)
    touched_dram = []
    touched_spm = []
    if op.table:
        addr, length = op.dram_base, op.nx
        fault |= axi_fault(addr, addr + length)
        for w in range(length // 32):
            for b in range(32):
                a = addr + 32 * w + b
                if a >= limit:
                    fault |= F_RANGE
                    mem.table[w][b] = 0
                else:
                    mem.table[w][b] = mem.rd(a)
        return fault
    for addr, length, words in runs(op):
        fault |= axi_fault(addr, addr + length)
        if addr + length > limit:
            fault |= F_RANGE
        for j, word in enumerate(words):
            nbytes = min(64, length - 64 * j)
            pad = word is None
            inside = (not pad) and (word in srange)
            if not pad and not inside:
                fault |= F_RANGE
            if op.store:
                for b in range(nbytes):
                    a = addr + 64 * j + b
                    v = int(mem.spm[word][b]) if inside else 0
                    if a < limit:
                        mem.wr(a, v)
                        touched_dram.append(a)
            elif inside:
                for b in range(nbytes):
                    a = addr + 64 * j + b
                    mem.spm[word][b] = mem.rd(a) if a < limit else 0
                touched_spm.append(word)
    if fault & (F_SLVERR | F_DECERR):
        for a in touched_dram:
            if WIN_BASE <= a < WIN_BASE + WIN_SIZE:
                mem.dram_care[a - WIN_BASE] = False
        for w in touched_spm:
            mem.spm_care[w, :] = False
    return fault


class Alloc:
    def __init__(self, lo, hi):
        self.next, self.hi = lo, hi

    def take(self, size, align=1):
        start = (self.next + align - 1) // align * align
        if start + size > self.hi:
            return None
        self.next = start + size
        return start


def make_ops(rng, n, mem, dram_alloc, load_spm, store_spm_hi):
    ops = []

    def pick_store_src(words):
        base = int(rng.integers(3584, store_spm_hi - words))
        return base

    kinds = ["load1", "load2", "load3", "loadblk", "table", "store1", "store2", "store3",
             "storeblk", "parity", "skip", "range_dram", "range_spm", "slverr", "decerr",
             "load_4k", "store_4k"]
    for i in range(n):
        kind = kinds[i % len(kinds)] if i < len(kinds) else kinds[int(rng.integers(len(kinds)))]
        stream = int(rng.integers(4))
        op = None
        if kind in ("load1", "load2", "load3", "store1", "store2", "store3", "range_dram",
                    "range_spm", "slverr", "skip", "load_4k", "store_4k"):
            store = kind.startswith("store") or (kind in ("range_spm", "slverr") and
                                                 bool(rng.integers(2)))
            nx = int(rng.integers(1, 700))
            ny = 1 if kind.endswith("1") or kind.endswith("4k") else int(rng.integers(1, 5))
            nz = int(rng.integers(2, 4)) if kind.endswith("3") else 1
            sx = int(rng.integers(1, 3))
            nw = (nx + 63) // 64
            sy = nw * sx + int(rng.integers(0, 3))
            sz = ny * sy + int(rng.integers(0, 3))
            dy = (nx + 63) // 64 + int(rng.integers(0, 3))
            dz = (ny * dy * 64 + 511) // 512 + int(rng.integers(0, 2))
            extent_dram = 512 * dz * (nz - 1) + 64 * dy * (ny - 1) + nx + 64
            extent_spm = sz * (nz - 1) + sy * (ny - 1) + sx * (nw - 1) + 1
            if kind == "slverr" and store:
                # writes inside the error region change nothing, so these may overlap
                base = WIN_BASE + SLV_LO + int(rng.integers(0, 1000))
            elif kind == "slverr":
                # reads start just below the error region and run into it
                base = WIN_BASE + SLV_LO - int(rng.integers(1, min(nx, 300) + 1))
            elif kind.endswith("4k"):
                # a run that starts just below a 4 KB boundary and crosses it
                start = dram_alloc.take(extent_dram + 4096, 4096)
                if start is None:
                    break
                base = WIN_BASE + start + 4096 - int(rng.integers(1, 200))
            else:
                start = dram_alloc.take(extent_dram + 64, 1)
                if start is None:
                    break
                base = WIN_BASE + start + int(rng.integers(0, 64))
            dram_len = extent_dram
            if kind == "range_dram":
                dram_len = max(1, extent_dram - 64 - int(rng.integers(1, nx + 1)))
            if store:
                spm_base = pick_store_src(extent_spm + 4)
            else:
                spm_base = load_spm.take(extent_spm + 4)
                if spm_base is None:
                    break
            spm_len = extent_spm
            if kind == "range_spm":
                spm_len = max(1, extent_spm - int(rng.integers(1, 4)))
            op = Op(store, stream, base, dram_len, spm_base, spm_len, nx, ny, nz, dy, dz, sx, sy,
                    sz, skip=(kind == "skip"))
        elif kind == "decerr":
            nx = int(rng.integers(32, 300))
            base = WIN_BASE + WIN_SIZE - int(rng.integers(1, 40))
            spm_base = load_spm.take((nx + 63) // 64 + 1)
            if spm_base is None:
                break
            op = Op(False, stream, base, nx, spm_base, (nx + 63) // 64, nx)
        elif kind == "table":
            nx = 32 * int(rng.integers(1, 65))
            start = dram_alloc.take(nx + 64)
            if start is None:
                break
            base = WIN_BASE + start + int(rng.integers(0, 40))
            # Table loads all go on stream 0. Streams are not ordered against each other,
            # and in the block the command processor keeps table writers in order.
            op = Op(False, 0, base, nx, 0, 0, nx, sx=0, table=True)
        elif kind in ("loadblk", "storeblk", "parity"):
            store = kind != "loadblk"
            if kind == "parity":
                # one quarter map of a pixel-major W x H map with S slices
                width = int(rng.integers(3, 24))
                height = int(rng.integers(3, 12))
                slices = int(rng.integers(1, 4))
                g = int(rng.integers(4))
                gx, gy = g & 1, g >> 1
                qw, qh = (width + 1) // 2, (height + 1) // 2
                qwl, qhl = (qw + 3) // 4, (qh + 1) // 2
                map_words = width * height * slices
                map_base = pick_store_src(map_words + 4)
                nx = (width - gx + 1) // 2
                ny = (height - gy + 1) // 2
                sx, sy, sz, nz = 2 * slices, 2 * slices * width, 1, slices
                dy, dz = 8 * qwl, qwl * qhl
                spm_base = map_base + slices * (width * gy + gx)
                spm_len = map_words - slices * (width * gy + gx)
                size = 512 * dz * nz
                start = dram_alloc.take(size, 512)
                if start is None:
                    break
                op = Op(True, stream, WIN_BASE + start, size, spm_base, spm_len, nx, ny, nz, dy,
                        dz, sx, sy, sz, block=True)
            else:
                nx = int(rng.integers(1, 14))
                ny = int(rng.integers(1, 7))
                nz = int(rng.integers(1, 3))
                dy = 8 * ((nx + 3) // 4) + 8 * int(rng.integers(0, 2))
                dz = ((ny + 1) // 2 * dy * 64 + 511) // 512
                sx = int(rng.integers(1, 3))
                sy = nx * sx + int(rng.integers(0, 2))
                sz = ny * sy
                extent_spm = sz * nz + 2
                size = 512 * dz * nz
                start = dram_alloc.take(size + 64, 32)
                if start is None:
                    break
                if store:
                    spm_base = pick_store_src(extent_spm + 4)
                else:
                    spm_base = load_spm.take(extent_spm)
                    if spm_base is None:
                        break
                op = Op(store, stream, WIN_BASE + start, size, spm_base, extent_spm, nx, ny, nz,
                        dy, dz, sx, sy, sz, block=True)
        # A ring load of the weight ring moves its bytes like any other load, so every third
        # plain load carries WSYNC, without a draw that would change the rest of the case.
        if op is not None and not op.store and not op.table and i % 3 == 0:
            op.wsync = True
        ops.append(op)
    return ops


def hexline(value, digits):
    return format(value, "0{}x".format(digits))


def perf_ops():
    """One 64 KB load and one 64 KB store on different streams, aligned."""
    load = Op(False, 0, WIN_BASE + 0x1000, 0x10000, 0, 1024, 16384, ny=4, dy=256, sx=1, sy=256)
    store = Op(True, 1, WIN_BASE + 0x20000, 0x10000, 4096, 1024, 16384, ny=4, dy=256, sx=1,
               sy=256)
    return [load, store]


def hol_ops():
    """One 64 KB load on stream 0, then four 1 KB loads on stream 1."""
    ops = [Op(False, 0, WIN_BASE + 0x1000, 0x10000, 0, 1024, 16384, ny=4, dy=256, sx=1, sy=256)]
    for i in range(4):
        ops.append(Op(False, 1, WIN_BASE + 0x12000 + 0x400 * i, 0x400, 2048 + 16 * i, 16, 1024))
    return ops


def write_case(out, seed, nops, perf=False, hol=False):
    rng = np.random.default_rng(seed)
    mem = Mem(rng)
    init_dram = mem.dram.copy()
    init_spm = mem.spm.copy()
    dram_alloc = Alloc(0x1000, 0x30000)
    load_spm = Alloc(0, 3584)
    if hol:
        ops = hol_ops()
    elif perf:
        ops = perf_ops()
    else:
        ops = make_ops(rng, nops, mem, dram_alloc, load_spm, SPM_WORDS)

    # Fetches and fills read a region that nothing writes.
    ro = Alloc(0x30000, SLV_LO)
    fetches = []
    for _ in range(12):
        beats = int(rng.integers(1, 17))
        start = ro.take(32 * beats, 32)
        if start // 4096 != (start + 32 * beats - 1) // 4096:
            start = ro.take(32 * beats, 4096)
        fetches.append((WIN_BASE + start, beats))
    fetches.append((WIN_BASE + SLV_LO + 0x100, 4))
    fetches.append((WIN_BASE + WIN_SIZE + 0x1000, 2))
    if perf or hol:
        fetches = fetches[:1]
    fills = []
    for i in range(10):
        start = ro.take(512, 512)
        spm = load_spm.take(8)
        if spm is None:
            break
        fills.append((WIN_BASE + start, spm))
    if load_spm.take(8) is not None:
        fills.append((WIN_BASE + SLV_LO + 0x200, load_spm.next - 8))
    if perf or hol:
        fills = []

    # Record-stream bursts write their own region.
    rec = Alloc(0x38000, SLV_LO)
    wr_bursts = []
    for i in range(10):
        beats = int(rng.integers(1, 17))
        start = rec.take(512, 512) + 32 * int(rng.integers(0, 16 - beats + 1))
        data = [rng.integers(0, 256, 32, dtype=np.uint8) for _ in range(beats)]
        strb = [int(rng.integers(0, 1 << 32)) if rng.integers(3) == 0 else 0xFFFFFFFF
                for _ in range(beats)]
        wr_bursts.append((WIN_BASE + start, beats, data, strb))
    wr_bursts.append((WIN_BASE + SLV_LO + 0x400, 2,
                      [np.zeros(32, dtype=np.uint8)] * 2, [0xFFFFFFFF] * 2))
    if perf or hol:
        wr_bursts = []

    # Reference results. Operations touch disjoint ranges, so order is free.
    faults = [execute(op, mem) for op in ops]
    fetch_beats = []
    for addr, beats in fetches:
        for b in range(beats):
            a = addr + 32 * b
            resp = 0
            if not (WIN_BASE <= a < WIN_BASE + WIN_SIZE):
                resp, data = 3, None
            else:
                resp = 2 if a - WIN_BASE >= SLV_LO else 0
                data = init_dram[a - WIN_BASE:a - WIN_BASE + 32]
            fetch_beats.append((resp, b == beats - 1, data))
    fill_resp = []
    for addr, spm in fills:
        off = addr - WIN_BASE
        for w in range(8):
            mem.spm[spm + w] = init_dram[off + 64 * w:off + 64 * w + 64]
        resp = 2 if off >= SLV_LO else 0
        if resp:
            mem.spm_care[spm:spm + 8, :] = False
        fill_resp.append(resp)
    wr_resp = []
    for addr, beats, data, strb in wr_bursts:
        off = addr - WIN_BASE
        resp = 2 if off >= SLV_LO else 0
        wr_resp.append(resp)
        for b in range(beats):
            for i in range(32):
                if (strb[b] >> i) & 1:
                    if resp:
                        mem.dram_care[off + 32 * b + i] = False
                    else:
                        mem.dram[off + 32 * b + i] = data[b][i]

    os.makedirs(out, exist_ok=True)

    def dump_bytes(name, arr, width):
        rows = arr.reshape(-1, width)
        with open(os.path.join(out, name), "w") as f:
            for r in rows:
                f.write(bytes(r[::-1]).hex() + "\n")

    def dump_mask(name, arr, width):
        rows = arr.reshape(-1, width)
        with open(os.path.join(out, name), "w") as f:
            for r in rows:
                v = 0
                for i, c in enumerate(r):
                    v |= int(bool(c)) << i
                f.write(hexline(v, width // 4) + "\n")

    dump_bytes("dram_init.hex", init_dram, 32)
    dump_bytes("dram_exp.hex", mem.dram, 32)
    dump_mask("dram_care.hex", mem.dram_care, 32)
    dump_bytes("spm_init.hex", init_spm, 64)
    dump_bytes("spm_exp.hex", mem.spm, 64)
    dump_mask("spm_care.hex", mem.spm_care, 64)
    dump_bytes("table_exp.hex", mem.table, 32)
    with open(os.path.join(out, "ops.hex"), "w") as f:
        for op, fault in zip(ops, faults):
            f.write(hexline((fault << 260) | (int(op.skip) << 256) | op.desc(), 67) + "\n")
    with open(os.path.join(out, "regions.hex"), "w") as f:
        for op in ops:
            # destination of each operation, dropped from the comparison if it is aborted
            if op.store:
                lo = max(0, op.dram_base - WIN_BASE)
                hi = min(WIN_SIZE, op.dram_base + op.dram_len - WIN_BASE)
                f.write("{:08x}{:08x}{:04x}{:04x}0\n".format(lo, max(lo, hi), 0, 0))
            else:
                f.write("{:08x}{:08x}{:04x}{:04x}{:x}\n".format(
                    0, 0, op.spm_base, op.spm_base + op.spm_len, int(op.table)))
    with open(os.path.join(out, "fetch_req.hex"), "w") as f:
        for addr, beats in fetches:
            f.write(hexline((addr << 8) | beats, 12) + "\n")
    with open(os.path.join(out, "fetch_rsp.hex"), "w") as f:
        for resp, last, data in fetch_beats:
            d = 0 if data is None else int.from_bytes(bytes(data), "little")
            care = 0 if data is None else 1
            f.write(hexline((care << 259) | (resp << 257) | (int(last) << 256) | d, 66) + "\n")
    with open(os.path.join(out, "fill_req.hex"), "w") as f:
        f.write("0" * 15 + "\n") if not fills else None
        for (addr, spm), resp in zip(fills, fill_resp):
            f.write(hexline((resp << 56) | (addr << 16) | spm, 15) + "\n")
    with open(os.path.join(out, "wr_aw.hex"), "w") as f:
        f.write("0" * 13 + "\n") if not wr_bursts else None
        for (addr, beats, _, _), resp in zip(wr_bursts, wr_resp):
            f.write(hexline((resp << 48) | (addr << 8) | (beats - 1), 13) + "\n")
    with open(os.path.join(out, "wr_w.hex"), "w") as f:
        f.write("0" * 73 + "\n") if not wr_bursts else None
        for addr, beats, data, strb in wr_bursts:
            for b in range(beats):
                d = int.from_bytes(bytes(data[b]), "little")
                f.write(hexline((int(b == beats - 1) << 288) | (strb[b] << 256) | d, 73) + "\n")
    with open(os.path.join(out, "counts.hex"), "w") as f:
        for n in (len(ops), len(fetches), len(fetch_beats), len(fills), len(wr_bursts),
                  sum(b for _, b, _, _ in wr_bursts)):
            f.write(hexline(n, 8) + "\n")
    return len(ops)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ops", type=int, default=40)
    parser.add_argument("--perf", action="store_true", help="one long load and one long store")
    parser.add_argument("--hol", action="store_true",
                        help="one long load, then short loads on another stream")
    args = parser.parse_args()
    n = write_case(args.out, args.seed, args.ops, args.perf, args.hol)
    print("case {}: {} operations".format(args.out, n))


if __name__ == "__main__":
    main()
