import json
import os

from bwmodel import mkcase

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


def _written(machine):
    memory = machine.memory
    return {address: memory.chunk_bytes(address) for address in memory.chunks(memory.write_mask)}


def test_two_frame_fences_match_one():
    with open(os.path.join(CASES, "frame_twice.json")) as handle:
        case = json.load(handle)
    assert case["frame_fences"] == 2
    twice = mkcase.run_case(case)[2]
    once = mkcase.run_case(dict(case, frame_fences=1))[2]
    assert twice.fault is None and once.fault is None
    fences = len(case["tiles"]) // case["frame_every"] - (len(case["tiles"]) % case["frame_every"] == 0)
    assert twice.counters["retired"] == once.counters["retired"] + fences

    # the second FENCE starts an empty frame, so lookups, hits and records are the same
    for name in ("dc_lookups", "dc_hits", "smp_slices", "records", "gaussians", "tiles_l0", "tiles_l1",
                 "tiles_full"):
        assert twice.counters[name] == once.counters[name], name
    assert 0 < twice.counters["dc_hits"] < twice.counters["dc_lookups"]
    assert _written(twice) == _written(once)


def test_lag_rule_counts_from_zero_after_two_frame_fences():
    with open(os.path.join(CASES, "frame_twice_lag.json")) as handle:
        case = json.load(handle)
    framed = mkcase.run_case(case)[2]
    notes = mkcase.progs.build(case).program.notes
    assert framed.fault == 0 and notes[framed.fault_at].startswith("BILINEAR")

    # without FRAME the REDUCE's 32 commits cover the BILINEAR, so only the frames make it illegal
    plain = [entry if entry["op"] != "FENCE" else {"op": "FENCE", "fields": {}} for entry in case["ops"]]
    machine = mkcase.run_case(dict(case, ops=plain))[2]
    assert machine.fault is None and machine.counters["dc_lookups"] == 32
