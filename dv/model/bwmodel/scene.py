import numpy as np
from scipy.spatial.transform import Rotation


class Camera:
    def __init__(self, focal, width, height, rotation, centre):
        self.focal = focal
        self.cx = width / 2.0
        self.cy = height / 2.0
        self.width, self.height = width, height
        self.rotation = np.asarray(rotation, dtype=np.float64)  # camera to world
        self.centre = np.asarray(centre, dtype=np.float64)

    def intrinsics(self):
        return np.array([[self.focal, 0, self.cx], [0, self.focal, self.cy], [0, 0, 1.0]])

    def rays(self):
        """World ray directions through every pixel centre, (H, W, 3), with depth 1."""
        y, x = np.mgrid[0:self.height, 0:self.width]
        camera = np.stack([(x + 0.5 - self.cx) / self.focal, (y + 0.5 - self.cy) / self.focal,
                           np.ones_like(x, dtype=np.float64)], axis=-1)
        return camera @ self.rotation.T


class Scene:
    """Planes n . P = d, each with its own feature vector and texture."""

    def __init__(self, rng, channels, kind="planar"):
        self.planes = []
        self.channels = channels
        # back wall through the world origin, slanted
        self.add(rng, normal=[0.15, -0.1, -1.0], point=[0.0, 0.0, 0.0])
        if kind == "stepped":
            for step in range(3):
                depth = -0.9 + 0.45 * step
                self.add(rng, normal=[0, 0, -1.0], point=[0, 0, depth],
                         bounds=(-1.2 + 0.8 * step, -0.4 + 0.8 * step))
        else:
            self.add(rng, normal=[0.6, 0.0, -1.0], point=[-0.6, 0.0, -0.7], bounds=(-2.0, -0.3))
            self.add(rng, normal=[-0.2, 0.7, -1.0], point=[0.5, 0.5, -0.5], bounds=(0.2, 2.0))

    def add(self, rng, normal, point, bounds=None):
        normal = np.asarray(normal, dtype=np.float64)
        normal /= np.linalg.norm(normal)
        feature = rng.normal(0, 1, self.channels)
        frequency = rng.normal(0, 6, (self.channels, 3))
        self.planes.append((normal, float(normal @ np.asarray(point)), bounds, feature, frequency))

    def cast(self, camera):
        """Depth along the camera axis, surface index and world points, per pixel."""
        rays = camera.rays()
        best = np.full(rays.shape[:2], np.inf)
        surface = np.full(rays.shape[:2], -1)
        for index, (normal, offset, bounds, feature, frequency) in enumerate(self.planes):
            denominator = rays @ normal
            with np.errstate(divide="ignore", invalid="ignore"):
                t = (offset - camera.centre @ normal) / denominator
            points = camera.centre + t[..., None] * rays
            ok = (t > 0.1) & np.isfinite(t)
            if bounds is not None:
                ok &= (points[..., 0] >= bounds[0]) & (points[..., 0] < bounds[1])
            closer = ok & (t < best)
            best = np.where(closer, t, best)
            surface = np.where(closer, index, surface)
        points = camera.centre + best[..., None] * rays
        return best, surface, points

    def features(self, camera, rng, noise=0.05):
        depth, surface, points = self.cast(camera)
        out = np.zeros(depth.shape + (self.channels,))
        for index, (normal, offset, bounds, feature, frequency) in enumerate(self.planes):
            mask = surface == index
            texture = np.sin(points[mask] @ frequency.T)
            out[mask] = 0.6 * feature + 0.8 * texture
        out += rng.normal(0, noise, out.shape)
        return out.astype(np.float16), depth


def make_cameras(rng, views, width, height, reference_centre=(0.3, -0.2, -2.5)):
    focal = 1.1 * width
    cameras = [Camera(focal, width, height, np.eye(3), reference_centre)]
    for v in range(1, views):
        angle = 0.06 * v * (-1) ** v
        rotation = Rotation.from_euler("xyz", [0.02 * v, angle, 0.01]).as_matrix()
        centre = np.asarray(reference_centre) + np.array([0.18 * v * (-1) ** v, 0.05 * v, 0.02])
        cameras.append(Camera(focal, width, height, rotation, centre))
    return cameras


def homography(reference, view):
    """HOMO_M (3x3) and HOMO_B (3) of view, for q = M [X, Y, 1] + inv b."""
    k_ref_inverse = np.linalg.inv(reference.intrinsics())
    relative = view.rotation.T @ reference.rotation
    a = relative @ k_ref_inverse
    b = view.rotation.T @ (reference.centre - view.centre)
    centre_shift = np.array([[1, 0, 0.5], [0, 1, 0.5], [0, 0, 1.0]])
    back_shift = np.array([[1, 0, -0.5], [0, 1, -0.5], [0, 0, 1.0]])
    projection = back_shift @ view.intrinsics()
    return projection @ a @ centre_shift, projection @ b
