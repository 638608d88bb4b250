import copy
import json
import os

from bwmodel import isa, mkcase, progs, scoreboard
from bwmodel.units import new_machine

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases")
PATH_OPS = (isa.PATH_BEGIN, isa.PATH_GATHER, isa.PATH_DECIDE, isa.PATH_EMIT)


def _case(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        return json.load(handle)


def _counters(name):
    setup, initial, machine, touched, checked = mkcase.run_case(_case(name))
    assert machine.fault is None, (name, machine.fault, machine.fault_at)
    return setup, machine.counters


def test_contention_rounds_share_no_range():
    """Apart from the tile state that BEGIN, GATHER and EMIT pass on, no two operations
    of the contention group wait for each other, so every unit runs at once."""
    for name in ("stress_spm_a", "stress_spm_b"):
        setup, counters = _counters(name)
        words = setup.program.words
        found = [(older, younger) for older, younger in scoreboard.conflicts(words)
                 if isa.get_bits(words[older], 0, 6) not in PATH_OPS
                 or isa.get_bits(words[younger], 0, 6) not in PATH_OPS]
        fences = [i for i, word in enumerate(words) if isa.get_bits(word, 0, 6) == isa.FENCE]
        inside = [pair for pair in found if fences[0] < pair[0] < fences[1]]
        assert not inside, (name, inside)
        assert counters["records"] == 256 and counters["smp_slices"] == 256, name


def test_sampler_stress_hits_and_misses():
    for name in ("stress_smp_lag64", "stress_smp_overlap"):
        _, counters = _counters(name)
        assert 0 < counters["dc_hits"] < counters["dc_lookups"], (name, counters["dc_hits"])


def test_tile_stress_takes_every_path():
    _, counters = _counters("stress_tile_t4")
    assert min(counters["tiles_l0"], counters["tiles_l1"], counters["tiles_full"]) > 0, counters


def test_stress_results_do_not_depend_on_scratchpad_contents():
    for name in ("stress_spm_a", "stress_vec_now", "stress_vec_full", "stress_smp_lag64", "stress_tile_t4"):
        case = _case(name)
        setup = progs.build(case)
        results = []
        for seed in (None, 11):
            machine = new_machine(setup.memory.copy(), copy.deepcopy(setup.registers), mkcase.case_build(case),
                                  spm_seed=seed)
            machine.start()
            assert machine.fault is None, name
            written = machine.memory.chunks(machine.memory.write_mask)
            results.append(b"".join(machine.memory.chunk_bytes(a) for a in written))
        assert results[0] == results[1], name
