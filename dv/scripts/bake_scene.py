#!/usr/bin/env python3
# ============================================================================
# bake_scene.py : analytic shapes baked into brick scene cases
# ============================================================================

import argparse
import math
import sys
from collections import Counter
from pathlib import Path

import numpy as np

import sdf_model

# ============================================================================
# Memory map
# ============================================================================

IND_BASE    = 0x0010_0000
ATLAS_BASE  = 0x0020_0000
RAY_BASE    = 0x0100_0000
LIST_BASE   = 0x0200_0000
RESULT_BASE = 0x0300_0000
JOB_STRIDE  = 0x0010_0000

# Header line of a case that breaks the margin rule of a blending epoch on
# purpose. --check reads it, and the scene parsers skip it as a comment.
ALLOW_MARGIN_BREAK = "# allow margin_rule"

CELLS       = 7
SAMPLES     = 8
PRESENT     = 0x8000

# ============================================================================
# Shapes in object space
# ============================================================================


class Sphere:
    name = "sphere"

    def __init__(self, radius):
        self.radius = radius
        self.bounds = np.array([radius] * 3)

    def distance(self, p):
        return np.linalg.norm(p, axis=-1) - self.radius

    def interior(self):
        return np.zeros(3)


class Box:
    name = "box"

    def __init__(self, half, rounding):
        self.half = np.array(half, dtype=float)
        self.rounding = rounding
        self.bounds = self.half

    def distance(self, p):
        q = np.abs(p) - (self.half - self.rounding)
        outside = np.linalg.norm(np.maximum(q, 0.0), axis=-1)
        inside = np.minimum(q.max(axis=-1), 0.0)
        return outside + inside - self.rounding

    def interior(self):
        return np.zeros(3)


class Capsule:
    name = "capsule"

    def __init__(self, half_length, radius):
        self.half_length = half_length
        self.radius = radius
        self.bounds = np.array([radius, half_length + radius, radius])

    def distance(self, p):
        q = p.copy()
        q[..., 1] -= np.clip(q[..., 1], -self.half_length, self.half_length)
        return np.linalg.norm(q, axis=-1) - self.radius

    def interior(self):
        return np.array([0.0, 0.5 * self.half_length, 0.0])


class Torus:
    name = "torus"

    def __init__(self, major, minor):
        self.major = major
        self.minor = minor
        self.bounds = np.array([major + minor, minor, major + minor])

    def distance(self, p):
        ring = np.hypot(p[..., 0], p[..., 2]) - self.major
        return np.hypot(ring, p[..., 1]) - self.minor

    def interior(self):
        return np.array([self.major, 0.0, 0.0])


def gradient(shape, p):
    step = 1e-5
    g = np.stack([shape.distance(p + step * e) - shape.distance(p - step * e)
                  for e in np.eye(3)], axis=-1)
    return g / np.maximum(np.linalg.norm(g, axis=-1, keepdims=True), 1e-12)


def surface_points(shape, rng, count):
    """Points on the surface and their outward normals, by projection."""
    p = rng.uniform(-1.2, 1.2, size=(4 * count, 3)) * shape.bounds
    for _ in range(12):
        p = p - shape.distance(p)[:, None] * gradient(shape, p)
    keep = np.abs(shape.distance(p)) < 1e-7
    p = p[keep][:count]
    return p, gradient(shape, p)


# ============================================================================
# Assets and bricks
# ============================================================================


def pack_brick(samples):
    """512 bytes in bank order from samples indexed [x, y, z]."""
    data = bytearray(512)
    for x in range(SAMPLES):
        for y in range(SAMPLES):
            for z in range(SAMPLES):
                bank = (x & 1) + 2 * (y & 1) + 4 * (z & 1)
                row = 2 * (z >> 1) + ((y >> 1) >> 1)
                index = 4 * ((y >> 1) & 1) + (x >> 1)
                beat = 8 * (bank >> 2) + row
                data[32 * beat + 8 * (bank & 3) + index] = int(samples[x, y, z]) & 0xFF
    return bytes(data)


class Asset:
    """One shape sampled on its own grid, shared by every instance of it."""

    def __init__(self, shape, cell, dist_scale, rng, tight=False):
        self.shape = shape
        self.cell = cell
        self.dist_scale = dist_scale
        self.tight = tight
        self.margin = 127 * dist_scale * 16
        self.outline, _ = surface_points(shape, rng, 6000)
        self.need = np.zeros(3)
        self.instances = []

    def require(self, extent):
        self.need = np.maximum(self.need, extent)

    def bake(self):
        brick = CELLS * self.cell
        self.grid_log2 = [max(0, math.ceil(math.log2(max(2 * e / brick, 1.0)))) for e in self.need]
        if max(self.grid_log2) > 7:
            raise SystemExit(f"{self.shape.name}: grid above 128 bricks")
        self.size = np.array([1 << L for L in self.grid_log2])
        self.centre = self.size / 2.0

        # Lattice of every sample position, shared by neighbouring bricks
        axes = [(np.arange(CELLS * n + 1) / CELLS - c) * brick
                for n, c in zip(self.size, self.centre)]
        grid = np.stack(np.meshgrid(*axes, indexing="ij"), axis=-1)
        distance = self.shape.distance(grid)
        scale = self.dist_scale / 4096.0
        quantized = np.clip(np.rint(distance / scale), -128, 127).astype(np.int64)

        # A brick stays absent only if every point in it is at least the margin away
        reach = self.margin / 65536.0 + 0.5 * math.sqrt(3.0) * self.cell
        self.bricks = {}
        for i in range(self.size[0]):
            for j in range(self.size[1]):
                for k in range(self.size[2]):
                    window = np.s_[CELLS * i:CELLS * i + SAMPLES, CELLS * j:CELLS * j + SAMPLES,
                                   CELLS * k:CELLS * k + SAMPLES]
                    if distance[window].min() < reach:
                        self.bricks[(i, j, k)] = pack_brick(quantized[window])

        # Cells with a negative corner, the only places where the interpolated
        # field can be below zero, as the lattice box around each negative sample
        lattice = np.argwhere(quantized < 0)
        top = np.array(quantized.shape) - 1
        self.cells_low = (np.maximum(lattice - 1, 0) / CELLS - self.centre) * brick
        self.cells_high = (np.minimum(lattice + 1, top) / CELLS - self.centre) * brick

    def entries(self):
        return int(self.size.prod())

    def entry_index(self, brick):
        lx, ly, _ = self.grid_log2
        return brick[0] + (brick[1] << lx) + (brick[2] << (lx + ly))


def rotation(axis, angle):
    axis = np.asarray(axis, dtype=float)
    axis = axis / np.linalg.norm(axis)
    x, y, z = axis
    c, s = math.cos(angle), math.sin(angle)
    return np.array([
        [c + x * x * (1 - c), x * y * (1 - c) - z * s, x * z * (1 - c) + y * s],
        [y * x * (1 - c) + z * s, c + y * y * (1 - c), y * z * (1 - c) - x * s],
        [z * x * (1 - c) - y * s, z * y * (1 - c) + x * s, c + z * z * (1 - c)],
    ])


def random_rotation(rng):
    q = rng.normal(size=4)
    q /= np.linalg.norm(q)
    w, x, y, z = q
    return np.array([
        [1 - 2 * (y * y + z * z), 2 * (x * y - z * w), 2 * (x * z + y * w)],
        [2 * (x * y + z * w), 1 - 2 * (x * x + z * z), 2 * (y * z - x * w)],
        [2 * (x * z - y * w), 2 * (y * z + x * w), 1 - 2 * (x * x + y * y)],
    ])


def to_fix(value, fraction):
    return int(round(value * (1 << fraction)))


# ============================================================================
# Instances
# ============================================================================


class Placement:
    """An asset placed in the world by rotation, uniform scale and position."""

    def __init__(self, asset, position, rotate=None, scale=1.0, margin=None):
        self.asset = asset
        self.position = np.asarray(position, dtype=float)
        self.rotate = np.eye(3) if rotate is None else np.asarray(rotate)
        self.scale = scale
        asset.instances.append(self)

        dist_scale = asset.dist_scale * scale
        if abs(dist_scale - round(dist_scale)) > 1e-9:
            raise SystemExit(f"{asset.shape.name}: scale {scale} gives a fractional distance scale")
        self.dist_scale = int(round(dist_scale))
        self.margin = 127 * self.dist_scale * 16
        if margin is not None:
            self.margin = min(self.margin, to_fix(margin, 16))
        self.margin_world = self.margin / 65536.0

        # Grid extent that the world box and margin need
        world = asset.outline @ (self.rotate.T * scale)
        pad = (asset.cell + 2 * asset.dist_scale / 4096.0) * scale
        half = np.abs(world).max(axis=0) + pad
        if not asset.tight:
            half += self.margin_world
        corners = np.array([[sx, sy, sz] for sx in (-1, 1) for sy in (-1, 1) for sz in (-1, 1)])
        local = (corners * half) @ self.rotate / scale
        asset.require(np.abs(local).max(axis=0) + 0.5 * asset.cell)

    def finish(self, ind_offset):
        """Quantized transform and box, once the asset grid is known."""
        asset = self.asset
        brick = CELLS * asset.cell * self.scale
        matrix = self.rotate.T / brick
        self.matrix_raw = np.array([[to_fix(v, 10) for v in row] for row in matrix])
        if np.abs(self.matrix_raw).max() >= 1 << 15:
            raise SystemExit(f"{asset.shape.name}: transform coefficient out of s5.10 range")
        self.matrix_q = self.matrix_raw / 1024.0
        translate = asset.centre - self.matrix_q @ self.position
        self.translate_raw = [to_fix(v, 16) for v in translate]
        self.translate_q = np.array(self.translate_raw) / 65536.0
        self.inverse = np.linalg.inv(self.matrix_q)
        self.ind_offset = ind_offset

        # Box of the baked geometry, one raw step wider for the floor of G
        low, high = self.geometry_extent()
        self.box_min = [math.floor(v * 65536) - 1 for v in low]
        self.box_max = [math.ceil(v * 65536) + 1 for v in high]
        self.check_box()

        # Every position in the box must lie inside the grid, and with a full grid
        # every selectable one. A tight asset covers its box alone, so that
        # selected positions beyond it reach the outside-grid rule
        reach = 0.0 if asset.tight else self.margin_world
        lo = np.array(self.box_min) / 65536.0 - reach
        hi = np.array(self.box_max) / 65536.0 + reach
        corners = np.array([[x, y, z] for x in (lo[0], hi[0]) for y in (lo[1], hi[1])
                            for z in (lo[2], hi[2])])
        g = corners @ self.matrix_q.T + self.translate_q
        if (g < 0).any() or (g >= asset.size).any():
            raise SystemExit(f"{asset.shape.name}: box and margin leave the grid")

    def geometry_extent(self):
        """World extent of every cell with a negative sample, under the quantized map.

        The cells map to parallelepipeds, so the extent on a world axis is the
        image of each cell's centre plus the absolute row of the inverse times
        its half size. G is floored, so each half size is one raw step wider.
        """
        asset = self.asset
        if len(asset.cells_low) == 0:
            return self.position.copy(), self.position.copy()
        brick = CELLS * asset.cell
        low = asset.cells_low / brick + asset.centre
        high = asset.cells_high / brick + asset.centre
        middle = 0.5 * (low + high) - self.translate_q
        half = 0.5 * (high - low) + 1.0 / 65536
        centre = middle @ self.inverse.T
        spread = half @ np.abs(self.inverse).T
        return (centre - spread).min(axis=0), (centre + spread).max(axis=0)

    def check_box(self):
        """Every corner of every cell with a negative sample lies in the record's box."""
        asset = self.asset
        box_min = np.array(self.box_min) / 65536.0
        box_max = np.array(self.box_max) / 65536.0
        for choice in np.ndindex(2, 2, 2):
            pick = np.array(choice, dtype=bool)
            corners = self.to_world(np.where(pick, asset.cells_high, asset.cells_low))
            if ((corners < box_min) | (corners > box_max)).any():
                raise SystemExit(f"{asset.shape.name}: box {box_min} to {box_max} cuts the baked "
                                 f"geometry")

    def to_world(self, local):
        g = np.asarray(local) / (CELLS * self.asset.cell) + self.asset.centre
        return (g - self.translate_q) @ self.inverse.T

    def normal_to_world(self, normal):
        n = np.asarray(normal) @ self.rotate.T
        return n / np.linalg.norm(n, axis=-1, keepdims=True)

    def distance(self, world):
        """Analytic distance of world points to this instance."""
        g = np.asarray(world) @ self.matrix_q.T + self.translate_q
        local = (g - self.asset.centre) * CELLS * self.asset.cell
        return self.asset.shape.distance(local) * self.scale

    def words(self):
        m = [int(v) & 0xFFFF for v in self.matrix_raw.flatten()]
        log2 = self.asset.grid_log2
        words = [v & 0xFFFF_FFFF for v in self.box_min + self.box_max]
        words += [self.margin, self.ind_offset | self.dist_scale << 16]
        words += [m[0] | m[1] << 16, m[2] | m[3] << 16, m[4] | m[5] << 16, m[6] | m[7] << 16]
        words += [m[8] | log2[0] << 16 | log2[1] << 19 | log2[2] << 22]
        words += [v & 0xFFFF_FFFF for v in self.translate_raw]
        return words


# ============================================================================
# Rays
# ============================================================================


class Ray:

    def __init__(self, origin, direction, tmin, tmax, kind):
        self.origin = [to_fix(v, 16) for v in origin]
        self.direction = [max(-32768, min(32767, to_fix(v, 14))) for v in direction]
        self.tmin = max(0, to_fix(tmin, 16))
        self.tmax = max(0, to_fix(tmax, 16))
        self.kind = kind
        self.candidates = []
        self.count = None

    def world(self):
        return (np.array(self.origin) / 65536.0, np.array(self.direction) / 16384.0,
                self.tmin / 65536.0, self.tmax / 65536.0)

    def record(self, identifier):
        d = [v & 0xFFFF for v in self.direction]
        words = [v & 0xFFFF_FFFF for v in self.origin]
        words += [d[0] | d[1] << 16, d[2], self.tmin, self.tmax, identifier]
        return words


def segment_meets(ray, lo, hi):
    origin, direction, tmin, tmax = ray.world()
    near, far = tmin, tmax
    for a in range(3):
        if abs(direction[a]) < 1e-12:
            if origin[a] < lo[a] or origin[a] > hi[a]:
                return False
            continue
        t0 = (lo[a] - origin[a]) / direction[a]
        t1 = (hi[a] - origin[a]) / direction[a]
        near = max(near, min(t0, t1))
        far = min(far, max(t0, t1))
    return near <= far


def assign_lists(rays, placements, rng, sizes):
    """Instances the ray may meet, padded with others to a drawn length."""
    slack = 1.0 / 256
    for ray in rays:
        if ray.count is not None:
            continue
        meets = []
        for n, placement in enumerate(placements):
            reach = placement.margin_world + slack
            if segment_meets(ray, np.array(placement.box_min) / 65536.0 - reach,
                             np.array(placement.box_max) / 65536.0 + reach):
                meets.append(n)
        if len(meets) > 8:
            raise SystemExit(f"{ray.kind} ray meets {len(meets)} instances")
        size = max(len(meets), int(rng.choice(sizes)))
        others = [n for n in range(len(placements)) if n not in meets]
        extra = list(rng.choice(others, size=min(size - len(meets), len(others)), replace=False))
        chosen = meets + [int(n) for n in extra]
        rng.shuffle(chosen)
        ray.candidates = chosen
        ray.count = len(chosen)


def toward(origin, light):
    vector = np.asarray(light) - np.asarray(origin)
    length = np.linalg.norm(vector)
    return vector / length, length


def ground_rays(rng, count, region, light, kind="ground", tmin_choices=(0.0,)):
    rays = []
    for _ in range(count):
        origin = np.array([rng.uniform(*region[0]), 0.0, rng.uniform(*region[1])])
        direction, length = toward(origin, light)
        rays.append(Ray(origin, direction, float(rng.choice(tmin_choices)), length, kind))
    return rays


def surface_rays(rng, count, placements, light, bias):
    rays = []
    for _ in range(count):
        placement = placements[rng.integers(len(placements))]
        points, normals = surface_points(placement.asset.shape, rng, 1)
        world = placement.to_world(points)[0]
        normal = placement.normal_to_world(normals)[0]
        origin = world + bias * placement.scale * normal
        direction, length = toward(origin, light)
        rays.append(Ray(origin, direction, 0.0, length, "surface"))
    return rays


def departure_rays(rng, count, placements, bias):
    """Rays leaving a surface along its normal.

    Off a flat face at unit step scale d doubles in a step up to sample rounding,
    so about half of these take the D >= 2 * DP branch.
    """
    rays = []
    for n in range(count):
        placement = placements[n % len(placements)]
        points, normals = surface_points(placement.asset.shape, rng, 1)
        normal = placement.normal_to_world(normals)[0]
        origin = placement.to_world(points)[0] + rng.uniform(*bias) * placement.scale * normal
        rays.append(Ray(origin, normal, 0.0, 1.0, "departure"))
    return rays


def inside_rays(rng, placements, light):
    rays = []
    for placement in placements:
        origin = placement.to_world(placement.asset.shape.interior()[None, :])[0]
        direction, length = toward(origin, light)
        rays.append(Ray(origin, direction, float(rng.choice([0.0, 0.01])), length, "inside"))
    return rays


def hole_rays(placements):
    rays = []
    for placement in placements:
        axis = placement.normal_to_world(np.array([[0.0, 1.0, 0.0]]))[0]
        centre = placement.to_world(np.zeros((1, 3)))[0]
        if axis[1] < 0:
            axis = -axis
        reach = 4.0 * placement.asset.shape.minor * placement.scale + placement.margin_world
        rays.append(Ray(centre - reach * axis, axis, 0.0, 2.0 * reach, "hole"))
    return rays


def grazing_rays(rng, count, placements, light):
    """Rays passing just outside a silhouette on their way to the light."""
    rays = []
    while len(rays) < count:
        placement = placements[rng.integers(len(placements))]
        centre = placement.to_world(np.zeros((1, 3)))[0]
        direction, _ = toward(centre, light)
        side = np.cross(direction, rng.normal(size=3))
        side /= np.linalg.norm(side)
        target = rng.uniform(0.004, 0.04)

        # Outermost crossing of the target gap along the side, then bisection
        reach = np.linalg.norm(placement.asset.shape.bounds) * placement.scale + 0.1
        radii = np.linspace(reach, 0.0, 256)
        gaps = placement.distance(centre + radii[:, None] * side)
        below = np.nonzero(gaps <= target)[0]
        if len(below) == 0:
            continue
        outer, inner = radii[below[0] - 1], radii[below[0]]
        for _ in range(40):
            middle = 0.5 * (outer + inner)
            if placement.distance((centre + middle * side)[None, :])[0] > target:
                outer = middle
            else:
                inner = middle
        origin = centre + outer * side - direction * rng.uniform(0.8, 1.5)
        _, length = toward(origin, light)
        rays.append(Ray(origin, direction, 0.0, length, "grazing"))
    return rays


def empty_rays(rng, count, light):
    rays = []
    for _ in range(count):
        origin = np.array([rng.uniform(-1, 1), 0.0, rng.uniform(-1, 1)])
        direction, length = toward(origin, light)
        tmin = float(rng.choice([0.5, 1.0]))
        rays.append(Ray(origin, direction, tmin, float(rng.choice([tmin, tmin - 0.25])), "empty"))
    return rays


def bad_list_rays(light, instance_count):
    rays = []
    for count, candidates in ((9, list(range(9))), (3, [0, instance_count, 1])):
        origin = np.array([0.1, 0.0, 0.2])
        direction, length = toward(origin, light)
        ray = Ray(origin, direction, 0.0, length, "bad_list")
        ray.count = count
        ray.candidates = [n & 0xFF for n in candidates]
        rays.append(ray)
    return rays


# ============================================================================
# Scene description
# ============================================================================


class SceneBuilder:

    def __init__(self, name, seed, arguments):
        self.name = name
        self.seed = seed
        self.arguments = arguments
        self.rng = np.random.default_rng(seed)
        self.assets = []
        self.placements = []
        self.rays = []
        self.job_sizes = []
        self.k = 8.0
        self.epsilon = 0.002
        self.step_limit = 64
        self.step_scale = 1.0
        self.blend_radius = 0.0
        self.slot_base = 0
        self.slot_stride = 1
        self.report_selection = False
        self.margin_rule_broken = False

    def asset(self, shape, cell, dist_scale, tight=False):
        asset = Asset(shape, cell, dist_scale, self.rng, tight)
        self.assets.append(asset)
        return asset

    def place(self, asset, position, rotate=None, scale=1.0, margin=None):
        self.placements.append(Placement(asset, position, rotate, scale, margin))
        return self.placements[-1]

    def build(self):
        offset = 0
        self.slots = {}
        self.table = {}
        for asset in self.assets:
            asset.bake()
            asset.ind_offset = offset
            for brick, data in asset.bricks.items():
                slot = self.slots.setdefault(
                    data, self.slot_base + self.slot_stride * len(self.slots))
                self.table[offset + asset.entry_index(brick)] = PRESENT | slot
            offset += asset.entries()
        if offset > 0x10000:
            raise SystemExit("indirection offsets above 16 bits")
        for placement in self.placements:
            placement.finish(placement.asset.ind_offset)

    # ------------------------------------------------------------------------
    # Scene file
    # ------------------------------------------------------------------------

    def registers(self):
        radius = to_fix(self.blend_radius, 16)
        factor = (1 << 30) // radius if radius else 0
        return [
            (sdf_model.REG_ATLAS_BASE, ATLAS_BASE),
            (sdf_model.REG_K, to_fix(self.k, 8)),
            (sdf_model.REG_EPSILON, to_fix(self.epsilon, 16)),
            (sdf_model.REG_STEP_LIMIT, self.step_limit),
            (sdf_model.REG_STEP_SCALE, min(0xFFFF, to_fix(self.step_scale, 15))),
            (sdf_model.REG_BLEND_RADIUS, radius),
            (sdf_model.REG_BLEND_FACTOR, factor),
            (sdf_model.REG_IND_BASE, IND_BASE),
            (sdf_model.REG_INST_COUNT, len(self.placements)),
        ]

    def body(self):
        lines = ["# scalars and instances"]
        lines += [f"reg {offset:x} {value:x}" for offset, value in self.registers()]
        for n, placement in enumerate(self.placements):
            lines.append(f"# instance {n}: {placement.asset.shape.name}, scale {placement.scale:g}")
            lines += [f"reg {sdf_model.REG_INSTANCE + 64 * n + 4 * w:x} {word:x}"
                      for w, word in enumerate(placement.words())]
        lines.append("commit")

        lines.append("# indirection table")
        rows = {}
        for index, entry in self.table.items():
            rows.setdefault(index // 16, [0] * 16)[index % 16] = entry
        for row in sorted(rows):
            lines.append(beat_line(IND_BASE + 32 * row, b"".join(e.to_bytes(2, "little")
                                                                  for e in rows[row])))

        lines.append("# bricks")
        for data, slot in sorted(self.slots.items(), key=lambda item: item[1]):
            base = ATLAS_BASE + 512 * slot
            lines += [beat_line(base + 32 * n, data[32 * n:32 * n + 32]) for n in range(16)]

        lines.append("# rays and candidate lists")
        jobs = []
        start = 0
        for number, size in enumerate(self.job_sizes):
            ray_base = RAY_BASE + JOB_STRIDE * number
            list_base = LIST_BASE + JOB_STRIDE * number
            for i, ray in enumerate(self.rays[start:start + size]):
                record = b"".join(w.to_bytes(4, "little") for w in ray.record(start + i))
                lines.append(beat_line(ray_base + 32 * i, record))
                listing = bytes([ray.count] + ray.candidates[:8]).ljust(32, b"\0")
                lines.append(beat_line(list_base + 32 * i, listing))
            jobs.append(f"job {ray_base:x} {list_base:x} {RESULT_BASE + JOB_STRIDE * number:x} "
                        f"{size:x} 1")
            start += size
        lines += jobs
        lines.append("run")
        return lines

    def write(self, path, smooth_build):
        body = self.body()
        model_scene = sdf_model.Scene.parse(body, path)
        problems = box_problems(model_scene)
        if problems:
            raise SystemExit("box cuts the baked geometry: " + "; ".join(problems))
        problems = margin_problems(model_scene)
        if problems and not self.margin_rule_broken:
            raise SystemExit("margin rule of a blending epoch broken: " + "; ".join(problems))
        lines = []
        statuses = Counter()
        events = Counter()
        selected = []
        for job in model_scene.posted_jobs():
            for i, result in enumerate(sdf_model.run_job(job, smooth_build, selected)):
                lines.append(f"expect {job.number:x} {i:x} {result.value():016x}")
                statuses[sdf_model.status_name(result.status)] += 1
                events.update(result.events)

        kinds = Counter(ray.kind for ray in self.rays)
        root = Path(__file__).resolve().parents[2]
        target = Path(path).resolve()
        shown = target.relative_to(root) if target.is_relative_to(root) else Path(path)
        header = [f"# Generated by python3 dv/scripts/bake_scene.py {self.arguments} --out {shown}",
                  f"# {len(self.placements)} instances of {len(self.assets)} assets, "
                  f"{len(self.slots)} bricks, {len(self.rays)} rays in {len(self.job_sizes)} jobs",
                  "# rays: " + ", ".join(f"{n} {kind}" for kind, n in sorted(kinds.items())),
                  "# results: " + ", ".join(f"{n} {name}" for name, n in sorted(statuses.items())),
                  "# rays with: " + ", ".join(f"{n} {name}" for name, n in sorted(events.items()))]
        if self.report_selection:
            spread = Counter(min(n, 5) for n in selected)
            header.append("# selected candidates per step: " + ", ".join(
                f"{n}{'+' if n == 5 else ''} {spread[n] / len(selected):.3f}" for n in range(6)))
        if self.margin_rule_broken:
            header.append(f"{ALLOW_MARGIN_BREAK} (margins below the blend depth on purpose)")
        source = "# expected results from the integer model"
        text = "\n".join(header + body + [source] + lines)
        Path(path).parent.mkdir(parents=True, exist_ok=True)
        Path(path).write_text(text + "\n")
        return statuses, events


def margin_problems(model_scene):
    """Instances whose margin is below the deepest blend plus the shadow threshold at
    the largest TMAX of the rays of a blending epoch."""
    problems = []
    for job in model_scene.posted_jobs():
        epoch = job.epoch
        if epoch is None or not epoch.blend_radius or not job.count:
            continue
        tmax = max(sdf_model.read_ray(job.memory, job.ray_base + 32 * i)[3]
                   for i in range(job.count))
        depth = epoch.blend_radius * epoch.blend_radius * epoch.blend_factor >> 32
        needed = depth + (epoch.epsilon * tmax >> 16)
        for n, record in enumerate(epoch.instances):
            if record.margin < needed:
                problems.append(f"epoch {epoch.seq} instance {n} margin {record.margin:#x} "
                                f"below {needed:#x} for TMAX {tmax:#x}")
    return problems


def box_problems(model_scene):
    """Instances of every epoch whose box misses a cell of their own baked field.

    Only the scene's memory image and records are read. Every cell of a present
    brick with a negative corner sample must have its eight corners, mapped to
    world by the inverse of the record's map, inside the box.
    """
    problems = []
    offsets = np.array([[x, y, z] for x in range(2) for y in range(2) for z in range(2)])
    for epoch in model_scene.epochs.values():
        atlas_base = model_scene.registers.get(sdf_model.REG_ATLAS_BASE, 0) & ~0x1FF
        for n, record in enumerate(epoch.instances):
            matrix = np.array(record.matrix, dtype=float) / 1024.0
            shift = np.array(record.translate, dtype=float) / 65536.0
            box_min = np.array(record.box_min) / 65536.0
            box_max = np.array(record.box_max) / 65536.0
            inverse = np.linalg.inv(matrix)
            lx, ly, lz = record.grid_log2
            corners = []
            for index in range(1 << (lx + ly + lz)):
                brick = (index & ((1 << lx) - 1), (index >> lx) & ((1 << ly) - 1),
                         index >> (lx + ly))
                entry = model_scene.memory.half(
                    (epoch.ind_base + 2 * sdf_model.ind_index(record, brick)) & 0xFFFF_FFFF)
                if not entry & PRESENT:
                    continue
                data = model_scene.memory.read(atlas_base + 512 * (entry & 0x7FFF), 512)
                samples = np.array([[[sdf_model.signed(data[sdf_model.BRICK_OFFSET[x][y][z]], 8)
                                      for z in range(SAMPLES)] for y in range(SAMPLES)]
                                    for x in range(SAMPLES)])
                negative = np.zeros((CELLS,) * 3, dtype=bool)
                for dx, dy, dz in offsets:
                    negative |= samples[dx:dx + CELLS, dy:dy + CELLS, dz:dz + CELLS] < 0
                cells = np.argwhere(negative)
                if len(cells):
                    corners.append(((cells[:, None, :] + offsets[None]) / CELLS
                                    + np.array(brick)).reshape(-1, 3))
            if not corners:
                continue
            world = (np.concatenate(corners) - shift) @ inverse.T
            low, high = world.min(axis=0), world.max(axis=0)
            if (box_min > low).any() or (box_max < high).any():
                problems.append(f"epoch {epoch.seq} instance {n}: box {np.round(box_min, 4)} to "
                                f"{np.round(box_max, 4)}, geometry {np.round(low, 4)} to "
                                f"{np.round(high, 4)}")
    return problems


def beat_line(address, data):
    return f"beat {address:x} {int.from_bytes(data, 'little'):064x}"


# ============================================================================
# Scene recipes
# ============================================================================


def shape_library(scene, cell, dist_scale, tight=()):
    return {
        "sphere": scene.asset(Sphere(0.35), cell, dist_scale),
        "box": scene.asset(Box([0.3, 0.2, 0.25], 0.02), cell, dist_scale),
        "capsule": scene.asset(Capsule(0.25, 0.15), cell, dist_scale, "capsule" in tight),
        "torus": scene.asset(Torus(0.3, 0.1), cell, dist_scale),
    }


def shapes_scene(scene, ray_count):
    rng = scene.rng
    assets = shape_library(scene, 0.05, 8, tight=("capsule",))
    scene.k = 8.0
    scene.epsilon = 0.002
    scene.step_limit = 24
    scene.step_scale = 1.0
    scene.slot_base = 0x40

    # Two of each shape, half of them turned, one scaled up
    scene.place(assets["sphere"], [-1.2, 0.45, -0.6])
    scene.place(assets["sphere"], [0.35, 0.5, 0.75], scale=1.25)
    scene.place(assets["box"], [0.2, 0.3, -0.55])
    scene.place(assets["box"], [1.3, 0.5, 0.3], rotate=random_rotation(rng))
    scene.place(assets["capsule"], [-0.4, 0.45, 0.4], rotate=rotation([1, 0, 1], 0.9))
    scene.place(assets["capsule"], [1.2, 0.45, -0.6])
    scene.place(assets["torus"], [-1.1, 0.3, 0.75])
    scene.place(assets["torus"], [-0.35, 0.55, -0.5], rotate=rotation([0, 0, 1], 0.5))
    scene.build()

    light = np.array([1.5, 3.5, 1.0])
    rays = []
    rays += inside_rays(rng, scene.placements[:4], light)
    rays += hole_rays(scene.placements[6:8])
    rays += grazing_rays(rng, 8, scene.placements, light)
    rays += departure_rays(rng, 8, [scene.placements[2]], (0.008, 0.02))
    rays += empty_rays(rng, 3, light)
    rays += bad_list_rays(light, len(scene.placements))
    rays += surface_rays(rng, 24, scene.placements, light, 0.04)
    rays += ground_rays(rng, ray_count - len(rays) - 6, [(-1.8, 1.8), (-1.4, 1.4)], light,
                        tmin_choices=(0.0, 0.0, 0.02))
    rays += ground_rays(rng, 6, [(-2.2, -1.6), (-1.6, -1.2)], light, "far")
    rng.shuffle(rays)
    assign_lists(rays, scene.placements, rng, sizes=range(1, 9))
    scene.rays = rays
    first = len(rays) // 2
    scene.job_sizes = [first, 1, len(rays) - first - 1]


def visibility_scene(scene, ray_count):
    rng = scene.rng
    assets = shape_library(scene, 0.04, 8)
    scene.k = 6.0
    scene.epsilon = 0.001
    scene.step_limit = 160
    scene.step_scale = 1.0

    scene.place(assets["sphere"], [-0.9, 0.6, 0.0])
    scene.place(assets["box"], [0.4, 0.35, -0.7], rotate=rotation([0, 1, 0], 0.6))
    scene.place(assets["capsule"], [0.6, 0.7, 0.6], rotate=rotation([1, 0, 0], 1.2))
    scene.place(assets["torus"], [-0.2, 0.45, 0.9], rotate=rotation([1, 0, 0.3], 0.7))
    scene.place(assets["sphere"], [1.4, 0.5, -0.1], scale=0.75)
    scene.place(assets["torus"], [-0.3, 0.3, -1.0])
    scene.build()

    light = np.array([-0.8, 3.0, 0.6])
    rays = []
    rays += surface_rays(rng, ray_count // 4, scene.placements, light, 0.03)
    rays += grazing_rays(rng, ray_count // 8, scene.placements, light)
    rays += ground_rays(rng, ray_count - len(rays), [(-1.6, 2.6), (-2.0, 1.8)], light,
                        tmin_choices=(0.0, 0.01))
    rng.shuffle(rays)
    assign_lists(rays, scene.placements, rng, sizes=range(1, 9))
    scene.rays = rays
    scene.job_sizes = [len(rays) // 2, len(rays) - len(rays) // 2]


def perf_scene(scene, ray_count):
    rng = scene.rng
    cell = 0.08
    assets = {
        "sphere": scene.asset(Sphere(0.3), cell, 10),
        "capsule": scene.asset(Capsule(0.2, 0.13), cell, 10),
        "torus": scene.asset(Torus(0.26, 0.09), cell, 10),
        "box": scene.asset(Box([0.22, 0.18, 0.22], 0.03), cell, 10),
    }
    scene.k = 8.0
    scene.epsilon = 0.002
    scene.step_limit = 64
    scene.step_scale = 0.9

    # Sixteen instances on a 4 x 4 grid share the four assets
    names = ["sphere", "capsule", "torus", "box"]
    for n in range(16):
        x = -1.5 + (n % 4) + rng.uniform(-0.15, 0.15)
        z = -1.5 + (n // 4) + rng.uniform(-0.15, 0.15)
        turn = rotation([0, 1, 0], rng.uniform(0, math.pi)) if n % 3 == 0 else None
        scene.place(assets[names[(n + n // 4) % 4]], [x, 0.45, z], rotate=turn)
    scene.build()

    light = np.array([0.3, 4.0, 0.4])
    rays = []
    rays += surface_rays(rng, ray_count // 4, scene.placements, light, 0.05)
    rays += ground_rays(rng, ray_count - len(rays), [(-2.0, 2.0), (-2.0, 2.0)], light)
    rng.shuffle(rays)
    assign_lists(rays, scene.placements, rng, sizes=[8])
    scene.rays = rays
    scene.job_sizes = [ray_count // 4] * 3 + [ray_count - 3 * (ray_count // 4)]


def mixed_scene(scene, ray_count):
    rng = scene.rng
    assets = shape_library(scene, 0.04, 8)
    scene.k = 6.0
    scene.epsilon = 0.001
    scene.step_limit = 40
    scene.step_scale = 1.0
    scene.slot_base = 0x20

    # Every shape twice, turned, scaled up and down
    scene.place(assets["sphere"], [-0.9, 0.5, 0.1])
    scene.place(assets["sphere"], [1.4, 0.45, -0.2], scale=0.75)
    scene.place(assets["box"], [0.4, 0.35, -0.7], rotate=rotation([0, 1, 0], 0.6))
    scene.place(assets["box"], [-0.6, 0.4, -1.0], rotate=random_rotation(rng), scale=1.25)
    scene.place(assets["capsule"], [0.6, 0.7, 0.6], rotate=rotation([1, 0, 0], 1.2))
    scene.place(assets["capsule"], [1.5, 0.5, 0.9], scale=1.25)
    scene.place(assets["torus"], [-0.2, 0.45, 0.9], rotate=rotation([1, 0, 0.3], 0.7))
    scene.place(assets["torus"], [-0.3, 0.3, -0.2], scale=0.75)
    scene.build()

    light = np.array([-0.8, 3.0, 0.6])
    rays = []
    rays += inside_rays(rng, scene.placements, light)
    rays += hole_rays([scene.placements[6], scene.placements[7]])
    rays += departure_rays(rng, ray_count // 32, scene.placements[2:4], (0.008, 0.02))
    rays += grazing_rays(rng, ray_count // 8, scene.placements, light)
    rays += surface_rays(rng, ray_count // 4, scene.placements, light, 0.03)
    rays += ground_rays(rng, ray_count - len(rays), [(-1.8, 2.4), (-1.8, 1.8)], light,
                        tmin_choices=(0.0, 0.01))
    rng.shuffle(rays)
    assign_lists(rays, scene.placements, rng, sizes=range(1, 9))
    scene.rays = rays
    scene.job_sizes = [len(rays) // 2, len(rays) - len(rays) // 2]


def nearest_lists(rays, placements, rng, size):
    """The instances whose boxes pass nearest to each ray, so that lists overlap."""
    centres = np.array([(np.array(p.box_min) + np.array(p.box_max)) / 131072.0 for p in placements])
    for ray in rays:
        origin, direction, tmin, tmax = ray.world()
        along = np.clip((centres - origin) @ direction, tmin, tmax)
        gaps = np.linalg.norm(origin + along[:, None] * direction - centres, axis=1)
        chosen = [int(n) for n in np.argsort(gaps, kind="stable")[:size]]
        rng.shuffle(chosen)
        ray.candidates = chosen
        ray.count = len(chosen)


def overlap_scene(scene, ray_count):
    rng = scene.rng
    cell = 0.08
    assets = {
        "sphere": scene.asset(Sphere(0.3), cell, 10),
        "capsule": scene.asset(Capsule(0.2, 0.13), cell, 10),
        "torus": scene.asset(Torus(0.26, 0.09), cell, 10),
        "box": scene.asset(Box([0.22, 0.18, 0.22], 0.03), cell, 10),
    }
    scene.k = 8.0
    scene.epsilon = 0.002
    scene.step_limit = 64
    scene.step_scale = 0.6
    scene.report_selection = True

    # Lattice pitch 0.63 against a reach of box plus margin near 0.56, so that
    # neighbouring instances overlap and a step selects two to four of them
    pitch = 0.63
    names = ["sphere", "capsule", "torus", "box"]
    for n in range(16):
        x = pitch * (n % 4 - 1.5) + rng.uniform(-0.05, 0.05)
        z = pitch * (n // 4 - 1.5) + rng.uniform(-0.05, 0.05)
        turn = rotation([0, 1, 0], rng.uniform(0, math.pi)) if n % 3 == 0 else None
        scene.place(assets[names[(n + n // 4) % 4]], [x, 0.45 + rng.uniform(-0.1, 0.1), z],
                    rotate=turn)
    scene.build()

    # Short rays through the layer, so that few steps run far from it
    light = np.array([0.3, 4.0, 0.4])
    rays = []
    rays += surface_rays(rng, ray_count // 4, scene.placements, light, 0.05)
    rays += ground_rays(rng, ray_count - len(rays), [(-1.4, 1.4), (-1.4, 1.4)], light)
    for ray in rays:
        ray.tmax = min(ray.tmax, to_fix(1.4, 16))
    rng.shuffle(rays)
    nearest_lists(rays, scene.placements, rng, 8)
    scene.rays = rays
    scene.job_sizes = [ray_count // 4] * 3 + [ray_count - 3 * (ray_count // 4)]


def overfill_scene(scene, ray_count):
    """The overlap lattice with its bricks on every fourth atlas slot, so that
    they fall into four of the 16 cache sets, about 20 lines to each."""
    scene.slot_stride = 4
    overlap_scene(scene, ray_count)


def skim_rays(rng, count, height, reach, spread):
    """Rays along z just above a pair of tops, crossing the gap between them."""
    rays = []
    for _ in range(count):
        start = np.array([rng.uniform(-spread, spread), height + rng.uniform(*reach), -1.0])
        end = np.array([rng.uniform(-spread, spread), height + rng.uniform(*reach), 1.0])
        direction, length = toward(start, end)
        rays.append(Ray(start, direction, 0.0, length, "skim"))
    return rays


def fillet_scene(scene, ray_count):
    rng = scene.rng
    slab = scene.asset(Box([0.3, 0.15, 0.3], 0.02), 0.04, 8)
    scene.k = 8.0
    scene.epsilon = 0.002
    scene.step_limit = 64
    scene.step_scale = 1.0

    # Two slabs 0.04 apart under a blend radius of 0.4, whose fillet rises
    # about R / 4 above their tops. A margin of 0.04 leaves both unselected
    # from 0.05 above the tops, inside the fillet.
    scene.place(slab, [-0.32, 0.3, 0.0], margin=0.04)
    scene.place(slab, [0.32, 0.3, 0.0], margin=0.04)
    scene.margin_rule_broken = True
    scene.build()

    light = np.array([0.2, 2.5, 1.8])
    rays = []
    rays += skim_rays(rng, ray_count // 2, 0.45, (0.0, 0.16), 0.2)
    rays += surface_rays(rng, ray_count // 8, scene.placements, light, 0.03)
    rays += ground_rays(rng, ray_count - len(rays), [(-0.8, 0.8), (-1.0, 0.2)], light)
    rng.shuffle(rays)
    assign_lists(rays, scene.placements, rng, sizes=[2])
    scene.rays = rays
    scene.job_sizes = [len(rays)]


RECIPES = {
    "shapes_small": (shapes_scene, 96, 0.0),
    "shapes_blend": (shapes_scene, 96, 0.08),
    "visibility": (visibility_scene, 800, 0.0),
    "perf": (perf_scene, 4096, 0.0),
    "overlap": (overlap_scene, 4096, 0.0),
    "overfill": (overfill_scene, 1536, 0.0),
    "mixed": (mixed_scene, 2048, 0.0),
    "mixed_blend": (mixed_scene, 2048, 0.06),
    "fillet": (fillet_scene, 256, 0.4),
}


# ============================================================================
# Command line
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="Bake a scene case from analytic shapes")
    parser.add_argument("--scene", choices=sorted(RECIPES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rays", type=int, help="ray count instead of the recipe's")
    parser.add_argument("--out")
    parser.add_argument("--check", nargs="+", metavar="FILE",
                        help="check the boxes of existing scene files instead")
    args = parser.parse_args()

    if args.check:
        failed = 0
        for path in args.check:
            model_scene = sdf_model.Scene.load(path)
            problems = box_problems(model_scene)
            print(f"{path}: " + ("every box holds its baked geometry" if not problems
                                 else f"{len(problems)} boxes cut their geometry"))
            for problem in problems:
                print(f"  {problem}")
            failed += bool(problems)

            # A case may break the margin rule only if its header says so
            margins = margin_problems(model_scene)
            allowed = any(line.startswith(ALLOW_MARGIN_BREAK)
                          for line in Path(path).read_text().splitlines())
            if not margins:
                print(f"{path}: every margin meets the rule of a blending epoch")
            else:
                print(f"{path}: {len(margins)} margins break the rule of a blending epoch"
                      + (", allowed by the case" if allowed else ""))
                failed += not allowed
            for problem in margins:
                print(f"  {problem}")
        return 1 if failed else 0
    if not args.scene or not args.out:
        parser.error("--scene and --out are needed to bake")

    recipe, ray_count, blend_radius = RECIPES[args.scene]
    text = f"--scene {args.scene} --seed {args.seed}"
    if args.rays is not None:
        ray_count = args.rays
        text += f" --rays {args.rays}"
    scene = SceneBuilder(args.scene, args.seed, text)
    scene.blend_radius = blend_radius
    recipe(scene, ray_count)
    statuses, events = scene.write(args.out, smooth_build=True)
    print(f"{args.out}: {len(scene.rays)} rays, {len(scene.slots)} bricks, "
          + ", ".join(f"{n} {name}" for name, n in sorted(statuses.items())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
