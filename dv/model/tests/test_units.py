import copy
import json
import os

import numpy as np

from bwmodel import dcache, f64, fp, isa, mkcase, progs, regs
from bwmodel.machine import Build
from bwmodel.units import new_machine
from bwmodel.mem import Memory

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


def _case(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        return json.load(handle)


def _run(program, registers=None, memory=None, build=None):
    setup = progs.Setup("unit", 1)
    if memory is not None:
        setup.memory = memory
    if registers:
        for name, value in registers.items():
            setup.registers.set(name, value)
    setup.program = program
    program.fence(end=1)
    setup.place()
    machine = new_machine(setup.memory, setup.registers, build or Build())
    machine.start()
    return machine


# DIRECTED OUTCOMES

def test_directed_outcomes():
    expected = {
        "fence_only": (None, None), "dma_roundtrip": (None, None), "store_then_load": (None, None),
        "ring_wrap": (None, None), "fetch_error_after_end": (None, None),
        "illegal_opcode": (0, 3), "lag_violation": (0, 8), "bad_params": (0, 5),
        "fetch_error_decoded": (3, 6), "dma_range_fault": (1, 5), "dma_read_decerr": (3, 5),
        "dma_write_slverr": (4, 5), "dma_spm_range_fault": (1, 5), "dma_read_slverr": (4, 5),
        "dma_write_decerr": (3, 5), "minimal_rejects_sh2": (0, 0), "bad_params_lag": (0, 9),
        "quat_zero": (2, 9), "quat_zero_thresh0": (2, 9), "quat_nan": (2, 9), "bilinear_range": (1, 2),
        "decide_paths": (None, None), "decide_paths_minimal": (None, None), "gaussian_directed": (None, None),
        "bilinear_cost": (None, None), "hazard_mix_1": (None, None), "hazard_mix_2": (None, None), "bilinear_sample": (None, None), "compute_mix": (None, None),
    }
    for name, (fault, index) in expected.items():
        setup, initial, machine, touched, checked = mkcase.run_case(_case(name))
        assert (machine.fault, machine.fault_at) == (fault, index), (name, machine.fault, machine.fault_at)
        values = machine.registers.values
        if fault is None:
            assert values[regs.STATUS] == 0x2 and values[regs.IRQ_STATUS] == 0x1, name
        else:
            assert values[regs.STATUS] == 1 << (4 + fault) and values[regs.IRQ_STATUS] == 0x2, name


def test_ring_head_after_end():
    setup, initial, machine, touched, checked = mkcase.run_case(_case("ring_wrap"))
    base, size, head, count = setup.ring
    assert machine.registers.values[regs.RING_HEAD] == (head + count) % size


def test_store_then_load_copies_buffer():
    setup, initial, machine, touched, checked = mkcase.run_case(_case("store_then_load"))
    source = initial.read(progs.DATA_BASE + 0x100, 64 * 40, track=False)
    copied = machine.memory.read(progs.DATA_BASE + 0x2_0000, 64 * 40, track=False)
    assert source == copied


# DMA

def test_dma_unaligned_rows_and_strobes():
    memory = Memory()
    data = bytes(range(256)) * 4
    memory.write(0x1000_0003, data, track=False)
    memory.write(0x2000_0000, b"\xEE" * 2048, track=False)
    p = isa.Program()
    progs.load(p, 0x10, 8, 0x1000_0003, 3 * 128 + 100, 100, ny=4, dy=2, sx=1, sy=2)
    progs.store(p, 0x10, 8, 0x2000_0011, 4 * 192 + 100, 100, ny=4, dy=3, sx=1, sy=2)
    machine = _run(p, memory=memory)
    assert machine.fault is None
    for row in range(4):
        got = machine.memory.read(0x2000_0011 + 192 * row, 100, track=False)
        assert got == data[128 * row:128 * row + 100]
        gap = machine.memory.read(0x2000_0011 + 192 * row + 100, 92, track=False)
        assert gap == b"\xEE" * 92 if row < 3 else gap[:10] == b"\xEE" * 10


def test_block_store_matches_sampling_layout():
    rng = np.random.default_rng(31)
    width, height, channels = 14, 10, 64
    slices = channels // 32
    image = rng.normal(0, 1, (height, width, channels)).astype(np.float16)
    reference = Memory()
    size = progs.write_sampling_map(reference, 0x4000_0000, image)

    memory = Memory()
    memory.write(0x1000_0000, image.tobytes(), track=False)
    memory.write(0x4000_0000, b"\x77" * size, track=False)
    p = isa.Program()
    words = width * height * slices
    rows = (words + 15) // 16
    progs.load(p, 0, 16 * rows, 0x1000_0000, 1024 * rows, 1024, rows, dy=16, sx=1, sy=16)
    qw, qh = (width + 1) // 2, (height + 1) // 2
    qwl, qhl = (qw + 3) // 4, (qh + 1) // 2
    for g in range(4):
        gx, gy = g & 1, g >> 1
        nx, ny = (width - gx + 1) // 2, (height - gy + 1) // 2
        start = 0x4000_0000 + 512 * (g * slices) * qhl * qwl
        length = 512 * qwl * qhl * slices
        progs.store(p, slices * (width * gy + gx), words, start, length, nx, ny, slices,
                    dy=8 * qwl, dz=qwl * qhl, sx=2 * slices, sy=2 * slices * width, sz=1, block=1)
    machine = _run(p, memory=memory)
    assert machine.fault is None
    got = np.frombuffer(machine.memory.read(0x4000_0000, size, track=False), dtype=np.uint8)
    want = np.frombuffer(reference.read(0x4000_0000, size, track=False), dtype=np.uint8)
    assert (got == want).all(), np.nonzero(got != want)[0][:8]


def test_dma_illegal_encodings():
    p = isa.Program()
    p.op(isa.DMA_LOAD, w_base=0, w_len=4)  # no slot
    machine = _run(p)
    assert machine.fault == 0 and machine.fault_at == 0


# MAC ARRAY

def _spm_program(memory_words, address=0x1000_0000):
    memory = Memory()
    memory.write(address, memory_words.tobytes(), track=False)
    return memory


def test_gemm_modes_agree_and_conv_equals_gemm():
    rng = np.random.default_rng(32)
    m, k, n = 40, 64, 64
    a = rng.normal(0, 1, (m, k)).astype(np.float16)
    b = rng.normal(0, 1, (k, n)).astype(np.float16)
    mwd = (m + 31) // 32
    a_t = np.zeros((k, 32 * mwd), dtype=np.float16)
    a_t[:, :m] = a.T
    blob = np.concatenate([a.reshape(-1), a_t.reshape(-1), b.reshape(-1), np.ascontiguousarray(b.T).reshape(-1)])
    memory = _spm_program(blob)
    sizes = [a.size // 32, a_t.size // 32, b.size // 32, b.size // 32]
    bases = [0, 0x100, 0x1000, 0x1100]
    p = isa.Program()
    offset = 0
    for base, words in zip(bases, sizes):
        progs.load(p, base, words, 0x1000_0000 + 64 * offset, 64 * words, 1024, (words + 15) // 16,
                   dy=16, sx=1, sy=16)
        offset += words
    outputs = [0x200, 0x300, 0x400, 0x500]
    p.op(isa.GEMM, ra_base=0, ra_len=sizes[0], rb_base=0x1000, rb_len=sizes[2], w_base=0x200, w_len=2 * m,
         kw=1, nw=1, mm=m - 1)
    p.op(isa.GEMM, ra_base=0x100, ra_len=sizes[1], rb_base=0x1000, rb_len=sizes[2], w_base=0x300, w_len=2 * m,
         kw=1, nw=1, mm=m - 1, mode=1)
    p.op(isa.GEMM, ra_base=0, ra_len=sizes[0], rb_base=0x1100, rb_len=sizes[3], w_base=0x400, w_len=2 * m,
         kw=1, nw=1, mm=m - 1, mode=2)
    conv = dict(inw=m - 1, inh=0, ox0=0, oy0=0, otw=m - 1, oth=0)
    p.op(isa.CONV, slot=conv, ra_base=0, ra_len=sizes[0], rb_base=0x1000, rb_len=sizes[2], w_base=0x500,
         w_len=2 * m, ksize=1, cinw=1, coutw=1)
    machine = _run(p, memory=memory)
    assert machine.fault is None
    results = [machine.spm[64 * base:64 * (base + 2 * m)].copy() for base in outputs]
    for other in results[1:]:
        assert (other == results[0]).all()
    got = results[0].view(np.float16).reshape(m, n).astype(np.float64)
    want = a.astype(np.float64) @ b.astype(np.float64)
    assert np.allclose(got, want, rtol=2e-3, atol=2e-2)

    # the order of accumulation is k increasing from +0
    acc = np.zeros((m, n), dtype=np.float32)
    for term in range(k):
        acc = acc + a[:, term:term + 1].astype(np.float32) * b[term:term + 1, :].astype(np.float32)
    assert (fp.f16_bits(acc.astype(np.float16)) == results[0].view(np.uint16).reshape(m, n)).all()


# SAMPLER

def test_bilinear_against_map_coordinates():
    case = _case("bilinear_sample")
    setup, initial, machine, touched, checked = mkcase.run_case(case)
    assert machine.fault is None
    from bwmodel import bilinear
    views, slices = case["views"] - 1, case["channels"] // 32
    count = case["kn"] + 1
    samples = np.frombuffer(machine.memory.read(setup.extra["samples"], 64 * case["npix"] * views * count * slices,
                                                track=False), dtype=np.float16)
    samples = samples.reshape(case["npix"], views, count, slices * 32).astype(np.float64)
    pixels = [(case["x0"] + p % case["columns"], case["y0"] + p // case["columns"]) for p in range(case["npix"])]
    worst = 0.0
    for view in range(1, views + 1):
        image = setup.extra["maps"][view].astype(np.float64)
        xs = np.array([x for x, y in pixels for j in range(count)], dtype=np.float32)
        ys = np.array([y for x, y in pixels for j in range(count)], dtype=np.float32)
        ks = np.array([case["k0"] + j for x, y in pixels for j in range(count)], dtype=np.float32)
        u, w, q2 = bilinear.project(machine, view, xs, ys, ks)
        for channel in range(0, slices * 32, 7):
            want = f64.bilinear(image[:, :, channel], u.astype(np.float64), w.astype(np.float64))
            got = samples[:, view - 1, :, channel].reshape(-1)
            worst = max(worst, np.abs(got - want).max())
    # FP16 weights and an FP16 result bound the difference
    assert worst < 0.02, worst


def test_homography_follows_the_cameras():
    from bwmodel import scene
    rng = np.random.default_rng(33)
    cameras = scene.make_cameras(rng, 3, 32, 24)
    ref = cameras[0]
    for view in (1, 2):
        matrix, offset = scene.homography(ref, cameras[view])
        for x, y, depth in [(3, 4, 2.0), (30, 20, 3.5), (16, 12, 1.3)]:
            point = ref.rotation @ (depth * np.array([(x + 0.5 - ref.cx) / ref.focal,
                                                      (y + 0.5 - ref.cy) / ref.focal, 1.0])) + ref.centre
            local = cameras[view].rotation.T @ (point - cameras[view].centre)
            u = cameras[view].focal * local[0] / local[2] + cameras[view].cx - 0.5
            w = cameras[view].focal * local[1] / local[2] + cameras[view].cy - 0.5
            q = matrix @ np.array([x, y, 1.0]) + offset / depth
            assert np.allclose([q[0] / q[2], q[1] / q[2]], [u, w], atol=1e-9)


# DEPTH CACHE

class _Job:
    def __init__(self, hyps=16, log2r=3, lag=1, thresh=0):
        self.hyps, self.log2r, self.lag, self.ham_thresh = hyps, log2r, lag, thresh
        self.sig_k, self.channels = 8, 32
        self.values = {"INVD_SCALE": 1.0, "INVD_OFFSET": 0.0}

    def f32(self, name):
        return np.float32(self.values[name])


class _Machine:
    def __init__(self, job, build=None):
        self.job = job
        self.build = build or Build()
        self.counters = {"dc_hits": 0}
        self.hyper_table = np.zeros(512 * 32, dtype=np.uint8)


def _commit_signature(cache, machine, seq, key, depth):
    cache.lookups[seq] = key
    cache.commit(machine, seq, np.float32(depth))
    cache.apply_up_to(machine, seq)


def test_window_positions():
    job = _Job(hyps=16, log2r=3)
    machine = _Machine(job)
    cache = dcache.DepthCache()
    # x = 1 / depth with INVD_SCALE 1: depth 1/5.3 gives x = 5.3, window {5, 6}
    width = job.hyps >> job.log2r
    for x in [5.3, 5.7, 5.0, 0.2, 15.5, 14.2, 1.4, 0.6, -3.0, 40.0, 8.5]:
        cache.reset()
        _commit_signature(cache, machine, 0, 0x5A, np.float32(1.0) / np.float32(x))
        xi = cache.xi[cache.signature.index(0x5A)]
        start = min(max(xi + 1 - width // 2, 0), job.hyps - width)
        # nearest hypotheses to x, ties to the higher index, inside the range
        order = sorted(range(job.hyps), key=lambda k: (abs(k - x), -k))
        nearest = sorted(order[:width])
        if nearest == list(range(nearest[0], nearest[0] + width)):
            assert start == nearest[0], (x, xi, start, nearest)
        assert 0 <= start <= job.hyps - width


def test_lru_eviction_order_and_flush():
    job = _Job()
    machine = _Machine(job)
    cache = dcache.DepthCache()
    for seq in range(64):
        _commit_signature(cache, machine, seq, 1000 + seq, 0.5)
    assert all(cache.valid) and sorted(cache.rank) == list(range(64))
    assert cache.rank[0] == 63 and cache.rank[63] == 0
    cache.touch(0)
    _commit_signature(cache, machine, 64, 5000, 0.5)
    assert cache.signature[1] == 5000  # entry 1 was least recently used
    _commit_signature(cache, machine, 65, 1002, 0.25)  # refresh keeps the entry
    assert cache.signature[2] == 1002 and cache.xi[2] == 4 and cache.rank[2] == 0
    cache.frame_start(machine)
    assert not any(cache.valid)
    for seq in range(3):
        _commit_signature(cache, machine, seq, 7 + seq, 0.5)
    assert [cache.signature[e] for e in range(3)] == [7, 8, 9]
    assert [cache.rank[e] for e in range(3)] == [2, 1, 0]


def test_hypothesis_floor_saturates():
    job = _Job()
    assert dcache.hypothesis_floor(np.float32(0.0), job) == 2047
    assert dcache.hypothesis_floor(np.float32(-0.0), job) == -2048
    assert dcache.hypothesis_floor(np.float32(np.nan), job) == -2048
    assert dcache.hypothesis_floor(np.float32(1e-6), job) == 2047
    assert dcache.hypothesis_floor(np.float32(-0.4), job) == -3


def test_compute_mix_against_float64():
    setup, initial, machine, touched, checked = mkcase.run_case(_case("compute_mix"))
    assert machine.fault is None
    base, out = progs.DATA_BASE, progs.DATA_BASE + 0x10_0000

    def read(address, count, dtype):
        return np.frombuffer(machine.memory.read(address, count * np.dtype(dtype).itemsize, track=False),
                             dtype=dtype)

    # CONV stride 2 with padding, scale, bias and ReLU
    x = read(base, 9 * 7 * 64, np.float16).reshape(7, 9, 64).astype(np.float64)
    w = read(base + 0x1_0000, 9 * 2 * 32 * 32, np.float16).reshape(3, 3, 64, 32).astype(np.float64)
    sb = read(base + 0x1_0000 + 9 * 64 * 64, 64, np.float32).astype(np.float64)
    padded = np.zeros((9, 11, 64))
    padded[1:8, 1:10] = x
    want = np.zeros((4, 5, 32))
    for v in range(4):
        for u in range(5):
            patch = padded[2 * v:2 * v + 3, 2 * u:2 * u + 3]
            want[v, u] = np.einsum("abc,abcd->d", patch, w)
    want = np.maximum(want * sb[:32] + sb[32:], 0)
    got = read(out, 20 * 32, np.float16).reshape(4, 5, 32).astype(np.float64)
    assert np.allclose(got, want, rtol=4e-3, atol=4e-3)

    # INT8 GEMM is exact below 2^24
    a = read(base + 0x2_0000, 20 * 128, np.int8).reshape(20, 128).astype(np.int64)
    b_words = read(base + 0x3_0000, 128 * 64, np.int8).reshape(64, 2, 32, 2)
    b = np.transpose(b_words, (0, 3, 1, 2)).reshape(128, 64).astype(np.int64)
    got = read(out + 0x1000, 20 * 64, np.float16).reshape(20, 64)
    assert (got == (a @ b).astype(np.float32).astype(np.float16)).all()

    # LayerNorm and folded BatchNorm
    x = read(base + 0x4_0000, 12 * 64, np.float16).reshape(12, 64).astype(np.float64)
    gamma, beta = read(base + 0x5_0000, 128, np.float32).astype(np.float64).reshape(2, 64)
    mean, var = x.mean(1, keepdims=True), x.var(1, keepdims=True)
    want = (x - mean) / np.sqrt(var + 1e-3) * gamma + beta
    got = read(out + 0x2000, 12 * 64, np.float16).reshape(12, 64).astype(np.float64)
    assert np.allclose(got, want, rtol=2e-3, atol=2e-3)
    got = read(out + 0x3000, 12 * 64, np.float16).reshape(12, 64).astype(np.float64)
    assert np.allclose(got, x * gamma + beta, rtol=2e-3, atol=2e-3)

    # activations
    x16 = read(base + 0x6_0000, 256, np.float16).astype(np.float64)
    x32 = read(base + 0x7_0000, 128, np.float32).astype(np.float64)
    acts = read(out + 0x4000, 64 * 16, np.uint32)
    with np.errstate(all="ignore"):
        sig16 = 1 / (1 + np.exp(-x16))
        sig32 = 1 / (1 + np.exp(-x32))
        functions16 = [np.maximum(x16, 0), x16 * (1 / (1 + np.exp(-1.702 * x16))), sig16]
        functions32 = [np.maximum(x32, 0), x32 * (1 / (1 + np.exp(-1.702 * x32))), sig32]
    for number, want in enumerate(functions16):
        got = acts[128 * number:128 * number + 128].view(np.float16).astype(np.float64)
        finite = np.isfinite(want) & (np.abs(want) < 6e4)
        assert np.allclose(got[finite], want[finite], rtol=2e-3, atol=1e-4), number
    for number, want in enumerate(functions32):
        got = acts[128 * (number + 3):128 * (number + 3) + 128].view(np.float32).astype(np.float64)
        assert np.allclose(got, want, rtol=1e-5, atol=1e-6), number
    scores = read(base + 0x8_0000, 128, np.float32).astype(np.float64).reshape(4, 32)
    for offset, sign in ((6 * 128, 1), (7 * 128, -1)):
        got = acts[offset:offset + 128].view(np.float32).astype(np.float64).reshape(4, 32)
        for pixel in range(4):
            s = sign * scores[pixel]
            if np.isneginf(s).all():
                assert (got[pixel] == 0).all()
                continue
            if np.isposinf(s).any():
                # the steps as written: inf - inf is NaN, and so is the sum
                assert np.isnan(got[pixel]).all()
                continue
            e = np.where(np.isneginf(s), 0, np.exp(s - s[~np.isneginf(s)].max()))
            assert np.allclose(got[pixel], e / e.sum(), rtol=1e-5, atol=1e-7)

    # reductions
    reduce_out = read(out + 0x5000, 24 * 16, np.float32).reshape(6, 64).astype(np.float64)
    assert np.allclose(reduce_out[0, :12], x.sum(1), rtol=1e-5, atol=1e-5)
    assert np.allclose(reduce_out[1, :12], x.max(1))
    assert np.allclose(reduce_out[2, :12], x.mean(1), rtol=1e-5, atol=1e-6)
    assert np.allclose(reduce_out[3], x.sum(0), rtol=1e-5, atol=1e-5)
    assert np.allclose(reduce_out[4], x.max(0))
    assert np.allclose(reduce_out[5], x.mean(0), rtol=1e-5, atol=1e-6)


def test_results_do_not_depend_on_scratchpad_contents():
    for name in ("compute_mix", "e2e_small", "e2e_t16_predicated", "dma_roundtrip", "bilinear_sample",
                 "hazard_mix_1"):
        case = _case(name)
        setup = progs.build(case)
        results = []
        for seed in (None, 7):
            machine = new_machine(setup.memory.copy(), copy.deepcopy(setup.registers), mkcase.case_build(case),
                              spm_seed=seed)
            machine.start()
            assert machine.fault is None, name
            written = machine.memory.chunks(machine.memory.write_mask)
            results.append(b"".join(machine.memory.chunk_bytes(a) for a in written))
        assert results[0] == results[1], name


def test_decide_paths_markers():
    setup, initial, machine, touched, checked = mkcase.run_case(_case("decide_paths"))
    out = progs.DATA_BASE + 0x10_0000
    paths = [0, 1, 2, 1, 0, 2, 0, 0]
    for tile, path in enumerate(paths):
        base = out + 0x400 * tile
        written = [bool(machine.memory.chunk_mask(machine.memory.write_mask, base + offset))
                   for offset in (0, 0x40, 0x100, 0x180, 0x200)]
        assert written == [True, False] + [p == path for p in range(3)], (tile, written)


def test_explain_names_fields():
    from bwmodel import explain
    meta = {"region": [(0x1000, 0x2000, "records")], "record": {3: (1, 4, 0)}, "instr": {},
            "sh_degree": "3", "width": "8", "height": "8", "tile": "4"}
    assert explain.describe(meta, 0x1000 + 3 * 192 + 36) == "record 3 tile 1 pixel (4, 0), opacity"
    assert "SH coefficient 12" in explain.describe(meta, 0x1000 + 64)
    assert "SH coefficient 47" in explain.describe(meta, 0x1000 + 128 + 6)
    assert explain.describe(meta, 0x1000 + 128 + 8) == "record 0, padding"


def test_case_files_name_known_programs():
    names = sorted(f[:-5] for f in os.listdir(CASES) if f.endswith(".json"))
    assert names
    for name in names:
        case = _case(name)
        assert case["name"] == name, name
        assert case["program"] in progs.DIRECTED, name


def test_bilinear_cost_against_map_coordinates():
    case = _case("bilinear_cost")
    setup, initial, machine, touched, checked = mkcase.run_case(case)
    assert machine.fault is None
    from bwmodel import bilinear
    hyps, npix = case["hyps"], case["npix"]
    scores = np.frombuffer(machine.memory.read(setup.extra["samples"], 4 * npix * hyps, track=False),
                           dtype=np.float32).reshape(npix, hyps).astype(np.float64)
    reference = setup.extra["reference"].astype(np.float64)
    pixels = [(case["x0"] + p % case["columns"], case["y0"] + p // case["columns"]) for p in range(npix)]
    want = np.zeros((npix, hyps))
    xs = np.array([x for x, y in pixels for k in range(hyps)], dtype=np.float32)
    ys = np.array([y for x, y in pixels for k in range(hyps)], dtype=np.float32)
    ks = np.array([k for x, y in pixels for k in range(hyps)], dtype=np.float32)
    for view in range(1, case["views"]):
        image = setup.extra["maps"][view].astype(np.float64)
        u, w, q2 = bilinear.project(machine, view, xs, ys, ks)
        for channel in range(case["channels"]):
            sampled = f64.bilinear(image[:, :, channel], u.astype(np.float64), w.astype(np.float64))
            want += (sampled.reshape(npix, hyps) * reference[:, channel][:, None])
    assert np.abs(scores - want).max() < 0.01 * np.sqrt(case["channels"] * (case["views"] - 1)), \
        np.abs(scores - want).max()


def test_tables_point_at_the_right_records():
    case = _case("e2e_t16_predicated")
    setup, initial, machine, touched, checked = mkcase.run_case(case)
    job = machine.job
    assert machine.fault is None, (machine.fault, machine.fault_at)
    emitted = {index: (tile, x, y) for index, tile, x, y, *rest in machine.units["tile"].emitted}
    representatives = {index: (tile, x, y) for index, tile, x, y, record in machine.units["tile"].representatives}
    side = 1 << job.log2t
    columns = (job.width + side - 1) // side
    from bwmodel import path
    for ty in range((job.height + side - 1) // side):
        for tx in range(columns):
            tile = path.Tile(job.width, job.height, side, tx, ty)
            first, count = np.frombuffer(machine.memory.read(job.tile_tab_base + 8 * tile.index, 8, track=False),
                                         dtype=np.uint32)
            sparse = first in representatives
            assert count == (len(tile.probes) if sparse else tile.w * tile.h)
            records = representatives if sparse else emitted
            assert {records[i][0] for i in range(first, first + count)} == {tile.index}
            for x, y in tile.queue:
                entry = int(np.frombuffer(machine.memory.read(job.pix_tab_base + 4 * tile.slot(x, y), 4,
                                                              track=False), dtype=np.uint32)[0])
                if sparse:
                    assert first <= entry < first + count
                    assert (x, y) not in tile.probes or records[entry] == (tile.index, x, y)
                else:
                    assert records[entry] == (tile.index, x, y)
