#!/usr/bin/env python3
# Usage: split_kept.py NETLIST REF_TOP BOXES OUTDIR TOP
# Synthesis names the variants of a kept module by a hash of its own and the reference by another, so
# each kept instance of the netlist takes the box name of the reference's instance of the same name.
import re
import sys


def modules(text):
    found = {}
    for match in re.finditer(r"^module (\S+?)\s*\(.*?^endmodule\n", text, re.S | re.M):
        found[match.group(1)] = match.group(0)
    return found


def instances(body, types):
    found = {}
    for match in re.finditer(r"^  (\S+) (\\\S+ |\S+) \(", body, re.M):
        if match.group(1) in types:
            found[match.group(2).strip()] = (match.group(1), match.start(1), match.end(1))
    return found


def main():
    netlist, ref_top, boxes, outdir, top = sys.argv[1:6]
    net_modules = modules(open(netlist).read())
    box_text = open(boxes).read()
    box_names = set(re.findall(r"^module (\S+?)\s*\(", box_text, re.M))
    box_params = {}
    for name, module, params in re.findall(r"^// (\S+): (\S+) #\((.*)\)\s*$", box_text, re.M):
        words = []
        for key, value in re.findall(r"\.(\w+)\(([^()]*)\)", params):
            based = re.fullmatch(r"\d*'s?([bodh])([0-9a-fA-F_]+)", value)
            if based:
                base = {"b": 2, "o": 8, "d": 10, "h": 16}[based.group(1)]
                value = str(int(based.group(2).replace("_", ""), base))
            words.append(f"{key}={value}")
        box_params[name] = (module, " ".join(words))

    ref_modules = modules(open(ref_top).read())
    ref_boxes = instances(ref_modules[top], box_names)
    kept = set(net_modules) - {top}
    net_boxes = instances(net_modules[top], kept)
    if set(ref_boxes) != set(net_boxes):
        sys.exit(f"split_kept.py: kept instances differ: reference {sorted(ref_boxes)}, "
                 f"netlist {sorted(net_boxes)}")

    # TOP WITHOUT KEPT MODULES
    body = net_modules[top]
    for instance, (net_type, start, end) in sorted(net_boxes.items(), key=lambda item: -item[1][1]):
        body = body[:start] + ref_boxes[instance][0] + body[end:]
    with open(f"{outdir}/top.v", "w") as out:
        out.write(body)

    # KEPT MODULES
    with open(f"{outdir}/apart.txt", "w") as listing:
        for instance in sorted(net_boxes):
            net_type = net_boxes[instance][0]
            box = ref_boxes[instance][0]
            module, params = box_params.get(box, (box, ""))
            text = net_modules[net_type]
            for other in kept:
                if re.search(rf"^  {re.escape(other)} ", text, re.M):
                    sys.exit(f"split_kept.py: kept module {net_type} holds kept module {other}")
            with open(f"{outdir}/apart_{box}.v", "w") as out:
                out.write(re.sub(rf"^module {re.escape(net_type)}\s*\(", f"module {box}(", text, count=1,
                                 flags=re.M))
            listing.write(f"{box}\t{module}\t{params}\n")


if __name__ == "__main__":
    main()
