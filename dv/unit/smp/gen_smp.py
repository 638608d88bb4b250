"""BILINEAR test cases: ray-cast plane sweeps, expected results from the reference model."""

import argparse
import os
import sys

import numpy as np
from scipy import ndimage

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "dcache"))
from smp_model import Job, bilinear, layout_lines, sample_view  # noqa: E402

MAP_BASE = 0x10_0000_0000
RA_BASE = 0x1000
W_BASE = 0x1800


def f32bits(x):
    return int(np.array(x, dtype=np.float32).view(np.uint32))


def sweep_homographies(rng, views, width, height, step, vertical=False, motion=1.0):
    """Camera pairs with a baseline: p = K R K^-1 x + inv K t, `motion` (1.3 to 1.9) pixels per hypothesis."""
    f = 0.9 * width
    cx, cy = width / 2, height / 2
    kmat = np.array([[f, 0, cx], [0, f, cy], [0, 0, 1]])
    ms, bs = np.zeros((4, 3, 3)), np.zeros((4, 3))
    for v in range(1, views):
        angle = rng.normal(scale=0.01, size=3)
        rx = np.array([[1, 0, 0], [0, np.cos(angle[0]), -np.sin(angle[0])], [0, np.sin(angle[0]), np.cos(angle[0])]])
        ry = np.array([[np.cos(angle[1]), 0, np.sin(angle[1])], [0, 1, 0], [-np.sin(angle[1]), 0, np.cos(angle[1])]])
        rot = rx @ ry
        base = motion * (1.0 + 0.3 * v) / (f * step)
        t = np.array([0.0, base, 0.0]) if vertical else np.array([base * (-1) ** v, 0.1 * base, 0.0])
        ms[v] = kmat @ rot @ np.linalg.inv(kmat)
        bs[v] = kmat @ t
    return ms, bs


class Case:
    def __init__(self, job, maps, rb_base, rb_len):
        self.job, self.maps = job, maps
        self.rb_base, self.rb_len = rb_base, rb_len
        self.spm = {}
        self.dram = {}
        self.cmds = []
        self.slices = []
        self.windows = []
        self.seq = 0
        self.tag = 0
        self.vstr = 0
        for v in range(1, job.views):
            self.dram.update(layout_lines(job, maps[v], v, MAP_BASE, self.view_stride()))

    def view_stride(self):
        job = self.job
        qwl, qhl = ((job.width + 1) // 2 + 3) // 4, ((job.height + 1) // 2 + 1) // 2
        return 512 * 4 * job.slices * qwl * qhl

    def map_bytes(self):
        return self.view_stride() * self.job.views

    def op(self, mode, npix, xs, ys, ref, list_mode=False, seqf=False, windows=None, k0=0, kn=0, skip=False,
           w_len=None, rb_len=None, fault=0, rect=None, expect=True, load=True, ra_base=RA_BASE, w_base=W_BASE):
        job = self.job
        s_count = job.slices
        cw = 2 if list_mode else 0
        spm = {}
        if list_mode:
            coords = np.zeros(64, dtype=np.uint16)
            for p in range(npix):
                coords[p] = xs[p] | (ys[p] << 8)
            spm[ra_base] = coords[:32].astype("<u2").tobytes()
            spm[ra_base + 1] = coords[32:].astype("<u2").tobytes()
        for p in range(npix):
            for s in range(s_count):
                spm[ra_base + cw + s_count * p + s] = ref[p, 32 * s:32 * s + 32].astype("<f2").tobytes()
        if load == "preload":
            self.spm.update(spm)
        elif load:
            self.cmds.append("wait")
            for addr, data in sorted(spm.items()):
                self.cmds.append(f"spmw {addr:x} {data[::-1].hex()}")
        out_words = npix * job.hyps // 16 if mode == 1 else npix * (job.views - 1) * (kn + 1) * s_count
        ra_len = cw + npix * s_count
        if w_len is None:
            w_len = out_words
        rb_len = self.rb_len if rb_len is None else rb_len
        x0, y0, rw = rect if rect else (0, 0, 0)
        instr = 0x06 | (1 << 13) | (ra_base << 16) | (ra_len << 29) | (self.rb_base << 42) | (rb_len << 55)
        instr |= (w_base << 68) | (w_len << 81) | (npix << 94) | (int(seqf) << 101) | (mode << 102)
        instr |= (int(list_mode) << 103) | (x0 << 104) | (y0 << 112) | (rw << 120)
        ext = MAP_BASE | (self.map_bytes() << 40) | ((self.view_stride() // 512) << 72) | (k0 << 96) | (kn << 104)
        tag = self.tag
        self.tag = (self.tag + 1) % 8
        self.cmds.append(f"op {(ext << 128) | instr:064x} {tag:x} {int(skip)} {self.seq:x}")
        self.cmds.append(f"ret {tag:x} {fault:x}")
        if seqf:
            for p in range(npix):
                if skip:
                    self.slices.append((1, 1, self.seq + p, b"\0" * 64))
                else:
                    for s in range(s_count):
                        self.slices.append((0, int(s == s_count - 1), self.seq + p,
                                            ref[p, 32 * s:32 * s + 32].astype("<f2").tobytes()))
                self.windows.append(windows[p] if windows else (0, 0))
            self.seq += npix
        if skip or fault or not expect:
            return None
        op = dict(mode=mode, npix=npix, xs=xs, ys=ys, seqf=seqf, k0=k0, kn=kn)
        return bilinear(job, self.maps, op, ref, windows if seqf else None)

    def expect(self, words, limit=None, w_base=W_BASE, wait=True):
        if wait:
            self.cmds.append("wait")
        for offset, data in sorted(words.items()):
            if limit is None or offset < limit:
                self.cmds.append(f"check {w_base + offset:x} {data[::-1].hex()}")

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        job = self.job
        with open(os.path.join(out, "cfg.txt"), "w") as f:
            vals = [job.views, job.width, job.height, job.channels, job.hyps, job.log2r,
                    f32bits(job.invd_base), f32bits(job.invd_step)]
            vals += [f32bits(x) for x in job.homo_m.ravel()] + [f32bits(x) for x in job.homo_b.ravel()]
            f.write(" ".join(f"{v:x}" for v in vals) + "\n")
        with open(os.path.join(out, "spm.txt"), "w") as f:
            for addr, data in sorted(self.spm.items()):
                f.write(f"{addr:x} {data[::-1].hex()}\n")
        with open(os.path.join(out, "dram.txt"), "w") as f:
            for addr, data in sorted(self.dram.items()):
                f.write(f"{addr >> 6:x} {data[::-1].hex()}\n")
        with open(os.path.join(out, "cmds.txt"), "w") as f:
            f.write("\n".join(self.cmds) + "\nwait\nend\n")
        with open(os.path.join(out, "slices.txt"), "w") as f:
            for null, last, seq, data in self.slices:
                f.write(f"{null} {last} {seq:x} {data[::-1].hex()}\n")
        with open(os.path.join(out, "wins.txt"), "w") as f:
            for hit, start in self.windows:
                f.write(f"{hit} {start:x}\n")


def make_job(rng, views, width, height, channels, hyps, log2r, vertical=False, invd_base=0.05, motion=1.0):
    step = 1.0 / hyps
    ms, bs = sweep_homographies(rng, views, width, height, step, vertical, motion)
    return Job(views, width, height, channels, hyps, log2r, invd_base, step, ms.ravel(), bs.ravel())


def make_maps(rng, job):
    maps = [None] * 4
    for v in range(1, job.views):
        maps[v] = np.float16(rng.normal(size=(job.height, job.width, job.channels)))
    return maps


def check_sampling(job, maps):
    """Independent check of the sample positions and zero padding against scipy."""
    xs = np.arange(job.width)
    ys = np.full(job.width, job.height // 2)
    for v in range(1, job.views):
        for k in [0, job.hyps // 2]:
            got = sample_view(job, maps, v, xs, ys, k).astype(np.float64)
            m, b = job.homo_m[v].astype(np.float64), job.homo_b[v].astype(np.float64)
            inv = 0.05 + k * float(job.invd_step)
            q = m @ np.stack([xs, ys, np.ones_like(xs)]).astype(np.float64) + inv * b[:, None]
            u, w = q[0] / q[2], q[1] / q[2]
            for c in range(0, job.channels, 7):
                ref = ndimage.map_coordinates(maps[v][:, :, c].astype(np.float64), [w, u], order=1,
                                              mode="grid-constant", cval=0.0)
                err = np.max(np.abs(ref - got[:, c]))
                assert err < 0.02, f"sampling differs from scipy by {err}"


def functional(seed, out):
    rng = np.random.default_rng(seed)
    job = make_job(rng, 3, 20, 14, 64, 32, 2)
    maps = make_maps(rng, job)
    check_sampling(job, maps)
    case = Case(job, maps, 0x0000, 512)

    # Cost over a rectangle, part of it projecting off the map.
    npix = 12
    xs = np.array([14 + p % 4 for p in range(npix)])
    ys = np.array([3 + p // 4 for p in range(npix)])
    ref = np.float16(rng.normal(size=(npix, job.channels)))
    case.expect(case.op(1, npix, xs, ys, ref, rect=(14, 3, 3)))

    # Cost over a gathered list with depth-cache windows.
    npix = 20
    xs = rng.integers(0, job.width, size=npix)
    ys = rng.integers(0, job.height, size=npix)
    ref = np.float16(rng.normal(size=(npix, job.channels)))
    nw = job.hyps >> job.log2r
    wins = [(int(rng.random() < 0.6), int(rng.integers(0, job.hyps - nw + 1))) for _ in range(npix)]
    case.expect(case.op(1, npix, xs, ys, ref, list_mode=True, seqf=True, windows=wins))

    # Sample mode over a few hypotheses, issued back to back with a cost op.
    npix = 6
    xs = np.array([2 + p for p in range(npix)])
    ys = np.array([9] * npix)
    ref = np.float16(rng.normal(size=(npix, job.channels)))
    words = case.op(0, npix, xs, ys, ref, rect=(2, 9, 63), k0=5, kn=3)
    case.expect(words)

    # Skipped ops, with and without lookups, then an illegal cache region and a short W range.
    case.op(1, 4, xs[:4], ys[:4], ref[:4], seqf=True, skip=True)
    case.op(1, 4, xs[:4], ys[:4], ref[:4], skip=True, load=False)
    case.op(1, 4, xs[:4], ys[:4], ref[:4], rb_len=100, fault=1, load=False)
    short = case.op(1, 4, xs[:4], ys[:4], ref[:4], rect=(2, 9, 63), w_len=5, fault=2, expect=False, load=False)
    case.cmds.append("wait")
    del short

    # Tap cache returns overwritten data: the region is overwritten and the map changed between ops.
    npix = 8
    xs = np.array([4 + p % 4 for p in range(npix)])
    ys = np.array([5 + p // 4 for p in range(npix)])
    ref = np.float16(rng.normal(size=(npix, job.channels)))
    first = case.op(1, npix, xs, ys, ref, rect=(4, 5, 3))
    case.expect(first)
    for word in range(0, 512, 3):
        case.cmds.append(f"spmw {word:x} {'5a' * 64}")
    case.cmds.append(f"wnote 0 200 0 0")
    case.expect(case.op(1, npix, xs, ys, ref, rect=(4, 5, 3)))
    maps[1] = np.float16(rng.normal(size=maps[1].shape))
    new_lines = layout_lines(job, maps[1], 1, MAP_BASE, case.view_stride())
    for addr, data in sorted(new_lines.items()):
        case.cmds.append(f"dramw {addr >> 6:x} {data[::-1].hex()}")
    case.cmds.append(f"wnote 0 0 {MAP_BASE + case.view_stride():x} 40")
    case.expect(case.op(1, npix, xs, ys, ref, rect=(4, 5, 3)))

    # Operations back to back, so that each is checked, loaded and looked up while the one before runs.
    # A skipped lookup, a sample op and an illegal op sit between them.
    batch = []
    count = 12
    bxs = rng.integers(0, job.width, size=count)
    bys = rng.integers(0, job.height, size=count)
    bref = np.float16(rng.normal(size=(count, job.channels)))
    bwins = [(int(rng.random() < 0.7), int(rng.integers(0, job.hyps - nw + 1))) for _ in range(count)]
    batch.append((case.op(1, count, bxs, bys, bref, list_mode=True, seqf=True, windows=bwins, load="preload",
                          ra_base=0x1100, w_base=0x1900), 0x1900))
    case.op(1, 4, bxs[:4], bys[:4], bref[:4], seqf=True, skip=True, load=False)
    bxs = np.array([3 + p % 5 for p in range(10)])
    bys = np.array([6 + p // 5 for p in range(10)])
    bref = np.float16(rng.normal(size=(10, job.channels)))
    batch.append((case.op(0, 10, bxs, bys, bref, rect=(3, 6, 4), k0=20, kn=2, load="preload", ra_base=0x1140,
                          w_base=0x1940), 0x1940))
    bwins = [(int(rng.random() < 0.7), int(rng.integers(0, job.hyps - nw + 1))) for _ in range(10)]
    batch.append((case.op(1, 10, bxs, bys, bref, rect=(3, 6, 4), seqf=True, windows=bwins, load="preload",
                          ra_base=0x1180, w_base=0x1A00), 0x1A00))
    case.op(1, 4, bxs[:4], bys[:4], bref[:4], rb_len=100, fault=1, load=False)
    batch.append((case.op(1, 10, bxs, bys, bref, rect=(3, 6, 4), load="preload", ra_base=0x11C0, w_base=0x1A40),
                  0x1A40))
    for index, (words, w_base) in enumerate(batch):
        case.expect(words, w_base=w_base, wait=index == 0)

    # Operations of one mode and one cache key back to back, so that each one's taps follow the one
    # before into the pipeline. The middle one of each group has a short W range, so its range fault
    # arrives while the one before drains and must not reach that one's retire.
    follow = []
    for index, (mode, k0, kn) in enumerate([(1, 0, 0), (1, 0, 0), (1, 0, 0), (0, 3, 2), (0, 9, 1), (0, 17, 3)]):
        fxs = np.array([(3 * index + p % 4) % job.width for p in range(8)])
        fys = np.array([(index + p // 4) % job.height for p in range(8)])
        fref = np.float16(rng.normal(size=(8, job.channels)))
        rect = (int(fxs[0]), int(fys[0]), 3)
        ra_base = 0x1200 + 0x20 * index
        w_base = 0x1400 + 0x80 * index
        if index % 3 == 1:
            case.op(mode, 8, fxs, fys, fref, rect=rect, k0=k0, kn=kn, w_len=5, fault=2, expect=False,
                    load="preload", ra_base=ra_base, w_base=w_base)
        else:
            follow.append((case.op(mode, 8, fxs, fys, fref, rect=rect, k0=k0, kn=kn, load="preload",
                                   ra_base=ra_base, w_base=w_base), w_base))
    for index, (words, w_base) in enumerate(follow):
        case.expect(words, w_base=w_base, wait=index == 0)

    # Abort in mid-operation, then a reset in mid-operation with an issue in the first cycle after it.
    case.op(1, npix, xs, ys, ref, rect=(4, 5, 3), expect=False)
    case.cmds.append("abort 12c")
    case.expect(case.op(1, npix, xs, ys, ref, rect=(4, 5, 3)))
    case.op(1, npix, xs, ys, ref, rect=(4, 5, 3), expect=False)
    case.cmds.append("reset 96")
    case.tag = 0
    words = case.op(1, npix, xs, ys, ref, rect=(4, 5, 3), load=False)
    case.expect(words)
    case.write(out)


def throughput(seed, out, vertical):
    rng = np.random.default_rng(seed)
    job = make_job(rng, 4, 64, 64, 128, 128, 2, vertical=vertical)
    maps = make_maps(rng, job)
    case = Case(job, maps, 0x0000, 4096)
    npix = 64
    xs = np.array([28 + p % 8 for p in range(npix)])
    ys = np.array([20 + p // 8 for p in range(npix)])
    ref = np.float16(rng.normal(size=(npix, job.channels)))
    case.expect(case.op(1, npix, xs, ys, ref, rect=(28, 20, 7)))
    case.write(out)


def hashed(seed, out, views, motion):
    """Four 8 by 8 cost batches issued back to back, depth cache on and every lookup hitting.

    The sweep is centred on the windows (hypothesis 55 projects onto the pixel itself), so that every
    tap of a window lands on the map.
    """
    rng = np.random.default_rng(seed)
    job = make_job(rng, views, 64, 64, 128, 128, 3, invd_base=-55 / 128, motion=motion)
    maps = make_maps(rng, job)
    case = Case(job, maps, 0x0000, 4096)
    nw = job.hyps >> job.log2r
    results = []
    for batch in range(4):
        x0, y0 = 24 + 8 * (batch % 2), 20 + 8 * (batch // 2)
        xs = np.array([x0 + p % 8 for p in range(64)])
        ys = np.array([y0 + p // 8 for p in range(64)])
        ref = np.float16(rng.normal(size=(64, job.channels)))
        wins = [(1, int(44 + rng.integers(0, 6))) for _ in range(64)]
        assert all(0 <= w[1] <= job.hyps - nw for w in wins)
        ra_base, w_base = 0x1000 + 0x100 * batch, 0x1400 + 0x200 * batch
        words = case.op(1, 64, xs, ys, ref, rect=(x0, y0, 7), seqf=True, windows=wins, load="preload",
                        ra_base=ra_base, w_base=w_base)
        results.append((words, w_base))
    for index, (words, w_base) in enumerate(results):
        case.expect(words, w_base=w_base, wait=index == 0)
    case.write(out)


def sample_stream(seed, out, motion):
    """Sample mode on one 8 by 8 batch, 16 operations of two hypotheses each, issued back to back.

    Results alternate between two W regions, so only the last two operations are checked here. The
    functional cases check sample mode in full.
    """
    rng = np.random.default_rng(seed)
    job = make_job(rng, 4, 64, 64, 128, 128, 2, invd_base=-64 / 128, motion=motion)
    maps = make_maps(rng, job)
    case = Case(job, maps, 0x0000, 4096)
    xs = np.array([28 + p % 8 for p in range(64)])
    ys = np.array([28 + p // 8 for p in range(64)])
    ref = np.float16(rng.normal(size=(64, job.channels)))
    results = []
    for index in range(16):
        w_base = 0x1000 if index % 2 == 0 else 0x1600
        words = case.op(0, 64, xs, ys, ref, rect=(28, 28, 7), k0=48 + 2 * index, kn=1, load="preload",
                        ra_base=0x1C00, w_base=w_base)
        results.append((words, w_base))
    for index, (words, w_base) in enumerate(results[-2:]):
        case.expect(words, w_base=w_base, wait=index == 0)
    case.write(out)


# Tap positions far outside the map or not finite, as (M02, M12, M22, b0) bit patterns with pixel (0, 0),
# so that u = M02 and w = M12 at every hypothesis unless b0 is set.
F32_ONE, F32_HALF, F32_THREE_QUARTERS = 0x3F800000, 0x3F000000, 0x3F400000
FAR_POSITIONS = [(f32bits(u), F32_HALF, F32_ONE, 0) for u in (2.0**17, -2.0**17, 2.0**20, 2.0**23, 1e9)]
FAR_POSITIONS += [(F32_THREE_QUARTERS, F32_HALF, F32_ONE, f32bits(2.0**20))]  # u = 0.75 + 2^20 inv
FAR_POSITIONS += [(f32bits(u), F32_HALF, F32_ONE, 0)
                  for u in (65536.5, 98304.0, 100000.25, 131071.5, 150000.25, 262144.0)]
FAR_POSITIONS += [(F32_THREE_QUARTERS, F32_HALF, m22, 0) for m22 in (0x80000000, 0x00000000, 0x7FC00000)]
FAR_POSITIONS += [(m02, F32_HALF, F32_ONE, 0) for m02 in (0x7F800000, 0xFF800000, 0x7FC00000)]
FAR_POSITIONS += [(F32_THREE_QUARTERS, 0x7FC00000, F32_ONE, 0)]
FAR_POSITIONS += [(0x7F7FFFFF, F32_HALF, 0x00800000, 0)]  # u overflows to infinity
FAR_GROUPS = (len(FAR_POSITIONS) + 1) // 2


def far_taps(seed, out, group):
    """Two far positions on views 1 and 3 and an on-map control on view 2, in sample and cost mode."""
    assert 0 <= group < FAR_GROUPS, f"group {group} outside 0 to {FAR_GROUPS - 1}"
    rng = np.random.default_rng(seed + group)
    bits = np.zeros((4, 3, 3), dtype=np.uint32)
    offsets = np.zeros((4, 3), dtype=np.uint32)
    bits[:, 0, 0] = bits[:, 1, 1] = F32_ONE
    placed = FAR_POSITIONS[2 * group:2 * group + 2]
    control = (f32bits(1.25), f32bits(2.5), F32_ONE, 0)
    for view, (m02, m12, m22, b0) in zip((1, 2, 3), (placed[0], control, placed[-1])):
        bits[view, 0, 2], bits[view, 1, 2], bits[view, 2, 2] = m02, m12, m22
        offsets[view, 0] = b0
    job = Job(4, 8, 8, 32, 16, 2, 0.125, 0.0625, bits.view(np.float32), offsets.view(np.float32))
    maps = make_maps(rng, job)
    case = Case(job, maps, 0x0000, 512)
    ref = np.float16(rng.normal(size=(1, job.channels)))
    xs, ys = np.array([0]), np.array([0])
    case.expect(case.op(0, 1, xs, ys, ref, rect=(0, 0, 0), k0=0, kn=15))
    case.expect(case.op(1, 1, xs, ys, ref, rect=(0, 0, 0)))
    case.write(out)


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--kind", choices=["functional", "throughput", "vertical", "hashed", "hashed_v2", "sample",
                                           "far"], default="functional")
    parser.add_argument("--group", type=int, default=0, help="pair of far positions, 0 to FAR_GROUPS - 1")
    parser.add_argument("--motion", type=float, default=1.0, help="scale of the tap motion per hypothesis")
    args = parser.parse_args()
    if args.kind == "functional":
        functional(args.seed, args.out)
    elif args.kind == "far":
        far_taps(args.seed, args.out, args.group)
    elif args.kind == "sample":
        sample_stream(args.seed, args.out, args.motion)
    elif args.kind.startswith("hashed"):
        hashed(args.seed, args.out, 2 if args.kind == "hashed_v2" else 4, args.motion)
    else:
        throughput(args.seed, args.out, args.kind == "vertical")
