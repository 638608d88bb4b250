import numpy as np

from . import fp, gaussian

ONE = np.float32(1.0)
ZERO = np.float32(0.0)
PAIRS = gaussian.PAIRS


def f32(value):
    return np.float32(value)


def add(a, b):
    return f32(fp.add(a, b))


def mul(a, b):
    return f32(fp.mul(a, b))


def fma(a, b, c):
    return f32(fp.fma(a, b, c))


def neg(a):
    return f32(fp.neg(f32(a)))


def recip(a):
    return f32(fp.recip(f32(a)))


def exp(a):
    return f32(fp.exp(f32(a)))


def fabs(a):
    return f32(fp.f32_from_bits(np.uint32(fp.f32_bits(f32(a))) & np.uint32(0x7FFFFFFF)))


def lt(a, b):
    return bool(f32(a) < f32(b))


def bits_value(bits):
    return f32(np.uint32(bits).view(np.float32))


def value_bits(value):
    return int(fp.f32_bits(f32(value)))


# SQUARED FEATURE DISTANCE

def lane_tree(values):
    level = fp.f32(values)
    while len(level) > 1:
        level = fp.add(level[0::2], level[1::2])
    return f32(level[0])


def feature_distance(pixel, probe):
    """pixel, probe: (S, 32) arrays of FP16. Slice sums in lane-tree order,
    then the slices in order."""
    total = None
    for s in range(pixel.shape[0]):
        t = fp.add(fp.to_f32(pixel[s]), fp.neg(fp.to_f32(probe[s])))
        # the first level squares the even lane alone and fuses the odd one
        tree = lane_tree(fp.fma(t[1::2], t[1::2], fp.mul(t[0::2], t[0::2])))
        total = tree if total is None else add(total, tree)
    return total


# TILE STATE

class Probe:
    def __init__(self, x, y, depth_bits, record, features, raw=None):
        self.x, self.y = x, y
        self.depth = bits_value(depth_bits)
        self.record = record
        self.features = features
        self.raw = raw  # FP16 attribute patterns, None for a probe read outside the ranges
        self.position = [bits_value(b) for b in record["position"]]
        self.offset = ZERO


class SparseTile:
    """Probe records, tile constants and the moment accumulators of one L0 or
    L1 tile, from its batch 0 to its representatives."""

    def __init__(self, level, probes, statistics, job):
        self.level = level  # 0 for L0, 1 for L1
        self.probes = probes
        self.job = job
        variance, mean_depth, deviation = (f32(v) for v in statistics[:3])
        self.variance = variance
        self.mean_depth, self.deviation = mean_depth, deviation
        self.k_x = recip(mul(job.f32("BETA_X"), job.f32("BETA_X")))
        self.k_f = recip(mul(job.f32("BETA_F"), job.f32("BETA_F")))
        if level == 1:
            g = recip(fma(job.f32("BETA_D"), deviation, job.f32("EPSILON")))
            for probe in probes:
                probe.offset = mul(fabs(add(probe.depth, neg(mean_depth))), g)
        count = len(probes)
        self.weight = [ONE] * count
        self.first = [[ZERO] * 3 for _ in range(count)]
        self.second = [[ZERO] * 6 for _ in range(count)]
        self.mixing = [[ZERO] * count for _ in range(count)]
        self.weight_sums = []  # float64 sum of r(i, p) per absorbed pixel
        self.absorbed = []  # (x, y, features) in queue order
        self.indices = []  # record index of each representative

    def weights(self, x, y, features):
        z = []
        for probe in self.probes:
            n = f32((x - probe.x) ** 2 + (y - probe.y) ** 2)
            distance = feature_distance(features, probe.features)
            e = fma(distance, self.k_f, mul(mul(self.variance, n), self.k_x))
            z.append(add(e, probe.offset) if self.level == 1 else e)
        z_min = z[0]
        for value in z[1:]:
            if lt(value, z_min):
                z_min = value
        k = [exp(neg(add(value, neg(z_min)))) for value in z]
        total = k[0]
        for value in k[1:]:
            total = add(total, value)
        c = recip(total)
        r = [mul(value, c) for value in k]
        winner = 0
        for p in range(1, len(r)):
            if lt(r[winner], r[p]):
                winner = p
        return r, winner

    def absorb(self, x, y, features, camera):
        """Returns the winning probe."""
        r, winner = self.weights(x, y, features)
        self.absorbed.append((x, y, features))
        self.weight_sums.append(sum(float(v) for v in r))
        depth = mul(r[0], self.probes[0].depth)
        for p in range(1, len(r)):
            depth = fma(r[p], self.probes[p].depth, depth)
        position = [bits_value(b) for b in gaussian.position(x, y, value_bits(depth), camera)]
        for p, probe in enumerate(self.probes):
            delta = [add(position[k], neg(probe.position[k])) for k in range(3)]
            self.weight[p] = add(self.weight[p], r[p])
            t = [mul(r[p], delta[k]) for k in range(3)]
            for k in range(3):
                self.first[p][k] = add(self.first[p][k], t[k])
            for index, (j, k) in enumerate(PAIRS):
                self.second[p][index] = fma(t[j], delta[k], self.second[p][index])
            for q in range(p, len(self.probes)):
                self.mixing[p][q] = fma(r[p], r[q], self.mixing[p][q])
        return winner

    def mix(self, p, q):
        return self.mixing[min(p, q)][max(p, q)]

    def representative(self, p):
        probe = self.probes[p]
        c = recip(self.weight[p])
        m = [mul(self.first[p][k], c) for k in range(3)]
        position = [value_bits(add(probe.position[k], m[k])) for k in range(3)]
        covariance = []
        for index, (j, k) in enumerate(PAIRS):
            sigma = bits_value(probe.record["covariance"][index])
            spread = fma(neg(m[j]), m[k], mul(self.second[p][index], c))
            covariance.append(value_bits(add(sigma, spread)))

        def average(values):
            total = values[p]
            for q in range(len(self.probes)):
                total = fma(self.mix(p, q), values[q], total)
            return mul(total, c)

        opacity = average([bits_value(other.record["opacity"]) for other in self.probes])
        if lt(ONE, opacity):
            opacity = ONE
        elif lt(opacity, ZERO):
            opacity = ZERO
        sh = []
        for j in range(48):
            values = [f32(fp.f32_from_bits(np.uint32(other.record["sh32"][j]))) for other in self.probes]
            sh.append(int(fp.f16_bits(fp.to_f16(average(values)))))
        return {"position": position, "covariance": covariance, "opacity": value_bits(opacity), "sh": sh}


def zero_record():
    return {"position": [0] * 3, "covariance": [0] * 6, "opacity": 0, "sh": [0] * 48, "sh32": [0] * 48}
