"""Gaussian conversion written from the Gaussian conversion section of the spec."""

from fractions import Fraction
import math
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "common"))
import fp_ref  # noqa: E402

F = 36
R_FRAC = F + 3
D2_FRAC = F + 2
D3_FRAC = F + 1
K_FRAC = F + 3
T_FRAC = F + 5
D_FRAC = {1: R_FRAC, 2: D2_FRAC, 3: D3_FRAC}
NAN32 = 0x7FC00000
NAN16 = 0x7E00


# NUMBER FORMATS

def f16_value(bits):
    """Exact value of a finite FP16 as a Fraction, or None if not finite."""
    sign = -1 if bits & 0x8000 else 1
    exp = (bits >> 10) & 0x1F
    frac = bits & 0x3FF
    if exp == 31:
        return None
    if exp == 0:
        return sign * Fraction(frac, 1 << 24)
    return sign * Fraction(1024 + frac, 1 << 25) * (1 << exp) / 1


def f16_int(bits):
    """FP16 value as an integer count of 2^-24 (finite only)."""
    value = f16_value(bits)
    return int(value * (1 << 24))


def f32_value(bits):
    sign = -1 if bits & 0x80000000 else 1
    exp = (bits >> 23) & 0xFF
    frac = bits & 0x7FFFFF
    if exp == 255:
        return None
    if exp == 0:
        return sign * Fraction(frac) / (1 << 149)
    return sign * Fraction((1 << 23) | frac) * Fraction(2) ** (exp - 150)


def f32_is_nan(bits):
    return (bits >> 23) & 0xFF == 255 and bits & 0x7FFFFF


def f32_is_inf(bits):
    return (bits >> 23) & 0xFF == 255 and not bits & 0x7FFFFF


def ilog2(value):
    """floor(log2(value)) for a positive Fraction."""
    num, den = value.numerator, value.denominator
    e = num.bit_length() - den.bit_length()
    if Fraction(2) ** e > value:
        e -= 1
    while Fraction(2) ** (e + 1) <= value:
        e += 1
    return e


def round_even(value):
    """Nearest integer to a Fraction, ties to even."""
    floor = value.numerator // value.denominator
    rest = value - floor
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and floor & 1):
        floor += 1
    return floor


def rnd48(value):
    if value == 0:
        return Fraction(0)
    sign = -1 if value < 0 else 1
    mag = abs(value)
    e = ilog2(mag) - 47
    m = round_even(mag / Fraction(2) ** e)
    return sign * m * Fraction(2) ** e


def round_ieee(value, man_bits, exp_bits):
    """RNE of an exact Fraction into an IEEE format, returned as bits."""
    bias = (1 << (exp_bits - 1)) - 1
    sign_bit = 1 << (man_bits + exp_bits)
    if value == 0:
        return 0
    sign = sign_bit if value < 0 else 0
    mag = abs(value)
    e = max(ilog2(mag), 1 - bias)
    m = round_even(mag / Fraction(2) ** (e - man_bits))
    if m >= 1 << (man_bits + 1):
        m >>= 1
        e += 1
    if e > bias:
        return sign | (((1 << exp_bits) - 1) << man_bits)
    if m < 1 << man_bits:
        return sign | m
    return sign | ((e + bias) << man_bits) | (m - (1 << man_bits))


def rnd32(value):
    return round_ieee(value, 23, 8)


def rnd16(value):
    return round_ieee(value, 10, 5)


def rnd_fix(value, frac):
    """Round a Fraction to frac fraction bits, ties away from zero, and
    saturate to [-2, 2)."""
    scaled = value * (1 << frac)
    n = (abs(scaled) + Fraction(1, 2)).__floor__()
    n = -n if scaled < 0 else n
    return max(-(2 << frac), min((2 << frac) - 1, n))


def rnd_int(value, have, frac):
    """rnd_fix of an integer count of 2^-have."""
    shift = have - frac
    n = (abs(value) + (1 << (shift - 1))) >> shift
    n = -n if value < 0 else n
    return max(-(2 << frac), min((2 << frac) - 1, n))


def sqrt_fix(num, den, frac):
    """rnd_fix of sqrt(num / den), num / den >= 0."""
    twice = math.isqrt((4 * num << (2 * frac)) // den)
    return (twice + 1) // 2


def f32_to_fix(bits, frac):
    if f32_is_nan(bits):
        return 0
    if f32_is_inf(bits):
        return -(2 << frac) if bits >> 31 else (2 << frac) - 1
    return rnd_fix(f32_value(bits), frac)


# POSITION

def position(x, y, depth, cam):
    """cam: dict of FP32 bit patterns inv_fx inv_fy cx cy rot[9] trans[3]."""
    values = [depth, cam["inv_fx"], cam["inv_fy"], cam["cx"], cam["cy"]]
    values += cam["rot"] + cam["trans"]
    if any(f32_value(v) is None for v in values):
        return [NAN32] * 3
    d = f32_value(depth)
    rot = [f32_value(v) for v in cam["rot"]]
    trans = [f32_value(v) for v in cam["trans"]]
    a_x = rnd48(x + Fraction(1, 2) - f32_value(cam["cx"]))
    a_y = rnd48(y + Fraction(1, 2) - f32_value(cam["cy"]))
    t_x = rnd48(a_x * f32_value(cam["inv_fx"]))
    t_y = rnd48(a_y * f32_value(cam["inv_fy"]))
    p = [rnd48(t_x * d), rnd48(t_y * d), d]
    out = []
    for i in range(3):
        u = rnd48(rot[3 * i + 2] * p[2] + trans[i])
        v = rnd48(rot[3 * i + 1] * p[1] + u)
        w = rnd48(rot[3 * i] * p[0] + v)
        out.append(rnd32(w))
    return out


# ROTATION

def f32_le(a_bits, b_bits):
    """IEEE a <= b for finite a >= 0."""
    if f32_is_nan(b_bits):
        return False
    a = f32_value(a_bits)
    if f32_is_inf(b_bits):
        return not b_bits >> 31
    return a <= f32_value(b_bits)


def reciprocal(n):
    """Norm n (count of 2^-48, positive) to (shift s, N, rho), where
    N / 2^47 is n / 2^s truncated and rho / 2^47 approximates 2^47 / N."""
    s = n.bit_length() - 1
    big_n = n << (47 - s) if s <= 47 else n >> (s - 47)
    seed = fp_ref.recip(0x3F800000 | ((big_n >> 24) & 0x7FFFFF))
    y0 = 1 << 24 if seed == 0x3F800000 else (1 << 23) | (seed & 0x7FFFFF)
    product = big_n * y0
    step = ((1 << 72) - product) >> 24
    rho = (y0 * step) >> 24
    return s, big_n, rho


def rotation(quat_bits, rot_bits, thresh_bits):
    """Returns (R as 3x3 ints at R_FRAC, degenerate flag)."""
    finite = all(f16_value(b) is not None for b in quat_bits)
    degenerate = not finite
    if finite:
        w, x, y, z = (f16_int(b) for b in quat_bits)
        n = w * w + x * x + y * y + z * z
        if n == 0 or f32_le(rnd32(Fraction(n, 1 << 48)), thresh_bits):
            degenerate = True
    if degenerate:
        b = [[(1 << R_FRAC) if i == j else 0 for j in range(3)]
             for i in range(3)]
    else:
        q = [[w * w + x * x - y * y - z * z, 2 * (x * y - w * z),
              2 * (x * z + w * y)],
             [2 * (x * y + w * z), w * w - x * x + y * y - z * z,
              2 * (y * z - w * x)],
             [2 * (x * z - w * y), 2 * (y * z + w * x),
              w * w - x * x - y * y + z * z]]
        s, _, rho = reciprocal(n)
        b = [[rnd_int(scaled_form(q[i][j], s) * rho, 94, R_FRAC)
              for j in range(3)] for i in range(3)]
    g = [[f32_to_fix(rot_bits[3 * i + j], R_FRAC) for j in range(3)]
         for i in range(3)]
    r = [[rnd_int(sum(g[i][k] * b[k][j] for k in range(3)), 2 * R_FRAC,
                  R_FRAC) for j in range(3)] for i in range(3)]
    return r, degenerate


def scaled_form(form, s):
    """Quadratic form at the scale of N, floor of the shifted value."""
    return form << (47 - s) if s <= 47 else form >> (s - 47)


# COVARIANCE

def covariance(r, scale_bits):
    if any(f16_value(b) is None for b in scale_bits):
        return [NAN32] * 6
    s2 = [f16_value(b) ** 2 for b in scale_bits]
    out = []
    for i, j in ((0, 0), (0, 1), (0, 2), (1, 1), (1, 2), (2, 2)):
        total = sum(Fraction(r[i][k] * r[j][k], 1 << (2 * R_FRAC)) * s2[k]
                    for k in range(3))
        out.append(rnd32(total))
    return out


# WIGNER-D

PERM = {-1: 1, 0: 2, 1: 0}


def band1(r):
    return {(m, n): r[PERM[m]][PERM[n]] for m in (-1, 0, 1)
            for n in (-1, 0, 1)}


def next_band(l, r1, prev):
    """One band of the recurrence. U, V' and W' are exact sums of products,
    each truncated to T_FRAC, and the entry is rounded once."""
    have = K_FRAC + T_FRAC
    drop = R_FRAC + D_FRAC[l - 1] - T_FRAC

    def p_terms(i, a, b):
        if abs(b) < l:
            return [(1, (i, 0), (a, b))]
        if b == l:
            return [(1, (i, 1), (a, l - 1)), (-1, (i, -1), (a, 1 - l))]
        return [(1, (i, 1), (a, 1 - l)), (1, (i, -1), (a, l - 1))]

    def value(terms):
        exact = sum(sign * r1[ri] * prev[di] for sign, ri, di in terms)
        return exact >> drop

    out = {}
    for m in range(-l, l + 1):
        for n in range(-l, l + 1):
            delta = 1 if m == 0 else 0
            den = 2 * l * (2 * l - 1) if abs(n) == l else (l + n) * (l - n)
            u_num = (l + m) * (l - m)
            v_num = (1 + delta) * (l + abs(m) - 1) * (l + abs(m))
            w_num = (l - abs(m) - 1) * (l - abs(m))
            total = 0
            if u_num:
                total += sqrt_fix(u_num, den, K_FRAC) * value(p_terms(0, m, n))
            if v_num:
                if abs(m) == 1:
                    k_v = sqrt_fix(2 * v_num, 4 * den, K_FRAC)
                else:
                    k_v = sqrt_fix(v_num, 4 * den, K_FRAC)
                if delta:
                    k_v = -k_v
                if m == 0:
                    terms = p_terms(1, 1, n) + p_terms(-1, -1, n)
                elif m == 1:
                    terms = p_terms(1, 0, n)
                elif m == -1:
                    terms = p_terms(-1, 0, n)
                elif m > 1:
                    terms = p_terms(1, m - 1, n) + [
                        (-s, ri, di) for s, ri, di in p_terms(-1, 1 - m, n)]
                else:
                    terms = p_terms(1, m + 1, n) + p_terms(-1, -m - 1, n)
                total += k_v * value(terms)
            if w_num and not delta:
                k_w = -sqrt_fix(w_num, 4 * den, K_FRAC)
                if m > 0:
                    terms = p_terms(1, m + 1, n) + p_terms(-1, -m - 1, n)
                else:
                    terms = p_terms(1, m - 1, n) + [
                        (-s, ri, di) for s, ri, di in p_terms(-1, 1 - m, n)]
                total += k_w * value(terms)
            out[(m, n)] = rnd_int(total, have, D_FRAC[l])
    return out


def wigner(r):
    d = {1: band1(r)}
    d[2] = next_band(2, d[1], d[1])
    d[3] = next_band(3, d[1], d[2])
    return d


# SPHERICAL HARMONICS

def rnd32_odd(value):
    """FP32 by rounding to odd, for a nonzero value in the normal range: the
    significand is cut to 24 bits and its last bit set if a bit was cut off."""
    if value == 0:
        return 0
    magnitude = abs(value)
    exponent = ilog2(magnitude)
    assert -126 <= exponent <= 127
    scaled = magnitude / Fraction(2) ** (exponent - 23)
    kept = math.floor(scaled)
    if kept != scaled:
        kept |= 1
    bits = ((exponent + 127) << 23) | (kept - (1 << 23))
    return bits | (0x80000000 if value < 0 else 0)


def rotate_sh(sh_bits, r, degree, has_sh23=True):
    """sh_bits: 48 FP16 patterns, j = 3 k + colour."""
    return rotate_sh_both(sh_bits, r, degree, has_sh23)[0]


def rotate_sh_both(sh_bits, r, degree, has_sh23=True):
    """The 48 FP16 record coefficients, and the 48 FP32 values of the same sums
    rounded to odd that the tile scheduler mixes (band 0 widened)."""
    out = [0] * 48
    out[0:3] = sh_bits[0:3]
    wide = [0] * 48
    wide[0:3] = [f16_to_f32_bits(bits) for bits in sh_bits[0:3]]
    d = wigner(r)
    for l in (1, 2, 3):
        if l > degree or (l >= 2 and not has_sh23):
            continue
        for colour in range(3):
            coeffs = [sh_bits[3 * (l * l + l + n) + colour]
                      for n in range(-l, l + 1)]
            finite = all(f16_value(c) is not None for c in coeffs)
            for m in range(-l, l + 1):
                j = 3 * (l * l + l + m) + colour
                if not finite:
                    out[j] = NAN16
                    wide[j] = NAN32
                    continue
                total = sum((-1) ** ((m + n) & 1) * d[l][(m, n)]
                            * f16_int(coeffs[n + l])
                            for n in range(-l, l + 1))
                out[j] = rnd16(Fraction(total, 1 << (D_FRAC[l] + 24)))
                wide[j] = rnd32_odd(Fraction(total, 1 << (D_FRAC[l] + 24)))
    return out, wide


# WHOLE GAUSSIAN

def convert(x, y, depth, row, cam, thresh, degree, sigmoid, has_sh23=True):
    """row: 64 FP16 patterns (two words). sigmoid: FP32 bits -> FP32 bits,
    or None to leave opacity out. Returns a dict of record fields."""
    quat = row[0:4]
    scale = row[4:7]
    logit = row[7]
    sh = row[8:32] + row[32:56]
    r, degenerate = rotation(quat, cam["rot"], thresh)
    narrow, wide = rotate_sh_both(sh, r, degree, has_sh23)
    rec = {
        "pos": position(x, y, depth, cam),
        "cov": covariance(r, scale),
        "sh": narrow,
        "sh32": wide,
        "fault": degenerate,
        "r": r,
    }
    rec["opa"] = sigmoid(f16_to_f32_bits(logit)) if sigmoid else None
    return rec


def f16_to_f32_bits(bits):
    value = f16_value(bits)
    if value is None:
        if bits & 0x3FF:
            return NAN32
        return 0xFF800000 if bits & 0x8000 else 0x7F800000
    if value == 0:
        return 0x80000000 if bits & 0x8000 else 0
    return rnd32(value)
