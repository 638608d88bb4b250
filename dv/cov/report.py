#!/usr/bin/env python3
import argparse
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
RTL_ROOT = "rtl"


# DATA FILE
COVER_KINDS = ("user", "covergroup")


def read_points(path):
    points = defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if text.startswith("# SystemC::Coverage") or not text.strip():
                continue
            body, _, count = text.rpartition("' ")
            if not text.startswith("C '") or not count.isdigit():
                raise ValueError(f"{path}:{number}: cannot parse '{text[:80]}'")
            fields = {}
            for item in body[3:].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            kind = fields.get("t") or fields.get("page", "").split("/")[0][2:]
            if not kind or "f" not in fields:
                raise ValueError(f"{path}:{number}: point without a type or a file")
            name = os.path.normpath(fields.get("f", ""))
            if os.path.isabs(name):
                name = os.path.relpath(name)
            line = int(fields.get("l", "0"))
            comment = fields.get("o", "")
            span = fields.get("S", "") if kind == "line" else ""
            hierarchy = fields.get("h", "") if kind in COVER_KINDS else ""
            key = (kind, name, line, fields.get("n", ""), comment, span, hierarchy)
            points[key] += int(count)
    return points


def expand_span(span, line):
    lines = []
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines or [line]


# EXCLUSIONS
def read_exclusions(path):
    ranges = defaultdict(list)
    if not path or not os.path.exists(path):
        return ranges
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            words = text.split(None, 2)
            if not words or words[0].startswith("#"):
                continue
            if len(words) < 3:
                sys.exit(f"{path}:{number}: an exclusion needs a file, a line range and a reason")
            # "all" takes the whole file, for a file that holds no point by construction
            if words[1] == "all":
                ranges[os.path.normpath(words[0])].append((1, sys.maxsize))
                continue
            first, _, last = words[1].partition("-")
            if not first.isdigit() or not (last or first).isdigit():
                sys.exit(f"{path}:{number}: cannot parse the line range '{words[1]}'")
            ranges[os.path.normpath(words[0])].append((int(first), int(last or first)))
    return ranges


def whole_files(ranges):
    return {name for name, spans in ranges.items() if (1, sys.maxsize) in spans}


def excluded(ranges, name, line):
    return any(first <= line <= last for first, last in ranges.get(name, ()))


# FIGURES
def unit_of(name):
    parts = name.split(os.sep)
    if len(parts) > 2 and parts[0] == RTL_ROOT:
        return parts[1]
    return None


class Figures:
    def __init__(self, points, ranges):
        self.lines = defaultdict(lambda: defaultdict(list))  # unit -> (file, line) -> counts
        self.branches = defaultdict(dict)  # unit -> point -> count
        self.user = {}
        self.dropped = defaultdict(int)
        self.files = set()
        for key, count in points.items():
            kind, name, line, _, comment, span, hierarchy = key
            self.files.add(name)
            if kind in COVER_KINDS:
                self.user[key] = count
                continue
            unit = unit_of(name)
            if unit is None:
                continue
            if kind == "line":
                for number in expand_span(span, line):
                    if excluded(ranges, name, number):
                        self.dropped[unit] += 1
                    else:
                        self.lines[unit][(name, number)].append(count)
            # Case arms are line points in the data, and they count as branches as well
            if kind == "branch" or comment == "case":
                if excluded(ranges, name, line):
                    self.dropped[unit] += 1
                else:
                    self.branches[unit][key] = count

    def line_status(self, unit):
        # A line counts as covered only when every block that spans it has run
        return {place: min(counts) > 0 for place, counts in self.lines[unit].items()}

    def totals(self, unit):
        status = self.line_status(unit)
        branch = self.branches[unit]
        return (sum(status.values()), len(status), sum(1 for c in branch.values() if c > 0), len(branch))


STATUS_OK = re.compile(r"^(\S+: )?[0-9]+ passed, 0 failed(, [0-9]+ known issues?)?$")


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def cell(hit, total):
    if not total:
        return "-"
    return f"{percent(hit, total):5.1f}% {hit}/{total}"


# UNCOVERED AREAS
def source_line(name, number):
    try:
        with open(name, encoding="utf-8", errors="replace") as handle:
            for index, text in enumerate(handle, 1):
                if index == number:
                    return text.strip()
    except OSError:
        pass
    return ""


def uncovered_areas(figures, unit, count):
    missed = defaultdict(set)
    known = defaultdict(set)
    for (name, number), covered in figures.line_status(unit).items():
        known[name].add(number)
        if not covered:
            missed[name].add(number)
    for key, hits in figures.branches[unit].items():
        if not hits:
            missed[key[1]].add(key[2])
    areas = []
    for name, numbers in missed.items():
        run = []
        for number in sorted(numbers):
            # Lines without any point (comments, declarations) do not split an area
            gap = range(run[-1] + 1, number) if run else ()
            if run and any(other in known[name] and other not in numbers for other in gap):
                areas.append((name, run))
                run = []
            run.append(number)
        if run:
            areas.append((name, run))
    areas.sort(key=lambda area: -len(area[1]))
    return areas[:count]


# REPORT
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--exclusions")
    parser.add_argument("--status-dir")
    parser.add_argument("--own-dir")
    parser.add_argument("--detail", type=int, default=0)
    parser.add_argument("--tests", nargs="*", default=[])
    args = parser.parse_args()

    ranges = read_exclusions(args.exclusions)
    units = args.units or sorted(
        entry for entry in os.listdir(RTL_ROOT)
        if any(name.endswith(".v") for _, _, files in os.walk(os.path.join(RTL_ROOT, entry)) for name in files))
    try:
        figures = Figures(read_points(args.data), ranges) if os.path.exists(args.data) else None
    except ValueError as error:
        print(f"coverage: {error}")
        print("coverage: 0 passed, 1 failed")
        return 1
    if figures is None:
        print(f"coverage: no data file {args.data}")

    header = f"{'unit':8} {'lines':>20} {'branches':>20}  {'result':12}"
    if args.own_dir:
        header += f" {'own lines':>10} {'own branches':>13}"
    if args.status_dir:
        header += "  tests"
    print(header)
    print("-" * len(header))

    whole = whole_files(ranges)
    passed = failed = 0
    below = []
    overall = [0, 0, 0, 0]
    for unit in units:
        row = figures.totals(unit) if figures else (0, 0, 0, 0)
        overall = [a + b for a, b in zip(overall, row)]
        line_hit, line_total, branch_hit, branch_total = row
        sources = [os.path.normpath(os.path.join(folder, name))
                   for folder, _, files in os.walk(os.path.join(RTL_ROOT, unit)) for name in files if name.endswith(".v")]
        if not line_total and not branch_total and sources and all(name in whole for name in sources):
            print(f"{unit:8} {'-':>20} {'-':>20}  excluded (every file listed in {args.exclusions})")
            continue
        if not line_total:
            result = "not measured"
        elif percent(line_hit, line_total) >= TARGET and (not branch_total or percent(branch_hit, branch_total) >= TARGET):
            result = "pass"
        else:
            result = "below 90%"
        if result == "pass":
            passed += 1
        else:
            failed += 1
            below.append(unit)
        text = f"{unit:8} {cell(line_hit, line_total):>20} {cell(branch_hit, branch_total):>20}  {result:12}"
        if args.own_dir:
            own = os.path.join(args.own_dir, unit + ".dat")
            if os.path.exists(own):
                own_hit, own_total, own_bhit, own_btotal = Figures(read_points(own), ranges).totals(unit)
                text += f" {percent(own_hit, own_total):9.1f}% {percent(own_bhit, own_btotal):12.1f}%"
            else:
                text += f" {'-':>10} {'-':>13}"
        if args.status_dir:
            status = os.path.join(args.status_dir, unit, "status.txt")
            if os.path.exists(status):
                with open(status, encoding="utf-8") as handle:
                    text += "  " + handle.read().strip()
        print(text)
    if len(units) > 1:
        print("-" * len(header))
        print(f"{'overall':8} {cell(overall[0], overall[1]):>20} {cell(overall[2], overall[3]):>20}")
        if percent(overall[0], overall[1]) < TARGET or percent(overall[2], overall[3]) < TARGET:
            print("overall figure below 90%")
            failed += 1

    # Every test run that the figures need must have finished without a failure
    for test in args.tests:
        status = os.path.join(args.status_dir or ".", test, "status.txt")
        text = ""
        if os.path.exists(status):
            with open(status, encoding="utf-8") as handle:
                text = handle.read().strip()
        parts = [part.strip() for part in text.split(";") if part.strip()]
        bad = [part for part in parts if not STATUS_OK.match(part)]
        if not parts or bad:
            print(f"tests of {test}: {'; '.join(bad) if parts else 'no closing line in ' + status}")
            failed += 1

    if figures:
        dropped = sum(figures.dropped[unit] for unit in units)
        if dropped:
            print(f"\nexcluded by {args.exclusions}: {dropped} line and branch points")
        silent = [os.path.join(folder, name) for unit in units
                  for folder, _, files in os.walk(os.path.join(RTL_ROOT, unit))
                  for name in sorted(files) if name.endswith(".v")]
        silent = [name for name in silent if os.path.normpath(name) not in figures.files]
        if silent:
            print("\nRTL files without any point (not compiled by these tests, or no procedural code):")
            for name in silent:
                print(f"  {name}")
        user = sorted(figures.user.items(), key=lambda item: (item[0][1], item[0][6], item[0][2]))
        if user:
            print(f"\ncover points: {sum(1 for _, c in user if c > 0)} of {len(user)} bins hit")
            for key, count in user:
                print(f"  {count:10d}  {key[6] or key[4]}  ({key[1]}:{key[2]})")
            missed = [key for key, count in user if count == 0]
            print(f"\nbins not hit: {len(missed)}")
            for key in missed:
                print(f"  {key[6] or key[4]}  ({key[1]}:{key[2]})")
        else:
            print("\ncover points: none in the data")

        if args.detail:
            for unit in below:
                areas = uncovered_areas(figures, unit, args.detail)
                if areas:
                    print(f"\nlargest uncovered areas in {unit}:")
                for name, run in areas:
                    span = f"{run[0]}-{run[-1]}" if len(run) > 1 else f"{run[0]}"
                    print(f"  {name}:{span} ({len(run)} lines)  {source_line(name, run[0])[:60]}")

    print(f"coverage: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
