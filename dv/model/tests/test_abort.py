import copy
import json
import os

from bwmodel import mkcase, progs
from bwmodel.machine import FAULT_DECERR
from bwmodel.units import new_machine

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


def test_retire_at_abort_faults_only_on_the_load():
    with open(os.path.join(CASES, "abort_smp_retire.json")) as handle:
        case = json.load(handle)
    setup, initial, machine, touched, checked = mkcase.run_case(case)
    assert machine.fault == FAULT_DECERR and machine.fault_at == 2, (machine.fault, machine.fault_at)

    # Without the read error every skipped BILINEAR is legal and the job completes.
    clean = progs.build(case)
    clean.memory.errors.clear()
    machine = new_machine(clean.memory.copy(), copy.deepcopy(clean.registers), mkcase.case_build(case))
    machine.start()
    assert machine.fault is None, (machine.fault, machine.fault_at)
