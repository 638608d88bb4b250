#!/usr/bin/env python3
"""Draw mutant lines from the RTL with shuf and pick each one's fault from a fixed operator list."""
import argparse
import pathlib
import re
import subprocess

OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("ge-gt", r">=", ">"),
    ("plus-minus", r"(?<=[\w\)\]]) \+ (?=[\w\(])", " - "),
    ("minus-plus", r"(?<=[\w\)\]]) - (?=[\w\(])", " + "),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?=[\w\(])", ""),
    ("inv-drop", r"~(?=[\w\(])", ""),
    ("band-bor", r"(?<=[\w\)\]]) & (?=[\w\(~])", " | "),
    ("bor-band", r"(?<=[\w\)\]]) \| (?=[\w\(~])", " & "),
]
CONTROL = re.compile(r"valid|ready|state|count|ptr|tag|busy|idle|abort|fault|seq|last|grant|age|credit|head|tail")


def candidates(units):
    rows = []
    for unit in units:
        for path in sorted(pathlib.Path("rtl", unit).glob("*.v")):
            if path.stem.endswith(("_rom", "_prog")):
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.split("//")[0]
                if re.match(r"\s*(localparam|parameter|input|output|wire|reg|`|module|endmodule|for\s*\()", code):
                    continue
                for name, pattern, _ in OPERATORS:
                    if re.search(pattern, code):
                        kind = "control" if CONTROL.search(code) else "data"
                        rows.append((unit, str(path), number, kind))
                        break
    return rows


def shuffled(lines, seed):
    proc = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed})"],
        input="\n".join(lines).encode(),
        capture_output=True,
        check=True,
    )
    return proc.stdout.decode().splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--seed", default="blackwater")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    taken = {(r.split("\t")[1], r.split("\t")[2]) for r in existing[1:]}
    next_id = max((int(r.split("\t")[0][1:]) for r in existing[1:] if r.strip()), default=0) + 1
    rows = [r for r in candidates(args.units) if (r[1], str(r[2])) not in taken]
    keyed = ["\t".join(map(str, r)) for r in rows]
    picked = {"control": [], "data": []}
    for line in shuffled(keyed, args.seed):
        unit, path, number, kind = line.split("\t")
        if len(picked[kind]) < getattr(args, kind):
            picked[kind].append((unit, path, int(number)))

    out = existing or ["id\tfile\tline\tunit\toperator\told\tnew\ttest"]
    for unit, path, number in picked["control"] + picked["data"]:
        text = pathlib.Path(path).read_text().splitlines()[number - 1]
        code = text.split("//")[0].strip()
        for name, pattern, repl in OPERATORS:
            if re.search(pattern, code):
                new = re.sub(pattern, repl, code, count=1)
                break
        out.append(f"M{next_id:02d}\t{path}\t{number}\t{unit}\t{name}\t{code}\t{new}\ttest-{unit}")
        next_id += 1
    table.write_text("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
