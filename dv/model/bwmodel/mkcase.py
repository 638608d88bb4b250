import copy
import json
import os
import re
import sys

from . import progs, regs
from .machine import Build
from .mem import CHUNK
from .units import new_machine

EXPECT_ON_DONE = [regs.STATUS, regs.FAULT_INDEX, regs.RING_HEAD, regs.IRQ_STATUS]
EXPECT_ON_FAULT = [regs.STATUS, regs.FAULT_INDEX, regs.RING_HEAD, regs.IRQ_STATUS]
EXPECT_COUNTERS = ["tiles_l0", "tiles_l1", "tiles_full", "records", "retired", "gaussians", "dc_lookups",
                   "dc_hits", "smp_slices"]
FIELD_MASK = {regs.STATUS: 0x1F3, regs.FAULT_INDEX: 0xFFFF, regs.RING_HEAD: 0xFFFF,
              regs.IRQ_STATUS: 0x3}


def case_build(case):
    return Build(**case.get("build", {}))


def _touched(initial, memory, extra=()):
    written = memory.chunks(memory.write_mask)
    checked = set(written)
    for start, length in extra:
        checked.update(range(start & ~(CHUNK - 1), start + length, CHUNK))
    for address in written:
        checked.update((address - CHUNK, address + CHUNK))
    touched = set(initial.chunks(initial.defined)) | set(memory.chunks(memory.read_mask)) | checked
    return touched, checked


def _pattern(known, mask):
    return bytes(known[i] if (mask >> i) & 1 else 0xA5 ^ i for i in range(CHUNK))


def run_case(case):
    """Every chunk the job touches is given a defined value in mem.hex. When
    the job read an undefined byte it is run again from the patched memory,
    otherwise the pattern is copied into the unwritten bytes of the result."""
    setup = progs.build(case)
    initial = setup.memory
    for attempt in range(4):
        registers = copy.deepcopy(setup.registers)
        machine = new_machine(initial.copy(), registers, case_build(case))
        machine.start()
        memory = machine.memory
        touched, checked = _touched(initial, memory, setup.checked)
        full = (1 << CHUNK) - 1
        undefined = [a for a in touched if initial.chunk_mask(initial.defined, a) != full]
        if not undefined:
            return setup, initial, machine, touched, checked
        read_undefined = any(memory.chunk_mask(memory.read_mask, a) & ~initial.chunk_mask(initial.defined, a)
                             for a in undefined)
        for address in undefined:
            mask = initial.chunk_mask(initial.defined, address)
            pattern = _pattern(initial.chunk_bytes(address), mask)
            initial.write(address, pattern, track=False)
            if not read_undefined:
                written = memory.chunk_mask(memory.write_mask, address)
                final = bytes(memory.chunk_bytes(address)[i] if (written >> i) & 1 else pattern[i]
                              for i in range(CHUNK))
                memory.write(address, final, track=False)
        if not read_undefined:
            return setup, initial, machine, touched, checked
        if os.environ.get("BWMODEL_VERBOSE"):
            print(f"{case['name']}: undefined bytes were read, running again")
    raise RuntimeError("memory footprint does not settle")


def _write_perf(setup, machine, outdir):
    """Counters that depend on the array size or on timing, one line each: 'dim N VALUE' for an
    exact count at MX_DIM N, 'eq VALUE' for an exact count at any size, and 'min READS WRITES
    WAITS' for a lower bound of the stall counter."""
    lines = []
    if machine.fault is None:
        for dim in (8, 32):
            value = machine.counters.get(f"mx_active_dim{dim}")
            if value is not None:
                lines.append(f"{regs.PERF['mx_active']:03x} dim {dim} {value:08x}")
        if machine.beats_exact:
            for name in ("axi_read_beats", "axi_write_beats"):
                lines.append(f"{regs.PERF[name]:03x} eq {machine.counters[name]:08x}")
        if setup.stall_exact is not None:
            lines.append(f"{regs.PERF['stalls']:03x} eq {setup.stall_exact:08x}")
        if setup.stall_min is not None:
            reads, writes, waits = setup.stall_min
            lines.append(f"{regs.PERF['stalls']:03x} min {reads} {writes} {waits}")
    path = os.path.join(outdir, "expect_perf.txt")
    if lines:
        with open(path, "w") as out:
            out.write("\n".join(lines) + "\n")
    elif os.path.exists(path):
        os.remove(path)


def _hex_chunk(data):
    return f"{int.from_bytes(data, 'little'):064x}"


def write_case(case, outdir, source=None):
    setup, initial, machine, touched, checked = run_case(case)
    os.makedirs(outdir, exist_ok=True)
    memory = machine.memory

    with open(os.path.join(outdir, "mem.hex"), "w") as out:
        for address in sorted(touched):
            out.write(f"{address:010x} {_hex_chunk(initial.chunk_bytes(address))}\n")

    with open(os.path.join(outdir, "regs.txt"), "w") as out:
        for offset, value in setup.registers.writes:
            out.write(f"{offset:03x} {value:08x}\n")

    resets = {offset: reset for offset, name, mask, reset in regs.JOB_REGS}
    with open(os.path.join(outdir, "job_resets.txt"), "w") as out:
        for offset in sorted({offset for offset, value in setup.registers.writes if offset in resets}):
            out.write(f"{offset:03x} {resets[offset]:08x}\n")

    with open(os.path.join(outdir, "expect.hex"), "w") as out:
        if machine.fault is None:
            for address in sorted(checked):
                out.write(f"{address:010x} {_hex_chunk(memory.chunk_bytes(address))} ffffffff\n")

    values = machine.registers.values
    with open(os.path.join(outdir, "expect_regs.txt"), "w") as out:
        for offset in (EXPECT_ON_DONE if machine.fault is None else EXPECT_ON_FAULT):
            out.write(f"{offset:03x} {values[offset]:08x} {FIELD_MASK[offset]:08x}\n")
        if machine.fault is None:
            for name in EXPECT_COUNTERS:
                value = machine.counters[name]
                out.write(f"{regs.PERF[name]:03x} {value:08x} ffffffff\n")

    _write_perf(setup, machine, outdir)

    if memory.errors:
        with open(os.path.join(outdir, "errors.txt"), "w") as out:
            for start, end, direction, resp in memory.errors:
                out.write(f"{start:010x} {end:010x} {direction} {resp}\n")
    elif os.path.exists(os.path.join(outdir, "errors.txt")):
        os.remove(os.path.join(outdir, "errors.txt"))

    # A follow-up job runs after this one without a reset, so it must use the same build.
    follow = case.get("after")
    if follow is not None:
        follow = dict(follow, name=follow.get("name", case["name"] + "_after"))
        if follow.get("build", {}) != case.get("build", {}):
            raise ValueError(f"{case['name']}: the follow-up job has another build")
        write_case(follow, os.path.join(outdir, "after"), source)

    with open(os.path.join(outdir, "meta.txt"), "w") as out:
        out.write(f"case={case['name']}\n")
        out.write(f"seed={case.get('seed', 1)}\n")
        options = case.get("build", {})
        if options:
            out.write("build=" + ",".join(f"{key}={int(value)}" for key, value in sorted(options.items())) + "\n")
        else:
            out.write("build=default\n")
        if source:
            out.write(f"source={source}\n")
        out.write(f"program={case['program']}\n")
        for key in ("width", "height", "channels", "views", "hyps", "tile", "sh_degree"):
            if key in case:
                out.write(f"{key}={case[key]}\n")
        if "cycles" in case:
            out.write(f"cycles={int(case['cycles'])}\n")
        base, size, head, count = setup.ring
        out.write(f"ring_layout=base {base:010x} size {size} head {head} entries {count}\n")
        if machine.fault is None:
            out.write("outcome=done\n")
        else:
            out.write(f"outcome=fault {machine.fault} at {machine.fault_at}\n")
        names = set()
        for start, end, label in setup.regions:
            name = re.sub(r"[^a-z0-9]+", "_", label.lower()).strip("_")
            while name in names:
                name += "_"
            names.add(name)
            out.write(f"{name}={start:010x} {end:010x}\n")
        if follow is not None:
            out.write("after=after\n")
        for key, value in setup.meta.items():
            out.write(f"{key}={value}\n")
        tile_unit = machine.units.get("tile")
        for index, tile, x, y, *rest in (tile_unit.emitted if tile_unit else []):
            out.write(f"record={index},{tile},{x},{y}\n")
        for index, note in enumerate(setup.program.notes):
            out.write(f"instr={(head + index) % size},{note}\n")
    return machine


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    if len(argv) != 2:
        print("usage: python -m bwmodel.mkcase <case.json> <outdir>", file=sys.stderr)
        return 2
    with open(argv[0]) as handle:
        case = json.load(handle)
    machine = write_case(case, argv[1], argv[0])
    outcome = "done" if machine.fault is None else f"fault {machine.fault} at {machine.fault_at}"
    print(f"{case['name']}: {outcome}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
