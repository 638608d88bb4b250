"""Tile geometry, probe set and pixel queue written from the path-selection spec."""

import math

CELL_ORDER = {
    2: [(0, 0), (1, 1), (1, 0), (0, 1)],
    3: [(1, 1), (1, 0), (0, 1), (2, 1), (1, 2), (0, 0), (2, 0), (0, 2), (2, 2)],
}


def probe_count(side):
    return 4 + math.ceil(2 * math.log2(side / 4))


def geometry(tx, ty, side, width, height):
    x0, y0 = tx * side, ty * side
    w = min(side, width - x0)
    h = min(side, height - y0)
    tiles_across = -(-width // side)
    return {
        "x0": x0, "y0": y0, "w": w, "h": h,
        "index": ty * tiles_across + tx,
        "slot": ty * side * width + tx * side * h,
    }


def probes(geo, side):
    w, h = geo["w"], geo["h"]
    extra = probe_count(side) - 4
    cands = [(0, 0), (w - 1, 0), (0, h - 1), (w - 1, h - 1)]
    if extra:
        grid = math.ceil(math.sqrt(extra))
        for i, j in CELL_ORDER[grid][:extra]:
            a0, a1 = i * w // grid, (i + 1) * w // grid
            b0, b1 = j * h // grid, (j + 1) * h // grid
            if a1 == a0 or b1 == b0:
                continue
            cands.append(((a0 + a1 - 1) // 2, (b0 + b1 - 1) // 2))
    out = []
    for cand in cands:
        if cand not in out:
            out.append(cand)
    return out


def queue(geo, side):
    """Tile-local (x, y) in queue order."""
    first = probes(geo, side)
    rest = [(x, y) for y in range(geo["h"]) for x in range(geo["w"])
            if (x, y) not in first]
    return first + rest


def slot(geo, x, y):
    return geo["slot"] + y * geo["w"] + x


def f32_lt(a, b):
    """IEEE a < b on FP32 bit patterns."""
    import numpy as np
    fa = np.array(a, dtype=np.uint32).view(np.float32)
    fb = np.array(b, dtype=np.uint32).view(np.float32)
    return bool(fa < fb)


def decide(var_bits, std_bits, tau_f, tau_d, has_saes=True):
    if not has_saes:
        return 2
    if f32_lt(var_bits, tau_f):
        return 0
    if f32_lt(std_bits, tau_d):
        return 1
    return 2
