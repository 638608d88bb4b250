import math

import numpy as np

np.seterr(all="ignore")

F32_QNAN = 0x7FC00000
F16_QNAN = 0x7E00

# BIT PATTERNS

def f32(value):
    return np.asarray(value, dtype=np.float32)


def f16(value):
    return np.asarray(value, dtype=np.float16)


def f32_from_bits(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


def f16_from_bits(bits):
    return np.asarray(bits, dtype=np.uint16).view(np.float16)


def f32_bits(value):
    value = np.asarray(value, dtype=np.float32)
    bits = value.view(np.uint32).copy()
    bits[np.isnan(value)] = F32_QNAN
    return bits if bits.shape else np.uint32(bits)


def f16_bits(value):
    value = np.asarray(value, dtype=np.float16)
    bits = value.view(np.uint16).copy()
    bits[np.isnan(value)] = F16_QNAN
    return bits if bits.shape else np.uint16(bits)


def canon32(value):
    return f32_from_bits(f32_bits(value))


def canon16(value):
    return f16_from_bits(f16_bits(value))


# CONVERSIONS

def to_f16(value):
    # float32 to float16 in numpy is a single RNE rounding with subnormals
    return canon16(np.asarray(value, dtype=np.float32).astype(np.float16))


def to_f32(value16):
    return canon32(np.asarray(value16, dtype=np.float16).astype(np.float32))


def int_to_f32(value):
    return np.asarray(value, dtype=np.int32).astype(np.float32)


# BASIC OPERATIONS

def add(a, b):
    return canon32(f32(a) + f32(b))


def sub(a, b):
    return canon32(f32(a) - f32(b))


def mul(a, b):
    return canon32(f32(a) * f32(b))


def fma(a, b, c):
    # The float64 product of two FP32 values is exact. TwoSum splits the sum
    # with c into its double rounding and the exact error, and the head is
    # then rounded to odd, so that the last rounding to FP32 is the only one.
    a, b, c = np.broadcast_arrays(f32(a), f32(b), f32(c))
    product = a.astype(np.float64) * b.astype(np.float64)
    addend = c.astype(np.float64)
    head = product + addend
    finite = np.isfinite(head)
    head_f = np.where(finite, head, 0.0)
    back = head_f - product
    error = (product - (head_f - back)) + (addend - back)
    error = np.where(finite, error, 0.0)

    inexact = error != 0
    beyond = inexact & (np.signbit(error) != np.signbit(head_f))
    truncated = np.where(beyond, np.nextafter(head_f, 0.0), head_f)
    odd = truncated.view(np.uint64) | inexact.astype(np.uint64)
    rounded = np.where(finite, odd.view(np.float64), head)
    return canon32(rounded.astype(np.float32))


def mac16(a16, b16, c):
    # An FP16 product has at most 22 significant bits and stays inside the
    # FP32 normal range, so forming it in float32 is exact.
    product = f16(a16).astype(np.float32) * f16(b16).astype(np.float32)
    return canon32(product + f32(c))


# TABLE-BASED FUNCTIONS

RECIP_TABLE = [(2 ** 26 + (513 + 2 * k)) // (2 * (513 + 2 * k)) for k in range(256)]
RSQRT_TABLE = [round(2 ** 20 / math.sqrt((257 + 2 * (j % 128)) * (1 + j // 128))) for j in range(256)]
EXP_T1 = [round(2 ** 30 * 2 ** (j / 64)) for j in range(64)]
EXP_T2 = [round(2 ** 30 * (2 ** (j / 4096) - 1)) for j in range(64)]
EXP_L = 0x2E2A8ECA5
EXP_C = 0xB17217F8
GELU_G = 0x3FD9DB23
ONE = 0x3F800000


def _split(word):
    return word >> 31, (word >> 23) & 0xFF, word & 0x7FFFFF


def _normalize(biased, fraction):
    if biased:
        return (1 << 23) + fraction, biased - 127
    shift = 24 - fraction.bit_length()
    return fraction << shift, -126 - shift


def _round_exact(sign, value, exponent):
    result = np.float32(math.ldexp(value, exponent))
    word = int(np.array(result).view(np.uint32))
    return word | (sign << 31)


def recip_bits(word):
    sign, biased, fraction = _split(word)
    if biased == 0xFF:
        return F32_QNAN if fraction else sign << 31
    if biased == 0 and fraction == 0:
        return (sign << 31) | 0x7F800000
    m, e = _normalize(biased, fraction)
    table = RECIP_TABLE[(m >> 15) & 0xFF]
    error = (1 << 39) - m * table
    reduced = error >> 7
    square = ((reduced >> 8) ** 2) >> 16
    value = (table * ((1 << 32) + reduced + square)) >> 18
    return _round_exact(sign, value, -e - 30)


def rsqrt_bits(word):
    sign, biased, fraction = _split(word)
    if biased == 0xFF:
        if fraction or sign:
            return F32_QNAN
        return 0
    if biased == 0 and fraction == 0:
        return (sign << 31) | 0x7F800000
    if sign:
        return F32_QNAN
    m, e = _normalize(biased, fraction)
    odd = e % 2
    x = m << odd
    table = RSQRT_TABLE[128 * odd + ((m >> 16) & 0x7F)]
    error = (1 << 55) - x * table * table
    reduced = error >> 23
    square = ((reduced >> 8) ** 2) >> 16
    series = 4 * reduced + 3 * square
    value = (table * ((1 << 35) + series)) >> 21
    return _round_exact(0, value, -((e - odd) // 2) - 30)


def exp_bits(word):
    sign, biased, fraction = _split(word)
    if biased == 0xFF:
        if fraction:
            return F32_QNAN
        return 0 if sign else 0x7F800000
    if biased == 0:
        return ONE
    if biased >= 134:
        return 0 if sign else 0x7F800000
    m = (1 << 23) + fraction
    magnitude = (m * EXP_L) >> (151 - biased)
    t = -magnitude if sign else magnitude
    n = t >> 32
    r = t - (n << 32)
    coarse = (EXP_T1[r >> 26] * ((1 << 30) + EXP_T2[(r >> 20) & 0x3F])) >> 30
    fine = ((r & 0xFFFFF) * EXP_C) >> 32
    series = (1 << 32) + fine + ((fine * fine) >> 33)
    value = (coarse * series) >> 32
    return _round_exact(0, value, n - 30)


def _elementwise(function, value):
    words = np.asarray(f32_bits(value), dtype=np.uint32)
    flat = [function(int(w)) for w in words.reshape(-1)]
    return f32_from_bits(np.array(flat, dtype=np.uint32).reshape(words.shape))


def recip(value):
    return _elementwise(recip_bits, value)


def rsqrt(value):
    return _elementwise(rsqrt_bits, value)


def exp(value):
    return _elementwise(exp_bits, value)


def neg(value):
    return f32_from_bits(np.asarray(np.asarray(value, dtype=np.float32).view(np.uint32) ^ np.uint32(0x80000000)))


def sigmoid(value):
    return recip(add(f32_from_bits(ONE), exp(neg(value))))


def gelu(value):
    return mul(value, sigmoid(mul(f32_from_bits(GELU_G), value)))
