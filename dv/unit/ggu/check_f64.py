#!/usr/bin/env python3
"""Accuracy of the converted Gaussians against float64: positions and SH."""

import argparse
import os
import sys

import numpy as np
from scipy.spatial.transform import Rotation

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_ggu_vectors import FIELDS  # noqa: E402

POS_REL = 2.0 ** -18
SH_ULPS = 4


def f32(bits):
    return float(np.array(bits, dtype=np.uint32).view(np.float32))


def f16(bits):
    return float(np.array(bits, dtype=np.uint16).view(np.float16))


def ulp16(value):
    mag = abs(value)
    if mag < 2.0 ** -14:
        return 2.0 ** -24
    return 2.0 ** (np.floor(np.log2(mag)) - 10)


PERM = {-1: 1, 0: 2, 1: 0}


def band1(r):
    return {(m, n): r[PERM[m]][PERM[n]] for m in (-1, 0, 1) for n in (-1, 0, 1)}


def next_band(l, r1, prev):
    def p(i, a, b):
        if abs(b) < l:
            return r1[(i, 0)] * prev[(a, b)]
        if b == l:
            return r1[(i, 1)] * prev[(a, l - 1)] - r1[(i, -1)] * prev[(a, 1 - l)]
        return r1[(i, 1)] * prev[(a, 1 - l)] + r1[(i, -1)] * prev[(a, l - 1)]

    out = {}
    for m in range(-l, l + 1):
        for n in range(-l, l + 1):
            delta = 1 if m == 0 else 0
            den = 2 * l * (2 * l - 1) if abs(n) == l else (l + n) * (l - n)
            u = np.sqrt((l + m) * (l - m) / den)
            v = (1 - 2 * delta) * np.sqrt((1 + delta) * (l + abs(m) - 1) * (l + abs(m)) / den) / 2
            w = -(1 - delta) * np.sqrt((l - abs(m) - 1) * (l - abs(m)) / den) / 2
            value = u * p(0, m, n) if u else 0.0
            if v:
                if m == 0:
                    big_v = p(1, 1, n) + p(-1, -1, n)
                elif m == 1:
                    big_v = np.sqrt(2) * p(1, 0, n)
                elif m == -1:
                    big_v = np.sqrt(2) * p(-1, 0, n)
                elif m > 1:
                    big_v = p(1, m - 1, n) - p(-1, 1 - m, n)
                else:
                    big_v = p(1, m + 1, n) + p(-1, -m - 1, n)
                value += v * big_v
            if w:
                if m > 0:
                    big_w = p(1, m + 1, n) + p(-1, -m - 1, n)
                else:
                    big_w = p(1, m - 1, n) - p(-1, 1 - m, n)
                value += w * big_w
            out[(m, n)] = value
    return out


def sampled_wigner(r, l, rng):
    """D^l by least squares on sampled directions, from the renderer basis."""
    dirs = rng.normal(size=(400, 3))
    dirs /= np.linalg.norm(dirs, axis=1)[:, None]

    c2 = [1.0925484305920792, -1.0925484305920792, 0.31539156525252005, -1.0925484305920792,
          0.5462742152960396]
    c3 = [-0.5900435899266435, 2.890611442640554, -0.4570457994644658, 0.3731763325901154,
          -0.4570457994644658, 1.445305721320277, -0.5900435899266435]

    def basis(d):
        x, y, z = d[:, 0], d[:, 1], d[:, 2]
        if l == 1:
            return np.stack([-y, z, -x], axis=1)
        if l == 2:
            return np.stack([c2[0] * x * y, c2[1] * y * z, c2[2] * (2 * z * z - x * x - y * y),
                             c2[3] * x * z, c2[4] * (x * x - y * y)], axis=1)
        return np.stack([c3[0] * y * (3 * x * x - y * y), c3[1] * x * y * z,
                         c3[2] * y * (4 * z * z - x * x - y * y),
                         c3[3] * z * (2 * z * z - 3 * x * x - 3 * y * y),
                         c3[4] * x * (4 * z * z - x * x - y * y), c3[5] * z * (x * x - y * y),
                         c3[6] * x * (x * x - 3 * y * y)], axis=1)

    return np.linalg.lstsq(basis(dirs), basis(dirs @ r), rcond=None)[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--vectors", required=True)
    parser.add_argument("--dump", required=True)
    args = parser.parse_args()

    jobs, items = [], []
    with open(args.vectors) as vec:
        for line in vec:
            parts = line.split()
            if parts[0] == "C":
                jobs.append(int(parts[1], 16))
            elif parts[0] == "I":
                items.append((len(jobs) - 1, int(parts[1], 16)))
    results = {}
    with open(args.dump) as dump:
        for line in dump:
            index, value = line.split()
            results[int(index)] = int(value, 16)

    passed = failed = 0
    rng = np.random.default_rng(7)

    # recurrence against sampled rotations of the renderer basis
    for _ in range(4):
        r = Rotation.random(random_state=rng.integers(1 << 30)).as_matrix()
        d = {1: band1(r)}
        for l in (2, 3):
            d[l] = next_band(l, d[1], d[l - 1])
        for l in (1, 2, 3):
            sign = np.diag([(-1.0) ** m for m in range(-l, l + 1)])
            rec = sign @ np.array([[d[l][(m, n)] for n in range(-l, l + 1)]
                                   for m in range(-l, l + 1)]) @ sign
            if np.abs(rec - sampled_wigner(r, l, rng)).max() < 1e-12:
                passed += 1
            else:
                failed += 1
                print(f"FAIL recurrence band {l} disagrees with sampled rotation")

    worst_pos = worst_sh = worst_near = 0.0
    near_zero = 0
    for index, (job_index, item) in enumerate(items):
        if index not in results:
            failed += 1
            print(f"FAIL no result for item {index}")
            continue
        cfg, rec = jobs[job_index], results[index]
        if rec >> 1105 & 1:
            continue

        def job(name, k=0):
            return (cfg >> (FIELDS[name] + 32 * k)) & 0xFFFFFFFF

        x, y = item & 0x1FF, (item >> 9) & 0x1FF
        depth = f32((item >> 18) & 0xFFFFFFFF)
        row = [(item >> (67 + 16 * k)) & 0xFFFF for k in range(64)]
        rot = np.array([f32(job("BW_JOB_REF_ROT", k)) for k in range(9)]).reshape(3, 3)
        trans = np.array([f32(job("BW_JOB_REF_TRANS", k)) for k in range(3)])
        cam = np.array([(x + 0.5 - f32(job("BW_JOB_REF_CX"))) * f32(job("BW_JOB_REF_INV_FX")) * depth,
                        (y + 0.5 - f32(job("BW_JOB_REF_CY"))) * f32(job("BW_JOB_REF_INV_FY")) * depth,
                        depth])
        got = np.array([f32((rec >> (32 * k)) & 0xFFFFFFFF) for k in range(3)])
        if not np.isfinite(depth):
            if np.all(np.isnan(got)):
                passed += 1
            else:
                failed += 1
                print(f"FAIL item {index} depth {depth} gives position {got}")
            continue
        want = rot @ cam + trans
        error = np.abs(got - want).max() / np.linalg.norm(want)
        worst_pos = max(worst_pos, error)
        if error <= POS_REL:
            passed += 1
        else:
            failed += 1
            print(f"FAIL item {index} position error {error:.3g}")

        quat = [f16(v) for v in row[0:4]]
        if not np.all(np.isfinite(quat)):
            continue
        r = rot @ Rotation.from_quat(quat[1:] + quat[:1]).as_matrix()
        d = {1: band1(r)}
        for l in (2, 3):
            d[l] = next_band(l, d[1], d[l - 1])
        degree = (cfg >> FIELDS["BW_JOB_SH_DEG"]) & 3
        sh = [f16(v) for v in row[8:56]]
        for l in range(1, degree + 1):
            for colour in range(3):
                column = np.array([sh[3 * (l * l + l + n) + colour] for n in range(-l, l + 1)])
                for m in range(-l, l + 1):
                    if not np.all(np.isfinite(column)):
                        continue
                    ref = sum((-1) ** ((m + n) & 1) * d[l][(m, n)] * column[n + l]
                              for n in range(-l, l + 1))
                    j = 3 * (l * l + l + m) + colour
                    value = f16((rec >> (320 + 16 * j)) & 0xFFFF)
                    if abs(ref) >= 65504:
                        continue
                    ulps = abs(value - ref) / ulp16(ref)
                    worst_sh = max(worst_sh, ulps)
                    if abs(ref) < 2.0 ** -14 and np.abs(column).max() <= 256.0:
                        near_zero += 1
                        worst_near = max(worst_near, ulps)
                    if ulps <= SH_ULPS:
                        passed += 1
                    else:
                        failed += 1
                        if failed < 20:
                            print(f"FAIL item {index} SH {j}: {value} against {ref} ({ulps:.2f} ulp)")
    print(f"worst position error {worst_pos:.3g} relative, worst SH error {worst_sh:.2f} ulp")
    print(f"worst SH error {worst_near:.2f} ulp on {near_zero} results below 2^-14 "
          "with coefficients up to 2^8")
    print(f"check_f64: {passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
