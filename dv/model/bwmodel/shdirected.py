import math
from types import SimpleNamespace

import numpy as np

from . import f64, gaussian, isa

IDENTITY = (1.0, 0.0, 0.0, 0.0)
REVIEW = (1.312, -0.446, -1.087, 0.9707)
Z22 = (math.cos(math.pi / 16), 0.0, 0.0, math.sin(math.pi / 16))

# Rotations whose Wigner-D matrices are signed permutations in every band
MAPPING = {
    "z90": (1.0, 0.0, 0.0, 1.0),
    "z180": (0.0, 0.0, 0.0, 1.0),
    "z270": (1.0, 0.0, 0.0, -1.0),
    "x180": (0.0, 1.0, 0.0, 0.0),
    "y180": (0.0, 0.0, 1.0, 0.0),
}

# Candidate FP16 neighbours per coefficient, and how many coefficients go
# into the first half of the search, by band
WINDOW = {1: 512, 2: 64, 3: 24}
SPLIT = {1: 1, 2: 2, 3: 3}

TARGETS = [0.0, 2.0 ** -24, -3 * 2.0 ** -24, 2.0 ** -20, -(2.0 ** -14), 2.0 ** -14 + 2.0 ** -24,
           -1.07866e-4, 2.0 ** -12]
SMALL_BOUND = 2.0 ** 8
F16_OVERFLOW = 65520.0


def f16_bits(value):
    return int(np.array(value, dtype=np.float16).view(np.uint16))


def f16_value(bits):
    return float(np.array(bits, dtype=np.uint16).view(np.float16))


def f32_bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def f32_value(bits):
    return float(np.array(bits, dtype=np.uint32).view(np.float32))


def band_index(band, colour):
    return [3 * (band * band + band + n) + colour for n in range(-band, band + 1)]


def z_rotation(degrees):
    angle = math.radians(degrees)
    return np.array([[math.cos(angle), -math.sin(angle), 0.0],
                     [math.sin(angle), math.cos(angle), 0.0],
                     [0.0, 0.0, 1.0]])


# STEERING

def _neighbours(value, width):
    bits = f16_bits(value)
    magnitude = bits & 0x7FFF
    low = max(1, min(magnitude - width // 2, 0x7BFF - width + 1))
    steps = (np.arange(low, low + width, dtype=np.uint32) | (bits & 0x8000)).astype(np.uint16)
    return steps.view(np.float16).astype(np.float64)


def _sums(row, candidates, group):
    total = np.zeros(1)
    for index in group:
        total = np.add.outer(total, row[index] * candidates[index]).ravel()
    return total


def _digits(flat, width, count):
    out = []
    for _ in range(count):
        out.append(flat % width)
        flat //= width
    return out[::-1]


def steer(row, values, target, band):
    """FP16 values close to values whose float64 dot product with row is
    nearest target, found by a meet-in-the-middle search over neighbours."""
    width, split = WINDOW[band], SPLIT[band]
    candidates = [_neighbours(v, width) for v in values]
    first = _sums(row, candidates, range(split))
    second = _sums(row, candidates, range(split, len(values)))
    order = np.argsort(first)
    ordered = first[order]
    want = target - second
    position = np.clip(np.searchsorted(ordered, want), 1, len(ordered) - 1)
    nearer_above = np.abs(ordered[position] - want) < np.abs(ordered[position - 1] - want)
    chosen = np.where(nearer_above, position, position - 1)
    best = int(np.argmin(np.abs(ordered[chosen] - want)))
    picks = _digits(int(order[chosen[best]]), width, split) + _digits(best, width, len(values) - split)
    return np.array([candidates[i][d] for i, d in enumerate(picks)])


def near_zero_band(rng, rotation, band, m, magnitude, target):
    """Coefficients of one band and colour, at most magnitude, whose rotated
    output m is steered to target."""
    row = f64.recurrence_bands(rotation, band)[band][m + band]
    row = row / np.linalg.norm(row)
    size = 2 * band + 1
    values = rng.uniform(0.2, 1.0, size) * rng.choice([-1.0, 1.0], size)
    values -= (row @ values) * row
    reach = 0.7 if band == 1 else 0.95
    values *= reach * magnitude / np.abs(values).max()
    values = np.array([float(np.float16(v)) for v in values])
    return steer(row, values, target, band)


# DIRECTED ROWS

def _row(label, quaternion, coefficients, magnitude):
    return {"label": label, "q": [f16_bits(v) for v in quaternion],
            "sh": [f16_bits(v) for v in coefficients], "magnitude": magnitude}


def _steered_row(rng, label, quaternion, camera, magnitude, slot):
    q = [f16_value(f16_bits(v)) for v in quaternion]
    rotation = camera @ f64.quaternion_matrix(*q)
    coefficients = np.zeros(48)
    coefficients[0:3] = rng.normal(size=3)
    for band in (1, 2, 3):
        for colour in range(3):
            m = (slot + colour + band) % (2 * band + 1) - band
            target = TARGETS[(3 * slot + colour + band) % len(TARGETS)]
            coefficients[band_index(band, colour)] = near_zero_band(rng, rotation, band, m, magnitude, target)
    return _row(label, quaternion, coefficients, magnitude)


def _mapping_row(rng, label, quaternion, magnitude, single):
    coefficients = np.zeros(48)
    coefficients[0:3] = rng.normal(size=3)
    if single is None:
        values = rng.uniform(-magnitude, magnitude, 45)
        values[rng.random(45) < 0.3] = 0.0
        coefficients[3:48] = values
    else:
        for band in (1, 2, 3):
            for colour in range(3):
                index = band_index(band, colour)
                coefficients[index[(single + colour) % len(index)]] = magnitude * (1 - 2 * (colour & 1))
    return _row(label, quaternion, coefficients, magnitude)


def directed_rows(seed, camera=None, count=None):
    """Rows of (quaternion, 48 coefficients) for the near-zero set. camera is
    the float64 camera-to-world rotation the rows are steered for."""
    rng = np.random.default_rng(seed)
    camera = np.eye(3) if camera is None else np.asarray(camera)
    rows = []
    # the design-review quaternion, band-3 coefficients near 1.7
    for slot in range(6):
        rows.append(_steered_row(rng, "review quaternion", REVIEW, camera, 1.7, slot))
    # 22.5-degree z-rotation at coefficient magnitudes up to 2^8
    for slot, magnitude in enumerate([2.0 ** 8] * 6 + [2.0 ** 4] * 2):
        rows.append(_steered_row(rng, "z-rotation 22.5", Z22, camera, magnitude, slot))
    # a band mapped onto one coefficient
    for slot, (name, quaternion) in enumerate(sorted(MAPPING.items())):
        rows.append(_mapping_row(rng, f"mapping {name}", quaternion, 2.0 ** 8, slot))
        rows.append(_mapping_row(rng, f"mapping {name}", quaternion, 2.0 ** 8, None))
    rows.append(_mapping_row(rng, "mapping z-rotation 22.5", Z22, 2.0 ** 8, 1))
    # random rotations, near-zero outputs up to 2^8 and above
    for slot in range(16):
        magnitude = [2.0 ** 8, 2.0 ** 6, 2.0 ** 2, 2.0 ** 8][slot % 4]
        rows.append(_steered_row(rng, "random rotation", rng.normal(size=4), camera, magnitude, slot))
    for slot, magnitude in enumerate([2.0 ** 10, 2.0 ** 12, 2.0 ** 14, 6.0e4]):
        rows.append(_steered_row(rng, "random rotation", rng.normal(size=4), camera, magnitude, slot))
    return rows if count is None else rows[:count]


# MODEL AGAINST FLOAT64

def job_for(camera_bits, degree, threshold=0x33800000):
    raw = {"REF_INV_FX": f32_bits(1 / 60.0), "REF_INV_FY": f32_bits(1 / 60.0),
           "REF_CX": f32_bits(4.0), "REF_CY": f32_bits(4.0), "QUAT_THRESH": threshold}
    for i, bits in enumerate(camera_bits):
        raw[f"REF_ROT{i}"] = bits
    for i in range(3):
        raw[f"REF_TRANS{i}"] = 0
    return SimpleNamespace(raw=raw, sh_degree=degree)


def f16_ulp(value):
    magnitude = abs(value)
    if magnitude < 2.0 ** -14:
        return 2.0 ** -24
    return 2.0 ** (math.floor(math.log2(magnitude)) - 10)


def sh_error(got, reference):
    if abs(reference) >= F16_OVERFLOW:
        return 0.0 if got == math.copysign(math.inf, reference) else math.inf
    return abs(got - reference) / f16_ulp(reference)


def nearest_rotation(matrix):
    u, _, vt = np.linalg.svd(matrix)
    return u @ vt


def compare(rows, camera_bits, degree, nearest=False):
    """One entry per rotated output: label, band, coefficient magnitude,
    float64 value and error in FP16 ulp. With nearest, the reference rotates
    by the rotation nearest to the FP32 view rotation times R(q)."""
    job = job_for(camera_bits, degree)
    camera = np.array([f32_value(b) for b in camera_bits]).reshape(3, 3)
    raw_words = [0] * 64
    out = []
    for row in rows:
        raw_words[0:4] = row["q"]
        raw_words[4:7] = [0x3C00] * 3
        raw_words[8:56] = row["sh"]
        record, degenerate = gaussian.convert(0, 0, f32_bits(1.0), raw_words, job)
        assert not degenerate, row["label"]
        q = [f16_value(b) for b in row["q"]]
        coefficients = np.array([f16_value(b) for b in row["sh"]])
        world = camera @ f64.quaternion_matrix(*q)
        if nearest:
            reference = f64.rotate_sh(coefficients, nearest_rotation(world), degree, fit=True)
        else:
            reference = f64.rotate_sh(coefficients, world, degree)
        for band in range(1, degree + 1):
            for colour in range(3):
                index = band_index(band, colour)
                magnitude = float(np.abs(coefficients[index]).max())
                for j in index:
                    error = sh_error(f16_value(record["sh"][j]), reference[j])
                    out.append((row["label"], band, magnitude, reference[j], error))
    return out


# TOP-LEVEL CASE

def sh_near_zero(setup, case):
    """Up to 64 directed rows through one EMIT, with the camera rotation of
    the case (identity or a 22.5-degree z-rotation)."""
    from . import progs

    degree = case.get("sh_degree", 3)
    camera = z_rotation(22.5) if case.get("camera") == "z22" else np.eye(3)
    camera_bits = [f32_bits(v) for v in camera.reshape(-1)]
    rows = directed_rows(setup.seed, [[f32_value(b) for b in camera_bits[3 * i:3 * i + 3]] for i in range(3)],
                         count=64)
    names = sorted(MAPPING)
    while len(rows) < 64:
        name = names[len(rows) % len(names)]
        rows.append(_mapping_row(setup.rng, f"mapping {name}", MAPPING[name], 2.0 ** 8, None))
    r = setup.registers
    r.set("MAP_SIZE", (8 << 16) | 8)
    r.set("TILE", 3)
    r.set("SH_DEGREE", degree)
    r.set("REF_INV_FX", float(np.float32(1 / 60.0)))
    r.set("REF_INV_FY", float(np.float32(1 / 60.0)))
    r.set("REF_CX", 4.0)
    r.set("REF_CY", 4.0)
    for i, bits in enumerate(camera_bits):
        r.set(f"REF_ROT{i}", f32_value(bits))
    for i in range(3):
        r.set(f"REF_TRANS{i}", 0.0)
    rec_base, tile_tab, pix_tab = progs.OUTPUT_BASE, progs.OUTPUT_BASE + 0x4000, progs.OUTPUT_BASE + 0x5000
    for name, address in (("REC_BASE", rec_base), ("TILE_TAB_BASE", tile_tab), ("PIX_TAB_BASE", pix_tab)):
        r.set(name + "_LO", address & 0xFFFFFFFF)
        r.set(name + "_HI", address >> 32)

    count = len(rows)
    raw = np.zeros((count, 64), dtype=np.uint16)
    for i, row in enumerate(rows):
        raw[i, 0:4] = row["q"]
        raw[i, 4:7] = [f16_bits(v) for v in setup.rng.uniform(0.01, 0.5, 3)]
        raw[i, 7] = f16_bits(setup.rng.normal(0, 3))
        raw[i, 8:56] = row["sh"]
    depths = np.array([1.0 + 0.01 * i for i in range(count)], dtype=np.float32)
    source = progs.DATA_BASE
    setup.memory.write(source, raw.tobytes(), track=False)
    setup.memory.write(source + 0x2000, depths.tobytes(), track=False)
    setup.region(source, raw.nbytes, "raw rows")
    setup.region(source + 0x2000, depths.nbytes, "depths")

    p = setup.program
    words = (count + 15) // 16
    progs.load(p, 0x40, 2 * count, source, raw.nbytes, raw.nbytes)
    progs.load(p, 0x30, words, source + 0x2000, depths.nbytes, depths.nbytes, stream=1)
    p.op(isa.PATH_BEGIN, tx=0, ty=0)
    slot = dict(dram_base=progs.OUTPUT_BASE, dram_bytes=0x6000)
    p.op(isa.PATH_EMIT, slot=slot, ra_base=0x30, ra_len=words, rb_base=0x40, rb_len=2 * count,
         npix=count, batch=0, last=1)
    p.fence(end=1)
    lines = (1, 1, 2, 3)[degree]
    setup.region(rec_base, 64 * lines * count, "records")
    setup.region(tile_tab, 8, "tile_table")
    setup.region(pix_tab, 4 * count, "pixel_table")
    setup.place()
