#!/usr/bin/env python3
import argparse
import gzip
import random
import re
import sys

# LIBERTY READER


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return text.replace("\\\n", " ")


TOKEN = re.compile(r'"(?:[^"\\]|\\.)*"|[{}();:,]|[^\s{}();:,"]+')


class Group:
    def __init__(self, kind, args):
        self.kind = kind
        self.args = args
        self.attrs = {}
        self.groups = []

    def children(self, kind):
        return [group for group in self.groups if group.kind == kind]


def parse(text):
    tokens = TOKEN.findall(text)
    root = Group("root", [])
    stack = [root]
    position = 0
    while position < len(tokens):
        token = tokens[position]
        if token == "}":
            stack.pop()
            position += 1
            continue
        name = token
        following = tokens[position + 1] if position + 1 < len(tokens) else ""
        if following == ":":
            value = tokens[position + 2]
            stack[-1].attrs[name] = value.strip('"')
            position += 3
            if position < len(tokens) and tokens[position] == ";":
                position += 1
            continue
        if following == "(":
            end = tokens.index(")", position + 2)
            args = [arg.strip('"') for arg in tokens[position + 2:end] if arg != ","]
            position = end + 1
            if position < len(tokens) and tokens[position] == "{":
                group = Group(name, args)
                stack[-1].groups.append(group)
                stack.append(group)
                position += 1
            elif position < len(tokens) and tokens[position] == ";":
                position += 1
            continue
        position += 1
    return root


# BOOLEAN FUNCTIONS
# Liberty writes ! or a trailing ' for not, * or & or a space for and, + or | for or, ^ for xor.

FUNC_TOKEN = re.compile(r"[A-Za-z_][A-Za-z0-9_\[\]]*|[01]|[!'*&+|^()]")


def to_verilog(function):
    tokens = FUNC_TOKEN.findall(function)
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else None

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    def parse_or():
        terms = [parse_xor()]
        while peek() in ("+", "|"):
            take()
            terms.append(parse_xor())
        return terms[0] if len(terms) == 1 else "(" + " | ".join(terms) + ")"

    def parse_xor():
        terms = [parse_and()]
        while peek() == "^":
            take()
            terms.append(parse_and())
        return terms[0] if len(terms) == 1 else "(" + " ^ ".join(terms) + ")"

    def parse_and():
        terms = [parse_unary()]
        while peek() is not None and peek() not in ("+", "|", "^", ")"):
            if peek() in ("*", "&"):
                take()
            terms.append(parse_unary())
        return terms[0] if len(terms) == 1 else "(" + " & ".join(terms) + ")"

    def parse_unary():
        if peek() == "!":
            take()
            return "~" + parse_unary()
        token = take()
        if token == "(":
            value = parse_or()
            if take() != ")":
                raise ValueError(f"unbalanced function {function!r}")
        elif token in ("0", "1"):
            value = "1'b" + token
        else:
            value = token
        while peek() == "'":
            take()
            value = "~" + value
        return value

    result = parse_or()
    if peek() is not None:
        raise ValueError(f"unparsed rest of function {function!r}")
    return result


# MODEL WRITER


def cell_model(cell, suffix):
    name = cell.args[0]
    pins = [pin for pin in cell.children("pin") if pin.attrs.get("direction") in ("input", "output")]
    inputs = [pin.args[0] for pin in pins if pin.attrs["direction"] == "input"]
    outputs = [pin for pin in pins if pin.attrs["direction"] == "output"]
    if cell.children("statetable"):
        return None, f"{name}: state table, no model written"

    lines = [f"module {name}{suffix} ({', '.join(pin.args[0] for pin in pins)});"]
    for pin in inputs:
        lines.append(f"  input {pin};")
    for pin in outputs:
        lines.append(f"  output {pin.args[0]};")

    for ff in cell.children("ff"):
        state, state_n = ff.args[:2]
        clock = ff.attrs["clocked_on"]
        edge = "negedge" if clock.startswith("!") else "posedge"
        clock = clock.lstrip("!")
        clear = ff.attrs.get("clear")
        preset = ff.attrs.get("preset")
        both = {"L": "1'b0", "H": "1'b1"}.get(ff.attrs.get("clear_preset_var1", "X"), "1'bx")
        lines.append(f"  reg {state};")
        lines.append(f"  wire {state_n} = ~{state};")
        events = [f"{edge} {clock}"]
        if clear:
            lines.append(f"  wire clear_on = {to_verilog(clear)};")
            events.append("posedge clear_on")
        if preset:
            lines.append(f"  wire preset_on = {to_verilog(preset)};")
            events.append("posedge preset_on")
        lines.append(f"  always @({' or '.join(events)})")
        body = []
        if clear and preset:
            body.append(f"if (clear_on === 1'b1 && preset_on === 1'b1) {state} <= {both};")
        if clear:
            body.append(f"if (clear_on === 1'b1) {state} <= 1'b0;")
        if preset:
            body.append(f"if (preset_on === 1'b1) {state} <= 1'b1;")
        # A clear or preset that is unknown leaves the state unknown, as in the kit's primitives.
        pending = " || ".join(f"{signal} !== 1'b0" for signal, used in
                              (("clear_on", clear), ("preset_on", preset)) if used)
        if pending:
            body.append(f"if ({pending}) {state} <= 1'bx;")
        body.append(f"{state} <= {to_verilog(ff.attrs['next_state'])};")
        lines.append("    " + "\n    else ".join(body))
        # When one of clear and preset is released while the other is still on, the other takes
        # over at once, with no clock edge.
        if clear and preset:
            lines.append("  always @(negedge clear_on or negedge preset_on)")
            lines.append(f"    if (clear_on === 1'b1 && preset_on === 1'b0) {state} <= 1'b0;")
            lines.append(f"    else if (preset_on === 1'b1 && clear_on === 1'b0) {state} <= 1'b1;")

    for latch in cell.children("latch"):
        state, state_n = latch.args[:2]
        enable = to_verilog(latch.attrs["enable"])
        lines.append(f"  reg {state};")
        lines.append(f"  wire {state_n} = ~{state};")
        lines.append(f"  wire latch_open = {enable};")
        data = to_verilog(latch.attrs["data_in"])
        lines.append("  always @*")
        lines.append(f"    if (latch_open === 1'b1) {state} = {data};")
        lines.append(f"    else if (latch_open !== 1'b0) {state} = ({state} === {data}) ? {state} : 1'bx;")

    for pin in outputs:
        function = pin.attrs.get("function")
        if function is None:
            return None, f"{name}: output {pin.args[0]} has no function, no model written"
        lines.append(f"  assign {pin.args[0]} = {to_verilog(function)};")
    lines.append("endmodule")
    return "\n".join(lines), None


# CHECK TESTBENCH


def check_bench(cells, suffix, seed):
    generator = random.Random(seed)
    lines = ["`timescale 1ns / 1ps", "module tb_cell_models;", "  integer errors = 0;",
             "  integer compared = 0;"]
    body = []
    for index, cell in enumerate(cells):
        name = cell.args[0]
        pins = [pin for pin in cell.children("pin") if pin.attrs.get("direction") in ("input", "output")]
        inputs = [pin.args[0] for pin in pins if pin.attrs["direction"] == "input"]
        outputs = [pin.args[0] for pin in pins if pin.attrs["direction"] == "output"]
        if not outputs:
            continue
        prefix = f"c{index}"
        width = max(len(inputs), 1)
        lines.append(f"  reg [{width - 1}:0] {prefix}_in;")
        lines.append(f"  wire [{len(outputs) - 1}:0] {prefix}_kit, {prefix}_lean;")
        ports_kit = ", ".join([f".{pin}({prefix}_in[{bit}])" for bit, pin in enumerate(inputs)] +
                              [f".{pin}({prefix}_kit[{bit}])" for bit, pin in enumerate(outputs)])
        ports_lean = ports_kit.replace(f"{prefix}_kit[", f"{prefix}_lean[")
        lines.append(f"  {name} {prefix}_kit_cell ({ports_kit});")
        lines.append(f"  {name}{suffix} {prefix}_lean_cell ({ports_lean});")
        sequential = cell.children("ff") or cell.children("latch")
        if sequential:
            # Every input in a random walk of 0 and 1, the values of real use, compared from the
            # step at which the kit's model has left its unknown start.
            body.append(f"    // {name}")
            body.append(f"    {prefix}_in = {width}'b{'0' * width};")
            body.append("    seen = 0;")
            for _ in range(400):
                step = "".join(generator.choice("01") for _ in range(width))
                body.append(f"    #1 {prefix}_in = {width}'b{step};")
                body.append(f"    #1 if (!$isunknown({prefix}_kit)) begin")
                body.append("      compared = compared + 1;")
                body.append("      seen = seen + 1;")
                body.append(f"      if ({prefix}_kit !== {prefix}_lean) begin")
                body.append(f"        errors = errors + 1; $display(\"{name}: kit %b lean %b for %b\", "
                            f"{prefix}_kit, {prefix}_lean, {prefix}_in); end")
                body.append("    end")
            body.append("    if (seen == 0) begin")
            body.append(f"      errors = errors + 1; $display(\"{name}: the kit's model stayed unknown\"); end")
        else:
            count = 3 ** len(inputs)
            body.append(f"    // {name}")
            body.append(f"    for (value = 0; value < {count}; value = value + 1) begin")
            body.append("      digits = value;")
            body.append(f"      for (place = 0; place < {len(inputs)}; place = place + 1) begin")
            body.append(f"        {prefix}_in[place] = (digits % 3 == 0) ? 1'b0 : (digits % 3 == 1) ? 1'b1 : 1'bx;")
            body.append("        digits = digits / 3;")
            body.append("      end")
            body.append(f"      #1 if ({prefix}_kit !== {prefix}_lean) begin")
            body.append(f"        errors = errors + 1; $display(\"{name}: kit %b lean %b for %b\", "
                        f"{prefix}_kit, {prefix}_lean, {prefix}_in); end")
            body.append("      compared = compared + 1;")
            body.append("    end")
    lines.append("  integer value, digits, place, seen;")
    lines.append("  initial begin")
    lines.extend(body)
    lines.append("    if (errors == 0) $display(\"cell models: %0d compared, 1 passed, 0 failed\", compared);")
    lines.append("    else $error(\"cell models: %0d compared, %0d differ\", compared, errors);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="lean functional models of standard cells")
    parser.add_argument("out", help="Verilog file of the models")
    parser.add_argument("libs", nargs="+", help="Liberty files, plain or gzipped")
    parser.add_argument("--suffix", default="", help="appended to every module name")
    parser.add_argument("--check", help="testbench that compares each model with the kit's own")
    args = parser.parse_args()

    cells = []
    for path in args.libs:
        library = parse(read_text(path))
        for group in library.groups:
            for cell in group.children("cell"):
                cells.append(cell)
    if not cells:
        sys.exit("no cells read")

    models = []
    written = []
    for cell in cells:
        model, note = cell_model(cell, args.suffix)
        if note:
            print(note, file=sys.stderr)
            continue
        models.append(model)
        written.append(cell)
    with open(args.out, "w") as handle:
        handle.write("// Generated by dv/gate/cell_models.py from the Liberty files of the cells. Do not edit.\n")
        handle.write("`timescale 1ns / 1ps\n")
        handle.write("\n\n".join(models) + "\n")
    print(f"{len(written)} cell models written to {args.out}")
    if args.check:
        with open(args.check, "w") as handle:
            handle.write(check_bench(written, args.suffix, 1))


if __name__ == "__main__":
    main()
