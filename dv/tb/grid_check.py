#!/usr/bin/env python3
import glob
import json
import os
import sys

REQUIRED = {
    "views": {2, 3, 4},
    "channels": {32, 64, 128, 256},
    "hyps": {16, 64, 128, 256},
    "window": {1, 2, 3},
    "tile": {4, 8, 16, 32},
    "sig_k": {8, 16, 24, 32},
    "sh_degree": {0, 1, 2, 3},
}

# Register values that a case leaves unset, as the case generator programs them
DEFAULTS = {"window": 1, "sig_k": 16, "tau_f": 0.2, "tau_d": 0.1}
PARAM_DEFAULTS = {"BETA_X": 4.0, "BETA_F": 2.0, "BETA_D": 1.0}

# A value counts only in a build that uses it: the window and signature length need the depth
# cache, the thresholds and bandwidths the sparsification.
NEEDS = {"window": "dcache", "sig_k": "dcache", "tau_f": "saes", "tau_d": "saes",
         "BETA_X": "saes", "BETA_F": "saes", "BETA_D": "saes"}


def built(case, option):
    return case.get("build", {}).get(option, True) is not False


def value(case, key):
    if key in PARAM_DEFAULTS:
        return case.get("params", {}).get(key, PARAM_DEFAULTS[key])
    return case.get(key, DEFAULTS.get(key))


def settings(cases, key):
    return {value(case, key) for case in cases if key not in NEEDS or built(case, NEEDS[key])}


def main(folder):
    cases = []
    for path in sorted(glob.glob(os.path.join(folder, "*.json"))):
        with open(path) as handle:
            case = json.load(handle)
        if case.get("program") == "encoder" and "write_error" not in case:
            cases.append(case)
    problems = []
    for key, wanted in REQUIRED.items():
        missing = wanted - settings(cases, key)
        if missing:
            problems.append(f"{key}: no case with {sorted(missing)}")

    sizes = {(case["width"], case["height"]) for case in cases}
    if (32, 32) not in sizes or (256, 256) not in sizes:
        problems.append("map sizes: 32x32 and 256x256 must both appear")
    if not any(w != h for w, h in sizes):
        problems.append("map sizes: no non-square map")
    if not any(case["width"] % case["tile"] or case["height"] % case["tile"] for case in cases):
        problems.append("map sizes: none that is not a multiple of T")
    for key in ("tau_f", "tau_d", "BETA_X", "BETA_F", "BETA_D"):
        if len(settings(cases, key)) < 3:
            problems.append(f"{key}: fewer than three settings")

    minimal = [case for case in cases if not built(case, "saes")]
    if {case["sh_degree"] for case in minimal} != {0, 1}:
        problems.append("minimal build: SH degrees 0 and 1 must both run")

    for problem in problems:
        print(f"grid: {problem}")
    print(f"grid-check: {len(cases)} encoder cases, {len(problems)} gaps")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else "dv/tests/cases"))
