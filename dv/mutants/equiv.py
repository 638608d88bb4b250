#!/usr/bin/env python3
"""Prove a mutant equivalent: Yosys equivalence of one module with and without the mutated line."""
import argparse
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from run import load, locate  # noqa: E402


def localparams(include_dir):
    """Integer localparams of the include files, for parameter values given by name."""
    values = {}
    for path in sorted(pathlib.Path(include_dir).glob("*.vh")):
        for line in path.read_text().splitlines():
            match = re.match(r"\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", line.split("//")[0])
            if not match:
                continue
            try:
                values[match.group(1)] = int(eval(match.group(2), {"__builtins__": {}}, values))
            except (NameError, SyntaxError, TypeError):
                pass
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("module")
    parser.add_argument("params", nargs="*", help="NAME=VALUE, VALUE a number or an include localparam")
    args = parser.parse_args()

    row = next(r for r in load(ROOT / "dv/mutants/mutants.tsv") if r["id"] == args.mutant)
    source = ROOT / row["file"]
    lines = source.read_text().splitlines()
    number = locate(lines, int(row["line"]), row["old"])
    if number is None:
        print(f"{args.mutant}: line gone")
        return 1
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    mutated = "\n".join(lines).replace(f"module {args.module}", f"module {args.module}_mutant", 1)

    known = localparams(ROOT / "rtl/include")
    sets = []
    for item in args.params:
        name, value = item.split("=", 1)
        sets.append((name, known[value] if value in known else int(value)))

    with tempfile.TemporaryDirectory() as work:
        copy = pathlib.Path(work) / "mutant.v"
        copy.write_text(mutated + "\n")
        steps = [f"read_verilog -Irtl/include {row['file']}"]
        steps += [f"chparam -set {n} {v} {args.module}" for n, v in sets]
        steps += [f"rename {args.module} gold", f"read_verilog -Irtl/include {copy}"]
        steps += [f"chparam -set {n} {v} {args.module}_mutant" for n, v in sets]
        steps += [f"rename {args.module}_mutant gate", "proc", "async2sync", "opt_clean",
                  "equiv_make gold gate equiv", "hierarchy -top equiv", "equiv_simple",
                  "equiv_status -assert"]
        result = subprocess.run(["yosys", "-q", "-p", "; ".join(steps)], cwd=ROOT,
                                capture_output=True, text=True)
    errors = [l for l in result.stdout.splitlines() + result.stderr.splitlines() if "ERROR" in l]
    print("\n".join(errors))
    print(f"{args.mutant}: {'equivalent' if result.returncode == 0 else 'not shown equivalent'}")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
