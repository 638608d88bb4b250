import json
import os

from bwmodel import mkcase

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


def _run(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        return mkcase.run_case(json.load(handle))


def _machine(name):
    return _run(name)[2]


def test_sampler_slices_per_mode():
    cost = _machine("bilinear_cost")
    assert cost.fault is None
    assert cost.counters["smp_slices"] == 18 * 32 * 3 * 2
    sample = _machine("bilinear_sample")
    assert sample.counters["smp_slices"] == 16 * 5 * 2 * 2


def test_window_hits_shrink_the_slice_count():
    machine = _machine("dcache_hits")
    assert machine.fault is None
    c = machine.counters
    views, slices, hyps, narrow = 1, 1, 32, 32 >> 2
    misses = c["dc_lookups"] - c["dc_hits"]
    assert 0 < c["dc_hits"] < c["dc_lookups"]
    assert c["smp_slices"] == (misses * hyps + c["dc_hits"] * narrow) * views * slices


def test_tile_record_and_conversion_counts():
    machine = _machine("sparse_l1_border")
    c = machine.counters
    tile = machine.units["tile"].tile
    assert (c["tiles_l0"], c["tiles_l1"], c["tiles_full"]) == (0, 1, 0)
    assert c["gaussians"] == c["records"] == len(tile.probes)
    setup, initial, full, touched, checked = _run("gaussian_directed")
    assert full.counters["gaussians"] == full.counters["records"] == 16
    # a clean job retires every ring entry up to its END, SETs included
    assert full.counters["retired"] == setup.ring[3] == len(setup.program.words)
