#!/usr/bin/env python3
import os
import subprocess
import sys
import tempfile

REPORT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "report.py")


def point(name, line, kind, comment, count, hierarchy="tb.dut"):
    fields = [("f", name), ("l", str(line)), ("n", "1"), ("t", kind), ("page", f"v_{kind}/unit"),
              ("o", comment), ("S", str(line)), ("h", hierarchy)]
    body = "\x01".join(f"{key}\x02{value}" for key, value in fields)
    return f"C '\x01{body}' {count}\n"


def data_file(folder, lines_hit, lines_total, branches_hit, branches_total, extra=""):
    path = os.path.join(folder, "all.dat")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for number in range(lines_total):
            handle.write(point("rtl/unit/unit.v", number + 1, "line", "block", 1 if number < lines_hit else 0))
        for number in range(branches_total):
            handle.write(point("rtl/unit/unit.v", number + 1, "branch", "if", 1 if number < branches_hit else 0))
        handle.write(extra)
    return path


def status(folder, text):
    os.makedirs(os.path.join(folder, "dat", "unit"), exist_ok=True)
    with open(os.path.join(folder, "dat", "unit", "status.txt"), "w", encoding="utf-8") as handle:
        handle.write(text + "\n")


def run(folder, data):
    result = subprocess.run([sys.executable, REPORT, data, "--units", "unit", "--status-dir",
                             os.path.join(folder, "dat"), "--tests", "unit"],
                            cwd=folder, capture_output=True, text=True, check=False)
    return result.returncode, result.stdout


# CASES
# Each case gives the report one flaw, so it must fail on that flaw alone.
def case_full(folder):
    status(folder, "unit: 3 passed, 0 failed")
    return run(folder, data_file(folder, 10, 10, 10, 10)), 0


def case_at_target(folder):
    status(folder, "unit: 3 passed, 0 failed, 1 known issue")
    return run(folder, data_file(folder, 9, 10, 9, 10)), 0


def case_lines_below(folder):
    status(folder, "unit: 3 passed, 0 failed")
    return run(folder, data_file(folder, 89, 100, 10, 10)), 1


def case_branches_below(folder):
    status(folder, "unit: 3 passed, 0 failed")
    return run(folder, data_file(folder, 10, 10, 89, 100)), 1


def case_unparsed(folder):
    status(folder, "unit: 3 passed, 0 failed")
    return run(folder, data_file(folder, 10, 10, 10, 10, "C 'broken\n")), 1


def case_no_data(folder):
    status(folder, "unit: 3 passed, 0 failed")
    return run(folder, os.path.join(folder, "missing.dat")), 1


def case_test_failed(folder):
    status(folder, "unit: 2 passed, 1 failed")
    return run(folder, data_file(folder, 10, 10, 10, 10)), 1


def case_test_unfinished(folder):
    status(folder, "test-unit did not finish")
    return run(folder, data_file(folder, 10, 10, 10, 10)), 1


def case_no_status(folder):
    return run(folder, data_file(folder, 10, 10, 10, 10)), 1


CASES = [case_full, case_at_target, case_lines_below, case_branches_below, case_unparsed, case_no_data,
         case_test_failed, case_test_unfinished, case_no_status]


def main():
    passed = failed = 0
    for case in CASES:
        with tempfile.TemporaryDirectory() as folder:
            os.makedirs(os.path.join(folder, "rtl", "unit"))
            with open(os.path.join(folder, "rtl", "unit", "unit.v"), "w", encoding="utf-8") as handle:
                handle.write("module unit;\nendmodule\n")
            (code, output), expected = case(folder)
        if code == expected:
            passed += 1
        else:
            failed += 1
            print(f"{case.__name__}: exit {code}, expected {expected}")
            print(output)
    print(f"coverage-report checks: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
