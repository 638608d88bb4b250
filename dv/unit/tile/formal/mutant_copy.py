#!/usr/bin/env python3
"""Write a copy of a mutant's file with the mutant applied and its module renamed to <module>_mut."""
import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from run import load, locate  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("out")
    args = parser.parse_args()
    row = next(r for r in load(ROOT / "dv/mutants/mutants.tsv") if r["id"] == args.mutant)
    source = ROOT / row["file"]
    lines = source.read_text().splitlines()
    number = locate(lines, int(row["line"]), row["old"])
    if number is None:
        sys.exit(f"{args.mutant}: line gone")
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    text, count = re.subn(rf"^module {source.stem}\b", f"module {source.stem}_mut", "\n".join(lines) + "\n",
                          flags=re.M)
    if count != 1:
        sys.exit(f"{args.mutant}: module {source.stem} not found once")
    pathlib.Path(args.out).write_text(text)


if __name__ == "__main__":
    main()
