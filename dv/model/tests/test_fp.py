import numpy as np
import softfloatpy as sf

from bwmodel import fp

SPECIAL32 = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x7F7FFFFF,
             0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7FA00001, 0xFFC00123,
             0x3F800000, 0xBF800001, 0x33800000, 0x4B800001, 0x0C000000]
SPECIAL16 = [0x0000, 0x8000, 0x0001, 0x83FF, 0x0400, 0x7BFF, 0xFBFF, 0x7C00, 0xFC00,
             0x7E00, 0x7D01, 0xFE55, 0x3C00, 0xBC01]


def _operands32(rng, count):
    words = list(SPECIAL32)
    words += list(rng.integers(0, 1 << 32, count, dtype=np.uint64))
    # nearby exponents so that additions cancel and round
    base = rng.integers(0x30000000, 0x50000000, count, dtype=np.uint64)
    words += list(base ^ rng.integers(0, 1 << 20, count, dtype=np.uint64))
    words += list(rng.integers(0, 0x01000000, count // 4, dtype=np.uint64))
    return [int(word) for word in words]


def _operands16(rng, count):
    return list(SPECIAL16) + [int(w) for w in rng.integers(0, 1 << 16, count, dtype=np.uint64)]


def _sf32(word):
    return sf.Float32.from_bytes(int(word).to_bytes(4, "big"))


def _sf16(word):
    return sf.Float16.from_bytes(int(word).to_bytes(2, "big"))


def _bits(value, width):
    word = int.from_bytes(value.to_bytes(), "big")
    nan = {32: (0x7F800000, 0x007FFFFF, fp.F32_QNAN), 16: (0x7C00, 0x03FF, fp.F16_QNAN)}[width]
    if word & nan[0] == nan[0] and word & nan[1]:
        return nan[2]
    return word


def _compare(label, got, want, operands):
    bad = [(ops, hex(g), hex(w)) for ops, g, w in zip(operands, got, want) if g != w]
    assert not bad, f"{label}: {len(bad)} mismatches, first {bad[:3]}"


def _pairs(rng, count):
    a = _operands32(rng, count)
    b = list(rng.permutation(a))
    return a, b


def test_add_sub_mul():
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rng = np.random.default_rng(1)
    a, b = _pairs(rng, 4000)
    a32, b32 = fp.f32_from_bits(a), fp.f32_from_bits(b)
    for name, model, ref in (("add", fp.add, sf.f32_add), ("sub", fp.sub, sf.f32_sub),
                             ("mul", fp.mul, sf.f32_mul)):
        got = [int(w) for w in fp.f32_bits(model(a32, b32))]
        want = [_bits(ref(_sf32(x), _sf32(y)), 32) for x, y in zip(a, b)]
        _compare(name, got, want, list(zip(a, b)))


def _class_operands(rng, count):
    """Random FP32 words spread over every class: zeros, subnormals, normals
    of every exponent, infinities and NaNs, both signs."""
    kind = rng.integers(0, 16, count)
    sign = rng.integers(0, 2, count, dtype=np.uint64) << np.uint64(31)
    fraction = rng.integers(0, 1 << 23, count, dtype=np.uint64)
    exponent = rng.integers(1, 255, count, dtype=np.uint64)
    words = (exponent << np.uint64(23)) | fraction
    words = np.where(kind == 0, 0, words)
    words = np.where(kind == 1, fraction | 1, words)
    words = np.where(kind == 2, np.uint64(0x7F800000), words)
    words = np.where(kind == 3, np.uint64(0x7F800000) | fraction | 1, words)
    # exponents near 1, near the subnormal edge and near the top
    near_one = rng.integers(100, 155, count, dtype=np.uint64)
    words = np.where((kind >= 4) & (kind < 8), (near_one << np.uint64(23)) | fraction, words)
    words = np.where(kind == 8, (rng.integers(1, 24, count, dtype=np.uint64) << np.uint64(23)) | fraction, words)
    words = np.where(kind == 9, (rng.integers(230, 255, count, dtype=np.uint64) << np.uint64(23)) | fraction, words)
    return [int(w) for w in (words | sign)]


def _fma_triples(rng, count):
    a = _class_operands(rng, count)
    b = _class_operands(rng, count)
    c = _class_operands(rng, count)
    # every fourth triple takes c near minus the rounded product, so that the
    # sum cancels and its rounding depends on the product's low bits
    products = fp.f32_bits(fp.mul(fp.f32_from_bits(a), fp.f32_from_bits(b)))
    for index in range(0, count, 4):
        word = int(products[index]) ^ 0x80000000
        if word & 0x7F800000 != 0x7F800000:
            word ^= int(rng.integers(0, 1 << int(rng.integers(0, 24))))
        c[index] = word
    # every eighth triple from the second has factors of 13 significant bits
    # ending in one, so that about half of the products lie exactly halfway
    # between two FP32 values, and an addend far below the kept bits
    for index in range(1, count, 8):
        a[index], b[index] = (_thirteen_bits(rng) for _ in range(2))
        shift = int(rng.integers(26, 80))
        exponent = ((a[index] >> 23) & 0xFF) + ((b[index] >> 23) & 0xFF) - 127 - shift
        if exponent > 0:
            c[index] = (int(rng.integers(0, 2)) << 31) | (exponent << 23) | int(rng.integers(0, 1 << 23))
    return a, b, c


def _thirteen_bits(rng):
    fraction = (int(rng.integers(0, 1 << 12)) << 11) | (1 << 11)
    return (int(rng.integers(0, 2)) << 31) | (int(rng.integers(90, 165)) << 23) | fraction


def _fma_reference(a, b, c):
    return [_bits(sf.f32_mul_add(_sf32(x), _sf32(y), _sf32(z)), 32) for x, y, z in zip(a, b, c)]


def _fma_model(a, b, c):
    return [int(w) for w in fp.f32_bits(fp.fma(fp.f32_from_bits(a), fp.f32_from_bits(b), fp.f32_from_bits(c)))]


def test_fma_random():
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rng = np.random.default_rng(2)
    a, b, c = _fma_triples(rng, 200000)
    a += list(SPECIAL32) * len(SPECIAL32) ** 2
    b += [w for w in SPECIAL32 for _ in SPECIAL32] * len(SPECIAL32)
    c += [w for w in SPECIAL32 for _ in range(len(SPECIAL32) ** 2)]
    want = _fma_reference(a, b, c)
    _compare("fma", _fma_model(a, b, c), want, list(zip(a, b, c)))
    # the classes that the draw must reach
    results = np.array(want, dtype=np.uint64)
    magnitude = results & np.uint64(0x7FFFFFFF)
    assert (results == fp.F32_QNAN).sum() > 1000
    assert (magnitude == 0x7F800000).sum() > 1000
    assert ((magnitude > 0) & (magnitude < 0x00800000)).sum() > 1000
    assert (results == 0).sum() > 100 and (results == 0x80000000).sum() > 100


FMA_DIRECTED = [
    # exact cancellation gives +0, and -0 only from two negative zeros
    ("cancel", 0x3FC00000, 0x40200000, 0xC0700000, 0x00000000),
    ("cancel negative", 0xBFC00000, 0x40200000, 0x40700000, 0x00000000),
    ("-0 times x plus -0", 0x80000000, 0x3F800000, 0x80000000, 0x80000000),
    ("+0 times -x plus -0", 0x00000000, 0xBF800000, 0x80000000, 0x80000000),
    ("+0 times x plus -0", 0x00000000, 0x3F800000, 0x80000000, 0x00000000),
    ("-0 times x plus +0", 0x80000000, 0x3F800000, 0x00000000, 0x00000000),
    # (1 + 2^-12)^2 = 1 + 2^-11 + 2^-24 is a tie that goes to the even 1 + 2^-11
    ("tie to even", 0x3F800800, 0x3F800800, 0x00000000, 0x3F801000),
    ("tie to even, -0 addend", 0x3F800800, 0x3F800800, 0x80000000, 0x3F801000),
    # (1 + 3 2^-12)(1 + 2^-12) = 1 + 2^-10 + 3 2^-24: tie that goes up to even
    ("tie up to even", 0x3F801800, 0x3F800800, 0x00000000, 0x3F802002),
    # the same ties broken by an addend far below the kept bits
    ("sticky addend up", 0x3F800800, 0x3F800800, 0x0DA24260, 0x3F801001),
    ("sticky addend down", 0x3F801800, 0x3F800800, 0x8DA24260, 0x3F802001),
    ("sticky subnormal addend", 0x3F800800, 0x3F800800, 0x00000001, 0x3F801001),
    # 2^127 x 3 = 1.5 2^128 is beyond the range, minus the largest value is finite
    ("product beyond the range", 0x7F000000, 0x40400000, 0xFF7FFFFF, 0x7F000001),
    ("product beyond the range, negative", 0xFF000000, 0x40400000, 0x7F7FFFFF, 0xFF000001),
    # (1 - 2^-24) 2^-126 = 2^-126 - 2^-150 ties up to the smallest normal
    ("tie up to the smallest normal", 0x3F7FFFFF, 0x00800000, 0x00000000, 0x00800000),
    # 2^-126 - 2^-151 rounds up to the smallest normal
    ("up to the smallest normal", 0x9A000000, 0x19800000, 0x00800000, 0x00800000),
    ("largest subnormal stays", 0x3F7FFFFE, 0x00800000, 0x00000000, 0x007FFFFF),
    # the largest value plus half an ulp is a tie that goes to infinity
    ("tie to infinity", 0x73000000, 0x3F800000, 0x7F7FFFFF, 0x7F800000),
    ("below the tie to infinity", 0x72FFFFFF, 0x3F800000, 0x7F7FFFFF, 0x7F7FFFFF),
    ("negative tie to infinity", 0xFF7FFFFF, 0x3F800000, 0xF3000000, 0xFF800000),
    ("product underflows, sum exact", 0x00000001, 0x00000001, 0x3F800000, 0x3F800000),
    ("underflow keeps the sign", 0x80000001, 0x3E800000, 0x00000000, 0x80000000),
    ("2^-150 ties to +0", 0x00000001, 0x3F000000, 0x00000000, 0x00000000),
    ("inf minus inf", 0x7F800000, 0x3F800000, 0xFF800000, fp.F32_QNAN),
    ("inf times 0", 0x7F800000, 0x00000000, 0x3F800000, fp.F32_QNAN),
    ("0 times inf plus NaN", 0x00000000, 0xFF800000, 0x7FC00000, fp.F32_QNAN),
    ("inf plus inf", 0x7F800000, 0x3F800000, 0x7F800000, 0x7F800000),
    ("finite plus inf", 0x7F7FFFFF, 0x7F7FFFFF, 0xFF800000, 0xFF800000),
    ("NaN a", 0x7FC00001, 0x3F800000, 0x3F800000, fp.F32_QNAN),
    ("NaN b", 0x3F800000, 0xFFA00000, 0x3F800000, fp.F32_QNAN),
    ("NaN c", 0x3F800000, 0x3F800000, 0x7F800001, fp.F32_QNAN),
    ("NaN c, zero product", 0x00000000, 0x3F800000, 0xFFC00000, fp.F32_QNAN),
]


def test_fma_directed():
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    names = [row[0] for row in FMA_DIRECTED]
    a, b, c, want = ([row[i] for row in FMA_DIRECTED] for i in range(1, 5))
    _compare("fma directed against the written results", _fma_model(a, b, c), want, names)
    _compare("fma directed against SoftFloat", _fma_reference(a, b, c), want, names)
    # fma with a -0 addend is the plain product
    rng = np.random.default_rng(12)
    x, y = _class_operands(rng, 20000), _class_operands(rng, 20000)
    plain = [int(w) for w in fp.f32_bits(fp.mul(fp.f32_from_bits(x), fp.f32_from_bits(y)))]
    _compare("fma(a, b, -0)", _fma_model(x, y, [0x80000000] * len(x)), plain, list(zip(x, y)))


def test_mac16_single_rounding():
    rng = np.random.default_rng(3)
    a = _operands16(rng, 4000)
    b = list(rng.permutation(a))
    c = _operands32(rng, 1200)[:len(a)]
    c = (c * (len(a) // len(c) + 1))[:len(a)]
    got = [int(w) for w in fp.f32_bits(fp.mac16(fp.f16_from_bits(a), fp.f16_from_bits(b), fp.f32_from_bits(c)))]
    want = [_bits(sf.f32_mul_add(sf.f16_to_f32(_sf16(x)), sf.f16_to_f32(_sf16(y)), _sf32(z)), 32)
            for x, y, z in zip(a, b, c)]
    _compare("mac16", got, want, list(zip(a, b, c)))


def test_narrow_and_widen():
    rng = np.random.default_rng(4)
    a = _operands32(rng, 6000)
    # values near the FP16 range and its rounding midpoints
    a += [int(w) for w in rng.integers(0x33000000, 0x47800000, 6000, dtype=np.uint64)]
    a += [0x477FF000, 0x477FEFFF, 0x33000000, 0x33000001, 0x387FC000, 0x38800000]
    got = [int(w) for w in fp.f16_bits(fp.to_f16(fp.f32_from_bits(a)))]
    want = [_bits(sf.f32_to_f16(_sf32(x)), 16) for x in a]
    _compare("f32->f16", got, want, a)
    h = [int(w) for w in range(1 << 16)]
    got = [int(w) for w in fp.f32_bits(fp.to_f32(fp.f16_from_bits(h)))]
    want = [_bits(sf.f16_to_f32(_sf16(x)), 32) for x in h]
    _compare("f16->f32", got, want, h)


def test_int_to_f32():
    rng = np.random.default_rng(5)
    values = [int(v) for v in rng.integers(-(1 << 31), 1 << 31, 5000, dtype=np.int64)]
    values += [0, 1, -1, (1 << 31) - 1, -(1 << 31), (1 << 24) + 1, (1 << 25) + 3]
    got = [int(w) for w in fp.f32_bits(fp.int_to_f32(values))]
    want = [_bits(sf.i32_to_f32(sf.Int32.from_int(v)), 32) for v in values]
    _compare("i32->f32", got, want, values)


# TABLE-BASED FUNCTIONS

def _ulp32(values):
    values = np.abs(np.asarray(values, dtype=np.float64))
    exponent = np.floor(np.log2(np.maximum(values, 2.0 ** -126)))
    return 2.0 ** (np.maximum(exponent, -126) - 23)


def _check_faithful(function, reference, operands, bound=1.0):
    x = fp.f32_from_bits(operands)
    got = function(x).astype(np.float64)
    want = reference(x.astype(np.float64))
    finite = np.isfinite(want) & (np.abs(want) < 3.4e38) & np.isfinite(got)
    error = np.abs(got[finite] - want[finite]) / _ulp32(want[finite])
    worst = error.max() if error.size else 0.0
    assert worst < bound, f"{function.__name__}: {worst:.3f} ulp at {x[finite][error.argmax()]!r}"
    return worst


def test_tables_as_documented():
    assert min(fp.RECIP_TABLE) == 32800 and max(fp.RECIP_TABLE) == 65408
    assert fp.EXP_T1[0] == 1 << 30 and fp.EXP_T2[0] == 0
    assert fp.EXP_L == round(np.log2(np.e) * 2 ** 33)
    assert fp.EXP_C == round(np.log(2) * 2 ** 32)
    assert all(value < 1 << 16 for value in fp.RSQRT_TABLE)


def test_recip_rsqrt_exp_faithful():
    rng = np.random.default_rng(6)
    wide = [int(w) for w in rng.integers(0, 0x7F800000, 20000, dtype=np.uint64)]
    signed = [w | (int(s) << 31) for w, s in zip(wide, rng.integers(0, 2, len(wide)))]
    _check_faithful(fp.recip, lambda v: 1.0 / v, signed)
    _check_faithful(fp.rsqrt, lambda v: 1.0 / np.sqrt(v), wide)
    near = fp.f32_bits(rng.uniform(-104, 89, 20000).astype(np.float32))
    _check_faithful(fp.exp, np.exp, [int(w) for w in near])


def test_special_operands():
    cases = {
        "recip": [(0x7FC00000, 0x7FC00000), (0x7F800000, 0), (0xFF800000, 0x80000000),
                  (0, 0x7F800000), (0x80000000, 0xFF800000), (0x00000001, 0x7F800000)],
        "rsqrt": [(0x7FC00001, 0x7FC00000), (0x7F800000, 0), (0xFF800000, 0x7FC00000),
                  (0, 0x7F800000), (0x80000000, 0xFF800000), (0xBF800000, 0x7FC00000),
                  (0x3F800000, 0x3F800000), (0x40800000, 0x3F000000)],
        "exp": [(0x7FC00000, 0x7FC00000), (0x7F800000, 0x7F800000), (0xFF800000, 0),
                (0, 0x3F800000), (0x80000000, 0x3F800000), (0x00000005, 0x3F800000),
                (0x43000000, 0x7F800000), (0xC3000000, 0)],
    }
    functions = {"recip": fp.recip_bits, "rsqrt": fp.rsqrt_bits, "exp": fp.exp_bits}
    for name, pairs in cases.items():
        for operand, result in pairs:
            got = functions[name](operand)
            assert got == result, f"{name}({operand:#010x}) = {got:#010x}, want {result:#010x}"


def test_sigmoid_gelu():
    rng = np.random.default_rng(7)
    x = rng.uniform(-30, 30, 5000).astype(np.float32)
    _check_faithful(fp.sigmoid, lambda v: 1 / (1 + np.exp(-v)), [int(w) for w in fp.f32_bits(x)], 4.0)
    got = fp.gelu(x).astype(np.float64)
    bound = 6 + 2 * np.abs(1.702 * x)
    # the approximation constant itself is rounded to FP32
    want32 = x * (1 / (1 + np.exp(-np.float64(fp.f32_from_bits(fp.GELU_G)) * x)))
    error = np.abs(got - want32) / _ulp32(want32)
    ok = (np.abs(want32) > 1e-30)
    assert (error[ok] <= bound[ok]).all(), f"GELU error {error[ok].max():.2f} ulp"
    assert fp.f32_bits(fp.sigmoid(fp.f32([np.inf, -np.inf]))).tolist() == [0x3F800000, 0]
    assert int(fp.f32_bits(fp.gelu(fp.f32(-np.inf)))) == fp.F32_QNAN
    assert int(fp.f32_bits(fp.gelu(fp.f32(-60.0)))) == 0x80000000
