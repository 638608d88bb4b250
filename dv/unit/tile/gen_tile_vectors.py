#!/usr/bin/env python3
"""Operation streams and expected effects for the tile scheduler testbench."""

import argparse
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tile_ref  # noqa: E402

tile_ref._model()
from bwmodel import vec  # noqa: E402

INCLUDE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                       "..", "rtl", "include")


def fields(name):
    out = {}
    with open(os.path.join(INCLUDE, name)) as header:
        for line in header:
            match = re.match(r"localparam (?:\[\d+:0\] )?(BW_\w+) = (?:\d+'[hd])?(\w+);", line)
            if match:
                text = match.group(2)
                try:
                    out[match.group(1)] = int(text, 16) if "'h" in line else int(text)
                except ValueError:
                    pass
    return out


JOB = fields("bw_job.vh")
DEFS = fields("bw_defs.vh")

OPC_BEGIN, OPC_GATHER, OPC_DECIDE, OPC_EMIT = 0x10, 0x11, 0x12, 0x13
FAULT_ILLEGAL, FAULT_RANGE, FAULT_QUAT, FAULT_DECERR, FAULT_SLVERR = 0, 1, 2, 3, 4
RESP = {"okay": 0, "slverr": 2, "decerr": 3}
QUAT_MARK = 0x7F800000
HAS_SAES = True
ROTATION = (0.8, -0.6, 0.0, 0.6, 0.8, 0.0, 0.0, 0.0, 1.0)


def f32(value):
    return int(np.array(np.float32(value)).view(np.uint32))


def instr(opc, ra=(0, 0), rb=(0, 0), w=(0, 0), npix=0, ops=0):
    word = opc
    word |= ra[0] << DEFS["BW_I_RA_BASE"] | ra[1] << DEFS["BW_I_RA_LEN"]
    word |= rb[0] << DEFS["BW_I_RB_BASE"] | rb[1] << DEFS["BW_I_RB_LEN"]
    word |= w[0] << DEFS["BW_I_W_BASE"] | w[1] << DEFS["BW_I_W_LEN"]
    word |= npix << DEFS["BW_I_NPIX"]
    word |= ops << DEFS["BW_I_OPS"]
    return word


def feature_word(x, y, s, salt):
    value = x | (y << 16) | (s << 32) | (salt << 48)
    word = 0
    for k in range(8):
        word |= ((value * (2 * k + 1)) & ((1 << 64) - 1)) << (64 * k)
    return word


class Stream:
    def __init__(self):
        self.lines = []
        self.mem = {}
        self.counts = {"ops": 0}

    def job(self, width, height, channels, log2t, tau_f=0.2, tau_d=0.1,
            betas=(2.0, 1.5, 1.0, 1e-5)):
        cfg = width << JOB["BW_JOB_MAP_W"] | height << JOB["BW_JOB_MAP_H"]
        cfg |= channels << JOB["BW_JOB_CHANNELS"] | log2t << JOB["BW_JOB_LOG2T"]
        cfg |= f32(tau_f) << JOB["BW_JOB_TAU_F"] | f32(tau_d) << JOB["BW_JOB_TAU_D"]
        beta_bits = [f32(v) for v in betas]
        for name, bits in zip(("BETA_X", "BETA_F", "BETA_D", "EPSILON"), beta_bits):
            cfg |= bits << JOB["BW_JOB_" + name]
        camera = dict(inv_fx=f32(1 / 96), inv_fy=f32(1 / 90), cx=f32(width / 2 + 0.25),
                      cy=f32(height / 2 - 0.5), rot=[f32(v) for v in ROTATION],
                      trans=[f32(0.75), f32(-1.25), f32(0.5)])
        cfg |= camera["inv_fx"] << JOB["BW_JOB_REF_INV_FX"] | camera["inv_fy"] << JOB["BW_JOB_REF_INV_FY"]
        cfg |= camera["cx"] << JOB["BW_JOB_REF_CX"] | camera["cy"] << JOB["BW_JOB_REF_CY"]
        for k in range(9):
            cfg |= camera["rot"][k] << (JOB["BW_JOB_REF_ROT"] + 32 * k)
        for k in range(3):
            cfg |= camera["trans"][k] << (JOB["BW_JOB_REF_TRANS"] + 32 * k)
        self.lines.append(f"J {cfg:x}")
        self.cfg = dict(width=width, height=height, slices=channels // 32,
                        side=1 << log2t, tau_f=f32(tau_f), tau_d=f32(tau_d),
                        betas=beta_bits, camera=camera)

    def poke(self, addr, value):
        self.mem[addr] = value
        self.lines.append(f"M {addr:x} {value:x}")

    def op(self, word, fault=0, path=None, resp="okay", skip=0, beats=(),
           check=()):
        self.lines.append(f"O {word:x} {skip} {RESP[resp]} {fault:x} "
                          f"{-1 if path is None else path}")
        for kind, pix, aux, rec in beats:
            self.lines.append(f"R {kind} {pix:x} {aux:x} {rec:x}")
        for addr in check:
            self.lines.append(f"W {addr:x} {self.mem.get(addr, 0):x}")
        self.counts["ops"] += 1


def run_tile(stream, rng, tx, ty, row_split=False, emit=True, resp="okay"):
    cfg = stream.cfg
    side, slices = cfg["side"], cfg["slices"]
    geo = tile_ref.geometry(tx, ty, side, cfg["width"], cfg["height"])
    order = tile_ref.queue(geo, side)
    assert sorted(order) == sorted((x, y) for y in range(geo["h"])
                                   for x in range(geo["w"]))
    probe_set = tile_ref.probes(geo, side)
    assert order[:len(probe_set)] == probe_set
    stream.op(instr(OPC_BEGIN, ops=tx | (ty << 6)), path=2)

    salt = int(rng.integers(1 << 12))
    ra_base = 0x0000
    w_base = 0x1800
    rows = geo["h"]
    bands = [(0, rows)]
    if row_split and rows > 2:
        bands = [(0, rows // 2), (rows // 2, rows - rows // 2)]
    batches = -(-len(order) // 64)
    for batch in range(batches):
        batch_pixels = order[64 * batch:64 * batch + 64]
        npix = len(batch_pixels)
        w_len = 2 + npix * slices
        for row0, count in bands:
            for y in range(row0, row0 + count):
                for x in range(geo["w"]):
                    for s in range(slices):
                        addr = ra_base + ((y - row0) * geo["w"] + x) * slices + s
                        stream.poke(addr, feature_word(geo["x0"] + x,
                                                       geo["y0"] + y, s, salt))
            coords = 0
            for i, (x, y) in enumerate(batch_pixels):
                coords |= (((geo["y0"] + y) << 8) | (geo["x0"] + x)) << (16 * i)
                if row0 <= y < row0 + count:
                    for s in range(slices):
                        stream.mem[w_base + 2 + i * slices + s] = feature_word(
                            geo["x0"] + x, geo["y0"] + y, s, salt)
            stream.mem[w_base] = coords & ((1 << 512) - 1)
            stream.mem[w_base + 1] = coords >> 512
            ra_len = count * geo["w"] * slices
            stream.op(instr(OPC_GATHER, ra=(ra_base, ra_len), w=(w_base, w_len),
                            npix=npix, ops=batch | (row0 << 5)),
                      check=range(w_base, w_base + w_len))

    # statistics exactly at a threshold and just below it
    stats_addr = 0x1000
    choice = int(rng.integers(4))
    tau_f, tau_d = cfg["tau_f"], cfg["tau_d"]
    var = [tau_f, tau_f - 1, tau_f + 1, 0x7FC00000][choice]
    std = [tau_d - 1, tau_d, tau_d - 1, tau_d][choice]
    stream.poke(stats_addr, var | (f32(1.5) << 32) | (std << 64))
    path = tile_ref.decide(var, std, tau_f, tau_d, HAS_SAES)
    stream.op(instr(OPC_DECIDE, ra=(stats_addr, 1)), path=path)

    if not emit:
        return
    if path != 2:
        sparse_emit(stream, rng, geo, order, path, stats=(var, f32(1.5), std))
        return
    depth_base, row_base = 0x1100, 0x1200
    for batch in range(batches):
        batch_pixels = order[64 * batch:64 * batch + 64]
        npix = len(batch_pixels)
        depths = 0
        beats = []
        fault = 0
        for i, (x, y) in enumerate(batch_pixels):
            depth = f32(rng.uniform(0.5, 9.0))
            if rng.random() < 0.03:
                depth = QUAT_MARK
                fault |= 1 << FAULT_QUAT
            depths |= depth << (32 * i)
            item = ((geo["x0"] + x) | ((geo["y0"] + y) << 9) | (depth << 18)
                    | ((row_base + 2 * i) << 50)
                    | (tile_ref.slot(geo, x, y) << 63))
            beats.append((0, tile_ref.slot(geo, x, y), 0, item))
        for word in range(-(-npix // 16)):
            stream.poke(depth_base + word,
                        (depths >> (512 * word)) & ((1 << 512) - 1))
        last = batch == batches - 1
        if last:
            beats.append((2, 0, geo["index"] | (geo["w"] * geo["h"]) << 16, 0))
        beats.append((3, 0, 0, 0))
        if last and resp == "slverr":
            fault |= 1 << FAULT_SLVERR
        if last and resp == "decerr":
            fault |= 1 << FAULT_DECERR
        stream.op(instr(OPC_EMIT, ra=(depth_base, -(-npix // 16)),
                        rb=(row_base, 2 * npix), npix=npix,
                        ops=batch | (int(last) << 5)),
                  fault=fault, resp=resp if last else "okay", beats=beats,
                  path=path)


def half(value):
    return int(np.array(np.float16(value)).view(np.uint16))


def features(rng, slices, flavour, index, probe_index):
    """S slices of 32 FP16 patterns for one pixel."""
    if flavour == "flat":
        return [[half(0.25)] * 32 for _ in range(slices)]
    if flavour == "onehot":
        out = [[0] * 32 for _ in range(slices)]
        channel = (probe_index if probe_index is not None else index) % (32 * slices)
        out[channel // 32][channel % 32] = half(1.0)
        return out
    return [[half(v) for v in rng.normal(0.0, 0.4, 32)] for _ in range(slices)]


def probe_record(rng, x, y, depth, camera):
    _, gaussian = tile_ref._model()
    pos = [int(v) for v in gaussian.position(x, y, depth, camera)]
    cov = [f32(v) for v in (0.02, 0.001, -0.002, 0.03, 0.0005, 0.015)]
    cov = [f32(float(np.frombuffer(np.uint32(c).tobytes(), np.float32)[0]) * rng.uniform(0.5, 2.0))
           for c in cov]
    # The mix takes the FP32 values and the record holds them rounded to FP16.
    wide = rng.normal(0.0, 0.3, 48).astype(np.float32)
    sh32 = [int(v) for v in wide.view(np.uint32)]
    sh = [int(v) for v in wide.astype(np.float16).view(np.uint16)]
    return dict(pos=pos, cov=cov, opacity=f32(rng.uniform(0.05, 0.95)), sh=sh, sh32=sh32)


def sparse_emit(stream, rng, geo, order, path, stats, flavour="random", quat_probe=None,
                expect_fault=0, probe_feats=None, probe_depths=None):
    """EMIT every batch of an L0 or L1 tile with its expected writer items."""
    cfg = stream.cfg
    slices = cfg["slices"]
    side = cfg["side"]
    probes_local = tile_ref.probes(geo, side)
    count = len(probes_local)
    w_base, depth_base, row_base = 0x1800, 0x1100, 0x1200
    feats = {}
    for i, (x, y) in enumerate(order):
        feats[(x, y)] = features(rng, slices, flavour, i, i if i < count else None)
    if flavour == "onehot":
        # absorbed pixels share the one-hot pattern of a probe, one at a time
        for i, (x, y) in enumerate(order[count:]):
            feats[(x, y)] = [list(s) for s in feats[order[i % count]]]
    if probe_feats is not None:
        for i in range(count):
            feats[order[i]] = probe_feats[i]
    probes = []
    for p, (x, y) in enumerate(probes_local):
        depth = f32(rng.uniform(2.0, 4.0)) if probe_depths is None else probe_depths[p]
        gx, gy = geo["x0"] + x, geo["y0"] + y
        rec = probe_record(rng, gx, gy, depth, cfg["camera"])
        probes.append(dict(x=gx, y=gy, slot=tile_ref.slot(geo, x, y), depth=depth,
                           feat=feats[(x, y)], rec=rec, local=(x, y)))
    pixels = [dict(x=geo["x0"] + x, y=geo["y0"] + y, slot=tile_ref.slot(geo, x, y), feat=feats[(x, y)])
              for x, y in order[count:]]
    aliases, reps, weights = tile_ref.sparse_tile(path == 1, stats, cfg["betas"], cfg["camera"],
                                                  probes, pixels)
    for r in weights:
        total = sum(float(np.frombuffer(np.uint32(v).tobytes(), np.float32)[0]) for v in r)
        assert abs(total - 1.0) <= 2 ** -10, f"weights sum to {total}"
    for p, probe in enumerate(probes):
        rec = tile_ref.record_bits(probe["rec"])
        wide = tile_ref.sh32_bits(probe["rec"])
        stream.lines.append(f"G {probe['slot']:x} {rec:x} {wide:x} {int(p == quat_probe)}")
    batches = -(-len(order) // 64)
    alias_at = 0
    for batch in range(batches):
        batch_pixels = order[64 * batch:64 * batch + 64]
        npix = len(batch_pixels)
        for i, (x, y) in enumerate(batch_pixels):
            for s in range(slices):
                word = 0
                for l, h in enumerate(feats[(x, y)][s]):
                    word |= h << (16 * l)
                stream.poke(w_base + 2 + i * slices + s, word)
        fault = 0
        beats = []
        if batch == 0:
            depths = 0
            for p, probe in enumerate(probes):
                depths |= probe["depth"] << (32 * p)
            stream.poke(depth_base, depths)
            if quat_probe is not None:
                fault |= 1 << FAULT_QUAT
        absorbed = npix - (count if batch == 0 else 0)
        for slot, winner in aliases[alias_at:alias_at + absorbed]:
            beats.append((1, slot, winner, 0))
        alias_at += absorbed
        last = batch == batches - 1
        if last:
            for p, probe in enumerate(probes):
                beats.append((0, probe["slot"], 0, tile_ref.record_bits(reps[p])))
            beats.append((2, 0, geo["index"] | (geo["w"] * geo["h"]) << 16, 0))
        beats.append((3, 0, 0, 0))
        stream.op(instr(OPC_EMIT, ra=(depth_base, -(-npix // 16)), rb=(row_base, 2 * npix),
                        w=(w_base, 2 + npix * slices), npix=npix,
                        ops=batch | (int(last) << 5)),
                  fault=fault | expect_fault, beats=beats, path=path)
    return probes


def sparse_run(stream, rng, tx, ty, path, flavour="random", quat_probe=None):
    cfg = stream.cfg
    side = cfg["side"]
    geo = tile_ref.geometry(tx, ty, side, cfg["width"], cfg["height"])
    order = tile_ref.queue(geo, side)
    stream.op(instr(OPC_BEGIN, ops=tx | (ty << 6)), path=2)
    stats_addr = 0x1000
    var = f32(0.05) if path == 0 else f32(0.5)
    std = f32(0.03)
    mean = f32(3.0)
    stream.poke(stats_addr, var | (mean << 32) | (std << 64))
    want = tile_ref.decide(var, std, cfg["tau_f"], cfg["tau_d"], HAS_SAES)
    stream.op(instr(OPC_DECIDE, ra=(stats_addr, 1)), path=want)
    if want == 2:
        return
    sparse_emit(stream, rng, geo, order, want, (var, mean, std), flavour, quat_probe)


def stats_run(stream, rng, tx, ty, equal):
    """DECIDE on the statistics word of the reference REDUCE over the probes.

    equal="depths" gives every probe one depth and spread features, which must
    take L1. equal="features" gives every probe one feature vector, which must
    take L0. The EMIT batches of the tile follow on the path taken.
    """
    cfg = stream.cfg
    side, slices = cfg["side"], cfg["slices"]
    geo = tile_ref.geometry(tx, ty, side, cfg["width"], cfg["height"])
    order = tile_ref.queue(geo, side)
    count = len(tile_ref.probes(geo, side))
    if equal == "depths":
        feats = [[[half(v) for v in rng.normal(0.0, 1.0, 32)] for _ in range(slices)] for _ in range(count)]
        depths = [f32(rng.uniform(2.0, 4.0))] * count
    else:
        shared = [[half(v) for v in rng.normal(0.0, 1.0, 32)] for _ in range(slices)]
        feats = [[list(s) for s in shared] for _ in range(count)]
        depths = [f32(rng.uniform(2.0, 4.0)) for _ in range(count)]
    values = np.array(feats, dtype=np.uint16).view(np.float16).astype(np.float32)
    depth_values = np.array(depths, dtype=np.uint32).view(np.float32)
    var, mean, std = (f32(v) for v in vec.tile_statistics(values, depth_values))
    want = tile_ref.decide(var, std, cfg["tau_f"], cfg["tau_d"], HAS_SAES)
    assert want == (1 if equal == "depths" else 0), f"equal {equal}: statistics {var:x} {std:x} give path {want}"
    stream.op(instr(OPC_BEGIN, ops=tx | (ty << 6)), path=2)
    stream.poke(0x1000, var | (mean << 32) | (std << 64))
    stream.op(instr(OPC_DECIDE, ra=(0x1000, 1)), path=want)
    sparse_emit(stream, rng, geo, order, want, (var, mean, std), probe_feats=feats, probe_depths=depths)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-saes", action="store_true")
    args = parser.parse_args()
    global HAS_SAES
    HAS_SAES = not args.no_saes
    rng = np.random.default_rng(args.seed)
    stream = Stream()

    # probe sets of full tiles, worked out by hand from the spec
    golden = {
        4: [(0, 0), (3, 0), (0, 3), (3, 3)],
        8: [(0, 0), (7, 0), (0, 7), (7, 7), (1, 1), (5, 5)],
        16: [(0, 0), (15, 0), (0, 15), (15, 15), (3, 3), (11, 11), (11, 3), (3, 11)],
        32: [(0, 0), (31, 0), (0, 31), (31, 31), (15, 15), (15, 4), (4, 15), (26, 15),
             (15, 26), (4, 4)],
    }
    for side, want in golden.items():
        got = tile_ref.probes(tile_ref.geometry(0, 0, side, 64, 64), side)
        assert got == want, f"probe set of T={side}: {got}"

    # tile sides 4 to 32 on maps with narrow border tiles
    for log2t, width, height, channels in ((2, 6, 5, 32), (3, 19, 13, 64),
                                          (4, 33, 18, 32), (5, 45, 33, 32),
                                          (5, 32, 32, 32), (3, 9, 9, 32)):
        stream.job(width, height, channels, log2t)
        side = 1 << log2t
        across, down = -(-width // side), -(-height // side)
        tiles = {(0, 0), (across - 1, down - 1), (across - 1, 0), (0, down - 1)}
        for tx, ty in sorted(tiles):
            run_tile(stream, rng, tx, ty, row_split=(log2t == 4),
                     resp=["okay", "slverr", "decerr"][int(rng.integers(3))])

    # tiles one pixel wide and one pixel high
    stream.job(33, 9, 32, 4)
    run_tile(stream, rng, 2, 0)
    stream.job(8, 17, 32, 3)
    run_tile(stream, rng, 0, 2)

    # L0 and L1 tiles at every side, with border tiles narrower than T
    if HAS_SAES:
        for log2t, width, height, channels in ((2, 7, 6, 32), (3, 13, 11, 64), (4, 20, 18, 32),
                                              (5, 40, 33, 32)):
            stream.job(width, height, channels, log2t)
            side = 1 << log2t
            across, down = -(-width // side), -(-height // side)
            for number, (tx, ty) in enumerate(sorted({(0, 0), (across - 1, down - 1),
                                                      (across - 1, 0), (0, down - 1)})):
                if log2t == 5 and number > 1:
                    break
                sparse_run(stream, rng, tx, ty, number % 2)
        # 256 channels, eight slices a pixel
        stream.job(8, 8, 256, 2)
        sparse_run(stream, rng, 1, 0, 1)
        sparse_run(stream, rng, 0, 1, 0, flavour="onehot")
        # whole batches at 64 and 128 channels for the rate measurement
        stream.job(32, 32, 64, 5)
        sparse_run(stream, rng, 0, 0, 0)
        stream.job(16, 16, 128, 4)
        sparse_run(stream, rng, 0, 0, 1)
        # flat and one-hot feature differences, a zero quaternion in a probe row
        stream.job(12, 12, 64, 3)
        sparse_run(stream, rng, 0, 0, 0, flavour="flat")
        sparse_run(stream, rng, 1, 0, 1, flavour="onehot")
        sparse_run(stream, rng, 0, 1, 1, quat_probe=2)
        # statistics of probes with equal depths and with equal features
        stream.job(16, 16, 64, 3)
        stats_run(stream, rng, 0, 0, "depths")
        stats_run(stream, rng, 1, 1, "features")
        stream.job(20, 18, 32, 4)
        stats_run(stream, rng, 1, 1, "depths")
        stats_run(stream, rng, 0, 1, "features")
        # two probes with equal weight: a three-wide border tile with flat features
        stream.job(7, 4, 32, 2)
        sparse_run(stream, rng, 1, 0, 0, flavour="flat")
        # tiles one pixel wide and one pixel high, and a 2 x 2 tile of probes only
        stream.job(33, 9, 32, 4)
        sparse_run(stream, rng, 2, 0, 1)
        stream.job(8, 17, 32, 3)
        sparse_run(stream, rng, 0, 2, 0)
        stream.job(6, 6, 32, 2)
        sparse_run(stream, rng, 1, 1, 0)
        # a later batch before the probe batch, and a probe batch shorter than P
        stream.job(16, 16, 32, 4)
        stream.op(instr(OPC_BEGIN, ops=0), path=2)
        stream.poke(0x1000, f32(0.01) | (f32(0.01) << 64))
        stream.op(instr(OPC_DECIDE, ra=(0x1000, 1)), path=0)
        stream.op(instr(OPC_EMIT, ra=(0x1100, 4), rb=(0x1200, 128), w=(0x1800, 66), npix=64,
                        ops=1), fault=1 << FAULT_ILLEGAL, path=0)
        stream.op(instr(OPC_EMIT, ra=(0x1100, 1), rb=(0x1200, 10), w=(0x1800, 7), npix=5),
                  fault=1 << FAULT_ILLEGAL, path=0)

    # two faults in one EMIT: a batch past the queue and a write error
    stream.job(6, 6, 32, 2)
    geo = tile_ref.geometry(1, 1, 4, 6, 6)
    stream.op(instr(OPC_BEGIN, ops=1 | (1 << 6)), path=2)
    stream.poke(0x1100, f32(2.0) | (f32(3.0) << 32) | (f32(4.0) << 64)
                | (f32(5.0) << 96) | (f32(6.0) << 128))
    order = tile_ref.queue(geo, 4)
    beats = []
    for i, (x, y) in enumerate(order):
        depth = f32(2.0 + i)
        item = ((geo["x0"] + x) | ((geo["y0"] + y) << 9) | (depth << 18)
                | ((0x1200 + 2 * i) << 50) | (tile_ref.slot(geo, x, y) << 63))
        beats.append((0, tile_ref.slot(geo, x, y), 0, item))
    beats.append((3, 0, 0, 0))
    stream.op(instr(OPC_EMIT, ra=(0x1100, 1), rb=(0x1200, 10), npix=5),
              fault=(1 << FAULT_RANGE) | (1 << FAULT_SLVERR), resp="slverr",
              beats=beats, path=2)

    # abort in the middle of a gather and of an emission, then carry on
    stream.job(40, 40, 32, 5)
    stream.op(instr(OPC_BEGIN, ops=0), path=2)
    stream.lines.append(f"X {instr(OPC_GATHER, ra=(0, 1024), w=(0x1800, 66), npix=64):x}")
    stream.lines.append(f"X {instr(OPC_EMIT, ra=(0x1100, 4), rb=(0x1200, 128), npix=64):x}")
    stream.op(instr(OPC_BEGIN, ops=1 | (1 << 6)), path=2)
    stream.poke(0x1000, 0 | (f32(0.01) << 64))
    stream.op(instr(OPC_DECIDE, ra=(0x1000, 1)), path=0 if HAS_SAES else 2)
    # abort an L0 emission while its probes are out or its pixels are absorbed
    stream.lines.append(f"X {instr(OPC_EMIT, ra=(0x1100, 4), rb=(0x1200, 128), w=(0x1800, 66), npix=64):x}")

    # nonzero reserved fields and a DECIDE without a statistics word, also skipped
    stream.op(instr(OPC_BEGIN, ops=1 | (1 << 6) | (1 << 12)), fault=1 << FAULT_ILLEGAL, path=0 if HAS_SAES else 2)
    stream.op(instr(OPC_GATHER, ra=(0, 64), w=(0x1800, 66), npix=4, ops=1 << 10),
              fault=1 << FAULT_ILLEGAL)
    stream.op(instr(OPC_DECIDE, ra=(0x1000, 1), ops=1 << 25), fault=1 << FAULT_ILLEGAL, skip=1)
    stream.op(instr(OPC_DECIDE, ra=(0x1000, 0)), fault=1 << FAULT_ILLEGAL, path=0 if HAS_SAES else 2)
    stream.op(instr(OPC_EMIT, ra=(0x1100, 1), rb=(0x1200, 10), npix=4, ops=1 << 6),
              fault=1 << FAULT_ILLEGAL)

    # a tile outside the map and a skipped EMIT
    stream.op(instr(OPC_BEGIN, ops=2 | (0 << 6)), fault=1 << FAULT_ILLEGAL)
    stream.op(instr(OPC_EMIT, ra=(0x1100, 1), rb=(0x1200, 10), npix=4),
              skip=1)

    stream.lines.append("E")
    with open(args.out, "w") as out:
        out.write("\n".join(stream.lines) + "\n")


if __name__ == "__main__":
    main()
