#!/usr/bin/env python3
"""Operands and exactly rounded results for the extended multiply-add testbench."""

import argparse
import os
import random
import sys
from fractions import Fraction

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ggu_ref  # noqa: E402

MAN_BITS = 48


def to_e48(value):
    """(sign, lsb exponent, 48-bit significand) of a value already on 48 bits."""
    if value == 0:
        return 0, 0, 0
    sign = 1 if value < 0 else 0
    magnitude = abs(value)
    exponent = ggu_ref.ilog2(magnitude) - (MAN_BITS - 1)
    significand = magnitude / Fraction(2) ** exponent
    assert significand.denominator == 1 and significand.numerator >> (MAN_BITS - 1) == 1
    return sign, exponent, significand.numerator


def from_e48(sign, exponent, significand):
    value = Fraction(significand) * Fraction(2) ** exponent
    return -value if sign else value


def random_e48(rng, exponent):
    if rng.random() < 0.05:
        return 0, 0, 0
    significand = (1 << (MAN_BITS - 1)) | rng.getrandbits(MAN_BITS - 1)
    if rng.random() < 0.2:
        significand &= ~((1 << rng.randrange(1, MAN_BITS - 1)) - 1)
    return rng.getrandbits(1), exponent, significand


def random_f32(rng):
    choice = rng.random()
    if choice < 0.05:
        return rng.getrandbits(1) << 31
    if choice < 0.15:
        return (rng.getrandbits(1) << 31) | rng.getrandbits(23)
    if choice < 0.25:
        return 0x3F800000
    field = rng.randrange(1, 255)
    return (rng.getrandbits(1) << 31) | (field << 23) | rng.getrandbits(23)


def f32_exponent(bits):
    field = (bits >> 23) & 0xFF
    return max(field, 1) - 150


def case(rng):
    a = random_f32(rng)
    b = random_e48(rng, rng.randrange(-250, 200))
    if rng.random() < 0.3 and b[2] != 0:
        # the multiplicand need not be normalized
        shift = rng.randrange(1, MAN_BITS)
        b = b[0], b[1] + shift, b[2] >> shift
    # addend placed anywhere from far below to far above the product
    product_top = f32_exponent(a) + b[1] + 72
    offset = rng.choice([rng.randrange(-200, 200), rng.randrange(-30, 30), rng.randrange(-60, -50),
                         rng.randrange(-90, -70), rng.randrange(50, 100), 0, -24, -25])
    c = random_e48(rng, product_top - 48 + offset)
    if rng.random() < 0.05 and b[2] != 0:
        # exact cancellation of a product with a short significand
        a = (a & 0xFF800000) | 0
        value = ggu_ref.f32_value(a) * from_e48(*b)
        if value != 0 and ggu_ref.rnd48(value) == value:
            c = to_e48(-value)
    exact = ggu_ref.f32_value(a) * from_e48(*b) + from_e48(*c)
    return a, b, c, to_e48(ggu_ref.rnd48(exact))


def word(e48):
    sign, exponent, significand = e48
    return (sign << 64) | ((exponent & 0xFFFF) << 48) | significand


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    with open(args.out, "w") as out:
        for _ in range(args.count):
            a, b, c, y = case(rng)
            out.write(f"{a:08x} {word(b):017x} {word(c):017x} {word(y):017x}\n")


if __name__ == "__main__":
    main()
