#!/usr/bin/env python3
"""Table of the unit layouts from the flow's reports, as reStructuredText."""

import argparse
import pathlib
import re
import sys

LAYOUT_LINE = re.compile(
    r"^(?:slack (?P<corner>\S+) (?P<check>setup|hold) (?P<slack>-?[0-9.eE+]+) tns (?P<tns>-?[0-9.eE+]+)"
    r"|(?P<key>cells|macros|area|utilization|unrouted|unconstrained_inputs|unconstrained_outputs"
    r"|unconstrained_endpoints) (?P<value>-?[0-9.]+))$"
)
DRC_LINE = re.compile(r"^\s*(violation type:|srcs:|bbox =|congestion information:|$)")
CORNERS = ("WC", "BC")
GAPS = {
    "unconstrained_inputs": "inputs without a minimum or maximum delay",
    "unconstrained_outputs": "outputs without a minimum or maximum delay",
    "unconstrained_endpoints": "unconstrained endpoints",
}
HEADER = (
    "Unit",
    "Cells",
    "Macros",
    "Area (um2)",
    "Utilization (%)",
    "Setup WC (ps)",
    "Hold WC (ps)",
    "Setup BC (ps)",
    "Hold BC (ps)",
    "Unrouted nets",
    "Unconstrained ports and endpoints",
    "DRC violations",
    "Equivalence",
    "Target",
)


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def layout_figures(path):
    figures = {}
    for line in read(path):
        match = LAYOUT_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line '{line}'")
        if match["corner"]:
            figures[(match["corner"], match["check"])] = float(match["slack"])
        else:
            figures[match["key"]] = float(match["value"])
    needed = [(corner, check) for corner in CORNERS for check in ("setup", "hold")]
    needed += ["cells", "macros", "area", "utilization", "unrouted"] + list(GAPS)
    for key in needed:
        if key not in figures:
            raise ReportError(f"{path}: no figure for {key}")
    return figures


def drc_count(path):
    count = 0
    for line in read(path):
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}: unparsed line '{line}'")
        if line.strip().startswith("violation type:"):
            count += 1
    return count


def equivalence(path):
    lines = read(path)
    if len(lines) != 1 or not lines[0].strip().isdigit():
        raise ReportError(f"{path}: unparsed exit code")
    code = int(lines[0])
    if code == 0:
        return "proved", None
    if code == 1:
        return "not equivalent", "not equivalent"
    if code == 2:
        return "undecided", "proof undecided"
    raise ReportError(f"{path}: proof did not run (exit code {code})")


def unit_row(root, unit, top):
    base = root / unit / "flow" / "reports" / "asap7" / top / "base"
    figures = layout_figures(base / "6_layout.rpt")
    drc = drc_count(base / "5_route_drc.rpt")
    result, proof_failure = equivalence(root / unit / "equiv.rc")
    failures = [proof_failure] if proof_failure else []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if figures[(corner, check)] < 0:
                failures.append(f"{check} at {corner}")
    if figures["unrouted"] > 0:
        failures.append("unrouted nets")
    for key, text in GAPS.items():
        if figures[key] > 0:
            failures.append(f"{int(figures[key])} {text}")
    if drc > 0:
        failures.append("DRC violations")
    row = [
        f"``{top}``",
        f"{int(figures['cells']):,}",
        f"{int(figures['macros'])}",
        f"{figures['area']:,.0f}",
        f"{figures['utilization']:.1f}",
    ]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            row.append(f"{figures[(corner, check)]:+.0f}")
    gaps = sum(int(figures[key]) for key in GAPS)
    row += [f"{int(figures['unrouted'])}", f"{gaps}", f"{drc}", result, f"``make pnr-{unit}``"]
    return row, failures


def table(rows):
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [HEADER] + rows:
        lines.append(f"   * - {row[0]}")
        lines += [f"     - {cell}" for cell in row[1:]]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("root", type=pathlib.Path)
    parser.add_argument("units", nargs="+", help="UNIT=TOP, one per layout")
    args = parser.parse_args()

    rows = []
    errors = []
    for word in args.units:
        unit, _, top = word.partition("=")
        try:
            row, failures = unit_row(args.root, unit, top or f"bw_{unit}")
        except ReportError as error:
            errors.append(f"{unit}: {error}")
            row = [f"``{top}``"] + ["not run"] * (len(HEADER) - 2) + [f"``make pnr-{unit}``"]
            failures = []
        rows.append(row)
        errors += [f"{unit}: {failure}" for failure in failures]

    print(table(rows))
    for error in errors:
        print(f"FAIL {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
