from fractions import Fraction

import numpy as np

from bwmodel import f64, fp, gaussian


def _f16(values):
    return [int(v) for v in fp.f16_bits(fp.to_f16(np.asarray(values, dtype=np.float32)))]


def _f32(values):
    return [int(v) for v in fp.f32_bits(np.asarray(values, dtype=np.float32))]


def _fixed_matrix(r):
    return np.array([[value / gaussian.ONE for value in row] for row in r])


def test_rounding_helpers():
    assert gaussian.rnd_fixed(Fraction(1, 2 ** 40), 39) == 1
    assert gaussian.rnd_fixed(Fraction(-1, 2 ** 40), 39) == -1
    assert gaussian.rnd_fixed(Fraction(3, 2 ** 39), 38) == 2
    assert gaussian.rnd_fixed(100, 39) == (2 << 39) - 1
    assert gaussian.rnd_fixed(-100, 37) == -(2 << 37)
    assert gaussian.trunc_fixed((-1, -42), 41) == -1
    assert gaussian.trunc_fixed((7, -42), 41) == 3
    assert gaussian.rnd_sqrt(1, 1, 4, False) == gaussian.ONE // 2
    assert gaussian.rnd_sqrt(-1, 3, 1, True) == -round(np.sqrt(3) / 2 * 2 ** 39)
    rng = np.random.default_rng(20)
    for _ in range(2000):
        number = int(rng.integers(-(1 << 53) + 1, 1 << 53))
        exponent = int(rng.integers(-200, 80))
        want = np.float32(np.ldexp(float(number), exponent))
        assert gaussian.rnd32_bits((number, exponent)) == int(fp.f32_bits(want)), (number, exponent)
        want16 = np.float16(np.ldexp(float(number >> 29), exponent)) if abs(number >> 29) > 0 else None
        if want16 is not None:
            assert gaussian.rnd16_bits((number >> 29, exponent)) == int(fp.f16_bits(want16))
    assert gaussian.rnd48(((1 << 49) + 3, 0)) == ((1 << 47) + 1, 2)
    assert gaussian.rnd32_bits(Fraction(2 ** 128)) == 0x7F800000
    assert gaussian.rnd32_bits(Fraction(1, 2 ** 150)) == 0
    assert gaussian.rnd32_bits(Fraction(3, 2 ** 150)) == 2
    assert gaussian.rnd16_bits(Fraction(65520)) == 0x7C00
    assert gaussian.rnd16_bits(Fraction(65519)) == 0x7BFF


def test_quaternion_against_scipy():
    rng = np.random.default_rng(21)
    for _ in range(50):
        q = _f16(rng.normal(size=4))
        b, degenerate = gaussian.quaternion_rotation(q, 0x33800000)
        assert not degenerate
        values = [float(np.uint16(v).view(np.float16)) for v in q]
        want = f64.quaternion_matrix(*values)
        assert np.abs(_fixed_matrix(b) - want).max() < 2 ** -39


def test_degenerate_quaternion():
    zero = [0, 0, 0, 0]
    assert gaussian.quaternion_rotation(zero, 0x33800000)[1]
    assert gaussian.quaternion_rotation(zero, 0)[1]
    assert gaussian.quaternion_rotation([0x7C00, 0, 0, 0], 0)[1]
    assert gaussian.quaternion_rotation([0x7E00, 0, 0, 0], 0)[1]
    assert not gaussian.quaternion_rotation([0x3C00, 0, 0, 0], 0x7FC00000)[1]
    assert gaussian.quaternion_rotation(zero, 0x7FC00000)[1]
    b, degenerate = gaussian.quaternion_rotation([0x0001, 0, 0, 0], 0)
    assert not degenerate and b == gaussian.identity()
    b, degenerate = gaussian.quaternion_rotation(zero, 0)
    assert b == gaussian.identity()


def test_sh_rotation_within_four_ulp():
    rng = np.random.default_rng(22)
    worst = 0.0
    for trial in range(40):
        q = _f16(rng.normal(size=4))
        b, _ = gaussian.quaternion_rotation(q, 0x33800000)
        camera = _f32(f64.quaternion_matrix(*rng.normal(size=4)).reshape(-1))
        r = gaussian.world_rotation(gaussian.camera_fixed(camera), b)
        scale = 10.0 ** rng.uniform(-4, 4.5, 48) if trial % 2 else rng.normal(size=48)
        coefficients = _f16(scale * rng.choice([-1, 1], 48))
        got = gaussian.rotate_sh(coefficients, r, 3)
        exact_r = np.array([float(np.uint32(v).view(np.float32)) for v in camera]).reshape(3, 3)
        values = [float(np.uint16(v).view(np.float16)) for v in q]
        rotation = exact_r @ f64.quaternion_matrix(*values)
        want = f64.rotate_sh([float(np.uint16(v).view(np.float16)) for v in coefficients], rotation, 3)
        for j in range(3, 48):
            value = float(np.uint16(got[j]).view(np.float16))
            if not np.isfinite(want[j]) or abs(want[j]) > 65504:
                continue
            ulp = 2.0 ** (max(np.floor(np.log2(max(abs(want[j]), 2 ** -14))), -14) - 10)
            worst = max(worst, abs(value - want[j]) / ulp)
    assert worst <= 4, f"SH error {worst:.2f} ulp"


def test_review_quaternion_case():
    q = _f16([1.312, -0.446, -1.087, 0.9707])
    b, _ = gaussian.quaternion_rotation(q, 0x33800000)
    identity = gaussian.identity()
    r = gaussian.world_rotation(identity, b)
    rng = np.random.default_rng(23)
    for _ in range(20):
        coefficients = _f16(rng.uniform(-1.7, 1.7, 48))
        got = gaussian.rotate_sh(coefficients, r, 3)
        values = [float(np.uint16(v).view(np.float16)) for v in q]
        want = f64.rotate_sh([float(np.uint16(v).view(np.float16)) for v in coefficients],
                             f64.quaternion_matrix(*values), 3)
        for j in range(27, 48):
            value = float(np.uint16(got[j]).view(np.float16))
            ulp = 2.0 ** (max(np.floor(np.log2(max(abs(want[j]), 2 ** -14))), -14) - 10)
            assert abs(value - want[j]) <= 4 * ulp, (j, value, want[j])


def test_position_near_origin():
    rng = np.random.default_rng(24)
    for _ in range(200):
        rotation = f64.quaternion_matrix(*rng.normal(size=4))
        centre = rng.normal(size=3)
        centre *= 2.5 / np.linalg.norm(centre)
        camera = {
            "inv_fx": _f32([1 / 60.0])[0], "inv_fy": _f32([1 / 60.0])[0],
            "cx": _f32([16.0])[0], "cy": _f32([16.0])[0],
            "rot": _f32(rotation.reshape(-1)), "trans": _f32(centre),
        }
        x, y = rng.integers(0, 32, 2)
        depth = _f32([rng.uniform(2.3, 2.7)])[0]
        got = gaussian.position(int(x), int(y), depth, camera)
        values = {k: float(np.uint32(v).view(np.float32)) for k, v in camera.items() if not isinstance(v, list)}
        want = f64.position(int(x), int(y), float(np.uint32(depth).view(np.float32)), values["inv_fx"],
                            values["inv_fy"], values["cx"], values["cy"],
                            [float(np.uint32(v).view(np.float32)) for v in camera["rot"]],
                            [float(np.uint32(v).view(np.float32)) for v in camera["trans"]])
        point = np.array([float(np.uint32(v).view(np.float32)) for v in got])
        assert np.linalg.norm(point - want) <= 2 ** -18 * np.linalg.norm(want) + 1e-30, (point, want)


def test_covariance_symmetric_and_close():
    rng = np.random.default_rng(25)
    for _ in range(30):
        q = _f16(rng.normal(size=4))
        b, _ = gaussian.quaternion_rotation(q, 0x33800000)
        identity = gaussian.identity()
        r = gaussian.world_rotation(identity, b)
        scales = _f16(rng.uniform(0.01, 2, 3))
        got = [float(np.uint32(v).view(np.float32)) for v in gaussian.covariance(r, scales)]
        values = [float(np.uint16(v).view(np.float16)) for v in q]
        want = f64.covariance(f64.quaternion_matrix(*values), [float(np.uint16(v).view(np.float16)) for v in scales])
        assert np.allclose(got, want, rtol=1e-6, atol=1e-7), (got, want)


def test_recurrence_reference_matches_the_fit():
    rng = np.random.default_rng(26)
    for _ in range(30):
        rotation = f64.quaternion_matrix(*rng.normal(size=4))
        bands = f64.recurrence_bands(rotation, 3)
        for band in (1, 2, 3):
            assert np.abs(bands[band] - f64.sh_rotation(rotation, band)).max() < 1e-12
