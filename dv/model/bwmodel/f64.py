import numpy as np
from scipy.ndimage import map_coordinates
from scipy.spatial.transform import Rotation

C1 = 0.4886025119029199
C2 = [1.0925484305920792, -1.0925484305920792, 0.31539156525252005, -1.0925484305920792, 0.5462742152960396]
C3 = [-0.5900435899266435, 2.890611442640554, -0.4570457994644658, 0.3731763325901154,
      -0.4570457994644658, 1.445305721320277, -0.5900435899266435]


def basis(directions, band):
    """Real SH of one band in the renderer convention, (n, 2 band + 1)."""
    x, y, z = directions[:, 0], directions[:, 1], directions[:, 2]
    if band == 1:
        return np.stack([-C1 * y, C1 * z, -C1 * x], axis=1)
    xx, yy, zz = x * x, y * y, z * z
    if band == 2:
        return np.stack([C2[0] * x * y, C2[1] * y * z, C2[2] * (2 * zz - xx - yy),
                         C2[3] * x * z, C2[4] * (xx - yy)], axis=1)
    return np.stack([C3[0] * y * (3 * xx - yy), C3[1] * x * y * z, C3[2] * y * (4 * zz - xx - yy),
                     C3[3] * z * (2 * zz - 3 * xx - 3 * yy), C3[4] * x * (4 * zz - xx - yy),
                     C3[5] * z * (xx - yy), C3[6] * x * (xx - 3 * yy)], axis=1)


_DIRECTIONS = np.random.default_rng(12345).normal(size=(64, 3))
_DIRECTIONS /= np.linalg.norm(_DIRECTIONS, axis=1, keepdims=True)


def sh_rotation(rotation, band):
    """Matrix D with c' = D c, from sum c'_m Y_m(r) = sum c_n Y_n(R^T r)."""
    before = basis(_DIRECTIONS, band)
    after = basis(_DIRECTIONS @ np.asarray(rotation), band)  # rows are (R^T r)^T
    solution, *_ = np.linalg.lstsq(before, after, rcond=None)
    return solution


def recurrence_bands(rotation, degree):
    """Ivanic-Ruedenberg recurrence in float64, signs turned to the renderer
    basis. For a matrix that is not exactly orthogonal, such as an FP32 view
    rotation, this is the map the hardware is specified to apply, and the
    least-squares fit is not."""
    r = np.asarray(rotation, dtype=np.float64)
    order = {-1: 1, 0: 2, 1: 0}
    d1 = {(m, n): r[order[m], order[n]] for m in (-1, 0, 1) for n in (-1, 0, 1)}
    bands = {1: d1}
    for l in range(2, degree + 1):
        prev = bands[l - 1]

        def p(i, a, b):
            if abs(a) > l - 1:
                return 0.0
            if abs(b) < l:
                return d1[(i, 0)] * prev[(a, b)]
            if b == l:
                return d1[(i, 1)] * prev[(a, l - 1)] - d1[(i, -1)] * prev[(a, 1 - l)]
            return d1[(i, 1)] * prev[(a, 1 - l)] + d1[(i, -1)] * prev[(a, l - 1)]

        band = {}
        for m in range(-l, l + 1):
            for n in range(-l, l + 1):
                delta = 1.0 if m == 0 else 0.0
                den = 2 * l * (2 * l - 1) if abs(n) == l else (l + n) * (l - n)
                u = np.sqrt((l + m) * (l - m) / den)
                v = (1 - 2 * delta) * np.sqrt((1 + delta) * (l + abs(m) - 1) * (l + abs(m)) / den) / 2
                w = -(1 - delta) * np.sqrt(max(l - abs(m) - 1, 0) * (l - abs(m)) / den) / 2
                if m == 0:
                    big_v, big_w = p(1, 1, n) + p(-1, -1, n), 0.0
                elif m == 1:
                    big_v, big_w = np.sqrt(2) * p(1, 0, n), p(1, 2, n) + p(-1, -2, n)
                elif m == -1:
                    big_v, big_w = np.sqrt(2) * p(-1, 0, n), p(1, -2, n) - p(-1, 2, n)
                elif m > 1:
                    big_v, big_w = p(1, m - 1, n) - p(-1, 1 - m, n), p(1, m + 1, n) + p(-1, -m - 1, n)
                else:
                    big_v, big_w = p(1, m + 1, n) + p(-1, -m - 1, n), p(1, m - 1, n) - p(-1, 1 - m, n)
                band[(m, n)] = u * p(0, m, n) + v * big_v + w * big_w
        bands[l] = band
    out = {}
    for l, band in bands.items():
        out[l] = np.array([[band[(m, n)] * (-1) ** (m + n) for n in range(-l, l + 1)] for m in range(-l, l + 1)])
    return out


def rotate_sh(coefficients, rotation, degree, fit=False):
    """coefficients: 48 floats in record order. Returns 48 floats. The band
    matrices come from the recurrence, or from the least-squares fit."""
    out = np.zeros(48)
    out[0:3] = coefficients[0:3]
    bands = {} if fit else recurrence_bands(rotation, degree)
    for band in range(1, degree + 1):
        d = sh_rotation(rotation, band) if fit else bands[band]
        for colour in range(3):
            index = [3 * (band * band + band + n) + colour for n in range(-band, band + 1)]
            out[index] = d @ np.asarray(coefficients)[index]
    return out


def quaternion_matrix(w, x, y, z):
    return Rotation.from_quat([x, y, z, w]).as_matrix()


def position(x, y, depth, inv_fx, inv_fy, cx, cy, rotation, translation):
    camera = np.array([(x + 0.5 - cx) * inv_fx * depth, (y + 0.5 - cy) * inv_fy * depth, depth])
    return np.asarray(rotation, dtype=np.float64).reshape(3, 3) @ camera + np.asarray(translation, dtype=np.float64)


def covariance(rotation, scales):
    scale = np.diag(np.asarray(scales, dtype=np.float64))
    r = np.asarray(rotation, dtype=np.float64)
    sigma = r @ scale @ scale.T @ r.T
    return np.array([sigma[0, 0], sigma[0, 1], sigma[0, 2], sigma[1, 1], sigma[1, 2], sigma[2, 2]])


def bilinear(image, u, w):
    """Zero-padded bilinear sample of image (H, W) at column u, row w."""
    return map_coordinates(np.asarray(image, dtype=np.float64), [np.atleast_1d(w), np.atleast_1d(u)],
                           order=1, mode="grid-constant", cval=0.0)
