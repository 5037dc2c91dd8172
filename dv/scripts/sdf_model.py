#!/usr/bin/env python3
# ============================================================================
# sdf_model.py : integer and float64 models of the ray loop
# ============================================================================

import argparse
import math
import struct
import sys

import numpy as np

# ============================================================================
# Constants
# ============================================================================

FIX_MAX      = (1 << 31) - 1
APERTURE_ONE = 1 << 16
CANDIDATES   = 8
INSTANCES    = 16
BEAT_BYTES   = 32
BRICK_BYTES  = 512

LIT        = 0
SHADOW     = 1
STEP_LIMIT = 2
EMPTY      = 3
BAD_LIST   = 4
MEM_ERROR  = 5
ABORTED    = 6

STATUS_NAMES = ["LIT", "SHADOW", "STEP_LIMIT", "EMPTY", "BAD_LIST", "MEM_ERROR", "ABORTED"]

REG_ATLAS_BASE   = 0x020
REG_K            = 0x040
REG_EPSILON      = 0x044
REG_STEP_LIMIT   = 0x048
REG_STEP_SCALE   = 0x04C
REG_BLEND_RADIUS = 0x050
REG_BLEND_FACTOR = 0x054
REG_IND_BASE     = 0x058
REG_INST_COUNT   = 0x05C
REG_INSTANCE     = 0x400


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def status_name(code):
    return STATUS_NAMES[code] if code < len(STATUS_NAMES) else f"status {code}"


# ============================================================================
# Memory image
# ============================================================================

class Memory:

    def __init__(self, beats=None):
        self.beats = dict(beats or {})
        self.bricks = {}

    def copy(self):
        return Memory(self.beats)

    def write_beat(self, address, value):
        self.beats[address & ~31] = value.to_bytes(BEAT_BYTES, "little")
        self.bricks.clear()

    def read(self, address, length):
        data = bytearray()
        while length > 0:
            address &= 0xFFFF_FFFF
            base = address & ~31
            offset = address - base
            take = min(length, BEAT_BYTES - offset)
            data += self.beats.get(base, bytes(BEAT_BYTES))[offset:offset + take]
            address += take
            length -= take
        return bytes(data)

    def half(self, address):
        return int.from_bytes(self.read(address, 2), "little")

    def brick(self, address):
        data = self.bricks.get(address)
        if data is None:
            data = self.read(address, BRICK_BYTES)
            self.bricks[address] = data
        return data


# ============================================================================
# Epoch and instance records
# ============================================================================

class Instance:

    def __init__(self, words):
        # 4.6 instance record
        self.box_min    = [signed(words[a], 32) for a in range(3)]
        self.box_max    = [signed(words[3 + a], 32) for a in range(3)]
        self.margin     = words[6]
        self.ind_offset = words[7] & 0xFFFF
        self.dist_scale = words[7] >> 16
        halves = []
        for word in words[8:13]:
            halves += [word & 0xFFFF, word >> 16]
        coefficients = [signed(value, 16) for value in halves[:9]]
        self.matrix = [coefficients[0:3], coefficients[3:6], coefficients[6:9]]
        self.grid_log2 = [(words[12] >> shift) & 7 for shift in (16, 19, 22)]
        self.translate = [signed(words[13 + a], 32) for a in range(3)]


class Epoch:

    def __init__(self, seq, registers):
        def reg(offset):
            return registers.get(offset, 0)

        self.seq          = seq
        self.k            = reg(REG_K) & 0xFFFF
        self.epsilon      = reg(REG_EPSILON) & 0xFFFF
        self.step_limit   = reg(REG_STEP_LIMIT) & 0xFFFF
        self.step_scale   = reg(REG_STEP_SCALE) & 0xFFFF
        self.blend_radius = reg(REG_BLEND_RADIUS)
        self.blend_factor = reg(REG_BLEND_FACTOR)
        self.ind_base     = reg(REG_IND_BASE) & ~1
        self.inst_count   = reg(REG_INST_COUNT) & 0x1F
        self.instances = []
        for n in range(min(self.inst_count, INSTANCES)):
            words = [reg(REG_INSTANCE + 64 * n + 4 * w) for w in range(16)]
            self.instances.append(Instance(words))


# ============================================================================
# Scene file
# ============================================================================

class Job:

    def __init__(self, number, fields):
        self.number      = number
        self.ray_base    = fields[0]
        self.list_base   = fields[1]
        self.result_base = fields[2]
        self.count       = fields[3]
        self.seq         = fields[4] & 0xFF
        self.posted      = False
        self.epoch       = None
        self.memory      = None
        self.atlas_base  = 0


class Scene:

    def __init__(self):
        self.registers = {}
        self.epochs = {}
        self.current = 0
        self.memory = Memory()
        self.jobs = []
        self.expects = {}

    @classmethod
    def load(cls, path):
        with open(path) as file:
            return cls.parse(file.read().splitlines(), path)

    @classmethod
    def parse(cls, lines, name="scene"):
        scene = cls()
        for number, line in enumerate(lines, 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            try:
                scene.command(fields)
            except (ValueError, IndexError) as error:
                raise SystemExit(f"{name}:{number}: bad line '{line.strip()}' ({error})")
        return scene

    def command(self, fields):
        verb = fields[0]
        values = [int(field, 16) for field in fields[1:]]
        if verb == "reg" and len(values) == 2:
            self.registers[values[0] & 0xFFC] = values[1] & 0xFFFF_FFFF
        elif verb == "commit" and not values:
            self.current = (self.current + 1) & 0xFF
            self.epochs[self.current] = Epoch(self.current, dict(self.registers))
        elif verb == "beat" and len(values) == 2:
            if values[0] & 31:
                raise ValueError("beat address not 32-byte aligned")
            self.memory.write_beat(values[0], values[1])
        elif verb == "job" and len(values) == 5:
            self.jobs.append(Job(len(self.jobs), values))
        elif verb == "run" and not values:
            self.run()
        elif verb == "expect" and len(values) == 3:
            self.expects[(values[0], values[1])] = values[2]
        else:
            raise ValueError(f"unknown command or field count for '{verb}'")

    def run(self):
        # Rays read the memory and ATLAS_BASE as they stand at the run line
        memory = self.memory.copy()
        atlas_base = self.registers.get(REG_ATLAS_BASE, 0) & ~0x1FF
        for job in self.jobs:
            if job.posted:
                continue
            job.posted = True
            job.epoch = self.epochs.get(job.seq)
            job.memory = memory
            job.atlas_base = atlas_base

    def posted_jobs(self):
        return [job for job in self.jobs if job.posted]


# ============================================================================
# Result encoding
# ============================================================================

class Result:

    __slots__ = ("visibility", "status", "steps", "exit_t", "events")

    def __init__(self, visibility, status, steps, exit_t, events=None):
        self.visibility = visibility
        self.status = status
        self.steps = steps
        self.exit_t = exit_t
        self.events = events

    def value(self):
        # 4.4 result, bytes 0 to 7 little-endian
        return (self.visibility | self.status << 8 | (self.steps & 0xFFFF) << 16
                | (self.exit_t & 0xFFFF_FFFF) << 32)

    @staticmethod
    def decode(value):
        return Result(value & 0xFF, (value >> 8) & 0xFF, (value >> 16) & 0xFFFF, value >> 32)

    def __str__(self):
        return (f"vis {self.visibility:3d} {status_name(self.status):10s} steps {self.steps:5d} "
                f"t {self.exit_t:08x}")


# ============================================================================
# Integer model, distance numerics
# ============================================================================

def brick_offset(x, y, z):
    # 4.7 bank order
    row = 2 * (z >> 1) + ((y >> 1) >> 1)
    position = 4 * ((y >> 1) & 1) + (x >> 1)
    return 32 * (8 * (z & 1) + row) + 8 * ((x & 1) + 2 * (y & 1)) + position


BRICK_OFFSET = [[[brick_offset(x, y, z) for z in range(8)] for y in range(8)] for x in range(8)]


def position(origin, direction, t):
    # 6.2 P_a = O_a + floor(T * DIR_a / 2^14), wrapped to 32 bits
    return [signed(origin[a] + ((t * direction[a]) >> 14), 32) for a in range(3)]


def box_bound(instance, p):
    # 6.3 E_a = max(MIN_a - P_a, P_a - MAX_a, 0)
    ex, ey, ez = [max(instance.box_min[a] - p[a], p[a] - instance.box_max[a], 0) for a in range(3)]
    # 6.3 B = min(FIX_MAX, max(E_x, E_y, E_z, floor(9 * (E_x + E_y + E_z) / 16)))
    return min(FIX_MAX, max(ex, ey, ez, (9 * (ex + ey + ez)) >> 4))


def grid_coord(instance, p):
    # 6.4 G_a = floor((M_a0 * P_x + M_a1 * P_y + M_a2 * P_z) / 2^10) + TR_a
    return [((row[0] * p[0] + row[1] * p[1] + row[2] * p[2]) >> 10) + instance.translate[a]
            for a, row in enumerate(instance.matrix)]


def inside_grid(instance, g):
    # 6.4 outside when G_a < 0 or G_a >= 2^(16 + L_a)
    return all(0 <= g[a] < 1 << (16 + instance.grid_log2[a]) for a in range(3))


def cell_weight(g):
    # 6.4 I = G >> 16, F = G & 0xFFFF, S = 7 * F, C = S >> 16, W = (S >> 8) & 0xFF
    scaled = 7 * (g & 0xFFFF)
    return g >> 16, scaled >> 16, (scaled >> 8) & 0xFF


def ind_index(instance, brick):
    # 6.5 N = ind_offset + I_x + (I_y << L_x) + (I_z << (L_x + L_y))
    lx, ly, _ = instance.grid_log2
    return instance.ind_offset + brick[0] + (brick[1] << lx) + (brick[2] << (lx + ly))


def trilinear(sample, weight):
    # 6.6 sample(a, b, c) is s(C_x + a, C_y + b, C_z + c), U_a = 256 - W_a
    wx, wy, wz = weight
    ux, uy, uz = 256 - wx, 256 - wy, 256 - wz

    # 6.6 X(b, c) = s(0, b, c) * U_x + s(1, b, c) * W_x
    x00 = sample(0, 0, 0) * ux + sample(1, 0, 0) * wx
    x10 = sample(0, 1, 0) * ux + sample(1, 1, 0) * wx
    x01 = sample(0, 0, 1) * ux + sample(1, 0, 1) * wx
    x11 = sample(0, 1, 1) * ux + sample(1, 1, 1) * wx

    # 6.6 Y(c) = X(0, c) * U_y + X(1, c) * W_y
    y0 = x00 * uy + x10 * wy
    y1 = x01 * uy + x11 * wy

    # 6.6 V = floor((Y(0) * U_z + Y(1) * W_z) / 2^8)
    return (y0 * uz + y1 * wz) >> 8


def brick_value(brick, cell, weight, dist_scale):
    def sample(a, b, c):
        return signed(brick[BRICK_OFFSET[cell[0] + a][cell[1] + b][cell[2] + c]], 8)

    # 6.6 D = floor(V * DSCALE / 2^12)
    return (trilinear(sample, weight) * dist_scale) >> 12


def candidate_value(epoch, memory, atlas_base, instance, p, events):
    g = grid_coord(instance, p)
    if not inside_grid(instance, g):
        events.add("outside_grid")
        return instance.margin

    brick, cell, weight = zip(*(cell_weight(value) for value in g))

    # 6.5 entry at IND_BASE + 2 * N, PRESENT in bit 15
    entry = memory.half((epoch.ind_base + 2 * ind_index(instance, brick)) & 0xFFFF_FFFF)
    if not entry & 0x8000:
        events.add("absent_entry")
        return instance.margin

    events.add("sampled")
    data = memory.brick((atlas_base + BRICK_BYTES * (entry & 0x7FFF)) & 0xFFFF_FFFF)
    return brick_value(data, cell, weight, instance.dist_scale)


def blend(values, radius, factor):
    # 6.7 m1 <= m2 are the two smallest, m2 = FIX_MAX for a single value
    ordered = sorted(values)
    m1 = ordered[0]
    m2 = ordered[1] if len(ordered) > 1 else FIX_MAX

    # 6.7 Z = max(R - (m2 - m1), 0), D = m1 - floor(Z * Z * Q / 2^32)
    z = max(radius - (m2 - m1), 0)
    return m1 - ((z * z * factor) >> 32)


def step_distance(epoch, memory, atlas_base, p, candidates, smooth_build, events, selected=None,
                  single_floor=False):
    values = []
    bounds = []
    for n in candidates:
        instance = epoch.instances[n]
        bound = box_bound(instance, p)

        # 6.3 selected when B <= MARGIN, else B is a box floor candidate
        if bound <= instance.margin:
            values.append(candidate_value(epoch, memory, atlas_base, instance, p, events))
        else:
            bounds.append(bound)

    if selected is not None:
        selected.append(len(values))

    # 6.7 the values are every selected candidate and the floors F1 <= F2
    floors = sorted(bounds)[:2] + [FIX_MAX, FIX_MAX]
    values += floors[:1] if single_floor else floors[:2]
    if smooth_build and epoch.blend_radius != 0:
        if len(bounds) > 1 and floors[1] - floors[0] < epoch.blend_radius:
            events.add("second_floor")
        distance = blend(values, epoch.blend_radius, epoch.blend_factor)
        if distance != min(values):
            events.add("blended")
        return distance
    return min(values)


# ============================================================================
# Integer model, cone step
# ============================================================================

def y_and_h(distance, previous, steps):
    # 7.3 Y = 0 and H = D at the first step and when D >= 2 * DP
    if steps == 0 or distance >= 2 * previous:
        return 0, distance

    # 7.3 Y = floor(D * D / (2 * DP)), H = floor(sqrt(D * D - Y * Y))
    y = (distance * distance) // (2 * previous)
    return y, math.isqrt(distance * distance - y * y)


def aperture_update(aperture, k, t, y, h):
    # 7.4 A = min(A, 65536, floor(K * H * 2^8 / (T - Y))) if T - Y > 0
    if t - y > 0:
        return min(aperture, APERTURE_ONE, (k * h << 8) // (t - y))
    return aperture


def visibility(aperture):
    # 7.5 floor((A * 255 + 2^15) / 2^16)
    return (aperture * 255 + (1 << 15)) >> 16


def read_ray(memory, address):
    # 4.2 ray record
    words = struct.unpack("<8I", memory.read(address, 32))
    origin = [signed(words[a], 32) for a in range(3)]
    direction = [signed(words[3], 16), signed(words[3] >> 16, 16), signed(words[4], 16)]
    return origin, direction, words[5], words[6]


def read_list(memory, address):
    # 4.3 candidate list
    data = memory.read(address, 9)
    return data[0], list(data[1:9])


def trace_ray(epoch, memory, atlas_base, ray_address, list_address, smooth_build=True,
              trace=None, selected=None, single_floor=False):
    events = set()
    origin, direction, tmin, tmax = read_ray(memory, ray_address)
    count, indices = read_list(memory, list_address)

    # 4.3 and 5.1 admission checks, a bad list taking precedence over tmin >= tmax
    if count > CANDIDATES or any(n >= epoch.inst_count for n in indices[:count]):
        return Result(0, BAD_LIST, 0, tmin, events)
    if tmin >= tmax:
        return Result(255, EMPTY, 0, tmin, events)

    candidates = indices[:count]
    limit = max(epoch.step_limit, 1)
    t = tmin
    steps = 0
    aperture = APERTURE_ONE
    previous = 0
    while True:
        p = position(origin, direction, t)
        distance = step_distance(epoch, memory, atlas_base, p, candidates, smooth_build, events,
                                 selected, single_floor)

        # 7.2 step 1, D < floor(E * T / 2^16) ends the ray in shadow
        if distance < (epoch.epsilon * t) >> 16:
            if steps == 0 and distance < 0:
                events.add("inside_start")
            return Result(0, SHADOW, steps + 1, t, events)

        # 7.2 step 2, y, h and aperture
        if steps > 0 and distance >= 2 * previous:
            events.add("d_doubled")
        y, h = y_and_h(distance, previous, steps)
        if t - y <= 0:
            events.add("grazing_step")
        aperture = aperture_update(aperture, epoch.k, t, y, h)
        previous = distance
        if trace is not None:
            trace.append((t, distance, y, h, aperture))

        # 7.2 step 3, T' = T + floor(S * D / 2^15)
        steps += 1
        t_next = t + ((epoch.step_scale * distance) >> 15)

        # 7.2 steps 4 to 6, LIT before STEP_LIMIT
        if t_next > tmax:
            return Result(visibility(aperture), LIT, steps, tmax, events)
        if steps >= limit:
            return Result(visibility(aperture), STEP_LIMIT, steps, t_next, events)
        t = t_next


def run_job(job, smooth_build=True, selected=None, single_floor=False):
    """Integer results of one posted job, or an empty list if its epoch never existed."""
    if job.epoch is None:
        return []
    return [trace_ray(job.epoch, job.memory, job.atlas_base,
                      (job.ray_base + 32 * i) & 0xFFFF_FFFF,
                      (job.list_base + 32 * i) & 0xFFFF_FFFF, smooth_build, None, selected,
                      single_floor)
            for i in range(job.count)]


# ============================================================================
# Float64 model
# ============================================================================

FIX_MAX_FLOAT = FIX_MAX / 65536.0


class FloatInstances:

    def __init__(self, epoch):
        records = epoch.instances or [Instance([0] * 16)]
        self.box_min    = np.array([r.box_min for r in records], dtype=float) / 65536.0
        self.box_max    = np.array([r.box_max for r in records], dtype=float) / 65536.0
        self.margin     = np.array([r.margin for r in records], dtype=float) / 65536.0
        self.ind_offset = np.array([r.ind_offset for r in records], dtype=np.int64)
        self.dist_scale = np.array([r.dist_scale for r in records], dtype=float) / 4096.0
        self.matrix     = np.array([r.matrix for r in records], dtype=float) / 1024.0
        self.translate  = np.array([r.translate for r in records], dtype=float) / 65536.0
        self.grid_log2  = np.array([r.grid_log2 for r in records], dtype=np.int64)


class FloatAtlas:

    def __init__(self, epoch, memory, atlas_base):
        self.epoch = epoch
        self.memory = memory
        self.atlas_base = atlas_base
        self.entries = {}
        self.rows = {}
        self.samples = []
        self.stacked = None
        self.order = np.array([[[BRICK_OFFSET[x][y][z] for z in range(8)] for y in range(8)]
                               for x in range(8)])

    def entry(self, index):
        value = self.entries.get(index)
        if value is None:
            value = self.memory.half((self.epoch.ind_base + 2 * index) & 0xFFFF_FFFF)
            self.entries[index] = value
        return value

    def row(self, slot):
        row = self.rows.get(slot)
        if row is None:
            data = self.memory.brick((self.atlas_base + BRICK_BYTES * slot) & 0xFFFF_FFFF)
            decoded = np.frombuffer(data, dtype=np.int8).astype(float)
            self.samples.append(decoded[self.order])
            self.stacked = None
            row = len(self.samples) - 1
            self.rows[slot] = row
        return row

    def lookup(self, indices):
        """Entries of the given indirection indices, as an int64 array."""
        unique, inverse = np.unique(indices, return_inverse=True)
        values = np.array([self.entry(int(n)) for n in unique], dtype=np.int64)
        return values[inverse]

    def brick_rows(self, slots):
        unique, inverse = np.unique(slots, return_inverse=True)
        rows = np.array([self.row(int(s)) for s in unique], dtype=np.int64)
        return rows[inverse]

    def stack(self):
        if self.stacked is None:
            self.stacked = np.array(self.samples) if self.samples else np.zeros((1, 8, 8, 8))
        return self.stacked


def float_trilinear(bricks, cell, weight):
    wx, wy, wz = weight[:, 0], weight[:, 1], weight[:, 2]
    cx, cy, cz = cell[:, 0], cell[:, 1], cell[:, 2]

    def s(a, b, c):
        return bricks[np.arange(len(cx)), cx + a, cy + b, cz + c]

    x00 = s(0, 0, 0) * (1 - wx) + s(1, 0, 0) * wx
    x10 = s(0, 1, 0) * (1 - wx) + s(1, 1, 0) * wx
    x01 = s(0, 0, 1) * (1 - wx) + s(1, 0, 1) * wx
    x11 = s(0, 1, 1) * (1 - wx) + s(1, 1, 1) * wx
    y0 = x00 * (1 - wy) + x10 * wy
    y1 = x01 * (1 - wy) + x11 * wy
    return y0 * (1 - wz) + y1 * wz


def float_job(job, smooth_build=True, record=None):
    """Float64 visibility, status, steps and exit t of every ray of a job.

    With record, each ray's steps are appended to record[ray] as (t, d, simple, aperture).
    """
    count = job.count
    if job.epoch is None or count == 0:
        return {name: np.zeros(0) for name in ("visibility", "status", "steps", "exit_t")}
    epoch = job.epoch
    memory = job.memory

    # Rays and lists
    rays = b"".join(memory.read((job.ray_base + 32 * i) & 0xFFFF_FFFF, 32) for i in range(count))
    lists = b"".join(memory.read((job.list_base + 32 * i) & 0xFFFF_FFFF, 32) for i in range(count))
    words = np.frombuffer(rays, dtype="<i4").reshape(count, 8)
    halves = np.frombuffer(rays, dtype="<i2").reshape(count, 16)
    origin = words[:, 0:3].astype(float) / 65536.0
    direction = halves[:, 6:9].astype(float) / 16384.0
    tmin = words[:, 5].view(np.uint32).astype(float) / 65536.0
    tmax = words[:, 6].view(np.uint32).astype(float) / 65536.0
    list_bytes = np.frombuffer(lists, dtype=np.uint8).reshape(count, 32)
    length = list_bytes[:, 0].astype(np.int64)
    index = list_bytes[:, 1:9].astype(np.int64)

    table = FloatInstances(epoch)
    atlas = FloatAtlas(epoch, memory, job.atlas_base)
    k = epoch.k / 256.0
    epsilon = epoch.epsilon / 65536.0
    scale = epoch.step_scale / 32768.0
    limit = max(epoch.step_limit, 1)
    radius = epoch.blend_radius / 65536.0
    factor = epoch.blend_factor / 65536.0
    blending = smooth_build and epoch.blend_radius != 0

    # Admission
    slot = np.arange(CANDIDATES)[None, :]
    exists_all = slot < length[:, None]
    bad = (length > CANDIDATES) | (exists_all & (index >= epoch.inst_count)).any(axis=1)
    empty = ~bad & (tmin >= tmax)
    index = np.minimum(index, len(epoch.instances) - 1 if epoch.instances else 0)

    vis = np.zeros(count)
    status = np.zeros(count, dtype=np.int64)
    steps = np.zeros(count, dtype=np.int64)
    exit_t = tmin.copy()
    status[bad] = BAD_LIST
    status[empty] = EMPTY
    vis[empty] = 255

    t = tmin.copy()
    aperture = np.ones(count)
    previous = np.zeros(count)
    active = ~bad & ~empty
    while active.any():
        rays_now = np.nonzero(active)[0]
        n = len(rays_now)
        p = origin[rays_now] + t[rays_now, None] * direction[rays_now]
        values = np.full((n, CANDIDATES + 2), np.inf)
        box_floor = np.full(n, FIX_MAX_FLOAT)
        second_floor = np.full(n, FIX_MAX_FLOAT)

        # Candidates
        for c in range(CANDIDATES):
            exists = length[rays_now] > c
            if not exists.any():
                continue
            which = index[rays_now, c]
            excess = np.maximum(np.maximum(table.box_min[which] - p, p - table.box_max[which]), 0.0)
            bound = np.minimum(FIX_MAX_FLOAT,
                               np.maximum(excess.max(axis=1), 9.0 / 16.0 * excess.sum(axis=1)))
            selected = exists & (bound <= table.margin[which])
            floor_bound = np.where(exists & ~selected, bound, FIX_MAX_FLOAT)
            second_floor = np.minimum(second_floor, np.maximum(box_floor, floor_bound))
            box_floor = np.minimum(box_floor, floor_bound)

            g = np.einsum("nij,nj->ni", table.matrix[which], p) + table.translate[which]
            size = np.exp2(table.grid_log2[which]).astype(float)
            outside = ((g < 0) | (g >= size)).any(axis=1)
            brick = np.clip(np.floor(g), 0, size - 1).astype(np.int64)
            scaled = 7.0 * (g - np.floor(g))
            cell = np.clip(np.floor(scaled), 0, 6).astype(np.int64)
            weight = scaled - cell
            log2 = table.grid_log2[which]
            entry_index = (table.ind_offset[which] + brick[:, 0] + (brick[:, 1] << log2[:, 0])
                           + (brick[:, 2] << (log2[:, 0] + log2[:, 1])))

            value = table.margin[which].copy()
            lookup = selected & ~outside
            if lookup.any():
                entry = atlas.lookup(entry_index[lookup])
                present = (entry & 0x8000) != 0
                sampled = np.nonzero(lookup)[0][present]
                if len(sampled):
                    rows = atlas.brick_rows(entry[present] & 0x7FFF)
                    v = float_trilinear(atlas.stack()[rows], cell[sampled], weight[sampled])
                    value[sampled] = v * table.dist_scale[which[sampled]]
            values[:, c] = np.where(selected, value, np.inf)
        values[:, CANDIDATES] = box_floor
        values[:, CANDIDATES + 1] = second_floor

        # Step distance
        if blending:
            ordered = np.sort(values, axis=1)
            m1 = ordered[:, 0]
            m2 = np.where(np.isinf(ordered[:, 1]), FIX_MAX_FLOAT, ordered[:, 1])
            z = np.maximum(radius - (m2 - m1), 0.0)
            d = m1 - z * z * factor
        else:
            d = values.min(axis=1)

        # Cone step
        t_now = t[rays_now]
        shadow = d < epsilon * t_now
        first = steps[rays_now] == 0
        dp = previous[rays_now]
        simple = first | (d >= 2.0 * dp)
        y = np.where(simple, 0.0, d * d / np.where(simple, 1.0, 2.0 * dp))
        h = np.where(simple, d, np.sqrt(np.maximum(d * d - y * y, 0.0)))
        gap = t_now - y
        cone = k * h / np.where(gap > 0, gap, 1.0)
        a = np.where(gap > 0, np.minimum(aperture[rays_now], np.minimum(1.0, cone)),
                     aperture[rays_now])
        t_next = t_now + scale * d
        count_next = steps[rays_now] + 1
        lit = ~shadow & (t_next > tmax[rays_now])
        limited = ~shadow & ~lit & (count_next >= limit)
        going = ~shadow & ~lit & ~limited

        if record is not None:
            for n_ray, ray in enumerate(rays_now):
                record.setdefault(int(ray), []).append(
                    (t_now[n_ray], d[n_ray], bool(simple[n_ray]), a[n_ray]))

        # Write back
        aperture[rays_now] = np.where(shadow, aperture[rays_now], a)
        previous[rays_now] = d
        steps[rays_now] = count_next
        t[rays_now] = np.where(going, t_next, t_now)
        finished = rays_now[~going]
        status[rays_now[shadow]] = SHADOW
        status[rays_now[lit]] = LIT
        status[rays_now[limited]] = STEP_LIMIT
        exit_t[rays_now[shadow]] = t_now[shadow]
        exit_t[rays_now[lit]] = tmax[rays_now[lit]]
        exit_t[rays_now[limited]] = t_next[limited]
        active[finished] = False

    lit_rays = (status == LIT) | (status == STEP_LIMIT)
    vis[lit_rays] = np.floor(255.0 * np.clip(aperture[lit_rays], 0.0, 1.0) + 0.5)
    return {"visibility": vis, "status": status, "steps": steps, "exit_t": exit_t}


# ============================================================================
# Command line
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Integer model results of a scene case")
    parser.add_argument("scene")
    parser.add_argument("--dump", help="write the integer results in the dump format")
    parser.add_argument("--stripped", action="store_true", help="build without smooth blending")
    parser.add_argument("--ray", nargs=2, type=lambda text: int(text, 16), metavar=("JOB", "RAY"),
                        help="print one ray against the float64 model")
    args = parser.parse_args()
    scene = Scene.load(args.scene)
    smooth = not args.stripped

    if args.ray:
        job = scene.jobs[args.ray[0]]
        i = args.ray[1]
        steps = []
        result = trace_ray(job.epoch, job.memory, job.atlas_base, job.ray_base + 32 * i,
                           job.list_base + 32 * i, smooth, steps)
        floats = float_job(job, smooth)
        for n, (t, d, y, h, a) in enumerate(steps):
            print(f"step {n:3d} t {t:08x} d {d:9d} y {y:9d} h {h:9d} a {a:6d}")
        print(f"integer {result} events {' '.join(sorted(result.events)) or '-'}")
        print(f"float   vis {floats['visibility'][i]:3.0f} "
              f"{status_name(int(floats['status'][i])):10s} steps {floats['steps'][i]:5d} "
              f"t {floats['exit_t'][i]:.6f}")
        return 0

    lines = []
    for job in scene.posted_jobs():
        for i, result in enumerate(run_job(job, smooth)):
            lines.append(f"ray {job.number:x} {i:x} {result.value():016x}")
    if args.dump:
        with open(args.dump, "w") as file:
            file.write("\n".join(lines) + ("\n" if lines else ""))
    else:
        print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
