#!/usr/bin/env python3
"""Apply each mutant to a copy of the tree and run the test that should catch it."""
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import signal
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]


def load(table):
    lines = pathlib.Path(table).read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    files = subprocess.run(
        ["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT, capture_output=True, text=True, check=True
    ).stdout.split()
    for name in files:
        source = ROOT / name
        if source.is_file():
            target = dest / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)
    venv = ROOT / "build" / "venv"
    if venv.exists():
        (dest / "build").mkdir(exist_ok=True)
        os.symlink(venv, dest / "build" / "venv")


def locate(lines, number, old, reach=40):
    """The drawn line, or the nearest line holding the same text after edits moved it."""
    for offset in sorted(range(-reach, reach + 1), key=abs):
        index = number - 1 + offset
        if 0 <= index < len(lines) and old in lines[index].split("//")[0]:
            return index + 1
    return None


def run_one(row, work, timeout):
    dest = (work / row["id"]).resolve()
    copy_tree(dest)
    path = dest / row["file"]
    lines = path.read_text().splitlines()
    number = locate(lines, int(row["line"]), row["old"])
    if number is None:
        return row, "line-gone", ""
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    path.write_text("\n".join(lines) + "\n")
    lists = ["-f", "rtl/common/common.f"]
    if row["unit"] != "common":
        lists += ["-f", f"rtl/{row['unit']}/{row['unit']}.f"]
    lint = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTITOP", "-Irtl/include"] + lists,
        cwd=dest, capture_output=True, text=True,
    )
    if lint.returncode != 0:
        return row, "no-build", (lint.stdout + lint.stderr)[-400:]
    # the test runs in its own process group, so a time-out stops every simulator it started
    test = subprocess.Popen(["make", row["test"]], cwd=dest, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = test.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(test.pid, signal.SIGKILL)
        test.communicate()
        return row, "timeout", ""
    status = "killed" if test.returncode != 0 else "survived"
    return row, status, output[-300:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--units", default=str(ROOT / "dv/mutants/ci_units.txt"))
    parser.add_argument("--work", default=str(ROOT / "build/mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--all", action="store_true")
    args = parser.parse_args()

    units = set(pathlib.Path(args.units).read_text().split())
    rows = [r for r in load(args.table) if args.all or r["unit"] in units]
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status, tail in pool.map(lambda r: run_one(r, work, args.timeout), rows):
            results.append((row, status))
            print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{status}", flush=True)
            if status in ("survived", "no-build", "line-gone", "timeout") and tail:
                print("    " + tail.replace("\n", "\n    "))
    waivers = {}
    waiver_file = pathlib.Path(args.table).with_name("waivers.txt")
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, reason = line.split(None, 1)
                waivers[ident] = reason
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} waivers, at most 2 are allowed")
        sys.exit(1)
    killed = sum(1 for _, s in results if s == "killed")
    waived = [r["id"] for r, s in results if s == "survived" and r["id"] in waivers]
    for ident in waived:
        print(f"{ident} survived, waived: {waivers[ident]}")
    failed = len(results) - killed - len(waived)
    print(f"mutants waived: {len(waived)}")
    print(f"mutants: {killed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
