#!/usr/bin/env python3
"""Apply each mutant to a copy of the tree and run the test that should catch it."""
import argparse
import concurrent.futures
import os
import pathlib
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]

# A run of a unit test that fails prints "<run> failed, see <log>" (runs listed as known issues carry
# the word "known"), or a summary of its own with failed checks. Either makes the whole test fail.
FAILED_RUN = re.compile(r"\bfailed( in the simulator)?, see \S+")
FAILED_SUMMARY = re.compile(r"^\S+: \d+ passed, [1-9]\d* failed")

# Units whose tests ran longest in earlier runs go first, so that they do not finish last.
SLOW_FIRST = ("dma", "tile", "ggu", "smp", "dcache", "wr", "cmd", "mx", "vec")


def load(table):
    lines = pathlib.Path(table).read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def copy_tree(dest, base, unit):
    # the base folder is the unit's own, whichever of its tests the row runs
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

    # The unit's folder from the regression keeps its times, so make rebuilds only what depends on
    # the mutated file, which is written after it. Reference vectors and unchanged objects stay.
    if base is not None and (base / unit).is_dir():
        shutil.copytree(base / unit, dest / "build" / unit, symlinks=True)


def locate(lines, number, old, reach=40):
    """The drawn line, or the nearest line holding the same text after edits moved it."""
    for offset in sorted(range(-reach, reach + 1), key=abs):
        index = number - 1 + offset
        if 0 <= index < len(lines) and old in lines[index].split("//")[0]:
            return index + 1
    return None


def first_failure(line):
    if "known" in line:
        return False
    return bool(FAILED_RUN.search(line) or FAILED_SUMMARY.search(line))


def group_cpu(group):
    """CPU seconds of the live processes of a process group and of the children they have reaped."""
    total = 0
    tick = os.sysconf("SC_CLK_TCK")
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            text = pathlib.Path("/proc", entry, "stat").read_text()
        except OSError:
            continue
        # the command name may hold spaces, so the fields are counted from its closing parenthesis
        fields = text[text.rindex(")") + 2:].split()
        if int(fields[2]) == group:
            total += sum(int(value) for value in fields[11:15])
    return total / tick


def run_test(command, cwd, timeout, stop_early):
    """Run the test in its own process group. Returns (status, tail of the output, CPU seconds)."""
    test = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    lines = queue.Queue()

    def reader():
        for line in test.stdout:
            lines.put(line.rstrip("\n"))
        lines.put(None)

    threading.Thread(target=reader, daemon=True).start()
    deadline = time.monotonic() + timeout
    output = []
    status = None
    while status is None:
        try:
            line = lines.get(timeout=max(0.0, deadline - time.monotonic()))
        except queue.Empty:
            status = "timeout"
            break
        if line is None:
            break
        output.append(line)
        if stop_early and first_failure(line):
            status = "killed"

    if status:
        # the whole group goes, so no simulator outlives a stopped test
        cpu = group_cpu(test.pid)
        try:
            os.killpg(test.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        test.wait()
        return status, ("" if status == "timeout" else output[-1]), cpu
    # wait4 gives the CPU time of make and of every process it waited for
    _, code, usage = os.wait4(test.pid, 0)
    test.returncode = os.waitstatus_to_exitcode(code)
    cpu = usage.ru_utime + usage.ru_stime
    return ("killed" if test.returncode != 0 else "survived"), "\n".join(output)[-300:], cpu


def run_one(row, work, timeout, base, stop_early, waived):
    started = time.monotonic()
    dest = (work / row["id"]).resolve()
    copy_tree(dest, base, row["unit"])
    path = dest / row["file"]
    lines = path.read_text().splitlines()
    number = locate(lines, int(row["line"]), row["old"])
    if number is None:
        return row, "line-gone", "", time.monotonic() - started, 0.0
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    path.write_text("\n".join(lines) + "\n")
    lists = ["-f", "rtl/common/common.f"]
    if row["unit"] != "common":
        lists += ["-f", f"rtl/{row['unit']}/{row['unit']}.f"]
    # A mutated copy that does not build is no kill. Slang reads the unit in about a second, where a
    # Verilator lint of it elaborates every default instance (32 Gaussian pipelines) for minutes.
    lint = subprocess.run(
        ["slang", "-q", "--std", "1364-2005", "-Irtl/include"] + lists,
        cwd=dest, capture_output=True, text=True,
    )
    if lint.returncode != 0:
        return row, "no-build", (lint.stdout + lint.stderr)[-400:], time.monotonic() - started, 0.0
    # A waived row passes whether its test kills it or not, so only its line and its build are checked.
    if waived:
        return row, "waived", "", time.monotonic() - started, 0.0
    status, tail, cpu = run_test(["make", row["test"]], dest, timeout, stop_early)
    return row, status, tail, time.monotonic() - started, cpu


def read_ids(path):
    """First words of the non-comment lines of a file, with the rest of each line."""
    entries = {}
    if path and pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                words = line.split(None, 1)
                entries[words[0]] = words[1] if len(words) > 1 else ""
    return entries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--units", default=str(ROOT / "dv/mutants/ci_units.txt"))
    parser.add_argument("--work", default=str(ROOT / "build/mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--all", action="store_true")
    parser.add_argument("--proved", help="list of rows proved equivalent by make mutants-proof")
    parser.add_argument("--base", default=str(ROOT / "build"),
                        help="build folder of the regression, whose unit folders each copy starts from")
    parser.add_argument("--full", action="store_true", help="run every test to its end, not to its first failure")
    parser.add_argument("ids", nargs="*", help="only these rows")
    args = parser.parse_args()

    units = set(pathlib.Path(args.units).read_text().split())
    rows = [r for r in load(args.table) if args.all or r["unit"] in units]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    proved = read_ids(args.proved)
    waivers = read_ids(pathlib.Path(args.table).with_name("waivers.txt"))
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} waivers, at most 2 are allowed")
        sys.exit(1)
    base = pathlib.Path(args.base).resolve() if args.base else None
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)

    results = []
    for row in rows:
        if row["id"] in proved:
            results.append((row, "proved"))
            print(f"{row['id']}\t{row['unit']}\t{row['test']}\tproved equivalent", flush=True)
    pending = [r for r in rows if r["id"] not in proved]
    order = {unit: rank for rank, unit in enumerate(SLOW_FIRST)}
    pending.sort(key=lambda r: order.get(r["unit"], len(order)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, r, work, args.timeout, base, not args.full, r["id"] in waivers and not args.full)
                   for r in pending]
        for future in concurrent.futures.as_completed(futures):
            row, status, tail, seconds, cpu = future.result()
            results.append((row, status))
            print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{status}\t{seconds:.0f} s\t{cpu:.0f} s CPU", flush=True)
            if status in ("survived", "no-build", "line-gone", "killed") and tail:
                print("    " + tail.replace("\n", "\n    "))

    killed = sum(1 for _, s in results if s == "killed")
    shown = sum(1 for _, s in results if s == "proved")
    waived = [r["id"] for r, s in results if s in ("survived", "waived") and r["id"] in waivers]
    for ident in waived:
        print(f"{ident} waived: {waivers[ident]}")
    failed = len(results) - killed - shown - len(waived)
    print(f"mutants killed: {killed}, proved equivalent: {shown}, waived: {len(waived)}")
    print(f"mutants: {killed + shown} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
