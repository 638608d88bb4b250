#!/usr/bin/env python3
"""Stimulus and expected records for the Gaussian unit testbenches."""

import argparse
import os
import re
import sys

import numpy as np
from scipy.spatial.transform import Rotation

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "common"))
import ggu_ref  # noqa: E402
import fp_ref  # noqa: E402

JOB_VH = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                      "..", "rtl", "include", "bw_job.vh")


def job_fields():
    fields = {}
    with open(JOB_VH) as header:
        for line in header:
            match = re.match(r"localparam (BW_JOB_\w+) = (\d+);", line)
            if match:
                fields[match.group(1)] = int(match.group(2))
    return fields


FIELDS = job_fields()


def f32(value):
    return int(np.array(np.float32(value)).view(np.uint32))


def f16(value):
    with np.errstate(over="ignore"):
        return int(np.array(np.float16(value)).view(np.uint16))


class Job:
    def __init__(self, rng, degree=3, thresh=0x33800000, rot=None,
                 trans=None, focal=None, centre=None):
        if rot is None:
            rot = Rotation.random(random_state=rng.integers(1 << 30)).as_matrix()
        if trans is None:
            trans = rng.normal(scale=2.0, size=3)
        if focal is None:
            focal = rng.uniform(60.0, 400.0, size=2)
        if centre is None:
            centre = rng.uniform(10.0, 250.0, size=2)
        self.cam = {
            "inv_fx": f32(1.0 / focal[0]),
            "inv_fy": f32(1.0 / focal[1]),
            "cx": f32(centre[0]),
            "cy": f32(centre[1]),
            "rot": [f32(v) for v in np.asarray(rot).reshape(9)],
            "trans": [f32(v) for v in trans],
        }
        self.thresh = thresh
        self.degree = degree

    def cfg(self):
        word = 0

        def put(name, value, width=32):
            nonlocal word
            word |= (value & ((1 << width) - 1)) << FIELDS[name]

        put("BW_JOB_SH_DEG", self.degree, 2)
        put("BW_JOB_QUAT_THRESH", self.thresh)
        put("BW_JOB_REF_INV_FX", self.cam["inv_fx"])
        put("BW_JOB_REF_INV_FY", self.cam["inv_fy"])
        put("BW_JOB_REF_CX", self.cam["cx"])
        put("BW_JOB_REF_CY", self.cam["cy"])
        for k in range(9):
            word |= self.cam["rot"][k] << (FIELDS["BW_JOB_REF_ROT"] + 32 * k)
        for k in range(3):
            word |= self.cam["trans"][k] << (FIELDS["BW_JOB_REF_TRANS"] + 32 * k)
        return word


def random_row(rng, sh_scale=1.0):
    quat = rng.normal(size=4) * rng.choice([1e-2, 1.0, 10.0])
    scale = np.abs(rng.normal(scale=0.05, size=3))
    row = [f16(v) for v in quat] + [f16(v) for v in scale]
    row.append(f16(rng.normal(scale=3.0)))
    sh = rng.normal(scale=sh_scale, size=48)
    row += [f16(v) for v in sh]
    row += [0] * 8
    return row


def near_zero_row(rng, quat, job, degree):
    """A row whose rotated band holds results near zero: for each colour one
    output of the band is cancelled by a search over two coefficients."""
    import check_f64  # noqa: E402

    row = random_row(rng)
    row[0:4] = [f16(v) for v in quat]
    exact = [float(np.float16(v)) for v in quat]
    view = np.array([np.float32(np.array(v, dtype=np.uint32).view(np.float32))
                     for v in job.cam["rot"]], dtype=np.float64).reshape(3, 3)
    r = view @ Rotation.from_quat(exact[1:] + exact[:1]).as_matrix()
    d = {1: check_f64.band1(r)}
    for l in (2, 3):
        d[l] = check_f64.next_band(l, d[1], d[l - 1])
    l = degree
    side = 2 * l + 1
    for colour in range(3):
        m = int(rng.integers(-l, l + 1))
        line = np.array([(-1) ** ((m + n) & 1) * d[l][(m, n)]
                         for n in range(-l, l + 1)])
        top = 2.0 ** rng.uniform(4, 8)
        coeff = np.array([float(np.float16(v))
                          for v in rng.uniform(-top, top, side)])
        order = np.argsort(-np.abs(line))
        first, second = int(order[0]), int(order[1])
        if abs(line[second]) < 1e-6:
            # the row is one coefficient: make it tiny and the others large
            coeff[first] = float(np.float16(rng.uniform(-1, 1) * 2.0 ** -20))
        else:
            rest = line @ coeff - line[first] * coeff[first] - line[second] * coeff[second]
            step = 2.0 ** (np.floor(np.log2(top)) - 10)
            grid = (np.arange(1024, 2048) * step).astype(np.float16).astype(np.float64)
            grid *= rng.choice([-1.0, 1.0])
            with np.errstate(over="ignore"):
                other = (-(rest + line[first] * grid) / line[second]).astype(np.float16)
            other = other.astype(np.float64)
            left = np.abs(rest + line[first] * grid + line[second] * other)
            left[~np.isfinite(other) | (np.abs(other) > 256.0)] = np.inf
            pick = int(np.argmin(left))
            coeff[first], coeff[second] = grid[pick], other[pick]
        for n in range(side):
            row[8 + 3 * (l * l + n) + colour] = f16(coeff[n])
    return row


def pack_item(x, y, depth, pix, row):
    row_bits = 0
    for k, value in enumerate(row):
        row_bits |= value << (16 * k)
    return x | (y << 9) | (depth << 18) | (pix << 50) | (row_bits << 67)


def pack_record(rec, pix):
    bits = 0
    for k in range(3):
        bits |= rec["pos"][k] << (32 * k)
    for k in range(6):
        bits |= rec["cov"][k] << (96 + 32 * k)
    bits |= rec["opa"] << 288
    for k in range(48):
        bits |= rec["sh"][k] << (320 + 16 * k)
    bits |= pix << 1088
    bits |= int(rec["fault"]) << 1105
    return bits


def directed_sets(rng, has_sh23):
    """Jobs with their items: (job, [(x, y, depth, row)])."""
    sets = []

    # near-origin surfaces, camera 2.5 m from the world origin
    job = Job(rng, rot=np.eye(3), trans=[0.0, 0.0, -2.5],
              focal=[300.0, 300.0], centre=[128.0, 128.0])
    items = []
    for _ in range(24):
        x, y = int(rng.integers(100, 156)), int(rng.integers(100, 156))
        depth = f32(2.5 + rng.normal(scale=0.05))
        items.append((x, y, depth, random_row(rng)))
    sets.append(("origin", job, items))

    # quaternion and band-3 coefficients of the accuracy finding
    job = Job(rng, rot=np.eye(3), trans=[0.0, 0.0, 0.0])
    row = random_row(rng)
    row[0:4] = [f16(v) for v in (1.312, -0.446, -1.087, 0.9707)]
    items = []
    for sign_pattern in range(8):
        row = list(row)
        band3 = rng.choice([-1.0, 1.0], size=21) * rng.uniform(1.6, 1.8, 21)
        for k in range(21):
            row[8 + 27 + k] = f16(band3[k])
        items.append((5, 7, f32(1.0), row))
    sets.append(("band3", job, items))

    # degenerate quaternions at the reset threshold and at zero
    for thresh in (0x33800000, 0x00000000):
        job = Job(rng, thresh=thresh)
        items = []
        for quat in ((0, 0, 0, 0), (0x8000, 0, 0, 0), (0x7E00, 0, 0, 0x3C00),
                     (0x3C00, 0x7C00, 0, 0), (0xFC00, 0, 0, 0),
                     (0x0001, 0, 0, 0), (0x0C00, 0, 0, 0),
                     (0x3C00, 0, 0, 0)):
            row = random_row(rng)
            row[0:4] = list(quat)
            items.append((3, 4, f32(2.0), row))
        sets.append(("degenerate", job, items))

    # squared norm exactly at the threshold, and one ulp above it
    for quat in ((2.0 ** -6, 0.0, 0.0, 0.0), (0.01, -0.02, 0.003, 0.0071)):
        bits = [f16(v) for v in quat]
        norm = sum(ggu_ref.f16_int(b) ** 2 for b in bits)
        at = ggu_ref.rnd32(ggu_ref.Fraction(norm, 1 << 48))
        for thresh in (at, at - 1):
            job = Job(rng, thresh=thresh)
            row = random_row(rng)
            row[0:4] = bits
            sets.append(("threshold", job, [(9, 9, f32(1.5), row)]))

    # depth not finite
    job = Job(rng)
    sets.append(("depth", job, [(1, 2, depth, random_row(rng))
                                for depth in (0x7FC00000, 0x7F800000,
                                              0xFF800000)]))

    # SH results near zero with coefficients up to 2^8
    eighth = 0.5 * np.pi / 8
    for quat in ((1.312, -0.446, -1.087, 0.9707),
                 (np.cos(eighth), 0.0, 0.0, np.sin(eighth)),
                 (np.cos(np.pi / 4), np.sin(np.pi / 4), 0.0, 0.0),
                 (0.5, 0.5, 0.5, 0.5)):
        for view in (np.eye(3), None):
            job = Job(rng, rot=view)
            items = [(4, 4, f32(1.0), near_zero_row(rng, quat, job, degree))
                     for degree in (1, 2, 3) for _ in range(2)]
            sets.append(("near-zero", job, items))

    # degrees 0 to 2 and large coefficients
    for degree in (0, 1, 2):
        job = Job(rng, degree=degree)
        items = [(int(rng.integers(256)), int(rng.integers(256)),
                  f32(rng.uniform(0.5, 20)), random_row(rng, 100.0))
                 for _ in range(6)]
        sets.append((f"degree{degree}", job, items))

    # random jobs
    for index in range(6):
        job = Job(rng)
        items = []
        for _ in range(40):
            scale = rng.choice([0.01, 1.0, 300.0, 30000.0])
            items.append((int(rng.integers(256)), int(rng.integers(256)),
                          f32(rng.uniform(0.1, 50.0)),
                          random_row(rng, scale)))
        sets.append((f"random{index}", job, items))
    return sets


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-sh23", action="store_true")
    parser.add_argument("--perf", type=int, default=0,
                        help="only write this many items of one job")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    has_sh23 = not args.no_sh23
    lines = []
    if args.perf:
        job = Job(rng)
        lines.append(f"C {job.cfg():x}")
        row = random_row(rng)
        item = pack_item(1, 2, f32(3.0), 0, row)
        for _ in range(args.perf):
            lines.append(f"I {item:x} 0 0")
    else:
        pix = 0
        for _name, job, items in directed_sets(rng, has_sh23):
            lines.append(f"C {job.cfg():x}")
            for x, y, depth, row in items:
                rec = ggu_ref.convert(x, y, depth, row, job.cam, job.thresh,
                                      job.degree, fp_ref.sigmoid, has_sh23)
                item = pack_item(x, y, depth, pix & 0x1FFFF, row)
                wide = sum(value << (32 * k) for k, value in enumerate(rec["sh32"]))
                lines.append(f"I {item:x} {pack_record(rec, pix & 0x1FFFF):x} {wide:x}")
                pix += 1
    lines.append("E")
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
