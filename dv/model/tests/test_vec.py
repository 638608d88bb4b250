import numpy as np

from bwmodel import dcache, fp, vec
from bwmodel.machine import Build


def test_inverse_table():
    for n in range(1, 257):
        value = float(vec.INV[n])
        exact = 1.0 / n
        below = float(np.nextafter(vec.INV[n], np.float32(0)))
        above = float(np.nextafter(vec.INV[n], np.float32(1)))
        assert abs(value - exact) <= abs(below - exact) and abs(value - exact) <= abs(above - exact)


def test_reduction_order():
    rng = np.random.default_rng(51)
    for count in (1, 5, 16, 17, 40, 64, 100):
        values = (rng.normal(0, 1, count) * 10.0 ** rng.uniform(-6, 6, count)).astype(np.float32)
        lanes = [None] * 16
        for e, value in enumerate(values):
            lane = e % 16
            lanes[lane] = value if lanes[lane] is None else np.float32(lanes[lane] + value)
        while len(lanes) > 1:
            pairs = []
            for a, b in zip(lanes[0::2], lanes[1::2]):
                pairs.append(a if b is None else b if a is None else np.float32(a + b))
            lanes = pairs
        want = np.float32(0) if lanes[0] is None else lanes[0]
        got = vec.reduce_run(values, 16)
        assert fp.f32_bits(got) == fp.f32_bits(want), count


def test_softmax_window_and_sum():
    rng = np.random.default_rng(52)
    scores = rng.normal(0, 3, 64).astype(np.float32)
    scores[10:20] = -np.inf
    p = vec.softmax(scores)
    assert (fp.f32_bits(p[10:20]) == 0).all()
    assert abs(float(np.sum(p.astype(np.float64))) - 1.0) < 1e-5
    assert (fp.f32_bits(vec.softmax(np.full(16, -np.inf, dtype=np.float32))) == 0).all()
    one_hot = np.full(16, -np.inf, dtype=np.float32)
    one_hot[5] = 3.0
    assert fp.f32_bits(vec.softmax(one_hot)[5]) == 0x3F800000


def test_max_rules():
    assert fp.f32_bits(vec.vmax(np.float32(-0.0), np.float32(0.0))) == 0
    assert fp.f32_bits(vec.vmax(np.float32(0.0), np.float32(-0.0))) == 0
    assert np.isnan(vec.vmax(np.float32(np.nan), np.float32(1.0)))


class _Job:
    lag, hyps, log2r, ham_thresh, sig_k, channels = 3, 16, 1, 32, 8, 32

    def f32(self, name):
        return np.float32({"INVD_SCALE": 1.0, "INVD_OFFSET": 0.0}[name])


class _Machine:
    def __init__(self):
        self.job = _Job()
        self.build = Build()
        self.counters = {"dc_hits": 0}
        self.hyper_table = np.zeros(512 * 32, dtype=np.uint8)


def test_lag_applies_commits_in_order():
    machine = _Machine()
    cache = dcache.DepthCache()
    features = np.ones((1, 32), dtype=np.float16)
    for seq in range(3):
        assert cache.lookup(machine, seq, features) is None
    for seq in range(3):
        cache.commit(machine, seq, np.float32(0.25))
    # lookup 3 sees commit 0 only, so one entry exists and hits
    assert cache.lookup(machine, 3, features) is not None
    assert cache.applied == 0 and sum(cache.valid) == 1
    cache.lookup(machine, 4, None)
    assert cache.applied == 1
    try:
        cache.lookup(machine, 6, features)
    except RuntimeError:
        pass
    else:
        raise AssertionError("lookup 6 needs commit 3, which was never made")


def test_signature_bits():
    table = np.zeros(512 * 32, dtype=np.uint8)
    planes = np.zeros((8, 32), dtype=np.float16)
    planes[0, 0] = 1.0
    planes[1, 0] = -1.0
    planes[2, 1] = 1.0
    table[:planes.nbytes] = np.frombuffer(planes.tobytes(), dtype=np.uint8)
    features = np.zeros((1, 32), dtype=np.float16)
    features[0, 0] = 2.0
    features[0, 1] = -0.0
    bits = dcache.signature(table, features, 8, 32)
    # d0 = 2 (1), d1 = -2 (0), d2 = -0 (1), others +0 (1)
    assert bits == 0b11111101, bin(bits)
