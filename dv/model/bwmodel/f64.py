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


def rotate_sh(coefficients, rotation, degree):
    """coefficients: 48 floats in record order. Returns 48 floats."""
    out = np.zeros(48)
    out[0:3] = coefficients[0:3]
    for band in range(1, degree + 1):
        d = sh_rotation(rotation, band)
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
