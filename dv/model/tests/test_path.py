from bwmodel import path


def test_probe_sets():
    tile = path.Tile(32, 32, 8, 0, 0)
    assert tile.probes == [(0, 0), (7, 0), (0, 7), (7, 7), (1, 1), (5, 5)]
    tile = path.Tile(32, 32, 32, 0, 0)
    assert tile.probes[4:] == [(15, 15), (15, 4), (4, 15), (26, 15), (15, 26), (4, 4)]
    tile = path.Tile(33, 3, 4, 8, 0)  # one column, three rows
    assert tile.probes == [(32, 0), (32, 2)]
    tile = path.Tile(18, 16, 16, 1, 0)  # two columns: one subgrid column is empty
    assert len(set(tile.probes)) == len(tile.probes)
    assert all(tile.x0 <= x < tile.x0 + tile.w and tile.y0 <= y < tile.y0 + tile.h for x, y in tile.probes)
    for side, count in ((4, 4), (8, 6), (16, 8), (32, 10)):
        assert len(path.Tile(64, 64, side, 1, 1).probes) == count


def test_queue_and_slots_cover_the_map():
    for width, height, side in ((13, 9, 4), (48, 40, 16), (64, 48, 32), (7, 30, 8)):
        slots = []
        columns = (width + side - 1) // side
        before = 0
        for ty in range((height + side - 1) // side):
            for tx in range(columns):
                tile = path.Tile(width, height, side, tx, ty)
                assert sorted(tile.queue) == sorted((x, y) for y in range(tile.y0, tile.y0 + tile.h)
                                                    for x in range(tile.x0, tile.x0 + tile.w))
                assert tile.queue[:len(tile.probes)] == tile.probes
                for x, y in tile.queue:
                    slot = tile.slot(x, y)
                    assert slot == before + tile.w * (y - tile.y0) + (x - tile.x0)
                    slots.append(slot)
                before += tile.w * tile.h
        assert sorted(slots) == list(range(width * height))


# L0 AND L1 TILES

import json  # noqa: E402
import os  # noqa: E402
from types import SimpleNamespace  # noqa: E402

import numpy as np  # noqa: E402

from bwmodel import f64, fp, gaussian, mkcase, sparse  # noqa: E402

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


def _run(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        case = json.load(handle)
    return case, mkcase.run_case(case)


def _u32(memory, address):
    return int.from_bytes(memory.read(address, 4), "little")


def test_sparse_tiles_cover_every_pixel_once():
    for name, level in (("sparse_l0", 0), ("sparse_l1", 1), ("sparse_l1_border", 1)):
        case, (setup, initial, machine, touched, checked) = _run(name)
        assert machine.fault is None, (name, machine.fault, machine.fault_at)
        assert machine.counters[("tiles_l0", "tiles_l1")[level]] == 1
        scheduler = machine.units["tile"]
        tile = scheduler.tile
        count = len(tile.probes)
        job = machine.job
        first, records = _u32(machine.memory, job.tile_tab_base + 8 * tile.index), \
            _u32(machine.memory, job.tile_tab_base + 8 * tile.index + 4)
        assert records == count == len(scheduler.representatives)
        for x, y in tile.queue:
            entry = _u32(machine.memory, job.pix_tab_base + 4 * tile.slot(x, y))
            assert first <= entry < first + count, (name, x, y, entry)
        for p, (x, y) in enumerate(tile.probes):
            assert _u32(machine.memory, job.pix_tab_base + 4 * tile.slot(x, y)) == first + p
        sums = scheduler.sparse.weight_sums
        assert len(sums) == tile.w * tile.h - count
        assert max(abs(s - 1.0) for s in sums) <= 2.0 ** -10, name
        for index, tile_index, x, y, record in scheduler.representatives:
            opacity = np.uint32(record["opacity"]).view(np.float32)
            assert 0.0 <= opacity <= 1.0
            # the record holds the upper triangle, so the matrix is its mirror
            sigma = np.zeros((3, 3))
            for entry, (j, k) in enumerate(gaussian.PAIRS):
                sigma[j, k] = sigma[k, j] = np.uint32(record["covariance"][entry]).view(np.float32)
            assert np.linalg.eigvalsh(sigma).min() >= -1e-6 * np.trace(sigma), (name, sigma)


def test_sparse_case_loads_the_features_it_means():
    case, (setup, initial, machine, touched, checked) = _run("sparse_l1_border")
    tile = machine.units["tile"].tile
    length = tile.w * tile.h * 64
    start = [start for start, end, label in setup.regions if label == "tile features"][0]
    assert bytes(machine.spm[:length]) == initial.read(start, length)


def _job(level):
    raw = {"REF_INV_FX": 0x3CA3D70A, "REF_INV_FY": 0x3CA3D70A, "REF_CX": 0x41000000, "REF_CY": 0x41000000,
           "QUAT_THRESH": 0x33800000}
    for i in range(9):
        raw[f"REF_ROT{i}"] = 0x3F800000 if i in (0, 4, 8) else 0
    for i in range(3):
        raw[f"REF_TRANS{i}"] = 0
    values = {"BETA_X": 4.0, "BETA_F": 2.0, "BETA_D": 0.5, "EPSILON": 0.01}
    return SimpleNamespace(raw=raw, sh_degree=3, f32=lambda name: np.float32(values[name]))


def test_sparse_arithmetic_against_float64():
    rng = np.random.default_rng(40)
    for level in (0, 1):
        job = _job(level)
        positions = [(0, 0), (7, 0), (0, 7), (7, 7), (1, 1), (5, 5)]
        probes = []
        for x, y in positions:
            depth = int(fp.f32_bits(np.float32(2.0 + rng.uniform(-0.1, 0.1))))
            raw = [int(v) for v in fp.f16_bits(np.float16(np.concatenate(
                [rng.normal(size=4), rng.uniform(0.01, 0.2, 3), rng.normal(size=57)])))]
            record, _ = gaussian.convert(x, y, depth, raw, job)
            features = rng.normal(0, 0.5, (2, 32)).astype(np.float16)
            probes.append(sparse.Probe(x, y, depth, record, features))
        depths = np.array([float(p.depth) for p in probes])
        statistics = [np.float32(0.3), np.float32(depths.mean()), np.float32(depths.std())]
        tile = sparse.SparseTile(level, probes, statistics, job)
        camera = gaussian.camera_of(job)
        absorbed = []
        for y in range(8):
            for x in range(8):
                if (x, y) in positions:
                    continue
                features = (probes[(x + y) % 6].features.astype(np.float64)
                            + rng.normal(0, 0.3, (2, 32))).astype(np.float16)
                r, winner = tile.weights(x, y, features)
                tile.absorb(x, y, features, camera)
                # float64 kernel of the reference paper
                z = []
                for probe in probes:
                    n = (x - probe.x) ** 2 + (y - probe.y) ** 2
                    distance = np.sum((features.astype(np.float64) - probe.features.astype(np.float64)) ** 2)
                    term = 0.3 * n / 16.0 + distance / 4.0
                    if level:
                        term += abs(float(probe.depth) - depths.mean()) / (0.5 * depths.std() + 0.01)
                    z.append(term)
                want = np.exp(-(np.array(z) - min(z)))
                want /= want.sum()
                got = np.array([float(v) for v in r])
                assert np.allclose(got, want, rtol=1e-4, atol=1e-7), (got, want)
                assert winner == int(np.argmax(got))
                depth = float(np.dot(want, depths))
                absorbed.append((x, y, want, f64.position(x, y, depth, 1 / 50.0, 1 / 50.0, 8.0, 8.0,
                                                          np.eye(3), np.zeros(3))))
        for p, probe in enumerate(probes):
            record = tile.representative(p)
            weight = 1.0 + sum(r[p] for _, _, r, _ in absorbed)
            own = np.array([float(v) for v in probe.position])
            mean = (own + sum(r[p] * point for _, _, r, point in absorbed)) / weight
            got = np.array([float(np.uint32(v).view(np.float32)) for v in record["position"]])
            assert np.allclose(got, mean, rtol=1e-5, atol=1e-6), (p, got, mean)
            spread = sum(r[p] * np.outer(point - own, point - own) for _, _, r, point in absorbed) / weight
            spread -= np.outer(mean - own, mean - own)
            sigma = np.zeros((3, 3))
            for index, (j, k) in enumerate(gaussian.PAIRS):
                sigma[j, k] = sigma[k, j] = float(np.uint32(probe.record["covariance"][index]).view(np.float32))
            want_cov = sigma + spread
            got_cov = [float(np.uint32(v).view(np.float32)) for v in record["covariance"]]
            assert np.allclose(got_cov, [want_cov[j, k] for j, k in gaussian.PAIRS], rtol=1e-4, atol=1e-6)
            sh = np.array([[float(np.uint16(v).view(np.float16)) for v in other.record["sh"]] for other in probes])
            mixed = (sh[p] + sum(r[p] * (r @ sh) for _, _, r, _ in absorbed)) / weight
            got_sh = np.array([float(np.uint16(v).view(np.float16)) for v in record["sh"]])
            assert np.allclose(got_sh, mixed, rtol=2e-3, atol=2e-3), p


def test_encoder_weights_sum_to_one():
    with open(os.path.join(CASES, "e2e_small.json")) as handle:
        case = json.load(handle)
    # the bandwidth registers reset to zero, which gives NaN weights
    case["params"] = {"BETA_X": 4.0, "BETA_F": 2.0, "BETA_D": 1.0, "EPSILON": 0.01}
    setup, initial, machine, touched, checked = mkcase.run_case(case)
    assert machine.fault is None
    tiles = machine.units["tile"].sparse_tiles
    assert len(tiles) == machine.counters["tiles_l0"] + machine.counters["tiles_l1"] > 0
    sums = [s for tile in tiles for s in tile.weight_sums]
    assert sums and max(abs(s - 1.0) for s in sums) <= 2.0 ** -10


def test_cases_with_statistics_at_the_thresholds():
    from bwmodel import isa
    from bwmodel.machine import Machine

    decisions = []
    check, run = Machine.handlers[isa.PATH_DECIDE]

    def record(machine, op):
        run(machine, op)
        if not op.skip:
            decisions.append((machine.units["tile"].statistics, machine.path,
                              machine.job.f32("TAU_F"), machine.job.f32("TAU_D")))

    Machine.handlers[isa.PATH_DECIDE] = (check, record)
    try:
        for name in ("grid_small_k24", "grid_small_tau_d_met"):
            decisions.clear()
            case, (setup, initial, machine, touched, checked) = _run(name)
            assert machine.fault is None, name
            at_tau_f = [d for d in decisions if d[0][0] == d[2]]
            assert at_tau_f and all(d[1] != path.L0 for d in at_tau_f), name
        at_tau_d = [d for d in decisions if d[0][0] >= d[2] and d[0][2] == d[3]]
        assert at_tau_d and all(d[1] == path.FULL for d in at_tau_d)
        assert any(d[1] == path.L1 for d in decisions if d[0][0] >= d[2])
    finally:
        Machine.handlers[isa.PATH_DECIDE] = (check, run)

    # 2^-12 squared is exactly the reset QUAT_THRESH of 2^-24, and equality is degenerate
    assert gaussian.quaternion_rotation([0x0C00, 0, 0, 0], 0x33800000)[1]
    assert not gaussian.quaternion_rotation([0x0C01, 0, 0, 0], 0x33800000)[1]
    case, (setup, initial, machine, touched, checked) = _run("quat_at_thresh")
    assert machine.fault == 2 and "quat_thresh" not in case
