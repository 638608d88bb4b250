"""Sweeps the table-based functions with NumPy and checks their error against float64."""

import sys

import numpy as np

import fp_ref

CHUNK = 1 << 21
SAMPLE = 500
mismatches = 0


def agree(result, operands, function):
    """Counts disagreements with the scalar model on the first few operands of a chunk."""
    global mismatches
    for value, operand in zip(result[:SAMPLE], operands[:SAMPLE]):
        expected = fp_ref.bits_f32(function(int(operand)))
        mismatches += expected != value


def ulp_error(result, exact):
    exponent = np.frexp(exact)[1]
    ulp = np.ldexp(1.0, np.maximum(exponent - 24, -149))
    return np.abs(result - exact) / ulp


def round_to_f32(significand, exponent):
    value = np.ldexp(significand.astype(np.float64), exponent)
    with np.errstate(over="ignore"):
        return value.astype(np.float32).astype(np.float64)


def recip_sweep():
    table = np.array(fp_ref.RECIP_T, dtype=np.int64)
    worst = 0.0
    for start in range(0, 1 << 23, CHUNK):
        m = np.arange(start, start + CHUNK, dtype=np.int64) + (1 << 23)
        t = table[(m >> 15) & 0xFF]
        err = (1 << 39) - m * t
        red = err >> 7
        top = red >> 8
        sq = (top * top) >> 16
        y = (t * ((1 << 32) + red + sq)) >> 18
        result = round_to_f32(y, np.full(m.shape, -30))
        exact = (1 << 23) / m.astype(np.float64)
        agree(result, (127 << 23) | (m & 0x7FFFFF), fp_ref.recip)
        worst = max(worst, float(ulp_error(result, exact).max()))
    return worst


def rsqrt_sweep():
    table = np.array(fp_ref.RSQRT_T, dtype=np.int64)
    worst = 0.0
    for odd in (0, 1):
        for start in range(0, 1 << 23, CHUNK):
            m = np.arange(start, start + CHUNK, dtype=np.int64) + (1 << 23)
            x = m << odd
            t = table[(odd << 7) | ((m >> 16) & 0x7F)]
            err = (1 << 55) - x * (t * t)
            red = err >> 23
            top = red >> 8
            sq = (top * top) >> 16
            y = (t * ((1 << 35) + 4 * red + 3 * sq)) >> 21
            result = round_to_f32(y, np.full(m.shape, -30))
            exact = 1.0 / np.sqrt(x.astype(np.float64) / (1 << 23))
            agree(result, ((127 + odd) << 23) | (m & 0x7FFFFF), fp_ref.rsqrt)
            worst = max(worst, float(ulp_error(result, exact).max()))
    return worst


def exp_sweep(count, seed):
    rng = np.random.default_rng(seed)
    t1 = np.array(fp_ref.EXP_T1, dtype=np.uint64)
    t2 = np.array(fp_ref.EXP_T2, dtype=np.uint64)
    worst = 0.0
    for _ in range(count // CHUNK):
        a = rng.uniform(-103.0, 88.7, CHUNK).astype(np.float32)
        bits = a.view(np.uint32).astype(np.int64)
        biased = (bits >> 23) & 0xFF
        keep = biased > 0
        a, bits, biased = a[keep], bits[keep], biased[keep]
        m = (bits & 0x7FFFFF) | (1 << 23)
        product = (m * fp_ref.LOG2E_Q33).astype(np.uint64)
        u = (product >> (151 - biased).astype(np.uint64)).astype(np.int64)
        t = np.where(bits >> 31 == 1, -u, u)
        n = t >> 32
        r = (t & 0xFFFFFFFF).astype(np.uint64)
        table = (t1[r >> np.uint64(26)] * ((1 << 30) + t2[(r >> np.uint64(20)) & np.uint64(0x3F)])) >> np.uint64(30)
        g = ((r & np.uint64(0xFFFFF)) * np.uint64(fp_ref.LN2_Q32)) >> np.uint64(32)
        h = np.uint64(1 << 32) + g + ((g * g) >> np.uint64(33))
        y = (table * h) >> np.uint64(32)
        result = round_to_f32(y, n - 30)
        exact = np.exp(a.astype(np.float64))
        agree(result, bits, fp_ref.exp)
        normal = exact >= 2.0**-126
        worst = max(worst, float(ulp_error(result[normal], exact[normal]).max()))
    return worst


def main():
    results = {
        "recip, every significand": recip_sweep(),
        "rsqrt, every significand and both exponent parities": rsqrt_sweep(),
        "exp, 16 million operands": exp_sweep(1 << 24, 7),
    }
    failures = int(mismatches != 0)
    print(f"sweep agreement with the scalar model: {mismatches} mismatches")
    for name, worst in results.items():
        verdict = "ok" if worst < 1.0 else "FAIL"
        failures += verdict != "ok"
        print(f"sweep {name}: worst {worst:.4f} ulp {verdict}")
    print(f"sweep: {len(results) + 1 - failures} passed, {failures} failed")
    return failures


if __name__ == "__main__":
    sys.exit(1 if main() else 0)
