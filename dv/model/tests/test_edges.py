import json
import os

import numpy as np

from bwmodel import bilinear, edgecases, f64, isa, mkcase, progs
from bwmodel.dcache import pair_tree
from bwmodel.machine import FAULT_ILLEGAL, Build
from bwmodel.path import FULL, Tile
from bwmodel.units import new_machine

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")
OUTSIDE = sorted(name[:-5] for name in os.listdir(CASES) if name.startswith("smp_outside_"))


def _case(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        return json.load(handle)


def _f32(value):
    bits = edgecases.register_value(value)
    if isinstance(bits, int):
        return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])
    return float(np.float32(bits))


# SAMPLES WITH NO NEIGHBOUR IN THE MAP

class _Map:
    def __init__(self, width, height, rng):
        self.width, self.height, self.slices = width, height, 1
        self.values = rng.normal(0, 1, (height, width, 1, 32)).astype(np.float16)

    def use(self, xs, ys):
        pass


def test_no_neighbour_samples_positive_zero():
    rng = np.random.default_rng(5)
    view_map = _Map(8, 6, rng)
    inf, nan = np.inf, np.nan
    points = [(inf, 2.5), (-inf, 2.5), (nan, 2.5), (2.5, inf), (2.5, -inf), (2.5, nan), (inf, inf),
              (2.0 ** 17, 0.5), (-2.0 ** 17, 0.5), (2.0 ** 20 + 0.75, 0.5), (1e9, 0.5), (65536.5, 0.5),
              (131071.5, 0.5), (3.4e38, 0.5), (8.0, 2.5), (-1.0, 2.5), (2.5, 6.0), (2.5, -1.5)]
    u = np.array([p[0] for p in points], dtype=np.float32)
    w = np.array([p[1] for p in points], dtype=np.float32)
    samples = bilinear.bilinear_samples(None, None, view_map, u, w, np.ones(len(points), dtype=np.float32))
    bits = samples.view(np.uint16)
    assert (bits == 0).all(), [points[i] for i in np.flatnonzero(bits.reshape(len(points), -1).any(axis=1))]

    # an invalid point reads nothing even where u and w are in the map
    q2 = np.array([-0.0, 0.0, nan, -1.0], dtype=np.float32)
    samples = bilinear.bilinear_samples(None, None, view_map, np.full(4, 2.5, np.float32),
                                        np.full(4, 2.5, np.float32), q2)
    assert (samples.view(np.uint16) == 0).all()


def test_partial_neighbours_against_map_coordinates():
    rng = np.random.default_rng(6)
    view_map = _Map(8, 6, rng)
    u = np.array([-0.5, 7.5, 3.25, 3.25, -0.25, 7.75, -1e-9, 0.0], dtype=np.float32)
    w = np.array([2.5, 2.5, -0.5, 5.5, -0.75, 5.25, 1.5, 0.0], dtype=np.float32)
    samples = bilinear.bilinear_samples(None, None, view_map, u, w, np.ones(len(u), dtype=np.float32))
    for channel in range(32):
        want = f64.bilinear(view_map.values[:, :, 0, channel].astype(np.float64), u.astype(np.float64),
                            w.astype(np.float64))
        got = samples[:, 0, channel].astype(np.float64)
        assert np.isfinite(got).all()
        assert np.abs(got - want).max() < 0.02, (channel, got, want)


def test_weights_are_rounded_products():
    # fu gw rounded to FP32 and then to FP16 differs here from one rounding of the exact product
    rng = np.random.default_rng(7)
    view_map = _Map(4, 4, rng)
    view_map.values[:] = 0
    view_map.values[0, 1, 0, 0] = 1.0
    u = np.array([1058910110], dtype=np.uint32).view(np.float32)
    w = np.array([1047691104], dtype=np.uint32).view(np.float32)
    gw = np.float32(1) - w[0]
    twice = np.float16(np.float32(u[0] * gw))
    once = np.float16(np.float64(u[0]) * np.float64(gw))
    assert twice != once
    got = bilinear.bilinear_samples(None, None, view_map, u, w, np.ones(1, dtype=np.float32))[0, 0, 0]
    assert got.view(np.uint16) == twice.view(np.uint16), (got, twice)


# DIRECTED CASES

def _outside_run(name):
    case = _case(name)
    setup, initial, machine, touched, checked = mkcase.run_case(case)
    assert machine.fault is None, (name, machine.fault, machine.fault_at)
    return case, setup, machine


def _positions(case, view):
    """u, w and q2 in float64 from the case's entries, with inv = k."""
    spec = {"m02": 0.0, "m12": 0.5, "m22": 1.0}
    spec.update(case["views"][view - 1])
    ks = np.arange(16, dtype=np.float64)
    q = [_f32(spec.get(f"m{row}2", 0.0)) + _f32(spec.get(f"b{row}", 0.0)) * ks for row in range(3)]
    with np.errstate(all="ignore"):
        return q[0] / q[2], q[1] / q[2], q[2]


def test_outside_cases_sample_positive_zero():
    assert len(OUTSIDE) >= 10
    for name in OUTSIDE:
        case, setup, machine = _outside_run(name)
        views = len(case["views"])
        slices = case.get("channels", 64) // 32
        size = case.get("size", 8)
        raw = machine.memory.read(setup.extra["samples"], 64 * views * 16 * slices, track=False)
        samples = np.frombuffer(raw, dtype=np.float16).reshape(views, 16, slices * 32)
        far = 0
        for view in range(1, views + 1):
            u, w, q2 = _positions(case, view)
            with np.errstate(invalid="ignore"):
                near = (q2 > 0) & np.isfinite(u) & np.isfinite(w)
                near &= (np.floor(u) >= -1) & (np.floor(u) < size) & (np.floor(w) >= -1) & (np.floor(w) < size)
            got = samples[view - 1]
            assert (got[~near].view(np.uint16) == 0).all(), (name, view)
            far += int((~near).sum())
            if near.any():
                xs = np.zeros(16, dtype=np.float32)
                ku, kw, kq = bilinear.project(machine, view, xs, xs, np.arange(16, dtype=np.float32))
                image = setup.extra["maps"][view].astype(np.float64)
                for channel in range(0, slices * 32, 5):
                    want = f64.bilinear(image[:, :, channel], ku.astype(np.float64), kw.astype(np.float64))
                    assert np.abs(got[near, channel] - want[near]).max() < 0.02, (name, view, channel)
        assert far >= 2 * 15, name


def test_outside_cases_score_other_views():
    for name in OUTSIDE:
        case, setup, machine = _outside_run(name)
        views = len(case["views"])
        slices = case.get("channels", 64) // 32
        raw = machine.memory.read(setup.extra["samples"], 64 * views * 16 * slices, track=False)
        samples = np.frombuffer(raw, dtype=np.float16).reshape(views, 16, slices, 32).astype(np.float32)
        scores = np.frombuffer(machine.memory.read(setup.extra["scores"], 64, track=False), dtype=np.float32)
        reference = setup.extra["reference"].reshape(slices, 32).astype(np.float32)
        assert np.isfinite(scores).all(), name

        # exactly the sum over views and slices of the written samples
        want = np.zeros(16, dtype=np.float32)
        for view in range(views):
            partial = pair_tree(reference[None] * samples[view])
            for s in range(slices):
                want = want + partial[:, s]
        assert (want.view(np.uint32) == scores.view(np.uint32)).all(), name

        # and close to the views with a neighbour in the map, in float64
        near = np.zeros(16)
        for view in range(1, views + 1):
            image = setup.extra["maps"][view].astype(np.float64)
            xs = np.zeros(16, dtype=np.float32)
            u, w, q2 = bilinear.project(machine, view, xs, xs, np.arange(16, dtype=np.float32))
            with np.errstate(invalid="ignore"):
                valid = (q2 > 0) & np.isfinite(u) & np.isfinite(w)
            for channel in range(slices * 32):
                sampled = np.zeros(16)
                sampled[valid] = f64.bilinear(image[:, :, channel], u[valid].astype(np.float64),
                                              w[valid].astype(np.float64))
                near += sampled * float(reference.reshape(-1)[channel])
        assert np.abs(scores - near).max() < 0.05, (name, scores, near)
        assert np.abs(scores).max() > 0.5, name


# TILES CUT SHORT

def _tables(machine, tiles):
    job = machine.job
    entries = {}
    for index in range(tiles):
        first, count = np.frombuffer(machine.memory.read(job.tile_tab_base + 8 * index, 8, track=False),
                                     dtype=np.uint32)
        entries[index] = (int(first), int(count))
    pixels = np.frombuffer(machine.memory.read(job.pix_tab_base, 4 * 64, track=False), dtype=np.uint32)
    return entries, pixels


def test_tile_ended_early():
    for name in ("tile_cut", "tile_cut_minimal"):
        setup, initial, machine, touched, checked = mkcase.run_case(_case(name))
        assert machine.fault is None, (name, machine.fault, machine.fault_at)
        before = np.frombuffer(initial.read(machine.job.pix_tab_base, 4 * 64, track=False), dtype=np.uint32)
        entries, pixels = _tables(machine, 4)
        assert machine.counters["records"] == 21
        assert entries[3] == (0, 5) and entries[0] == (5, 16), entries
        cut = Tile(8, 8, 4, 1, 1)
        written = {cut.slot(x, y): i for i, (x, y) in enumerate(cut.queue[:5])}
        whole = Tile(8, 8, 4, 0, 0)
        written.update({whole.slot(x, y): 5 + i for i, (x, y) in enumerate(whole.queue)})
        for slot in range(64):
            assert pixels[slot] == written.get(slot, before[slot]), (name, slot)


def test_same_batch_twice():
    for name in ("tile_emit_twice", "tile_emit_twice_minimal"):
        setup, initial, machine, touched, checked = mkcase.run_case(_case(name))
        assert machine.fault is None, (name, machine.fault, machine.fault_at)
        entries, pixels = _tables(machine, 4)
        assert machine.counters["records"] == 48
        assert entries[1] == (0, 32) and entries[2] == (32, 16), entries
        twice = Tile(8, 8, 4, 1, 0)
        emitted = machine.units["tile"].emitted
        for i, (x, y) in enumerate(twice.queue):
            assert pixels[twice.slot(x, y)] == 16 + i
            first, second = emitted[i], emitted[16 + i]
            assert first[2:4] == second[2:4] == (x, y)
            assert first[4] == second[4]


# PATH BEFORE THE FIRST BEGIN

def _path_program(begins):
    p = isa.Program()
    progs.load(p, 0x10, 1, progs.DATA_BASE, 64, 64)
    progs.store(p, 0x10, 1, progs.DATA_BASE + 0x1000, 64, 64, pmask=4, stream=1)
    progs.store(p, 0x10, 1, progs.DATA_BASE + 0x2000, 64, 64, pmask=3, stream=2)
    for fields in begins:
        p.op(isa.PATH_BEGIN, **fields)
    return p


def _path_run(begins):
    memory = progs.Memory()
    memory.write(progs.DATA_BASE, bytes(range(64)), track=False)
    registers = {"MAP_SIZE": (8 << 16) | 8, "TILE": 2}
    return _unit_run(_path_program(begins), registers, memory)


def _unit_run(program, registers, memory):
    setup = progs.Setup("unit", 1)
    setup.memory = memory
    for name, value in registers.items():
        setup.registers.set(name, value)
    setup.program = program
    program.fence(end=1)
    setup.place()
    machine = new_machine(setup.memory, setup.registers, Build())
    machine.start()
    return machine


def test_path_is_full_before_the_first_begin():
    machine = _path_run([])
    assert machine.fault is None
    memory = machine.memory
    assert memory.read(progs.DATA_BASE + 0x1000, 64, track=False) == bytes(range(64))
    assert memory.chunk_mask(memory.write_mask, progs.DATA_BASE + 0x2000) == 0


def test_skipped_begin_not_checked_against_the_map():
    # skipped on the Full path, and outside the map
    machine = _path_run([dict(tx=5, ty=0, pmask=1), dict(tx=0, ty=7, pmask=3)])
    assert machine.fault is None, (machine.fault, machine.fault_at)
    assert machine.units["tile"].tile is None

    # run, so checked
    machine = _path_run([dict(tx=5, ty=0, pmask=4)])
    assert machine.fault == FAULT_ILLEGAL

    # the reserved field is checked when skipped too
    machine = _path_run([dict(tx=0, ty=0, pmask=1, path_rsvd=1)])
    assert machine.fault == FAULT_ILLEGAL


def test_skipped_begin_keeps_the_tile():
    machine = _path_run([dict(tx=1, ty=0), dict(tx=0, ty=1, pmask=3)])
    assert machine.fault is None
    tile = machine.units["tile"].tile
    assert (tile.tx, tile.ty) == (1, 0) and machine.path == FULL


def test_skipped_begin_case():
    setup, initial, machine, touched, checked = mkcase.run_case(_case("tile_begin_skipped"))
    assert machine.fault is None, (machine.fault, machine.fault_at)
    entries, pixels = _tables(machine, 4)
    assert entries[2] == (0, 16) and entries[1] == (16, 16), entries
    markers = edgecases.OUTPUT_BASE + 0xA000
    memory = machine.memory
    assert memory.read(markers, 64, track=False) == initial.read(edgecases.DATA_BASE + 0x2000, 64, track=False)
    assert memory.read(markers + 64, 64, track=False) == initial.read(markers + 64, 64, track=False)
    assert memory.chunk_mask(memory.write_mask, markers + 64) == 0
