import json
import math
import os
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import f64, mkcase, reprdirected, shdirected
from .explain import read_meta

POSITION_BOUND = 2.0 ** -18
SH_BOUND_ULP = 4.0
TARGET_MAGNITUDE = 2.0 ** 8

# Error per Wigner-D entry in units of 2^-36, from the error table of the
# arithmetic specification. Band 0 is copied.
BAND_ERROR = {0: 0.0, 1: 0.29, 2: 1.94, 3: 7.56}


def _f32(bits):
    return float(np.uint32(bits).view(np.float32))


def _f16(bits):
    return float(np.uint16(bits).view(np.float16))


def sh_bound_ulp(band, magnitude, reference):
    """Specified bound of a rotated coefficient in FP16 ulp of its float64 value."""
    return 0.5 + (2 * band + 1) * BAND_ERROR[band] * 2.0 ** -36 * magnitude / shdirected.f16_ulp(reference)


class Tally:
    """Worst errors and misses of one group of SH coefficients. A group
    without a specified bound (representatives) is held to the target only."""

    def __init__(self, specified=True):
        self.specified = specified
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
        if self.specified:
            self.bound_misses += error > sh_bound_ulp(band, magnitude, reference)

    def merge(self, other):
        self.count += other.count
        self.near_zero += other.near_zero
        self.target_misses += other.target_misses
        self.bound_misses += other.bound_misses
        self.worst = max(self.worst, other.worst)
        self.worst_in_target = max(self.worst_in_target, other.worst_in_target)
        self.largest = max(self.largest, other.largest)

    @property
    def misses(self):
        return self.target_misses + self.bound_misses


class Group:
    """Records of one kind in one case: positions and SH."""

    def __init__(self, specified=True):
        self.records = self.skipped = self.position_misses = 0
        self.position = 0.0
        self.sh = Tally(specified)
        self.sh_from_records = 0.0  # representatives: ulp against the mix of the FP16 probe records

    def add_position(self, got, want):
        error = np.linalg.norm(got - want) / max(np.linalg.norm(want), 1e-300)
        self.position = max(self.position, error)
        self.position_misses += error > POSITION_BOUND

    def merge(self, other):
        self.records += other.records
        self.skipped += other.skipped
        self.position_misses += other.position_misses
        self.position = max(self.position, other.position)
        self.sh.merge(other.sh)
        self.sh_from_records = max(self.sh_from_records, other.sh_from_records)

    @property
    def misses(self):
        return self.position_misses + self.sh.misses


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


def _record_fields(chunks, job, index):
    lines = (1, 1, 2, 3)[job.sh_degree]
    data = expected_bytes(chunks, job.rec_base + 64 * lines * index, 64 * lines)
    words = np.frombuffer(data[:40], dtype=np.uint32)
    sh = np.frombuffer(data[40:64] + data[64:64 * lines], dtype=np.uint16)[:48]
    return np.array([_f32(w) for w in words[0:3]]), np.array([_f16(v) for v in sh])


def _world(raw, job, rotation):
    q = [_f16(v) for v in raw[0:4]]
    norm = sum(v * v for v in q)
    if not all(np.isfinite(q)) or norm == 0 or norm <= _f32(job.raw["QUAT_THRESH"]):
        return rotation
    return rotation @ f64.quaternion_matrix(*q)


def _band_groups(degree):
    for band in range(0, degree + 1):
        for colour in range(3):
            yield band, shdirected.band_index(band, colour)


def _add_sh(tally, degree, got, reference, magnitudes):
    for band, index_set in _band_groups(degree):
        magnitude = float(magnitudes[index_set].max())
        for j in index_set:
            tally.add(band, magnitude, reference[j], shdirected.sh_error(got[j], reference[j]))


def _full_records(machine, chunks, camera, rotation, translation):
    job = machine.job
    group = Group()
    for index, tile, x, y, record, depth_bits, raw in machine.units["tile"].emitted:
        group.records += 1
        depth = _f32(depth_bits)
        coefficients = np.array([_f16(v) for v in raw[8:56]])
        if not np.isfinite(depth) or not np.isfinite(coefficients).all():
            group.skipped += 1
            continue
        got_position, got_sh = _record_fields(chunks, job, index)
        group.add_position(got_position, f64.position(x, y, depth, *camera, rotation, translation))
        reference = f64.rotate_sh(coefficients, _world(raw, job, rotation), job.sh_degree)
        magnitudes = np.abs(coefficients)
        _add_sh(group.sh, job.sh_degree, got_sh, reference, magnitudes)
    return group


def representative_references(tile, job, camera, rotation, translation):
    """Float64 moment match of one L0 or L1 tile from the same inputs: probe
    depths, tile statistics, gathered features and raw attributes. Returns
    (positions, SH, input magnitudes) per probe, or None when a probe has no
    attributes."""
    probes = tile.probes
    if any(probe.raw is None for probe in probes):
        return None
    depths = np.array([float(probe.depth) for probe in probes])
    own = np.array([f64.position(p.x, p.y, d, *camera, rotation, translation) for p, d in zip(probes, depths)])
    coefficients = np.array([[_f16(v) for v in probe.raw[8:56]] for probe in probes])
    sh = np.array([f64.rotate_sh(c, _world(probe.raw, job, rotation), job.sh_degree)
                   for c, probe in zip(coefficients, probes)])
    features = [probe.features.astype(np.float64) for probe in probes]

    k_x = 1.0 / float(job.f32("BETA_X")) ** 2
    k_f = 1.0 / float(job.f32("BETA_F")) ** 2
    offsets = np.zeros(len(probes))
    if tile.level == 1:
        g = 1.0 / (float(job.f32("BETA_D")) * float(tile.deviation) + float(job.f32("EPSILON")))
        offsets = np.abs(depths - float(tile.mean_depth)) * g

    weight = np.ones(len(probes))
    first = np.zeros((len(probes), 3))
    mixing = np.zeros((len(probes), len(probes)))
    for x, y, pixel in tile.absorbed:
        pixel = pixel.astype(np.float64)
        z = np.array([float(tile.variance) * ((x - p.x) ** 2 + (y - p.y) ** 2) * k_x
                      + np.sum((pixel - f) ** 2) * k_f for p, f in zip(probes, features)]) + offsets
        r = np.exp(-(z - z.min()))
        r /= r.sum()
        point = f64.position(x, y, float(r @ depths), *camera, rotation, translation)
        weight += r
        first += r[:, None] * (point - own)
        mixing += np.outer(r, r)
    positions = own + first / weight[:, None]
    mixed = (sh + mixing @ sh) / weight[:, None]
    # the same mix of the probe records as written, rounded to FP16
    rounded = np.array([[_f16(v) for v in probe.record["sh"]] for probe in probes])
    mixed_records = (rounded + mixing @ rounded) / weight[:, None]
    magnitudes = np.abs(coefficients).max(axis=0)
    return positions, mixed, magnitudes, mixed_records


def _representatives(machine, chunks, camera, rotation, translation):
    job = machine.job
    group = Group(specified=False)
    tiles = machine.units["tile"].sparse_tiles
    for tile in tiles:
        group.records += len(tile.indices)
        references = representative_references(tile, job, camera, rotation, translation)
        finite = references is not None and all(np.isfinite(v).all() for v in references)
        if not finite:
            group.skipped += len(tile.indices)
            continue
        positions, mixed, magnitudes, mixed_records = references
        used = [j for band, index_set in _band_groups(job.sh_degree) for j in index_set]
        for p, index in enumerate(tile.indices):
            got_position, got_sh = _record_fields(chunks, job, index)
            group.add_position(got_position, positions[p])
            _add_sh(group.sh, job.sh_degree, got_sh, mixed[p], magnitudes)
            group.sh_from_records = max([group.sh_from_records] + [
                shdirected.sh_error(got_sh[j], mixed_records[p][j]) for j in used])
    return group, len(tiles)


def check_case(case_dir):
    """(records written, Full and probe conversions, representatives, sparse
    tiles), or None for a case that writes no Gaussians."""
    meta = read_meta(case_dir)
    if meta.get("outcome") != "done" or "source" not in meta:
        return None
    if not any(name == "records" for start, end, name in meta["region"]):
        return None
    with open(meta["source"]) as handle:
        case = json.load(handle)
    setup, initial, machine, touched, checked = mkcase.run_case(case)
    tile_unit = machine.units.get("tile")
    if tile_unit is None or not machine.counters["records"]:
        return None
    job = machine.job
    chunks = read_expected(case_dir)
    camera = [_f32(job.raw[name]) for name in ("REF_INV_FX", "REF_INV_FY", "REF_CX", "REF_CY")]
    rotation = np.array([_f32(job.raw[f"REF_ROT{i}"]) for i in range(9)]).reshape(3, 3)
    translation = [_f32(job.raw[f"REF_TRANS{i}"]) for i in range(3)]
    full = _full_records(machine, chunks, camera, rotation, translation)
    representatives, tiles = _representatives(machine, chunks, camera, rotation, translation)
    return machine.counters["records"], full, representatives, tiles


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


def _row(name, group, extra=""):
    tally = group.sh
    return (f"{name:24s} {group.records:8d} {group.skipped:8d}{extra} {group.position:13.3e} {tally.count:9d} "
            f"{tally.worst_in_target:11.2f} {tally.worst:8.2f} {tally.largest:10.4g} {group.misses:7d}")


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    failed = 0
    jobs = int(os.environ.get("ACCURACY_JOBS", "2"))
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(check_case, argv))

    header = (f"{'records':>8s} {'skipped':>8s}{{}} {'position err':>13s} {'SH outputs':>9s} "
              f"{'SH ulp 2^8':>11s} {'all M':>8s} {'largest M':>10s} {'misses':>7s}")
    totals = {"conversions": Group(), "representatives": Group(specified=False)}
    print("Gaussian conversions (Full tiles and probes)")
    print(f"{'case':24s} " + header.format(""))
    for case_dir, result in zip(argv, results):
        if result is None or not result[1].records:
            continue
        print(_row(os.path.basename(case_dir), result[1]))
        totals["conversions"].merge(result[1])

    print()
    print("Representatives of L0 and L1 tiles, against a float64 moment match of the same inputs")
    print(f"{'case':24s} " + header.format(f" {'tiles':>6s}") + f" {'ulp, probes':>12s}")
    for case_dir, result in zip(argv, results):
        if result is None or not result[3]:
            continue
        print(_row(os.path.basename(case_dir), result[2], f" {result[3]:6d}")
              + f" {result[2].sh_from_records:12.2f}")
        totals["representatives"].merge(result[2])

    print()
    print(f"{'all records':24s} " + header.format(""))
    everything = Group(specified=False)
    for name, group in totals.items():
        print(_row(name, group))
        everything.merge(group)
    print(_row("total", everything))
    for case_dir, result in zip(argv, results):
        if result is None:
            continue
        written, full, representatives, tiles = result
        # every record the job wrote is one of the two kinds
        if full.records + representatives.records != written:
            print(f"{os.path.basename(case_dir)}: {written} records written, "
                  f"{full.records + representatives.records} compared")
            failed += 1
        if full.skipped or representatives.skipped:
            print(f"{os.path.basename(case_dir)}: {full.skipped + representatives.skipped} records "
                  "with a non-finite input were not compared")
    failed += everything.misses > 0

    print()
    print(f"{'directed SH set':52s} {'band':>4s} {'outputs':>8s} {'near 0':>7s} {'largest M':>10s} "
          f"{'to 2^8':>10s} {'all M':>10s} {'misses':>7s}")
    for (label, band, checked), tally in sorted(directed_report().items()):
        misses = f"{tally.misses:7d}" if checked else f"{'-':>7s}"
        print(f"{label:52s} {band:4d} {tally.count:8d} {tally.near_zero:7d} {tally.largest:10.4g} "
              f"{tally.worst_in_target:10.2f} {tally.worst:10.2f} {misses}")
        failed += checked and tally.misses > 0

    print()
    print("Representatives whose SH cancel, equal weights, against a float64 mix of the same FP32 inputs")
    print(f"{'directed set':24s} {'outputs':>8s} {'near 0':>7s} {'worst ulp':>10s} {'its bound':>10s} "
          f"{'over 4 ulp':>10s} {'over bound':>10s}")
    for label, outputs, near, worst, bound, over_target, over_bound in reprdirected.report():
        print(f"{label:24s} {outputs:8d} {near:7d} {worst:10.2f} {bound:10.2f} {over_target:10d} {over_bound:10d}")
        failed += over_target > 0 or over_bound > 0

    print(f"accuracy: bound 2^-18 relative on positions, {SH_BOUND_ULP:g} FP16 ulp on SH for coefficient "
          f"magnitudes up to 2^8 and the specified bound above")
    print(f"accuracy: {'FAILED' if failed else 'passed'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
