"""Operand vectors and expected results for the FP operator testbench."""

import math
import pathlib
import random
import sys

import numpy as np
import softfloatpy as sf

import fp_ref

QNAN32 = 0x7FC00000
QNAN16 = 0x7E00

OPS = ["add", "mul", "mac", "h2f", "f2h", "i2f", "cmp", "recip", "rsqrt", "exp", "sigmoid", "gelu"]

SPECIAL32 = [
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000, 0x80800000,
    0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
    0x7F800001, 0x7FBFFFFF, 0x3F7FFFFF, 0x3F800001, 0x4B800000, 0x33800000, 0x34000000, 0x00400000,
    0x42B17218, 0x42B17217, 0xC2CFF1B5, 0xC2CFF1B4, 0xC2AEAC50, 0x43000000, 0xC3000000, 0x42FFFFFF,
    0xC2FFFFFF, 0x7E800000, 0x7F000000, 0x01000000, 0x3FB504F3, 0x40800000, 0x40000000, 0x3E800000,
]

SPECIAL16 = [
    0x0000, 0x8000, 0x0001, 0x8001, 0x03FF, 0x0400, 0x3C00, 0xBC00, 0x7BFF, 0xFBFF, 0x7C00, 0xFC00,
    0x7E00, 0x7C01, 0xFE00, 0x3BFF, 0x3C01, 0x0200, 0x1000, 0x5800,
]


def b32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def b16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def i32(value):
    return int.from_bytes(value.to_bytes(), "big")


def canon32(result):
    bits = i32(result)
    return QNAN32 if fp_ref.is_nan(bits) else bits


def canon16(result):
    bits = i32(result)
    return QNAN16 if (bits & 0x7C00) == 0x7C00 and (bits & 0x3FF) else bits


class Operands:
    def __init__(self, seed):
        self.rng = random.Random(seed)

    def f32(self):
        kind = self.rng.randrange(10)
        if kind == 0:
            return self.rng.choice(SPECIAL32)
        if kind == 1:
            return (self.rng.getrandbits(1) << 31) | self.rng.getrandbits(23)  # subnormal
        if kind == 2:
            return self.rng.getrandbits(32)
        exponent = self.rng.randrange(100, 155) if kind < 7 else self.rng.randrange(1, 255)
        return (self.rng.getrandbits(1) << 31) | (exponent << 23) | self.rng.getrandbits(23)

    def near(self, bits):
        """An operand close to bits in magnitude, for cancellation."""
        delta = self.rng.randrange(-4, 5) << self.rng.randrange(0, 24)
        magnitude = min(max((bits & 0x7FFFFFFF) + delta, 0), 0x7F7FFFFF)
        return (self.rng.getrandbits(1) << 31) | magnitude

    def close_exponent(self, bits):
        """An operand of random sign and significand, its exponent within two of bits."""
        exponent = min(max(((bits >> 23) & 0xFF) + self.rng.randrange(-2, 3), 1), 254)
        return (self.rng.getrandbits(1) << 31) | (exponent << 23) | self.rng.getrandbits(23)

    def f16(self):
        kind = self.rng.randrange(6)
        if kind == 0:
            return self.rng.choice(SPECIAL16)
        if kind == 1:
            return (self.rng.getrandbits(1) << 15) | self.rng.getrandbits(10)
        return self.rng.getrandbits(16)

    def function_arg(self, op):
        kind = self.rng.randrange(8)
        if kind == 0:
            return self.rng.choice(SPECIAL32)
        if kind == 1:
            return self.rng.getrandbits(32)
        if op in ("exp", "sigmoid", "gelu"):
            limit = {"exp": 110.0, "sigmoid": 100.0, "gelu": 70.0}[op]
            value = self.rng.uniform(-limit, limit) if kind < 5 else self.rng.gauss(0.0, 2.0)
            return fp_ref.f32_bits(np.float32(value))
        if op == "rsqrt" and kind < 6:
            return self.f32() & 0x7FFFFFFF
        return self.f32()


def vectors(op, count, seed):
    operands = Operands(seed)
    rows = []
    for index in range(count):
        a = b = c = 0
        if op in ("add", "mul"):
            a, b, c = operands.f32(), operands.f32(), operands.f32()
            if op == "add" and index % 3 == 0:
                b = operands.near(a) ^ 0x80000000
        if op == "add":
            expected = canon32(sf.f32_add(b32(a), b32(b)))
        elif op == "mul":
            expected = canon32(sf.f32_mul(b32(a), b32(b)))
        elif op == "mac":
            a, b, c = operands.f16(), operands.f16(), operands.f32()
            product = sf.f32_mul(b16(a).to_f32(), b16(b).to_f32())
            if index % 4 == 0:
                c = operands.near(canon32(product)) ^ 0x80000000
            elif index % 4 == 1:
                c = operands.close_exponent(canon32(product))
            elif index % 16 == 2:
                c = operands.rng.choice([0, 0x80000000, canon32(product) ^ 0x80000000,
                                         operands.rng.getrandbits(32) & 0x807FFFFF])
            expected = canon32(sf.f32_add(product, b32(c)))
        elif op == "h2f":
            a = operands.f16() if index >= 65536 else index
            expected = canon32(b16(a).to_f32())
        elif op == "f2h":
            a = operands.f32()
            if index % 3 == 0:
                a = (operands.rng.getrandbits(1) << 31) | (operands.rng.randrange(96, 145) << 23) | operands.rng.getrandbits(23)
            expected = canon16(b32(a).to_f16())
        elif op == "i2f":
            a = operands.rng.getrandbits(32) >> operands.rng.randrange(0, 32)
            if operands.rng.getrandbits(1):
                a = (-a) & 0xFFFFFFFF
            if index < 4:
                a = [0, 0x80000000, 0x7FFFFFFF, 0xFFFFFFFF][index]
            signed = a - (1 << 32) if a >> 31 else a
            expected = canon32(sf.i32_to_f32(sf.Int32.from_int(signed)))
        elif op == "cmp":
            a = operands.f32()
            b = a if index % 5 == 0 else (operands.near(a) if index % 5 == 1 else operands.f32())
            if index % 7 == 0:
                a, b = a & 0x80000000, b & 0x80000000
            lt = sf.f32_lt_quiet(b32(a), b32(b))
            eq = sf.f32_eq(b32(a), b32(b))
            unord = fp_ref.is_nan(a) or fp_ref.is_nan(b)
            expected = (int(lt) << 2) | (int(eq) << 1) | int(unord)
        else:
            a = operands.function_arg(op)
            expected = getattr(fp_ref, op)(a)
        rows.append((a, b, c, expected))
    return rows


def accuracy(op, rows):
    """Largest error of the model against float64, in ulp of the float64 result."""
    reference = {
        "recip": lambda x: 1.0 / x,
        "rsqrt": lambda x: 1.0 / math.sqrt(x),
        "exp": math.exp,
        "sigmoid": lambda x: 1.0 / (1.0 + math.exp(-x)),
        "gelu": lambda x: x / (1.0 + math.exp(-1.702 * x)),
    }[op]
    worst = 0.0
    for a, _, _, expected in rows:
        x = fp_ref.bits_f32(a)
        if not math.isfinite(x) or (op == "rsqrt" and x <= 0) or x == 0:
            continue
        if op == "sigmoid" and x < -88.7:
            continue
        if op == "gelu" and x < -52.0:
            continue
        try:
            exact = reference(x)
        except OverflowError:
            continue
        if abs(exact) >= 3.4028234663852886e38 or exact == 0.0:
            continue
        ulp = 2.0 ** max(math.frexp(exact)[1] - 24, -149)
        error = abs(fp_ref.bits_f32(expected) - exact) / ulp
        if op == "gelu":
            error /= (6.0 + 2.0 * abs(1.702 * x)) / 4.0
        worst = max(worst, error)
    return worst


BOUNDS = {"recip": 1.0, "rsqrt": 1.0, "exp": 1.0, "sigmoid": 4.0, "gelu": 4.0}


def main(out_dir, count):
    out = pathlib.Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)
    failures = 0
    for number, op in enumerate(OPS):
        rows = vectors(op, 65536 + count if op == "h2f" else count, 1000 + number)
        lines = [f"{a:08x} {b:08x} {c:08x} {e:08x}" for a, b, c, e in rows]
        (out / f"{op}.hex").write_text("\n".join(lines) + "\n")
        if op in BOUNDS:
            worst = accuracy(op, rows)
            verdict = "ok" if worst < BOUNDS[op] else "FAIL"
            failures += verdict != "ok"
            print(f"accuracy {op}: worst {worst:.3f} of bound {BOUNDS[op]} {verdict}")
    print(f"accuracy: {len(BOUNDS) - failures} passed, {failures} failed")
    return failures


if __name__ == "__main__":
    sys.exit(1 if main(sys.argv[1], int(sys.argv[2])) else 0)
