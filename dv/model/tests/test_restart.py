import copy
import glob
import json
import os

from bwmodel import mkcase
from bwmodel.machine import FAULT_ILLEGAL
from bwmodel.units import new_machine

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases")


def _chains():
    """Every restart case as its list of jobs, first to last."""
    chains = []
    for path in sorted(glob.glob(os.path.join(CASES, "*.json"))):
        with open(path) as handle:
            case = json.load(handle)
        if case["program"] != "restart_steps" or "after" not in case:
            continue
        jobs = [case]
        while "after" in jobs[-1]:
            jobs.append(dict(jobs[-1]["after"], name=jobs[-1]["after"].get("name", jobs[-1]["name"] + "_after")))
        chains.append(jobs)
    return chains


def _waits_on_dropped(job):
    """True when a BILINEAR after the bad REDUCE has a lookup whose commit is one of its."""
    lookups = commits = 0
    dropped = None
    for step in job["steps"]:
        if step[0] == "frame":
            lookups = commits = 0
            dropped = None
        elif step[0] in ("reduce", "bad_reduce"):
            if step[0] == "bad_reduce":
                dropped = range(commits, commits + step[1])
            commits += step[1]
        elif step[0] in ("sample", "cost"):
            needed = range(lookups - job["lag"], lookups + step[1] - job["lag"])
            if dropped is not None and set(needed) & set(dropped):
                return True
            lookups += step[1]
    return False


def test_restart_cases_exist():
    assert len(_chains()) >= 3


def test_faulted_jobs_stop_at_the_reserved_bit():
    for jobs in _chains():
        for job in jobs[:-1]:
            setup, initial, machine, touched, checked = mkcase.run_case(job)
            assert machine.fault == FAULT_ILLEGAL, job["name"]
            assert setup.program.notes[machine.fault_at].endswith("reserved bit"), job["name"]
            assert _waits_on_dropped(job), job["name"]
        final = mkcase.run_case(jobs[-1])[2]
        assert final.fault is None, jobs[-1]["name"]
        assert final.counters["dc_hits"] > 0 or not mkcase.case_build(jobs[-1]).dcache, jobs[-1]["name"]


def test_stale_entries_would_change_the_last_job():
    """Entries left by the faulted job, if kept at START, change the results of the last job."""
    for jobs in _chains():
        if not mkcase.case_build(jobs[-1]).dcache:
            continue
        before = mkcase.run_case(jobs[-2])[2].units["dcache"]
        setup, initial, clean, touched, checked = mkcase.run_case(jobs[-1])
        stale = new_machine(initial.copy(), copy.deepcopy(setup.registers), mkcase.case_build(jobs[-1]))
        cache = stale.units["dcache"]

        def keep_entries(machine, cache=cache):
            cache.reset()
            cache.valid, cache.signature = list(before.valid), list(before.signature)
            cache.xi, cache.rank = list(before.xi), list(before.rank)

        cache.job_start = keep_entries
        stale.start()
        changed = any(stale.memory.chunk_bytes(address) != clean.memory.chunk_bytes(address) for address in checked)
        assert changed or stale.counters["dc_hits"] != clean.counters["dc_hits"], jobs[-1]["name"]
