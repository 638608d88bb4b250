import json
import os
import sys

import numpy as np

from . import f64, mkcase
from .explain import read_meta

POSITION_BOUND = 2.0 ** -18
SH_BOUND_ULP = 4.0


def _f32(bits):
    return float(np.uint32(bits).view(np.float32))


def _f16(bits):
    return float(np.uint16(bits).view(np.float16))


def _f16_ulp(value):
    magnitude = abs(value)
    exponent = np.floor(np.log2(magnitude)) if magnitude >= 2.0 ** -14 else -14
    return 2.0 ** (exponent - 10)


def read_expected(case_dir):
    chunks = {}
    with open(os.path.join(case_dir, "expect.hex")) as handle:
        for line in handle:
            address, data, mask = line.split()
            chunks[int(address, 16)] = int(data, 16).to_bytes(32, "little")
    return chunks


def expected_bytes(chunks, address, length):
    out = bytearray()
    for offset in range(length):
        chunk = chunks[(address + offset) & ~31]
        out.append(chunk[(address + offset) & 31])
    return bytes(out)


def check_case(case_dir):
    meta = read_meta(case_dir)
    if meta.get("outcome") != "done" or "source" not in meta:
        return None
    with open(meta["source"]) as handle:
        case = json.load(handle)
    setup, initial, machine, touched, checked = mkcase.run_case(case)
    if not machine.units["tile"].emitted:
        return None
    job = machine.job
    chunks = read_expected(case_dir)
    lines = (1, 1, 2, 3)[job.sh_degree]
    camera = [_f32(job.raw[name]) for name in ("REF_INV_FX", "REF_INV_FY", "REF_CX", "REF_CY")]
    rotation = np.array([_f32(job.raw[f"REF_ROT{i}"]) for i in range(9)]).reshape(3, 3)
    translation = [_f32(job.raw[f"REF_TRANS{i}"]) for i in range(3)]
    worst_position, worst_sh, misses = 0.0, 0.0, 0
    count = 0
    for index, tile, x, y, record, depth_bits, raw in machine.units["tile"].emitted:
        data = expected_bytes(chunks, job.rec_base + 64 * lines * index, 64 * lines)
        words = np.frombuffer(data[:40], dtype=np.uint32)
        sh = np.frombuffer(data[40:64] + data[64:64 * lines], dtype=np.uint16)[:48]
        depth = _f32(depth_bits)
        if not np.isfinite(depth):
            continue
        count += 1
        want = f64.position(x, y, depth, *camera, rotation, translation)
        got = np.array([_f32(w) for w in words[0:3]])
        error = np.linalg.norm(got - want) / max(np.linalg.norm(want), 1e-300)
        worst_position = max(worst_position, error)
        misses += error > POSITION_BOUND

        q = [_f16(v) for v in raw[0:4]]
        norm = sum(v * v for v in q)
        if not all(np.isfinite(q)) or norm <= _f32(job.raw["QUAT_THRESH"]):
            world = rotation
        else:
            world = rotation @ f64.quaternion_matrix(*q)
        coefficients = np.array([_f16(v) for v in raw[8:56]])
        if not np.isfinite(coefficients).all():
            continue
        reference = f64.rotate_sh(coefficients, world, job.sh_degree)
        for j in range(3, 3 * (job.sh_degree + 1) ** 2):
            if abs(reference[j]) > 65504:
                continue
            error = abs(_f16(sh[j]) - reference[j]) / _f16_ulp(reference[j])
            worst_sh = max(worst_sh, error)
            misses += error > SH_BOUND_ULP
    return count, worst_position, worst_sh, misses


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    failed = 0
    print(f"{'case':24s} {'records':>8s} {'position rel. error':>20s} {'SH error (ulp)':>15s}")
    for case_dir in argv:
        result = check_case(case_dir)
        if result is None:
            continue
        count, position, sh, misses = result
        print(f"{os.path.basename(case_dir):24s} {count:8d} {position:20.3e} {sh:15.2f}")
        failed += misses > 0
    print(f"accuracy: bound 2^-18 relative on positions and {SH_BOUND_ULP:g} FP16 ulp on SH")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
