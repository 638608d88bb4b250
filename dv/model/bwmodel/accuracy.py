import json
import os
import sys

import numpy as np

from . import f64, mkcase, shdirected
from .explain import read_meta

POSITION_BOUND = 2.0 ** -18
SH_BOUND_ULP = 4.0
TARGET_MAGNITUDE = 2.0 ** 8

# Error per Wigner-D entry in units of 2^-36, from the error table of the
# arithmetic specification
BAND_ERROR = {1: 0.29, 2: 1.94, 3: 7.56}


def _f32(bits):
    return float(np.uint32(bits).view(np.float32))


def _f16(bits):
    return float(np.uint16(bits).view(np.float16))


def sh_bound_ulp(band, magnitude, reference):
    """Specified bound of a rotated coefficient in FP16 ulp of its float64 value."""
    return 0.5 + (2 * band + 1) * BAND_ERROR[band] * 2.0 ** -36 * magnitude / shdirected.f16_ulp(reference)


class Tally:
    """Worst errors and misses of one group of rotated coefficients."""

    def __init__(self):
        self.count = self.near_zero = self.target_misses = self.bound_misses = 0
        self.worst = self.worst_in_target = self.largest = 0.0

    def add(self, band, magnitude, reference, error):
        self.count += 1
        self.near_zero += abs(reference) < 2.0 ** -14
        self.largest = max(self.largest, magnitude)
        self.worst = max(self.worst, error)
        if magnitude <= TARGET_MAGNITUDE:
            self.worst_in_target = max(self.worst_in_target, error)
            self.target_misses += error > SH_BOUND_ULP
        self.bound_misses += error > sh_bound_ulp(band, magnitude, reference)

    @property
    def misses(self):
        return self.target_misses + self.bound_misses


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
    with open(os.path.join(case_dir, "meta.txt")) as handle:
        if not any(line.startswith("record=") for line in handle):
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
    worst_position, position_misses, count = 0.0, 0, 0
    tally = Tally()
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
        position_misses += error > POSITION_BOUND

        q = [_f16(v) for v in raw[0:4]]
        norm = sum(v * v for v in q)
        if not all(np.isfinite(q)) or norm == 0 or norm <= _f32(job.raw["QUAT_THRESH"]):
            world = rotation
        else:
            world = rotation @ f64.quaternion_matrix(*q)
        coefficients = np.array([_f16(v) for v in raw[8:56]])
        if not np.isfinite(coefficients).all():
            continue
        reference = f64.rotate_sh(coefficients, world, job.sh_degree)
        for band in range(1, job.sh_degree + 1):
            for colour in range(3):
                index_set = shdirected.band_index(band, colour)
                magnitude = float(np.abs(coefficients[index_set]).max())
                for j in index_set:
                    tally.add(band, magnitude, reference[j], shdirected.sh_error(_f16(sh[j]), reference[j]))
    return count, worst_position, position_misses, tally


def directed_report(seed=7):
    """The near-zero SH set through the model, with an identity camera and with
    the camera turned 22.5 degrees about z. Returns {(label, band, checked):
    Tally}. Unchecked groups measure against the rotation nearest to the FP32
    view rotation, which the specification does not bound."""
    groups = {}
    for camera_name, camera64 in (("identity", np.eye(3)), ("camera z 22.5", shdirected.z_rotation(22.5))):
        camera = [shdirected.f32_bits(v) for v in camera64.reshape(-1)]
        held = [[shdirected.f32_value(v) for v in camera[3 * i:3 * i + 3]] for i in range(3)]
        rows = shdirected.directed_rows(seed, held)
        runs = [(True, "")]
        if camera_name != "identity":
            rows = rows[::3]
            runs.append((False, ", nearest rotation"))
        for checked, suffix in runs:
            for label, band, magnitude, reference, error in shdirected.compare(rows, camera, 3, not checked):
                key = (f"{label}, {camera_name}{suffix}", band, checked)
                groups.setdefault(key, Tally()).add(band, magnitude, reference, error)
    return groups


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    failed = 0
    print(f"{'case':24s} {'records':>8s} {'position rel. error':>20s} {'SH outputs':>11s} "
          f"{'SH ulp, to 2^8':>15s} {'all M':>8s} {'largest M':>10s} {'misses':>7s}")
    for case_dir in argv:
        result = check_case(case_dir)
        if result is None:
            continue
        count, position, position_misses, tally = result
        misses = position_misses + tally.misses
        print(f"{os.path.basename(case_dir):24s} {count:8d} {position:20.3e} {tally.count:11d} "
              f"{tally.worst_in_target:15.2f} {tally.worst:8.2f} {tally.largest:10.4g} {misses:7d}")
        failed += misses > 0

    print()
    print(f"{'directed SH set':52s} {'band':>4s} {'outputs':>8s} {'near 0':>7s} {'largest M':>10s} "
          f"{'to 2^8':>10s} {'all M':>10s} {'misses':>7s}")
    for (label, band, checked), tally in sorted(directed_report().items()):
        misses = f"{tally.misses:7d}" if checked else f"{'-':>7s}"
        print(f"{label:52s} {band:4d} {tally.count:8d} {tally.near_zero:7d} {tally.largest:10.4g} "
              f"{tally.worst_in_target:10.2f} {tally.worst:10.2f} {misses}")
        failed += checked and tally.misses > 0

    print(f"accuracy: bound 2^-18 relative on positions, {SH_BOUND_ULP:g} FP16 ulp on SH for coefficient "
          f"magnitudes up to 2^8 and the specified bound above")
    print(f"accuracy: {'FAILED' if failed else 'passed'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
