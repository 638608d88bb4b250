import glob
import json
import os

from bwmodel import mkcase

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


def _counters(case):
    setup, initial, machine, touched, checked = mkcase.run_case(case)
    assert machine.fault is None, (case["name"], machine.fault, machine.fault_at)
    return machine.counters


def test_minimal_grid_cases_reach_the_left_out_features():
    """Each minimal-build grid case takes every lookup as a miss and every
    tile as Full, while the same program on the default build hits the
    cache and sparsifies, so the cases do reach both options."""
    names = sorted(glob.glob(os.path.join(CASES, "grid_minimal_*.json")))
    assert len(names) >= 4
    for name in names:
        with open(name) as handle:
            case = json.load(handle)
        assert case["build"] == {"dcache": False, "saes": False, "sh23": False}
        assert case["sh_degree"] in (0, 1)
        minimal = _counters(case)
        assert minimal["dc_hits"] == 0 and minimal["tiles_l0"] == minimal["tiles_l1"] == 0, name
        assert minimal["tiles_full"] > 0 and minimal["dc_lookups"] == minimal["records"], name
        default = _counters({key: value for key, value in case.items() if key != "build"})
        assert default["dc_hits"] > 0, name
        assert default["tiles_l0"] + default["tiles_l1"] > 0, name


def test_minimal_build_rejects_sh_degrees_2_and_3():
    for degree in (2, 3):
        case = {"name": "sh", "program": "bad_params", "seed": 1, "head": 0, "params": {"SH_DEGREE": degree}}
        setup, initial, machine, touched, checked = mkcase.run_case(dict(case, build={"sh23": False}))
        assert (machine.fault, machine.fault_at) == (0, 0)
        setup, initial, machine, touched, checked = mkcase.run_case(case)
        assert machine.fault is None
