#!/usr/bin/env python3
# ============================================================================
# test_models.py : integer model against hand-computed cases
# ============================================================================

import sys
from pathlib import Path

import numpy as np

import bake_scene
import sdf_model as model

SMOKE = Path(__file__).resolve().parent.parent / "tests" / "cases" / "smoke.scene"

failures = []
checks = 0


def check(name, got, want):
    global checks
    checks += 1
    if got != want:
        failures.append(f"{name}: got {got}, expected {want}")


def instance(box_min=(0, 0, 0), box_max=(0, 0, 0), margin=0, offset=0, dist_scale=0,
             matrix=((0, 0, 0), (0, 0, 0), (0, 0, 0)), log2=(0, 0, 0), translate=(0, 0, 0)):
    m = [v & 0xFFFF for row in matrix for v in row]
    words = [v & 0xFFFF_FFFF for v in list(box_min) + list(box_max)]
    words += [margin, offset | dist_scale << 16]
    words += [m[0] | m[1] << 16, m[2] | m[3] << 16, m[4] | m[5] << 16, m[6] | m[7] << 16]
    words += [m[8] | log2[0] << 16 | log2[1] << 19 | log2[2] << 22]
    words += [v & 0xFFFF_FFFF for v in translate]
    return model.Instance(words)


# ============================================================================
# Position and box bound
# ============================================================================

check("position wraps", model.position([0x7FFF_0000, 0, 0], [0x4000, 0, 0], 0x20000)[0],
      -0x7FFF_0000)
check("position floor", model.position([5, 5, 5], [-1, 1, 0], 1), [4, 5, 5])

unit_box = instance(box_max=(0x10000, 0x10000, 0x10000))
check("box inside", model.box_bound(unit_box, [0x8000, 0x8000, 0x8000]), 0)
check("box one axis", model.box_bound(unit_box, [0x20000, 0x8000, 0x8000]), 0x10000)
check("box two axes", model.box_bound(unit_box, [-0x10000, 0x20000, 0x8000]), 73728)
check("box corner", model.box_bound(unit_box, [0x20000, 0x20000, 0x20000]), 110592)
far_box = instance(box_min=(-0x8000_0000,) * 3, box_max=(-0x8000_0000,) * 3)
check("box clamp", model.box_bound(far_box, [0x7FFF_FFFF, 0, 0]), model.FIX_MAX)

# ============================================================================
# Grid transform, cell, weight and indirection
# ============================================================================

turned = instance(matrix=((0, -1024, 0), (1024, 0, 0), (0, 0, 1024)), log2=(2, 2, 2),
                  translate=(0x20000, 0x20000, 0x20000))
check("transform turned", model.grid_coord(turned, [0x18000, 0x8000, 0]),
      [0x18000, 0x38000, 0x20000])
small = instance(matrix=((3, 0, 0), (0, 0, 0), (0, 0, 0)), translate=(0x100, 0, 0))
check("transform floor", model.grid_coord(small, [-1, 0, 0])[0], 0xFF)

check("cell half", model.cell_weight(0x18000), (1, 3, 128))
check("cell top", model.cell_weight(0x1FFFF), (1, 6, 255))
check("cell low", model.cell_weight(0x2492), (0, 0, 255))
check("cell zero", model.cell_weight(0x30000), (3, 0, 0))

one_brick = instance(log2=(1, 0, 0))
check("grid inside", model.inside_grid(one_brick, [0x1FFFF, 0xFFFF, 0]), True)
check("grid high", model.inside_grid(one_brick, [0x20000, 0, 0]), False)
check("grid low", model.inside_grid(one_brick, [0, -1, 0]), False)

check("ind index", model.ind_index(instance(offset=100, log2=(2, 1, 3)), (3, 1, 5)), 147)

# ============================================================================
# Brick order and trilinear
# ============================================================================

check("brick offset", model.brick_offset(3, 5, 6), 249)
check("brick offset origin", model.brick_offset(0, 0, 0), 0)
check("brick offset last", model.brick_offset(7, 7, 7), 511)
ramp = [[[(x + 8 * y + 64 * z) % 256 for z in range(8)] for y in range(8)] for x in range(8)]
packed = bake_scene.pack_brick(np.array(ramp))
check("brick order agrees with baker",
      all(packed[model.brick_offset(x, y, z)] == ramp[x][y][z]
          for x in range(8) for y in range(8) for z in range(8)), True)


def ramp_sample(a, b, c):
    return a + 2 * b + 4 * c


check("trilinear weight 0", model.trilinear(lambda a, b, c: -5 if a + b + c == 0 else 9,
                                            (0, 0, 0)), -5 * 65536)
check("trilinear weight 255", model.trilinear(ramp_sample, (255, 255, 255)), 456960)
check("trilinear floor positive",
      model.trilinear(lambda a, b, c: 100 if a + b + c == 0 else 0, (255, 255, 255)), 0)
check("trilinear floor negative",
      model.trilinear(lambda a, b, c: -100 if a + b + c == 0 else 0, (255, 255, 255)), -1)
check("trilinear mixed", model.trilinear(ramp_sample, (0, 255, 128)), 2 * 255 * 256 + 4 * 128 * 256)

# ============================================================================
# Blend, y and h, aperture, visibility
# ============================================================================

check("blend close", model.blend([0x14000, 0x10000], 0x8000, 0x8000), 0xF800)
check("blend far", model.blend([0x10000, 0x20000], 0x8000, 0x8000), 0x10000)
check("blend single", model.blend([0x10000], 0x8000, 0x8000), 0x10000)

check("y h first step", model.y_and_h(98304, 65536, 0), (0, 98304))
check("y h at 2 d_prev", model.y_and_h(0x20000, 0x10000, 3), (0, 0x20000))
check("y h below 2 d_prev", model.y_and_h(98304, 65536, 3), (73728, 65021))
check("y h one below 2 d_prev", model.y_and_h(0x1FFFF, 0x10000, 3), (0x1FFFE, 511))

check("aperture update", model.aperture_update(65536, 0x800, 0x10000, 0, 0x1000), 32768)
check("aperture clamp", model.aperture_update(70000, 0x800, 0x10000, 0, 0x10000), 65536)
check("aperture keeps min", model.aperture_update(1000, 0x800, 0x10000, 0, 0x1000), 1000)
check("grazing t < y", model.aperture_update(40000, 0x800, 0x100, 0x200, 0x1000), 40000)
check("grazing t = y", model.aperture_update(40000, 0x800, 0x200, 0x200, 0x1000), 40000)

check("visibility one", model.visibility(65536), 255)
check("visibility zero", model.visibility(0), 0)
check("visibility half", model.visibility(32768), 128)
check("visibility 128", model.visibility(128), 0)
check("visibility 129", model.visibility(129), 1)
check("visibility 257", model.visibility(257), 1)

# ============================================================================
# Whole rays in a constant field
# ============================================================================

# One brick of samples 16 at distance scale 1/16 gives d = 1.0 everywhere, the
# zero transform keeping every position at cell 3 with weights 128.
FIELD_BASE = ["reg 20 100000", "reg 40 100", "reg 48 {limit:x}", "reg 4c 8000",
              "reg 44 {epsilon:x}", "reg 58 200000", "reg 5c 1",
              "reg 400 ff000000", "reg 404 ff000000", "reg 408 ff000000",
              "reg 40c 1000000", "reg 410 1000000", "reg 414 1000000",
              "reg 418 7fffffff", "reg 41c 1000000",
              "reg 434 8000", "reg 438 8000", "reg 43c 8000", "commit",
              "beat 200000 " + "0" * 60 + "8000"]
FIELD_BASE += [f"beat {0x100000 + 32 * n:x} " + "10" * 32 for n in range(16)]


def field_ray(limit=16, epsilon=0, count=1, tmin=0, tmax=0x38000):
    lines = [line.format(limit=limit, epsilon=epsilon) for line in FIELD_BASE]
    record = [0, 0, 0, 0x4000, 0, tmin, tmax, 0]
    lines.append("beat 300000 " + "".join(f"{w:08x}" for w in reversed(record)))
    lines.append(f"beat 310000 {count:064x}")
    lines += ["job 300000 310000 320000 1 1", "run"]
    scene = model.Scene.parse(lines, "field")
    return model.run_job(scene.jobs[0])[0].value()


check("field lit", field_ray(), 0x00038000_0004_00_58)
check("field step limit", field_ray(limit=3), 0x00030000_0003_02_93)
check("field limit 0 as 1", field_ray(limit=0), 0x00010000_0001_02_ff)
check("field t' = tmax steps on", field_ray(tmax=0x30000), 0x00030000_0004_00_58)
check("field lit before limit", field_ray(limit=4), 0x00038000_0004_00_58)
check("field shadow", field_ray(epsilon=0x8000), 0x00030000_0004_01_00)
check("field empty", field_ray(tmin=0x38000), 0x00038000_0000_03_ff)
check("field bad list", field_ray(count=9, tmin=0x38000), 0x00038000_0000_04_00)
check("field no candidate", field_ray(count=0), 0x00038000_0001_00_ff)


# Selection counts and the float64 step record
def field_scene(limit=16):
    lines = [line.format(limit=limit, epsilon=0) for line in FIELD_BASE]
    record = [0, 0, 0, 0x4000, 0, 0, 0x38000, 0]
    lines.append("beat 300000 " + "".join(f"{w:08x}" for w in reversed(record)))
    lines.append(f"beat 310000 {1:064x}")
    lines += ["job 300000 310000 320000 1 1", "run"]
    return model.Scene.parse(lines, "field")


selected = []
steps = model.run_job(field_scene().jobs[0], True, selected)[0].steps
check("selected per step", selected, [1] * steps)
record = {}
model.float_job(field_scene().jobs[0], True, record)
check("float record steps", len(record.get(0, [])), steps)
check("float record first step", record[0][0][1:3], (1.0, True))
check("float record second step simple", record[0][1][2], False)

# ============================================================================
# Box floors
# ============================================================================

class FloorEpoch:

    def __init__(self, instances, radius=0x8000, factor=0x8000):
        self.instances = instances
        self.blend_radius = radius
        self.blend_factor = factor


def slab(low, high, margin=0):
    wide = 0x100_0000
    return instance(box_min=(low, -wide, -wide), box_max=(high, wide, wide), margin=margin)


def floor_distance(instances, single_floor=False, smooth_build=True, **blend):
    events = set()
    return model.step_distance(FloorEpoch(instances, **blend), None, 0, [0, 0, 0],
                               range(len(instances)), smooth_build, events, None, single_floor)


# Slabs at box bounds 0x10000, 0x14000 and 0x30000 from the origin
near = slab(0x10000, 0x20000)
next_near = slab(-0x24000, -0x14000)
far = slab(0x30000, 0x40000)
margin_only = instance(box_min=(-1, -1, -1), box_max=(1, 1, 1), margin=0x12000, log2=(0, 0, 0),
                       translate=(-1, 0, 0))

check("floor F2 blends", floor_distance([near, next_near]), 0xF800)
check("floor F2 from three", floor_distance([far, next_near, near]), 0xF800)
check("floor single rule", floor_distance([near, next_near], single_floor=True), 0x10000)
check("floor one unselected", floor_distance([near]), 0x10000)
check("floor F2 beyond radius", floor_distance([near, far]), 0x10000)
check("floor none unselected", floor_distance([]), model.FIX_MAX - 0x2000)
check("floor with selected value", floor_distance([margin_only, next_near, near]), 0xEE00)
check("floor without blend", floor_distance([near, next_near], radius=0), 0x10000)
check("floor stripped build", floor_distance([near, next_near], smooth_build=False), 0x10000)


# A ray down the gap between two slabs, both unselected with equal floors of
# 1.0, R = 2.0 and Q = 1 / 8, so that the blend halves every step
def gap_scene():
    lines = ["reg 40 100", "reg 44 0", "reg 48 10", "reg 4c 8000", "reg 50 20000",
             "reg 54 2000", "reg 58 200000", "reg 5c 2"]
    for n, (low, high) in enumerate([(-0x30000, -0x10000), (0x10000, 0x30000)]):
        words = [low, -0x100_0000, -0x100_0000, high, 0x100_0000, 0x100_0000]
        lines += [f"reg {0x400 + 64 * n + 4 * w:x} {word & 0xFFFF_FFFF:x}"
                  for w, word in enumerate(words)]
    lines.append("commit")
    record = [0, 0, 0, 0, 0x4000, 0, 0x38000, 0]
    lines.append("beat 300000 " + "".join(f"{w:08x}" for w in reversed(record)))
    lines.append(f"beat 310000 {0x010002:064x}")
    lines += ["job 300000 310000 320000 1 1", "run"]
    return model.Scene.parse(lines, "gap")


gap_job = gap_scene().jobs[0]
gap_result = model.run_job(gap_job)[0]
check("gap two floors", (gap_result.status, gap_result.steps), (model.LIT, 8))
check("gap single floor", model.run_job(gap_job, True, None, True)[0].steps, 4)
check("gap stripped build", model.run_job(gap_job, False)[0].steps, 4)
gap_float = model.float_job(gap_job)
check("gap float64 two floors", (int(gap_float["status"][0]), int(gap_float["steps"][0])),
      (model.LIT, 8))
check("gap float64 visibility",
      abs(int(gap_float["visibility"][0]) - gap_result.visibility) <= 2, True)
check("gap float64 stripped build", int(model.float_job(gap_job, False)["steps"][0]), 4)

# ============================================================================
# Smoke case
# ============================================================================

if SMOKE.is_file():
    smoke = model.Scene.load(SMOKE)
    check("smoke expect lines present", len(smoke.expects) > 0, True)
    for job in smoke.posted_jobs():
        for i, result in enumerate(model.run_job(job)):
            if (job.number, i) in smoke.expects:
                check(f"smoke job {job.number} ray {i}", f"{result.value():016x}",
                      f"{smoke.expects[(job.number, i)]:016x}")
else:
    failures.append(f"{SMOKE} is missing")

for line in failures:
    print(f"FAIL {line}")
print(f"{checks} checks, {len(failures)} failed")
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
