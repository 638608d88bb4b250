import json
import os

import numpy as np

from bwmodel import fp, fusedcases, mkcase, mx, vec

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases")


def _case(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        return json.load(handle)


def _region(setup, label):
    return next((start, end) for start, end, name in setup.regions if name == label)


def test_drain_ties_through_the_model():
    setup, _, machine, _, _ = mkcase.run_case(_case("mx_drain_ties"))
    start, _ = _region(setup, "output tile")
    pixels = fusedcases.DRAIN_PIXELS[0] * fusedcases.DRAIN_PIXELS[1]
    out = np.frombuffer(machine.memory.read(start, 64 * pixels, track=False), dtype=np.uint16).reshape(pixels, 32)
    # 1 + 2^-11 lies halfway between two FP16 values after the fused drain in FP32
    assert int(out[15, 0]) == 0x3C00
    image, weights, scale, bias = fusedcases._drain_design(np.random.default_rng(_case("mx_drain_ties")["seed"]))
    acc = np.zeros((pixels, 32), dtype=np.float32)
    for term in range(32):
        acc = acc + image[:, term:term + 1].astype(np.float32) * weights[term:term + 1, :].astype(np.float32)
    exact = (acc.astype(np.float64) * scale.astype(np.float64) + bias.astype(np.float64)).astype(np.float16)
    unfused = fp.f16_bits(fp.to_f16(fp.add(fp.mul(acc, scale), bias)))
    assert (out[:, :20] != exact.view(np.uint16)[:, :20]).any(), "no output tells FP32 then FP16 from one rounding"
    assert (out[:, 4:20] != unfused[:, 4:20]).sum() >= 8


def test_int8_drain_above_2_24():
    seen = []
    original = mx._accumulate_int8

    def recording(activations, weights):
        acc = original(activations, weights)
        seen.append(acc)
        return acc

    mx._accumulate_int8 = recording
    try:
        setup, _, machine, _, _ = mkcase.run_case(_case("mx_int8_drain_ties"))
    finally:
        mx._accumulate_int8 = original
    side = fusedcases.INT8_SIDE
    start, _ = _region(setup, "output tile")
    out = np.frombuffer(machine.memory.read(start, 64 * side * side, track=False), dtype=np.float16)
    out = out.reshape(side * side, 32)
    centre = (side // 2) * side + side // 2
    assert max(float(np.abs(acc.astype(np.float64)).max()) for acc in seen) > 2 ** 24
    assert np.isfinite(out).all(), "the scales must keep the outputs inside FP16"
    for channel, total in enumerate(fusedcases.int8_tie_sums()):
        exact = np.float16(total * fusedcases.INT8_SCALE)
        converted = float(np.float32(total)) * fusedcases.INT8_SCALE
        want = np.float16(np.float32(converted))
        assert float(want) != float(exact), "the sum must tell one rounding from two"
        assert int(out[centre, channel].view(np.uint16)) == int(fp.f16_bits(want)), channel


def test_equal_probes_take_their_paths():
    case = _case("stats_equal_probes")
    setup, _, machine, _, _ = mkcase.run_case(case)
    markers = np.arange(3 * 32, dtype=np.float16).reshape(3, 32) + 1
    assert len(setup.extra["scenarios"]) == len(fusedcases.STATS_SCENARIOS)
    for (slot_base, want), scenario in zip(setup.extra["scenarios"], fusedcases.STATS_SCENARIOS):
        taken = []
        for number, name in enumerate(fusedcases.PATH_NAMES):
            word = np.frombuffer(machine.memory.read(slot_base + 0x100 + 0x80 * number, 64, track=False),
                                 dtype=np.float16)
            if np.array_equal(word.view(np.uint16), markers[number].view(np.uint16)):
                taken.append(name)
        assert taken == [want], f"{scenario}: took {taken}"
        statistics = np.frombuffer(machine.memory.read(slot_base, 64, track=False), dtype=np.float32)
        assert not np.isnan(statistics[:3]).any() and not np.signbit(statistics[[0, 2]]).any()
        if scenario[2] == "equal":
            assert statistics[2] < fusedcases.TAU_D
        if scenario[1] == "equal":
            assert statistics[0] < fusedcases.TAU_F


def test_fused_lane_sums():
    rng = np.random.default_rng(21)
    left = rng.normal(0, 1, (5, 96)).astype(np.float32)
    right = rng.normal(0, 1, (5, 96)).astype(np.float32)
    got = vec.reduce_products(left, right, 32)
    lanes = fp.mul(left[:, :32], right[:, :32])
    for e in range(32, 96):
        lanes[:, e % 32] = fp.fma(left[:, e], right[:, e], lanes[:, e % 32])
    while lanes.shape[-1] > 1:
        lanes = fp.add(lanes[:, 0::2], lanes[:, 1::2])
    assert np.array_equal(fp.f32_bits(got), fp.f32_bits(lanes[:, 0]))
    unfused = vec.reduce_run(fp.mul(left, right), 32)
    assert (fp.f32_bits(got) != fp.f32_bits(unfused)).any()


def test_cancelling_representatives_stay_within_their_bound():
    from bwmodel import reprdirected

    for label, outputs, near, worst, bound, over_target, over_bound in reprdirected.report():
        assert outputs and near, label
        assert over_bound == 0, f"{label}: {over_bound} outputs over the bound"
