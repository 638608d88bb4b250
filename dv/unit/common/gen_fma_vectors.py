"""Operand triples and expected results for the FP32 fused multiply-add testbench."""

import pathlib
import random
import sys
from fractions import Fraction

import softfloatpy as sf

QNAN32 = 0x7FC00000
SEED = 20260
RANDOM_COUNT = 1_000_000

MAX_NORMAL = 0x7F7FFFFF
MIN_NORMAL = 0x00800000
INF = 0x7F800000
SIGN = 0x80000000

NANS = [0x7FC00000, 0xFFC00000, 0x7F800001, 0xFF800001, 0x7FBFFFFF, 0x7FFFFFFF, 0xFFA5A5A5]


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def fma_ref(a, b, c):
    bits = int.from_bytes(sf.f32_mul_add(f32(a), f32(b), f32(c)).to_bytes(), "big")
    if (bits & 0x7F800000) == 0x7F800000 and bits & 0x7FFFFF:
        return QNAN32
    return bits


def make(sign, exponent, fraction):
    return (sign << 31) | (exponent << 23) | fraction


def exact(bits):
    """Exact value of a finite operand."""
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    magnitude = Fraction(fraction if exponent == 0 else fraction | 0x800000) * Fraction(2) ** (
        max(exponent, 1) - 150)
    return -magnitude if bits >> 31 else magnitude


def is_tie(a, b, c):
    """True when a * b + c lies exactly halfway between two FP32 values."""
    value = abs(exact(a) * exact(b) + exact(c))
    if value == 0:
        return False
    top = value.numerator.bit_length() - value.denominator.bit_length()
    if Fraction(2) ** top > value:
        top -= 1
    quantum = Fraction(2) ** (max(top, -126) - 23)
    scaled = value / quantum
    return scaled - (scaled.numerator // scaled.denominator) == Fraction(1, 2)


# DIRECTED CASES
def directed(rng):
    cases = []
    one, two, three, five = 0x3F800000, 0x40000000, 0x40400000, 0x40A00000

    # exact cancellation and the sign of the zero
    cases += [(three, five, 0xC1700000), (three | SIGN, five, 0x41700000),
              (three | SIGN, five | SIGN, 0xC1700000), (0x3F800001, 0x3F800001, 0xBF800002),
              (0, one, SIGN), (SIGN, one, SIGN), (0, one | SIGN, SIGN), (SIGN, SIGN | one, 0),
              (0, 0, 0), (SIGN, 0, SIGN), (SIGN, SIGN, SIGN), (0x00000001, 0x00000001, 0),
              (0x00000001, 0x80000001, 0), (0x00000001, 0x80000001, SIGN)]
    for _ in range(200):
        a = make(rng.getrandbits(1), rng.randrange(1, 255), rng.getrandbits(23))
        b = make(rng.getrandbits(1), rng.randrange(1, 255), rng.getrandbits(23))
        product = fma_ref(a, b, 0)
        if (product & 0x7F800000) not in (0, INF) and exact(a) * exact(b) == exact(product):
            cases.append((a, b, product ^ SIGN))
    for _ in range(200):
        # products with at most 24 significant bits cancel exactly
        a = make(rng.getrandbits(1), rng.randrange(60, 190), rng.getrandbits(11) << 12)
        b = make(rng.getrandbits(1), rng.randrange(60, 190), rng.getrandbits(11) << 12)
        cases.append((a, b, fma_ref(a, b, 0) ^ SIGN))

    # ties to even at the rounding point
    ties = [(one, 0x3F800001, 0x33800000), (one, one, 0x33800000), (0x3F800800, 0x3F800800, 0),
            (one, 0x3F800003, 0x33800000 | SIGN)]
    while len(ties) < 2000:
        a = make(rng.getrandbits(1), rng.randrange(100, 150), rng.getrandbits(13) << 10)
        b = make(rng.getrandbits(1), rng.randrange(100, 150), rng.getrandbits(13) << 10)
        if rng.getrandbits(1):
            c = 0
        else:
            shift = rng.randrange(-30, 10)
            exponent = ((a >> 23) & 0xFF) + ((b >> 23) & 0xFF) - 127 + shift
            c = make(rng.getrandbits(1), min(max(exponent, 1), 254), rng.getrandbits(8) << 15)
        if is_tie(a, b, c):
            ties.append((a, b, c))
    cases += ties

    # product far below the addend: it only sets the sticky bit
    for c in (one, one | SIGN, 0x3F800001, 0x40000000 | SIGN, MIN_NORMAL, 0x00000001, MAX_NORMAL):
        for a, b in ((0x1F800000, 0x1F800000), (0x1F800000 | SIGN, 0x1F800000), (0x00000001, 0x00000001),
                     (0x00000001 | SIGN, 0x00000001), (0x2A7FFFFF, 0x327FFFFF)):
            cases.append((a, b, c))
    # addend far below the product, breaking a tie either way
    for product in ties[:4]:
        for c in (0x00000001, 0x80000001, 0x0D000000, 0x8D000000):
            cases.append((product[0], product[1], c))
    for c in (0x00000001, 0x80000001, 0x1F800000, 0x9F800000):
        cases += [(one, one, c), (0x3F800001, 0x3F800001, c), (0x5F000000, 0x5F000000, c)]

    # product above the FP32 range with a finite sum
    cases += [(0x5F800000, 0x5F800000, 0xFF000000), (0x5F800000, 0x5F800000, 0xFF7FFFFF),
              (0x5F800000, 0xDF800000, 0x7F7FFFFF), (0x5F800001, 0x5F800000, 0xFF7FFFFF),
              (0x7F7FFFFF, 0x3F800001, 0xFF7FFFFF), (0x7F7FFFFF, 0x40000000, 0xFF7FFFFF),
              (0x7F000000, 0x40000000, 0xFF7FFFFF), (0x7F000000, 0x40200000, 0xFF7FFFFF)]

    # rounding up to the smallest normal and to infinity
    cases += [(0x3F7FFFFF, MIN_NORMAL, 0), (0x3F7FFFFF, MIN_NORMAL, 0x00000001),
              (0x3F7FFFFF, MIN_NORMAL, 0x80000001), (0x3F7FFFFE, MIN_NORMAL, 0),
              (0x3F7FFFFF, MIN_NORMAL | SIGN, 0), (0x007FFFFF, one, 0x00000001),
              (0x3FFFFFFF, 0x007FFFFF, 0x00000001), (0x3F000000, 0x00FFFFFF, 0),
              (MAX_NORMAL, one, 0x73000000), (MAX_NORMAL, one, 0x72FFFFFF),
              (MAX_NORMAL, one, 0x73000001), (MAX_NORMAL, 0x3F800001, 0),
              (MAX_NORMAL | SIGN, one, 0xF3000000), (0x3F7FFFFF, MAX_NORMAL, 0x73000000),
              (MAX_NORMAL, 0x40000000, 0), (0x7F000000, 0x40000000, 0xF3800000)]

    # infinities and NaN
    for inf_a, inf_c in ((INF, INF | SIGN), (INF | SIGN, INF), (INF, INF), (INF | SIGN, INF | SIGN)):
        cases += [(inf_a, one, inf_c), (one | SIGN, inf_a, inf_c), (inf_a, 0x00000001, inf_c)]
    cases += [(INF, 0, one), (0, INF | SIGN, one), (INF, SIGN, INF), (INF, 0x00000001, MAX_NORMAL | SIGN),
              (MAX_NORMAL, MAX_NORMAL, INF | SIGN), (one, one, INF | SIGN)]
    for nan in NANS:
        for other in (0, one, INF, INF | SIGN, 0x00000001, nan):
            cases += [(nan, other, one), (other, nan, one), (one, other, nan),
                      (other, one, nan), (nan, nan, other), (INF, 0, nan)]
    return cases


# RANDOM OPERANDS
class Operands:
    """Operand classes with exponents drawn so that cancellation, long alignments and
    subnormal results are frequent."""

    def __init__(self, seed):
        self.rng = random.Random(seed)

    def any_class(self):
        rng = self.rng
        kind = rng.randrange(16)
        sign = rng.getrandbits(1)
        if kind == 0:
            return make(sign, 0, 0)
        if kind == 1:
            return make(sign, 0xFF, 0)
        if kind == 2:
            return rng.choice(NANS) if rng.getrandbits(2) == 0 else make(sign, 0xFF, rng.getrandbits(23) | 1)
        if kind < 5:
            return make(sign, 0, rng.getrandbits(rng.randrange(1, 24)))
        if kind < 7:
            return rng.getrandbits(32)
        return make(sign, rng.randrange(1, 255), rng.getrandbits(23))

    def normal(self, low, high):
        rng = self.rng
        return make(rng.getrandbits(1), min(max(rng.randrange(low, high), 1), 254), rng.getrandbits(23))

    def addend_near(self, a, b, offset):
        """A finite addend whose exponent is offset away from that of the product."""
        rng = self.rng
        exponent = max((a >> 23) & 0xFF, 1) + max((b >> 23) & 0xFF, 1) - 127 + offset
        if exponent < 1:
            return make(rng.getrandbits(1), 0, rng.getrandbits(23) >> min(1 - exponent, 23))
        return make(rng.getrandbits(1), min(exponent, 254), rng.getrandbits(23))

    def triple(self):
        rng = self.rng
        mode = rng.randrange(10)
        if mode == 0:
            return self.any_class(), self.any_class(), self.any_class()
        if mode < 3:
            # cancellation: the addend is minus the rounded product, nudged by a few ulp
            a, b = self.normal(40, 215), self.normal(40, 215)
            product = fma_ref(a, b, 0)
            if product == QNAN32 or (product & 0x7F800000) == INF:
                return a, b, self.any_class()
            nudge = rng.choice((0, 0, 1, -1, 2, -2, rng.randrange(-64, 65)))
            c = (product & SIGN) | min(max((product & 0x7FFFFFFF) + nudge, 0), MAX_NORMAL)
            return a, b, c ^ SIGN
        if mode < 5:
            # exponents within a few steps of each other
            a, b = self.normal(40, 215), self.normal(40, 215)
            return a, b, self.addend_near(a, b, rng.randrange(-3, 4))
        if mode < 7:
            # alignments far below and far above the product
            a, b = self.normal(20, 235), self.normal(20, 235)
            return a, b, self.addend_near(a, b, rng.randrange(-90, 91))
        if mode < 9:
            # results near and below the smallest normal
            a = self.normal(1, 140) if rng.getrandbits(2) else make(rng.getrandbits(1), 0, rng.getrandbits(23))
            centre = 254 - 135 - max((a >> 23) & 0xFF, 1)
            b = self.normal(centre - 25, centre + 25)
            c = self.addend_near(a, b, rng.randrange(-30, 4)) if rng.getrandbits(1) else self.any_class()
            return a, b, c
        # products near the top of the range
        a = self.normal(100, 255)
        high = 127 + 127 - ((a >> 23) & 0xFF)
        b = self.normal(high - 3, high + 4)
        return a, b, self.addend_near(a, b, rng.randrange(-30, 2))


def result_class(bits):
    exponent = (bits >> 23) & 0xFF
    if bits == QNAN32:
        return "nan"
    if exponent == 0xFF:
        return "infinity"
    if exponent == 0:
        return "zero" if bits & 0x7FFFFF == 0 else "subnormal"
    return "normal"


def main(out_path):
    rng = random.Random(SEED)
    cases = directed(rng)
    directed_count = len(cases)
    operands = Operands(SEED + 1)
    cases += [operands.triple() for _ in range(RANDOM_COUNT)]

    lines = []
    classes = {}
    cancel = 0
    for a, b, c in cases:
        y = fma_ref(a, b, c)
        kind = result_class(y)
        classes[kind] = classes.get(kind, 0) + 1
        if kind == "normal" and ((c >> 23) & 0xFF) - ((y >> 23) & 0xFF) >= 8:
            cancel += 1
        lines.append(f"{a:08x} {b:08x} {c:08x} {y:08x}\n")

    path = pathlib.Path(out_path)
    path.parent.mkdir(parents=True, exist_ok=True)
    partial = path.with_suffix(".part")
    partial.write_text("".join(lines))

    # The mix must keep every result class and deep cancellation frequent.
    minimum = {"normal": 0.3, "subnormal": 0.05, "zero": 0.02, "infinity": 0.01, "nan": 0.02}
    total = len(cases)
    checks = []
    for kind, share in minimum.items():
        count = classes.get(kind, 0)
        checks.append(count >= share * total)
        print(f"fma vectors: {kind} results {count} ({100.0 * count / total:.1f} %)")
    print(f"fma vectors: {cancel} results at least 8 binades below the addend")
    checks.append(cancel >= 0.02 * total)
    print(f"fma vectors: {directed_count} directed and {RANDOM_COUNT} random triples, seed {SEED}")
    failed = checks.count(False)
    print(f"fma vectors: {len(checks) - failed} passed, {failed} failed")
    if not failed:
        partial.rename(path)
    return failed


if __name__ == "__main__":
    sys.exit(1 if main(sys.argv[1]) else 0)
