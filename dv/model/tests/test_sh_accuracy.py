from fractions import Fraction

import numpy as np

from bwmodel import accuracy, f64, gaussian, shdirected

UNIT = 2.0 ** -36
BAND_ERROR = {1: 0.29 * UNIT, 2: 1.94 * UNIT, 3: 7.56 * UNIT}


def _f16(values):
    return [shdirected.f16_bits(v) for v in values]


def _f32(values):
    return [shdirected.f32_bits(v) for v in values]


def _random_rotation(rng):
    q = _f16(rng.normal(size=4))
    camera = _f32(f64.quaternion_matrix(*rng.normal(size=4)).reshape(-1))
    exact = (np.array([shdirected.f32_value(v) for v in camera]).reshape(3, 3)
             @ f64.quaternion_matrix(*[shdirected.f16_value(v) for v in q]))
    return q, camera, exact


def test_newton_step_of_the_norm_reciprocal():
    rng = np.random.default_rng(30)
    worst = Fraction(0)
    for _ in range(3000):
        n = int(rng.integers(1, 1 << 62)) << int(rng.integers(0, 20))
        s, big_n, rho = gaussian.reciprocal_of_norm(n)
        assert 1 << 47 <= big_n < 1 << 48
        worst = max(worst, abs(Fraction(rho * big_n, 1 << 94) - 1))
    assert worst <= Fraction(1, 2 ** 44), float(worst)


def test_b_within_its_error_bound():
    rng = np.random.default_rng(31)
    bound = Fraction(1, 2 ** 40) + Fraction(1, 2 ** 43)
    for _ in range(300):
        q = _f16(rng.normal(size=4) * 10.0 ** rng.uniform(-3, 3))
        b, degenerate = gaussian.quaternion_rotation(q, 0)
        assert not degenerate
        w, x, y, z = (Fraction(shdirected.f16_value(v)) for v in q)
        n = w * w + x * x + y * y + z * z
        forms = [[w * w + x * x - y * y - z * z, 2 * (x * y - w * z), 2 * (x * z + w * y)],
                 [2 * (x * y + w * z), w * w - x * x + y * y - z * z, 2 * (y * z - w * x)],
                 [2 * (x * z - w * y), 2 * (y * z + w * x), w * w - x * x - y * y + z * z]]
        for i in range(3):
            for j in range(3):
                assert abs(Fraction(b[i][j], gaussian.ONE) - forms[i][j] / n) <= bound, (q, i, j)


def test_wigner_entries_within_the_error_table():
    rng = np.random.default_rng(32)
    worst = {1: 0.0, 2: 0.0, 3: 0.0}
    for _ in range(60):
        q, camera, exact = _random_rotation(rng)
        b, _ = gaussian.quaternion_rotation(q, 0x33800000)
        r = gaussian.world_rotation(gaussian.camera_fixed(camera), b)
        bands = gaussian.wigner(r)
        for band in (1, 2, 3):
            want = f64.recurrence_bands(exact, band)[band]
            scale = 2.0 ** -gaussian.BAND_FRACTION[band]
            for (m, n), value in bands[band].items():
                sign = -1 if (m + n) % 2 else 1
                error = abs(sign * value * scale - want[m + band, n + band])
                worst[band] = max(worst[band], error)
    for band in (1, 2, 3):
        assert worst[band] <= BAND_ERROR[band], (band, worst[band] / UNIT)


def test_directed_near_zero_set():
    rows = shdirected.directed_rows(33, count=20)
    camera = _f32(np.eye(3).reshape(-1))
    results = shdirected.compare(rows, camera, 3)
    near_zero = 0
    for label, band, magnitude, reference, error in results:
        bound = accuracy.sh_bound_ulp(band, magnitude, reference)
        assert error <= bound, (label, band, magnitude, reference, error, bound)
        if magnitude <= shdirected.SMALL_BOUND:
            assert error <= 4, (label, band, magnitude, reference, error)
        near_zero += abs(reference) < 2.0 ** -14 and magnitude >= 1
    assert near_zero >= 100, near_zero


def test_directed_set_catches_a_single_precision_rotation():
    rows = [row for row in shdirected.directed_rows(34, count=14) if row["label"] != "review quaternion"]
    camera = _f32(np.eye(3).reshape(-1))
    worst = 0.0
    for row in rows:
        b, _ = gaussian.quaternion_rotation(row["q"], 0x33800000)
        # R rounded to 24 significant bits, as an FP32 implementation would hold it
        r = [[int(np.float32(v / gaussian.ONE) * np.float64(gaussian.ONE)) for v in line] for line in b]
        got = gaussian.rotate_sh(row["sh"], r, 3)
        q = [shdirected.f16_value(v) for v in row["q"]]
        coefficients = np.array([shdirected.f16_value(v) for v in row["sh"]])
        want = f64.rotate_sh(coefficients, f64.quaternion_matrix(*q), 3)
        for j in range(27, 48):
            worst = max(worst, abs(shdirected.f16_value(got[j]) - want[j]) / shdirected.f16_ulp(want[j]))
    assert worst > 4, worst


def test_camera_rotation_path():
    camera64 = shdirected.z_rotation(22.5)
    camera = _f32(camera64.reshape(-1))
    held = [[shdirected.f32_value(v) for v in camera[3 * i:3 * i + 3]] for i in range(3)]
    rows = shdirected.directed_rows(35, held, count=8)
    for label, band, magnitude, reference, error in shdirected.compare(rows, camera, 3):
        assert error <= accuracy.sh_bound_ulp(band, magnitude, reference), (label, band, reference, error)


def test_rounding_to_odd_then_fp16_is_one_rounding():
    import random

    rng = random.Random(5)
    for _ in range(20000):
        bits = rng.randint(1, 90)
        number = rng.getrandbits(bits) * rng.choice([-1, 1])
        exponent = rng.randint(-62 - bits, 16 - bits)
        value = (number, exponent)
        wide = gaussian.rnd32_odd_bits(value)
        once = gaussian.rnd16_bits(value)
        twice = gaussian.rnd16_bits(gaussian.f32_dyadic(wide))
        assert once == twice, (value, hex(wide), hex(once), hex(twice))
    # exact values pass unchanged, and a cut value keeps its last bit set
    assert gaussian.rnd32_odd_bits((3, -2)) == 0x3F400000
    assert gaussian.rnd32_odd_bits(((1 << 30) + 1, -30)) == 0x3F800001
    assert gaussian.rnd32_odd_bits((-(1 << 30), -30)) == 0xBF800000
