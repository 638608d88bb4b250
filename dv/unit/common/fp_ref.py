"""Integer model of the table-based FP32 functions and their compositions."""

import math

import numpy as np

QNAN32 = 0x7FC00000
ONE32 = 0x3F800000
GELU_SCALE = 0x3FD9DB23  # 1.702 rounded to FP32

LOG2E_Q33 = round(math.log2(math.e) * 2**33)
LN2_Q32 = round(math.log(2.0) * 2**32)


# TABLES
def recip_table():
    return [round(2**25 / (513 + 2 * k)) for k in range(256)]


def rsqrt_table():
    table = []
    for j in range(256):
        n = (257 + 2 * (j & 127)) * (2 if j >= 128 else 1)
        table.append(round(2**20 / math.sqrt(n)))
    return table


def exp_table_coarse():
    return [round(2**30 * 2.0 ** (j / 64)) for j in range(64)]


def exp_table_fine():
    return [round(2**30 * (2.0 ** (j / 4096) - 1.0)) for j in range(64)]


RECIP_T = recip_table()
RSQRT_T = rsqrt_table()
EXP_T1 = exp_table_coarse()
EXP_T2 = exp_table_fine()


# HELPERS
def f32_bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def bits_f32(bits):
    return float(np.array(bits, dtype=np.uint32).view(np.float32))


def round_to_f32(sign, significand, exponent):
    """RNE of (-1)^sign * significand * 2^exponent, with subnormals and overflow."""
    if significand == 0:
        return sign << 31
    top = significand.bit_length() - 1 + exponent
    if top > 200:
        return (sign << 31) | 0x7F800000
    if top < -200:
        return sign << 31
    value = math.ldexp(float(significand), exponent)  # exact, significand < 2^53
    with np.errstate(over="ignore"):
        bits = f32_bits(np.float32(value))
    return bits | (sign << 31)


def unpack(bits):
    sign = bits >> 31
    biased = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    return sign, biased, fraction


def normalize(biased, fraction):
    """Returns the 24-bit significand with bit 23 set and the unbiased exponent."""
    if biased == 0:
        shift = 24 - fraction.bit_length()
        return fraction << shift, -126 - shift
    return fraction | (1 << 23), biased - 127


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


# RECIPROCAL
def recip(bits):
    sign, biased, fraction = unpack(bits)
    if is_nan(bits):
        return QNAN32
    if biased == 0xFF:
        return sign << 31
    if biased == 0 and fraction == 0:
        return (sign << 31) | 0x7F800000
    m, e = normalize(biased, fraction)
    k = (m >> 15) & 0xFF
    t = RECIP_T[k]
    p = m * t
    err = 2**39 - p
    err_red = err >> 7
    err_top = err_red >> 8
    sq = (err_top * err_top) >> 16
    y = (t * (2**32 + err_red + sq)) >> 18
    return round_to_f32(sign, y, -e - 30)


# RECIPROCAL SQUARE ROOT
def rsqrt(bits):
    sign, biased, fraction = unpack(bits)
    if is_nan(bits):
        return QNAN32
    if biased == 0 and fraction == 0:
        return (sign << 31) | 0x7F800000
    if sign:
        return QNAN32
    if biased == 0xFF:
        return 0
    m, e = normalize(biased, fraction)
    odd = e & 1
    x = m << odd
    j = (odd << 7) | ((m >> 16) & 0x7F)
    t = RSQRT_T[j]
    z = t * t
    q = x * z
    err = 2**55 - q
    err_red = err >> 23
    err_top = err_red >> 8
    sq = (err_top * err_top) >> 16
    c = 4 * err_red + 3 * sq
    y = (t * (2**35 + c)) >> 21
    return round_to_f32(0, y, -((e - odd) // 2) - 30)


# EXPONENTIAL
def exp(bits):
    sign, biased, fraction = unpack(bits)
    if is_nan(bits):
        return QNAN32
    if biased == 0xFF:
        return 0 if sign else 0x7F800000
    if biased >= 134:
        return 0 if sign else 0x7F800000
    if biased == 0:
        return ONE32
    m = fraction | (1 << 23)
    t_abs = (m * LOG2E_Q33) >> (151 - biased)
    t = -t_abs if sign else t_abs
    n = t >> 32
    r = t & 0xFFFFFFFF
    j1 = r >> 26
    j2 = (r >> 20) & 0x3F
    f = r & 0xFFFFF
    a = (EXP_T1[j1] * (2**30 + EXP_T2[j2])) >> 30
    g = (f * LN2_Q32) >> 32
    q = 2**32 + g + ((g * g) >> 33)
    y = (a * q) >> 32
    return round_to_f32(0, y, n - 30)


# COMPOSITIONS (IEEE add and multiply through NumPy float32)
def add(a_bits, b_bits):
    with np.errstate(over="ignore", invalid="ignore"):
        result = f32_bits(np.float32(bits_f32(a_bits)) + np.float32(bits_f32(b_bits)))
    return QNAN32 if is_nan(result) else result


def mul(a_bits, b_bits):
    with np.errstate(over="ignore", invalid="ignore", under="ignore"):
        result = f32_bits(np.float32(bits_f32(a_bits)) * np.float32(bits_f32(b_bits)))
    return QNAN32 if is_nan(result) else result


def sigmoid(bits):
    return recip(add(ONE32, exp(bits ^ 0x80000000)))


def gelu(bits):
    return mul(bits, sigmoid(mul(GELU_SCALE, bits)))
