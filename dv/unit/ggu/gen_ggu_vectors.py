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
            lines.append(f"I {item:x} 0")
    else:
        pix = 0
        for _name, job, items in directed_sets(rng, has_sh23):
            lines.append(f"C {job.cfg():x}")
            for x, y, depth, row in items:
                rec = ggu_ref.convert(x, y, depth, row, job.cam, job.thresh,
                                      job.degree, fp_ref.sigmoid, has_sh23)
                item = pack_item(x, y, depth, pix & 0x1FFFF, row)
                lines.append(f"I {item:x} {pack_record(rec, pix & 0x1FFFF):x}")
                pix += 1
    lines.append("E")
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
