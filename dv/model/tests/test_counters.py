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


def test_mac_array_cycles():
    from bwmodel import mkcase

    def counts(case):
        setup, initial, machine, touched, checked = mkcase.run_case(dict(case, name="mx", seed=60))
        assert machine.fault is None
        return machine.counters["mx_active_dim8"], machine.counters["mx_active_dim32"]

    # 64 pixels, 2 output words, 9 taps of 2 input words: passes of 18 groups of 128 cycles
    assert counts(dict(program="mx_conv", ksize=3, pad=1, iw=8, ih=8, cw=2, ow=2)) == (16 * 18 * 128, 2 * 18 * 128)
    # K = 2 deconvolution: 8 rows of two parity classes of 4 pixels, one tap each
    assert counts(dict(program="mx_conv", ksize=2, deconv=1, iw=4, ih=4)) == (16 * 4 * 128, 16 * 128)
    # three GEMMs of 37 rows, 2 output words and 2 groups
    assert counts(dict(program="mx_gemm", m=37, kw=2, nw=2)) == (3 * 16 * 2 * 128, 3 * 2 * 2 * 128)
    # the weight ring changes no array cycle
    ring = dict(program="mx_conv", ksize=3, pad=1, iw=8, ih=8, cw=4, ow=4, wring=8)
    assert counts(dict(ring, wsync=1)) == counts(ring) == (4 * 4 * 2 * 36 * 128, 4 * 36 * 128)


def test_axi_beats_where_the_specification_fixes_them():
    fence = _machine("fence_only")
    assert fence.beats_exact
    assert (fence.counters["axi_read_beats"], fence.counters["axi_write_beats"]) == (1, 0)

    # 13 ring entries from entry 0 are 7 beats, and four aligned runs of 2,560 bytes 80 beats each
    setup, initial, machine, touched, checked = _run("store_then_load")
    assert machine.beats_exact and setup.ring[3] == 13
    assert (machine.counters["axi_read_beats"], machine.counters["axi_write_beats"]) == (7 + 2 * 80, 2 * 80)

    # a run that starts 3 bytes into a beat and is 150 bytes long touches 5 beats
    from bwmodel import dma
    from bwmodel.machine import Machine
    probe = Machine()
    dma._beats(probe, "axi_read_beats", 0x1003, 150)
    assert probe.counters["axi_read_beats"] == 5

    # tap-cache fills and record bursts depend on timing
    assert not _machine("gaussian_directed").beats_exact
    assert not _machine("bilinear_sample").beats_exact


def test_stall_free_case_shares_no_resource():
    from bwmodel import progs, scoreboard
    setup, initial, machine, touched, checked = _run("stall_free")
    assert machine.fault is None and setup.stall_exact == 0
    assert scoreboard.conflicts(setup.program.words) == []
    # the checker sees the read-after-write chain of store_then_load
    with open(os.path.join(CASES, "store_then_load.json")) as handle:
        chain = progs.build(json.load(handle))
    assert len(scoreboard.conflicts(chain.program.words)) == 3
