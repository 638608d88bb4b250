#!/usr/bin/env python3
"""Add up the reports of a bottom-up synthesis into one table for the whole block."""
import pathlib
import re
import sys

GROUPS = ("reg_to_reg", "in_to_reg", "reg_to_out", "in_to_out")


def figures(folder):
    """Cells, registers, area and worst slack of one run, or None where a report is missing."""
    results = folder / "results.rpt"
    slack = folder / "slack.rpt"
    if not results.exists() or not slack.exists():
        return None
    values = {}
    for line in results.read_text().splitlines():
        match = re.match(r"(cells|registers|area|worst slack|cpu|peak memory)\s+(-?[0-9.]+|none)", line)
        if match:
            values[match.group(1)] = match.group(2)
    for line in slack.read_text().splitlines()[1:]:
        words = line.split(None, 1)
        if len(words) == 2 and words[0] in GROUPS:
            values[words[0]] = words[1].strip()
    log = folder / "synth.log"
    estimate = "none"
    if log.exists():
        for line in log.read_text(errors="replace").splitlines():
            if "[FLOW-040]" not in line:
                continue
            met = re.search(r"met with (\d+) ps to spare", line)
            missed = re.search(r"missed by (\d+) ps", line)
            if met:
                estimate = met.group(1)
            elif missed:
                estimate = "-" + missed.group(1)
    values["estimate"] = estimate
    missing = [key for key in ("cells", "registers", "area", "worst slack") + GROUPS if key not in values]
    if missing:
        raise SystemExit(f"synth_sum: {folder}: no {', '.join(missing)}")
    return values


def number(text):
    try:
        return float(text)
    except ValueError:
        return None


def main():
    root = pathlib.Path(sys.argv[1])
    parts = sys.argv[2:]
    rows = []
    failed = []
    for part in parts:
        values = figures(root / part)
        if values is None:
            failed.append(part)
            continue
        rows.append((part, values))

    header = f"{'part':<8} {'cells':>10} {'registers':>10} {'area_um2':>12} {'worst_ps':>10} " + \
        " ".join(f"{group:>11}" for group in GROUPS) + f" {'estimate':>9} {'cpu_s':>8} {'peak_mb':>8}"
    print(header)
    total = {"cells": 0, "registers": 0, "area": 0.0}
    worst = {key: None for key in ("worst slack",) + GROUPS + ("estimate",)}
    for part, values in rows:
        print(f"{part:<8} {int(values['cells']):>10} {int(values['registers']):>10} {float(values['area']):>12.0f} "
              f"{values['worst slack']:>10} " + " ".join(f"{values[group]:>11}" for group in GROUPS) +
              f" {values['estimate']:>9} {values.get('cpu', '-'):>8} {values.get('peak memory', '-'):>8}")
        total["cells"] += int(values["cells"])
        total["registers"] += int(values["registers"])
        total["area"] += float(values["area"])
        for key in worst:
            value = number(values[key])
            if value is not None and (worst[key] is None or value < worst[key]):
                worst[key] = value
    shown = {key: ("none" if value is None else f"{value:.1f}") for key, value in worst.items()}
    print(f"{'total':<8} {total['cells']:>10} {total['registers']:>10} {total['area']:>12.0f} "
          f"{shown['worst slack']:>10} " + " ".join(f"{shown[group]:>11}" for group in GROUPS) + f" {shown['estimate']:>9}")
    for part in failed:
        print(f"{part}: no results")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
