import functools
import math
from fractions import Fraction

import numpy as np

from . import fp

ROTATION_FRACTION = 39  # B, G, R, D^1 and the constants K
BAND_FRACTION = {1: 39, 2: 38, 3: 37}
SUM_FRACTION = 41  # U, V' and W' before their constants
ONE = 1 << ROTATION_FRACTION
F32_NAN = fp.F32_QNAN
F16_NAN = fp.F16_QNAN


# EXACT ROUNDING
# Every value is dyadic, held as (N, E) for N 2^E with integer N.

def _rne_shift(magnitude, shift):
    if shift <= 0:
        return magnitude << -shift
    whole = magnitude >> shift
    rest = magnitude & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and whole & 1):
        whole += 1
    return whole


def _round_ieee(value, fraction_bits, min_quantum, dtype):
    number, exponent = value
    if number == 0:
        return dtype(0.0)
    magnitude = abs(number)
    lead = exponent + magnitude.bit_length() - 1
    quantum = max(lead - fraction_bits, min_quantum)
    rounded = _rne_shift(magnitude, quantum - exponent)
    result = dtype(math.ldexp(rounded, quantum)) if rounded < (1 << 60) else dtype(math.inf)
    return -result if number < 0 else result


def rnd32_bits(value):
    if isinstance(value, Fraction):
        value = _from_fraction(value)
    return int(np.array(_round_ieee(value, 23, -149, np.float32)).view(np.uint32))


def rnd32_odd_bits(value):
    """FP32 by rounding to odd: the significand is cut to 24 bits and its last bit set when a
    bit cut off is one. Only for values in the normal range."""
    number, exponent = value
    if number == 0:
        return 0
    magnitude = abs(number)
    shift = magnitude.bit_length() - 24
    if shift > 0:
        kept = magnitude >> shift
        if magnitude & ((1 << shift) - 1):
            kept |= 1
        magnitude, exponent = kept, exponent + shift
    lead = exponent + magnitude.bit_length() - 1
    assert -126 <= lead <= 127, "rounding to odd outside the FP32 normal range"
    result = np.float32(math.ldexp(magnitude, exponent))
    return int(np.array(-result if number < 0 else result).view(np.uint32))


def rnd16_bits(value):
    if isinstance(value, Fraction):
        value = _from_fraction(value)
    return int(np.array(_round_ieee(value, 10, -24, np.float16)).view(np.uint16))


def _from_fraction(value):
    denominator = value.denominator
    shift = denominator.bit_length() - 1
    assert denominator == 1 << shift, "value is not dyadic"
    return value.numerator, -shift


def rnd48(value):
    number, exponent = value
    if number == 0:
        return 0, 0
    magnitude = abs(number)
    shift = magnitude.bit_length() - 48
    if shift <= 0:
        return value
    rounded = _rne_shift(magnitude, shift)
    return (-rounded if number < 0 else rounded), exponent + shift


def add(a, b):
    (na, ea), (nb, eb) = a, b
    if ea < eb:
        return na + (nb << (eb - ea)), ea
    return (na << (ea - eb)) + nb, eb


def mul(a, b):
    return a[0] * b[0], a[1] + b[1]


def rnd_fixed(value, fraction):
    """Integer of the Qk value nearest to value, ties away from zero,
    saturated to [-2, 2 - 2^-k]."""
    if isinstance(value, (Fraction, int)):
        value = _from_fraction(Fraction(value))
    number, exponent = value
    shift = -(exponent + fraction)
    magnitude = abs(number)
    if shift <= 0:
        whole = magnitude << -shift
    else:
        whole = (magnitude + (1 << (shift - 1))) >> shift
    whole = -whole if number < 0 else whole
    return max(-(2 << fraction), min((2 << fraction) - 1, whole))


def trunc_fixed(value, fraction):
    """Largest multiple of 2^-k not above value, as an integer."""
    number, exponent = value
    shift = -(exponent + fraction)
    return number << -shift if shift <= 0 else number >> shift


def rnd_sqrt(sign, numerator, denominator, halve, fraction=ROTATION_FRACTION):
    """rnd_fixed(sign * sqrt(numerator / denominator) / (2 if halve else 1))."""
    if numerator == 0:
        return 0
    extra = 32
    scale = fraction + extra
    root = math.isqrt((numerator << (2 * scale)) // denominator)
    drop = extra + (1 if halve else 0)
    whole = (root + (1 << (drop - 1))) >> drop
    return max(-(2 << fraction), min((2 << fraction) - 1, sign * whole))


def _shift_floor(value, shift):
    return value << shift if shift >= 0 else value >> -shift


def f32_dyadic(bits):
    sign, biased, fraction = bits >> 31, (bits >> 23) & 0xFF, bits & 0x7FFFFF
    number, exponent = (fraction, -149) if biased == 0 else (fraction | (1 << 23), biased - 150)
    return (-number if sign else number), exponent


def f16_dyadic(bits):
    sign, biased, fraction = bits >> 15, (bits >> 10) & 0x1F, bits & 0x3FF
    number, exponent = (fraction, -24) if biased == 0 else (fraction | (1 << 10), biased - 25)
    return (-number if sign else number), exponent


def f32_finite(bits):
    return (bits >> 23) & 0xFF != 0xFF


def f16_finite(bits):
    return (bits >> 10) & 0x1F != 0x1F


# POSITION

def position(x, y, depth_bits, camera):
    """camera: dict of FP32 bit patterns inv_fx, inv_fy, cx, cy, rot[9], trans[3]."""
    values = [depth_bits, camera["inv_fx"], camera["inv_fy"], camera["cx"], camera["cy"]]
    values += camera["rot"] + camera["trans"]
    if not all(f32_finite(v) for v in values):
        return [F32_NAN] * 3
    d = f32_dyadic(depth_bits)
    cx, cy = f32_dyadic(camera["cx"]), f32_dyadic(camera["cy"])
    ax = rnd48(add((2 * x + 1, -1), (-cx[0], cx[1])))
    ay = rnd48(add((2 * y + 1, -1), (-cy[0], cy[1])))
    tx = rnd48(mul(ax, f32_dyadic(camera["inv_fx"])))
    ty = rnd48(mul(ay, f32_dyadic(camera["inv_fy"])))
    p = [rnd48(mul(tx, d)), rnd48(mul(ty, d)), d]
    rot = [f32_dyadic(v) for v in camera["rot"]]
    trans = [f32_dyadic(v) for v in camera["trans"]]
    out = []
    for i in range(3):
        u = rnd48(add(mul(rot[3 * i + 2], p[2]), trans[i]))
        v = rnd48(add(mul(rot[3 * i + 1], p[1]), u))
        w = rnd48(add(mul(rot[3 * i + 0], p[0]), v))
        out.append(rnd32_bits(w))
    return out


# ROTATION

def identity():
    return [[ONE if i == j else 0 for j in range(3)] for i in range(3)]


def reciprocal_of_norm(n):
    """Steps 1 to 4: N and rho for the integer squared norm n (units 2^-48)."""
    s = n.bit_length() - 1
    big_n = _shift_floor(n, 47 - s)
    leading = big_n >> 24
    y_bits = fp.recip_bits((127 << 23) | (leading & 0x7FFFFF))
    number, exponent = f32_dyadic(y_bits)
    big_y = number << (exponent + 24)
    error = ((1 << 72) - big_n * big_y) >> 24
    rho = (big_y * error) >> 24
    return s, big_n, rho


def quaternion_rotation(q_bits, threshold_bits):
    """Returns (B as Q39 rows, degenerate)."""
    if not all(f16_finite(b) for b in q_bits):
        return identity(), True
    # FP16 values as integers over 2^24
    w, x, y, z = (f16_dyadic(b)[0] << (f16_dyadic(b)[1] + 24) for b in q_bits)
    n = w * w + x * x + y * y + z * z
    if n == 0:
        return identity(), True
    threshold = np.uint32(threshold_bits).view(np.float32)
    norm32 = np.uint32(rnd32_bits((n, -48))).view(np.float32)
    if not np.isnan(threshold) and norm32 <= threshold:
        return identity(), True
    forms = [
        [w * w + x * x - y * y - z * z, 2 * (x * y - w * z), 2 * (x * z + w * y)],
        [2 * (x * y + w * z), w * w - x * x + y * y - z * z, 2 * (y * z - w * x)],
        [2 * (x * z - w * y), 2 * (y * z + w * x), w * w - x * x - y * y + z * z],
    ]
    s, _, rho = reciprocal_of_norm(n)
    return [[rnd_fixed((_shift_floor(forms[i][j], 47 - s) * rho, -94), ROTATION_FRACTION)
             for j in range(3)] for i in range(3)], False


def camera_fixed(rot_bits):
    top, bottom = (2 << ROTATION_FRACTION) - 1, -(2 << ROTATION_FRACTION)
    out = []
    for bits in rot_bits:
        value = np.uint32(bits).view(np.float32)
        if np.isnan(value):
            out.append(0)
        elif np.isinf(value):
            out.append(top if value > 0 else bottom)
        else:
            out.append(rnd_fixed(f32_dyadic(int(bits)), ROTATION_FRACTION))
    return [out[0:3], out[3:6], out[6:9]]


def world_rotation(g, b):
    return [[rnd_fixed((sum(g[i][k] * b[k][j] for k in range(3)), -2 * ROTATION_FRACTION), ROTATION_FRACTION)
             for j in range(3)] for i in range(3)]


# COVARIANCE

PAIRS = [(0, 0), (0, 1), (0, 2), (1, 1), (1, 2), (2, 2)]


def covariance(r, scale_bits):
    if not all(f16_finite(b) for b in scale_bits):
        return [F32_NAN] * 6
    squares = [mul(f16_dyadic(b), f16_dyadic(b)) for b in scale_bits]
    out = []
    for i, j in PAIRS:
        total = (0, 0)
        for k in range(3):
            total = add(total, mul((r[i][k] * r[j][k], -2 * ROTATION_FRACTION), squares[k]))
        out.append(rnd32_bits(total))
    return out


# SPHERICAL HARMONICS

@functools.lru_cache(maxsize=None)
def _coefficients(l, m, n):
    delta = 1 if m == 0 else 0
    den = 2 * l * (2 * l - 1) if abs(n) == l else (l + n) * (l - n)
    ku = rnd_sqrt(1, (l + m) * (l - m), den, False)
    v_num = (1 + delta) * (l + abs(m) - 1) * (l + abs(m))
    if abs(m) == 1:
        v_num *= 2
    kv = rnd_sqrt(1 - 2 * delta, v_num, den, True)
    kw = rnd_sqrt(-(1 - delta), (l - abs(m) - 1) * (l - abs(m)) if l - abs(m) - 1 >= 0 else 0, den, True)
    return ku, kv, kw


def wigner(r):
    """D^1 to D^3 as dicts d[l][(m, n)] of integers in BAND_FRACTION[l]."""
    order = {-1: 1, 0: 2, 1: 0}
    d1 = {(m, n): r[order[m]][order[n]] for m in (-1, 0, 1) for n in (-1, 0, 1)}
    bands = {1: d1}
    for l in (2, 3):
        prev = bands[l - 1]
        product = -(ROTATION_FRACTION + BAND_FRACTION[l - 1])

        def p(i, a, b):
            if abs(b) < l:
                return d1[(i, 0)] * prev[(a, b)]
            if b == l:
                return d1[(i, 1)] * prev[(a, l - 1)] - d1[(i, -1)] * prev[(a, 1 - l)]
            return d1[(i, 1)] * prev[(a, 1 - l)] + d1[(i, -1)] * prev[(a, l - 1)]

        def cut(total):
            return trunc_fixed((total, product), SUM_FRACTION)

        band = {}
        for m in range(-l, l + 1):
            for n in range(-l, l + 1):
                ku, kv, kw = _coefficients(l, m, n)
                total = 0
                if ku:
                    total += ku * cut(p(0, m, n))
                if kv:
                    if m == 0:
                        v = p(1, 1, n) + p(-1, -1, n)
                    elif m == 1:
                        v = p(1, 0, n)
                    elif m == -1:
                        v = p(-1, 0, n)
                    elif m > 1:
                        v = p(1, m - 1, n) - p(-1, 1 - m, n)
                    else:
                        v = p(1, m + 1, n) + p(-1, -m - 1, n)
                    total += kv * cut(v)
                if kw:
                    if m == 1:
                        wt = p(1, 2, n) + p(-1, -2, n)
                    elif m == -1:
                        wt = p(1, -2, n) - p(-1, 2, n)
                    elif m > 1:
                        wt = p(1, m + 1, n) + p(-1, -m - 1, n)
                    else:
                        wt = p(1, m - 1, n) - p(-1, 1 - m, n)
                    total += kw * cut(wt)
                band[(m, n)] = rnd_fixed((total, -(ROTATION_FRACTION + SUM_FRACTION)), BAND_FRACTION[l])
        bands[l] = band
    return bands


def rotate_sh(sh_bits, r, degree):
    """sh_bits: 48 FP16 patterns. Returns the 48 record coefficients."""
    return rotate_sh_both(sh_bits, r, degree)[0]


def rotate_sh_both(sh_bits, r, degree):
    """The 48 FP16 record coefficients, and the 48 FP32 values handed to the tile scheduler
    for an L0 or L1 mix: each rotated sum rounded to odd at 24 bits, band 0 widened."""
    out = [0] * 48
    out[0:3] = sh_bits[0:3]
    wide = [0] * 48
    for j in range(3):
        wide[j] = int(fp.f32_bits(fp.to_f32(fp.f16_from_bits(sh_bits[j]))))
    if degree == 0:
        return out, wide
    bands = wigner(r)
    for l in range(1, degree + 1):
        d = bands[l]
        for colour in range(3):
            index = {n: 3 * (l * l + l + n) + colour for n in range(-l, l + 1)}
            finite = all(f16_finite(sh_bits[index[n]]) for n in index)
            for m in range(-l, l + 1):
                if not finite:
                    out[index[m]] = F16_NAN
                    wide[index[m]] = F32_NAN
                    continue
                total = 0
                for n in range(-l, l + 1):
                    number, exponent = f16_dyadic(sh_bits[index[n]])
                    term = d[(m, n)] * (number << (exponent + 24))
                    total += -term if (m + n) % 2 else term
                out[index[m]] = rnd16_bits((total, -24 - BAND_FRACTION[l]))
                wide[index[m]] = rnd32_odd_bits((total, -24 - BAND_FRACTION[l]))
    return out, wide


# ONE GAUSSIAN

def camera_of(job):
    return {
        "inv_fx": job.raw["REF_INV_FX"], "inv_fy": job.raw["REF_INV_FY"],
        "cx": job.raw["REF_CX"], "cy": job.raw["REF_CY"],
        "rot": [job.raw[f"REF_ROT{i}"] for i in range(9)],
        "trans": [job.raw[f"REF_TRANS{i}"] for i in range(3)],
    }


def convert(x, y, depth_bits, raw_words, job):
    """raw_words: 64 FP16 bit patterns (two scratchpad words). Returns (record dict, fault)."""
    camera = camera_of(job)
    pos = position(x, y, depth_bits, camera)
    b, degenerate = quaternion_rotation(raw_words[0:4], job.raw["QUAT_THRESH"])
    r = world_rotation(camera_fixed(camera["rot"]), b)
    cov = covariance(r, raw_words[4:7])
    logit = fp.to_f32(fp.f16_from_bits(raw_words[7]))
    opacity = int(fp.f32_bits(fp.sigmoid(logit)))
    sh, sh32 = rotate_sh_both(list(raw_words[8:56]), r, job.sh_degree)
    return {"position": pos, "covariance": cov, "opacity": opacity, "sh": sh, "sh32": sh32, "r": r}, degenerate


def record_bytes(record, lines):
    data = bytearray(64 * 3)
    for i, bits in enumerate(record["position"] + record["covariance"] + [record["opacity"]]):
        data[4 * i:4 * i + 4] = int(bits).to_bytes(4, "little")
    for j, bits in enumerate(record["sh"]):
        data[40 + 2 * j:42 + 2 * j] = int(bits).to_bytes(2, "little")
    return bytes(data[:64 * lines])
