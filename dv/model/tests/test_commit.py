import json
import os

from bwmodel import mkcase, regs
from bwmodel.dcache import DepthCache
from bwmodel.machine import COMMIT_QUEUE, FAULT_ILLEGAL

MINIMAL = {"dcache": False, "saes": False, "sh23": False}


def _reduces(total):
    """REDUCEs of at most 64 commits that add up to total."""
    steps = [["reduce", 64] for _ in range(total // 64)]
    if total % 64:
        steps.append(["reduce", total % 64])
    return steps


def _run(lag, steps, build=None):
    case = {"name": "commit_rule", "program": "commit_steps", "seed": 7, "lag": lag, "steps": steps}
    if build:
        case["build"] = build
    setup, initial, machine, touched, checked = mkcase.run_case(case)
    return machine, setup.program.notes


def _last_reduce(notes):
    return max(index for index, note in enumerate(notes) if note.startswith("REDUCE"))


def _check_boundary(lag, before, build=None):
    """before: the steps ahead of the REDUCEs under test. The last legal commit is
    255 + max(0, lookups - LAG), and the REDUCE that takes one more is illegal."""
    frame = [step[0] for step in before]
    frame = before[len(frame) - frame[::-1].index("frame"):] if "frame" in frame else before
    commits = sum(step[1] for step in frame if step[0] == "reduce")
    lookups = sum(step[1] for step in frame if step[0] == "bilinear")
    last = COMMIT_QUEUE - 1 + max(0, lookups - lag)

    machine, notes = _run(lag, before + _reduces(last + 1 - commits), build)
    assert machine.fault is None, (lag, lookups, machine.trace[-1])
    assert machine.counters["dc_lookups"] == sum(step[1] for step in before if step[0] == "bilinear")

    machine, notes = _run(lag, before + _reduces(last + 2 - commits), build)
    assert machine.fault == FAULT_ILLEGAL
    assert machine.fault_at == _last_reduce(notes)
    assert machine.trace[-1] == (machine.fault_at, "commit rule")


# BOUNDARY WITHOUT LOOKUPS

def test_boundary_without_lookups():
    for lag in (1, 64, 128):
        _check_boundary(lag, [])


def test_four_batches_legal_fifth_illegal():
    machine, notes = _run(64, _reduces(256) + [["reduce", 64]])
    assert machine.fault == FAULT_ILLEGAL and notes[machine.fault_at] == "REDUCE 5, NPIX 64"


# BOUNDARY AFTER LOOKUPS

def test_boundary_after_lookups():
    table = [["table"]]
    _check_boundary(1, table + [["reduce", 64], ["bilinear", 64]])
    _check_boundary(64, table + [["reduce", 64], ["bilinear", 64], ["bilinear", 64]])
    _check_boundary(128, table + _reduces(128) + [["bilinear", 64]] * 4)


def test_lookups_within_lag_free_nothing():
    _check_boundary(128, [["table"], ["bilinear", 64]])
    _check_boundary(64, [["table"], ["reduce", 64], ["bilinear", 64]])


def test_boundary_in_minimal_build():
    _check_boundary(1, [["table"], ["reduce", 64], ["bilinear", 64]], MINIMAL)
    _check_boundary(64, [], MINIMAL)


# FRAMES AND SKIPS

def test_boundary_after_frame():
    _check_boundary(64, _reduces(256) + [["frame"]])

    # lookups of the frame before do not count after FRAME
    _check_boundary(64, [["table"], ["reduce", 64], ["bilinear", 64], ["bilinear", 64], ["frame"]])


def test_skipped_reduces_take_their_numbers():
    # PMASK 1 selects L0, and before any PATH.BEGIN the path is Full, so each REDUCE is skipped
    skipped = [["reduce", 64, 1]] * 4
    machine, notes = _run(64, skipped)
    assert machine.fault is None
    machine, notes = _run(64, skipped + [["reduce", 1, 1]])
    assert machine.fault == FAULT_ILLEGAL and notes[machine.fault_at] == "REDUCE 5, NPIX 1"


# QUEUE

def test_queue_holds_exactly_256():
    machine, notes = _run(64, _reduces(256))
    assert len(machine.units["dcache"].pending) == COMMIT_QUEUE

    cache = DepthCache()
    for seq in range(COMMIT_QUEUE):
        cache.commit(None, seq, None)
    try:
        cache.commit(None, COMMIT_QUEUE, None)
    except RuntimeError:
        pass
    else:
        raise AssertionError("commit 256 entered a full queue")


# COMMITS DROPPED UNDER A FAULT

def _dropped(steps, **options):
    case = dict({"name": "dropped", "program": "dropped_commits", "seed": 9, "lag": 8, "steps": steps}, **options)
    setup, initial, machine, touched, checked = mkcase.run_case(case)
    return machine, setup.program.notes


def test_reserved_reduce_faults_at_itself():
    steps = [["table"], ["cost", 8], ["reserved", 8], ["cost", 8]]
    for options in ({}, {"shared_slot": True}, {"scores": True, "project": True, "map": [16, 16]}):
        machine, notes = _dropped(steps, **options)
        assert machine.fault == FAULT_ILLEGAL, options
        assert notes[machine.fault_at] == "REDUCE 1, NPIX 8, reserved bit", options
        assert machine.trace[-1] == (machine.fault_at, "illegal"), options
        values = machine.registers.values
        assert values[regs.STATUS] == 0x10 and values[regs.IRQ_STATUS] == 0x2
        assert values[regs.FAULT_INDEX] == values[regs.RING_HEAD] == machine.fault_at
        # the lookups of the first BILINEAR are made, and nothing after the REDUCE runs
        assert machine.counters["dc_lookups"] == 8
        assert [entry[1] for entry in machine.trace if entry[0] > machine.fault_at] == []


def test_reserved_bit_alone_makes_the_fault():
    machine, notes = _dropped([["table"], ["cost", 8], ["reduce", 8], ["cost", 8]])
    assert machine.fault is None, machine.trace[-1]
    assert machine.counters["dc_lookups"] == 16
    machine, notes = _dropped([["table"], ["cost", 64], ["reduce", 64], ["cost", 64]], lag=64, map=[16, 16])
    assert machine.fault is None, machine.trace[-1]
    assert machine.counters["dc_lookups"] == 128


def test_reserved_reduce_in_minimal_build():
    machine, notes = _dropped([["table"], ["cost", 8], ["reserved", 8], ["cost", 8]], build=MINIMAL)
    assert machine.fault == FAULT_ILLEGAL and notes[machine.fault_at] == "REDUCE 1, NPIX 8, reserved bit"


# TOP-LEVEL CASES

def test_case_outcomes():
    cases = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")
    expected = {
        "commit_queue_full": None, "commit_queue_full_lag1": None, "commit_queue_full_lag128": None,
        "commit_queue_full_frame": None, "commit_frame_restart": None, "commit_ahead_lag1": None,
        "commit_ahead_lag1_minimal": None, "commit_ahead_lag64": None, "commit_ahead_lag128": None,
        "commit_over_257": "REDUCE 5, NPIX 1", "commit_over_320_lag1": "REDUCE 5, NPIX 64",
        "commit_over_lookups": "REDUCE 5, NPIX 64", "commit_over_opcode": "REDUCE 5, NPIX 64",
        "commit_over_activation": "REDUCE 5, NPIX 64", "commit_over_skipped": "REDUCE 5, NPIX 1",
        "commit_ahead_over_lag1": "REDUCE 5, NPIX 64", "commit_ahead_over_lag1_minimal": "REDUCE 5, NPIX 64",
        "commit_queued_opcode": "illegal opcode", "commit_queue_full_opcode": "illegal opcode",
        "commit_queue_255": None, "commit_queue_255_opcode": "illegal opcode",
        "commit_queue_full_minimal": None, "commit_over_320_minimal": "REDUCE 5, NPIX 64",
        "commit_dropped_lookups": "REDUCE 1, NPIX 8, reserved bit",
        "commit_dropped_lookups_shared": "REDUCE 1, NPIX 8, reserved bit",
        "commit_dropped_lookups_scores": "REDUCE 1, NPIX 8, reserved bit",
        "commit_dropped_lookups_lag64": "REDUCE 1, NPIX 64, reserved bit",
        "commit_dropped_lookups_minimal": "REDUCE 1, NPIX 8, reserved bit",
    }
    for name, note in expected.items():
        with open(os.path.join(cases, name + ".json")) as handle:
            case = json.load(handle)
        setup, initial, machine, touched, checked = mkcase.run_case(case)
        if note is None:
            assert machine.fault is None, name
        else:
            assert machine.fault == FAULT_ILLEGAL and setup.program.notes[machine.fault_at] == note, name
