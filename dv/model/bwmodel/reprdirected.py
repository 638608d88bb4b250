import math

import numpy as np

from . import fp, shdirected, sparse

U32 = 2.0 ** -24  # unit roundoff of FP32
BANDWIDTHS = {"BETA_X": 4.0, "BETA_F": 3.0, "BETA_D": 1.0, "EPSILON": 0.01}
DEPTH = 2.0
CAMERA = {"inv_fx": 1 / 50.0, "inv_fy": 1 / 52.0, "cx": 8.0, "cy": 8.0,
          "rot": [1.0, 0.0, 0.0, 0.0, 1.0, 0.0, 0.0, 0.0, 1.0], "trans": [0.0, 0.0, 0.0]}
# level, probes, absorbed pixels, largest coefficient magnitude
SETS = [(level, probes, 8, magnitude) for level in (0, 1) for probes in (4, 8)
        for magnitude in (1.0, 2.0 ** 4, 2.0 ** 8)]


class _Job:
    def __init__(self, values):
        self.values = values

    def f32(self, name):
        return np.float32(self.values[name])


def _bits(value):
    return int(fp.f32_bits(np.float32(value)))


def _random_f16(rng, count, magnitude):
    """FP16 values of mixed sign with magnitudes from magnitude / 16 to magnitude."""
    values = magnitude * rng.uniform(1 / 16, 1, count) * rng.choice([-1.0, 1.0], count)
    return values.astype(np.float16).astype(np.float64)


def _coefficients(rng, probes, nu, magnitude):
    """(probes, 48) FP32 coefficients. Column j cancels in the mix of probe
    j mod probes: a_p + nu sum_q a_q is about zero, with the others drawn at
    random and a_p the FP32 value among the neighbours of the solution that
    leaves the smallest exact residual."""
    values = np.zeros((probes, 48))
    for j in range(48):
        target = j % probes
        column = _random_f16(rng, probes, magnitude)
        others = column.sum() - column[target]
        solution = np.float32(-nu * others / (1 + nu))
        candidates = [solution]
        for _ in range(3):
            candidates += [np.nextafter(candidates[-2 if len(candidates) > 1 else 0], np.float32(np.inf)),
                           np.nextafter(candidates[-1], np.float32(-np.inf))]
        column[target] = float(min(candidates, key=lambda a: abs((1 + nu) * float(a) + nu * others)))
        values[:, j] = column
    return values


def _probe(index, probes, coefficients, rng, features):
    record = {
        "position": [_bits(v) for v in rng.normal(0, 1, 3)],
        "covariance": [_bits(v) for v in rng.uniform(0.01, 0.1, 6)],
        "opacity": _bits(rng.uniform(0.2, 0.8)),
        "sh32": [_bits(v) for v in coefficients[index]],
        "sh": [int(fp.f16_bits(fp.to_f16(np.float32(v)))) for v in coefficients[index]],
    }
    return sparse.Probe(index % 4, index // 4, _bits(DEPTH), record, features)


def run_set(level, probes, absorbed, magnitude, seed):
    """One directed tile through the model's soft assignment and mixing.
    Every probe has the same depth and the same features, and the variance is
    zero, so every absorbed pixel weighs 1 / probes on every probe. Returns
    rows of (probe, j, got, reference, error ulp, bound ulp)."""
    rng = np.random.default_rng(seed)
    nu = absorbed / probes ** 2
    coefficients = _coefficients(rng, probes, nu, magnitude)
    features = rng.normal(0, 1, (1, 32)).astype(np.float16)
    held = [_probe(p, probes, coefficients, rng, features) for p in range(probes)]
    tile = sparse.SparseTile(level, held, (0.0, DEPTH, 0.0), _Job(BANDWIDTHS))
    camera = {name: ([_bits(v) for v in value] if isinstance(value, list) else _bits(value))
              for name, value in CAMERA.items()}
    for i in range(absorbed):
        pixel = rng.normal(0, 1, (1, 32)).astype(np.float16)
        tile.absorb(4 + i % 4, 4 + i // 4, pixel, camera)
    weights = np.array(tile.weight_sums)
    assert np.allclose(weights, 1.0, atol=1e-6)

    inputs = coefficients.astype(np.float32).astype(np.float64)
    exact_weight = 1 + absorbed / probes
    rows = []
    for p in range(probes):
        got_bits = tile.representative(p)["sh"]
        mixing = np.array([float(tile.mix(p, q)) for q in range(probes)])
        c_model = float(sparse.recip(tile.weight[p]))
        for j in range(48):
            terms = np.concatenate([[inputs[p, j]], nu * inputs[:, j]])
            reference = terms.sum() / exact_weight
            got = float(np.uint16(got_bits[j]).view(np.float16))
            error = shdirected.sh_error(got, reference)
            bound = _bound(inputs[:, j], p, terms, mixing, nu, c_model, exact_weight, reference, probes)
            rows.append((p, j, got, reference, error, bound))
    return rows


def _bound(column, p, terms, mixing, nu, c_model, exact_weight, reference, probes):
    """Largest error in FP16 ulp of the reference: the fused steps of the mix
    (each at most half an FP32 ulp of its partial sum), the difference of the
    model's mixing weights and reciprocal from the exact ones, the product by
    the reciprocal and the final rounding to FP16."""
    total = float(np.abs(terms).sum())
    chain = probes * U32 * total * (1 + U32) ** probes
    weights = float(np.abs(mixing - nu) @ np.abs(column))
    mixed = abs(reference) * exact_weight + chain + weights
    reciprocal = mixed * abs(c_model - 1 / exact_weight)
    before = (chain + weights) / exact_weight + reciprocal + U32 * mixed * c_model * (1 + U32)
    last = 0.5 * shdirected.f16_ulp(abs(reference) + before)
    return (before + last) / shdirected.f16_ulp(reference)


def report(seed=11):
    """Rows of the accuracy report: (label, outputs, near zero, worst ulp,
    worst bound ulp, target misses, bound misses)."""
    lines = []
    for number, (level, probes, absorbed, magnitude) in enumerate(SETS):
        rows = run_set(level, probes, absorbed, magnitude, seed + number)
        errors = np.array([row[4] for row in rows])
        bounds = np.array([row[5] for row in rows])
        near = sum(abs(row[3]) < 2.0 ** -14 for row in rows)
        label = f"L{level}, {probes} probes, M 2^{int(math.log2(magnitude))}"
        lines.append((label, len(rows), near, float(errors.max()), float(bounds[errors.argmax()]),
                      int((errors > 4.0).sum()), int((errors > bounds).sum())))
    return lines
