#!/usr/bin/env python3
import argparse
import os

import numpy as np

WIN_BASE = 0xAB_0000_0000
WIN_SIZE = 0x80000
SLV_LO = 0x7F000
REC_W = 1088
RECORD, ALIAS, TILE_END, FLUSH = 0, 1, 2, 3


def tiles(width, height, side):
    """Clipped tiles in raster order as (x0, y0, w, h)."""
    out = []
    for ty in range((height + side - 1) // side):
        for tx in range((width + side - 1) // side):
            x0, y0 = tx * side, ty * side
            out.append((x0, y0, min(side, width - x0), min(side, height - y0)))
    return out


def make_case(seed):
    rng = np.random.default_rng(seed)
    degree = seed % 4
    width = int(rng.integers(5, 41))
    height = int(rng.integers(5, 33))
    side = int(rng.choice([4, 8, 16, 32]))
    rec_base = 0
    pix_base = 0x60000
    tile_base = 0x70000
    if seed % 5 == 4:
        pix_base = SLV_LO - 0x400
    items = []
    record = 0
    slot = 0
    for t, (_, _, w, h) in enumerate(tiles(width, height, side)):
        slots = list(range(slot, slot + w * h))
        slot += w * h
        full = rng.integers(3) == 0 or len(slots) <= 4
        if full:
            order = list(rng.permutation(slots))
            for p in order:
                rec = int.from_bytes(rng.bytes(REC_W // 8), "little")
                items.append((RECORD, int(p), 0, rec))
                record += 1
        else:
            probes = list(rng.choice(slots, size=min(4, len(slots)), replace=False))
            others = [p for p in slots if p not in probes]
            for p in rng.permutation(others):
                items.append((ALIAS, int(p), int(rng.integers(len(probes))), 0))
            for p in probes:
                rec = int.from_bytes(rng.bytes(REC_W // 8), "little")
                items.append((RECORD, int(p), 0, rec))
                record += 1
        items.append((TILE_END, 0, t | (len(slots) << 16), 0))
        if rng.integers(6) == 0:
            items.append((FLUSH, 0, 0, 0))
    items.append((FLUSH, 0, 0, 0))
    cfg = dict(degree=degree, rec_base=WIN_BASE + rec_base, pix_base=WIN_BASE + pix_base,
               tile_base=WIN_BASE + tile_base)
    return cfg, items


def expected(cfg, items):
    lines = {0: 1, 1: 1, 2: 2, 3: 3}[cfg["degree"]]
    keep = 3 * (cfg["degree"] + 1) ** 2
    image = np.zeros(WIN_SIZE, dtype=np.uint8)
    written = np.zeros(WIN_SIZE, dtype=bool)
    window_error = False
    flush_resp = []
    record = 0
    first = 0
    record_spans = []
    span_start = cfg["rec_base"] - WIN_BASE

    def put(addr, data):
        nonlocal window_error
        off = addr - WIN_BASE
        image[off:off + len(data)] = np.frombuffer(data, dtype=np.uint8)
        written[off:off + len(data)] = True
        if off >= SLV_LO:
            window_error = True

    for kind, pix, aux, rec in items:
        if kind == RECORD:
            for j in range(keep, 48):
                rec &= ~(0xFFFF << (320 + 16 * j))
            put(cfg["rec_base"] + 64 * lines * record, rec.to_bytes(64 * lines, "little")
                if lines * 512 >= REC_W else rec.to_bytes(136, "little")[:64 * lines])
            put(cfg["pix_base"] + 4 * pix, record.to_bytes(4, "little"))
            record += 1
        elif kind == ALIAS:
            put(cfg["pix_base"] + 4 * pix, (first + aux).to_bytes(4, "little"))
        elif kind == TILE_END:
            put(cfg["tile_base"] + 8 * (aux & 0xFFFF),
                first.to_bytes(4, "little") + (record - first).to_bytes(4, "little"))
            first = record
        else:
            flush_resp.append(2 if window_error else 0)
            window_error = False
            end = cfg["rec_base"] - WIN_BASE + 64 * lines * record
            record_spans.append((span_start, end))
            span_start = end
    full_blocks = 0
    for lo, hi in record_spans:
        full_blocks += max(0, hi // 512 - (lo + 511) // 512)
    care = written.copy()
    care[SLV_LO:] = False
    return image, care, flush_resp, full_blocks


def write_case(out, seed):
    cfg, items = make_case(seed)
    image, care, flush_resp, full_blocks = expected(cfg, items)
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "items.hex"), "w") as f:
        for kind, pix, aux, rec in items:
            f.write(format((kind << 1137) | (pix << 1120) | (aux << 1088) | rec, "0285x") + "\n")
    with open(os.path.join(out, "cfg.hex"), "w") as f:
        for v in (cfg["degree"], cfg["rec_base"], cfg["tile_base"], cfg["pix_base"], len(items),
                  len(flush_resp), full_blocks):
            f.write(format(v, "010x") + "\n")
    with open(os.path.join(out, "flush.hex"), "w") as f:
        for r in flush_resp:
            f.write(format(r, "x") + "\n")
    with open(os.path.join(out, "mem_exp.hex"), "w") as f:
        for row in image.reshape(-1, 32):
            f.write(bytes(row[::-1]).hex() + "\n")
    with open(os.path.join(out, "mem_care.hex"), "w") as f:
        for row in care.reshape(-1, 32):
            v = 0
            for i, c in enumerate(row):
                v |= int(bool(c)) << i
            f.write(format(v, "08x") + "\n")
    return len(items)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    n = write_case(args.out, args.seed)
    print("case {}: {} items".format(args.out, n))


if __name__ == "__main__":
    main()
