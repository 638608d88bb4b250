#!/usr/bin/env python3
"""Table of the unit layouts from the flow's reports, as reStructuredText."""

import argparse
import pathlib
import re
import sys

LAYOUT_LINE = re.compile(
    r"^(?:slack (?P<corner>\S+) (?P<check>setup|hold) (?P<slack>-?[0-9.eE+]+) tns (?P<tns>-?[0-9.eE+]+)"
    r"|clock (?P<clock>\S+) period (?P<period>[0-9.]+)"
    r"|(?P<key>cells|macros|area|utilization|unrouted|unconstrained_inputs|unconstrained_outputs"
    r"|unconstrained_endpoints|exceptions|antennas) (?P<value>-?[0-9.]+))$"
)
DRC_LINE = re.compile(r"^\s*(violation type:|srcs:|bbox =|congestion information:|$)")
CORNERS = ("WC", "BC")

# One clock of 384 MHz for the whole block
CLOCK_PERIOD_PS = 2604.0

# The timer gives a slack of about 1e30 where no path of that check is timed at all.
NO_PATH_SLACK = 1e29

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
    "Antenna violations",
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
    figures = {"clocks": {}, "negative": set()}
    for line in read(path):
        match = LAYOUT_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line '{line}'")
        if match["corner"]:
            key = (match["corner"], match["check"])
            figures[key] = float(match["slack"])
            # A slack printed as -0.000 is still negative.
            if match["slack"].startswith("-"):
                figures["negative"].add(key)
        elif match["clock"]:
            figures["clocks"][match["clock"]] = float(match["period"])
        else:
            figures[match["key"]] = float(match["value"])
    needed = [(corner, check) for corner in CORNERS for check in ("setup", "hold")]
    needed += ["cells", "macros", "area", "utilization", "unrouted", "exceptions", "antennas"]
    needed += list(GAPS)
    for key in needed:
        if key not in figures:
            raise ReportError(f"{path}: no figure for {key}")
    if not figures["clocks"]:
        raise ReportError(f"{path}: no clock")
    return figures


def check_order(earlier, later):
    """A report older than its input belongs to an earlier run."""
    for path in (earlier, later):
        if not path.is_file():
            raise ReportError(f"missing file {path}")
    if later.stat().st_mtime < earlier.stat().st_mtime:
        raise ReportError(f"{later} is older than {earlier}, so it is left from an earlier run")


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
    netlist = root / unit / "synth" / f"{top}.v"
    routed = root / unit / "flow" / "results" / "asap7" / top / "base" / "6_final.v"
    # The logs are rewritten from their start by each run, so a synthesis that failed leaves its log
    # newer than the layout log of the run before.
    for earlier, later in [
        (root / unit / "synth" / "synth.log", root / unit / "flow.log"),
        (root / unit / "flow.log", root / unit / "equiv.rc"),
        (netlist, base / "5_route_drc.rpt"),
        (netlist, routed),
        (routed, base / "6_layout.rpt"),
        (routed, root / unit / "equiv.rc"),
    ]:
        check_order(earlier, later)
    figures = layout_figures(base / "6_layout.rpt")
    drc = drc_count(base / "5_route_drc.rpt")
    result, proof_failure = equivalence(root / unit / "equiv.rc")
    failures = [proof_failure] if proof_failure else []
    for key, slack in figures.items():
        if not isinstance(key, tuple):
            continue
        corner, check = key
        if slack < 0 or key in figures["negative"]:
            failures.append(f"{check} at {corner}")
        elif slack >= NO_PATH_SLACK:
            failures.append(f"no {check} path timed at {corner}")
    for clock, period in figures["clocks"].items():
        if period != CLOCK_PERIOD_PS:
            failures.append(f"clock {clock} at {period:g} ps, not {CLOCK_PERIOD_PS:g}")
    # The constraints declare no exception, so one found in the layout was added on the way.
    if figures["exceptions"] > 0:
        failures.append(f"{int(figures['exceptions'])} timing exceptions")
    if figures["unrouted"] > 0:
        failures.append("unrouted nets")
    for key, text in GAPS.items():
        if figures[key] > 0:
            failures.append(f"{int(figures[key])} {text}")
    if drc > 0:
        failures.append("DRC violations")
    if figures["antennas"] > 0:
        failures.append("antenna violations")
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
    row += [
        f"{int(figures['unrouted'])}",
        f"{gaps}",
        f"{drc}",
        f"{int(figures['antennas'])}",
        result,
        f"``make pnr-{unit}``",
    ]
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
