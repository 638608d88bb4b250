"""Random operands for the homography alone, with the tap corner and weights from the reference model."""

import argparse
import os

import numpy as np

from gen_smp import sweep_homographies
from smp_model import Job, tap


def f32bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def random_job(rng):
    """Either plane-sweep homographies or matrices of random FP32 entries over a wide range."""
    if rng.integers(0, 2):
        width = int(rng.integers(16, 256))
        ms, bs = sweep_homographies(rng, 4, width, width, 0.01, vertical=bool(rng.integers(0, 2)))
        invd_step = rng.uniform(0.002, 0.02)
        invd_base = rng.uniform(0.0, 0.2)
    else:
        ms = rng.standard_normal((4, 3, 3)) * 2.0 ** rng.integers(-6, 7, (4, 3, 3))
        bs = rng.standard_normal((4, 3)) * 2.0 ** rng.integers(-6, 7, (4, 3))
        ms[:, 2, 2] = np.abs(ms[:, 2, 2]) + 1.0
        invd_step = rng.standard_normal() * 2.0 ** -4
        invd_base = rng.standard_normal() * 2.0 ** -2
    return Job(4, 256, 256, 32, 256, 0, invd_base, invd_step, ms, bs)


def vectors(job, rng, count):
    """Rows of view, x, y, k and the expected zero flag, corner and weights."""
    view = rng.integers(0, 4, count)
    xs = rng.integers(0, 256, count)
    ys = rng.integers(0, 256, count)
    ks = rng.integers(0, 256, count)
    rows = []
    for v in range(4):
        for k in np.unique(ks[view == v]):
            sel = np.nonzero((view == v) & (ks == k))[0]
            x0, y0, valid, weights = tap(job, v, xs[sel], ys[sel], k)
            with np.errstate(invalid="ignore"):
                far = ~(np.abs(x0) < 2**15) | ~(np.abs(y0) < 2**15)
            zero = ~valid | far
            for n, i in enumerate(sel):
                corner = (0, 0) if zero[n] else (int(x0[n]) & 0x1FFFF, int(y0[n]) & 0x1FFFF)
                half = 0 if zero[n] else sum(int(weights[c][n].view(np.uint16)) << (16 * c) for c in range(4))
                rows.append((i, v, int(xs[i]), int(ys[i]), int(k), int(zero[n]), corner[0], corner[1], half))
    rows.sort()
    return rows


def write(out, seed, jobs, count):
    rng = np.random.default_rng(seed)
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "homo_jobs.hex"), "w") as jf, open(os.path.join(out, "homo_vec.hex"), "w") as vf:
        for _ in range(jobs):
            job = random_job(rng)
            words = list(f32bits(job.homo_m.reshape(-1))) + list(f32bits(job.homo_b.reshape(-1)))
            words += [int(f32bits(job.invd_base)), int(f32bits(job.invd_step))]
            jf.write("".join(f"{int(w):08x}" for w in reversed(words)) + "\n")
            for _, v, x, y, k, zero, x0, y0, half in vectors(job, rng, count):
                vf.write(f"{v:x} {x:04x} {y:04x} {k:02x} {zero:x} {x0:05x} {y0:05x} {half:016x}\n")


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--count", type=int, default=512)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    write(args.out, args.seed, args.jobs, args.count)
