#!/usr/bin/env python3
# ============================================================================
# compare_vis.py : unit results against the integer and float64 models
# ============================================================================

import argparse
import sys

import sdf_model

VIS_TOLERANCE = 2
VIS_TARGET    = 0.99
SHOW_LIMIT    = 20
NEAR_RULE     = 0.9


def read_dump(path):
    results = {}
    duplicates = []
    problems = []
    with open(path) as file:
        for number, line in enumerate(file, 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            if fields[0] != "ray" or len(fields) != 4:
                problems.append(f"{path}:{number}: bad dump line '{line.strip()}'")
                continue
            try:
                key = (int(fields[1], 16), int(fields[2], 16))
                value = int(fields[3], 16)
            except ValueError:
                problems.append(f"{path}:{number}: bad dump line '{line.strip()}'")
                continue
            if key in results:
                duplicates.append(key)
            results[key] = value
    return results, duplicates, problems


def ray_image(job, i):
    origin, direction, tmin, tmax = sdf_model.read_ray(job.memory, job.ray_base + 32 * i)
    _, indices = sdf_model.read_list(job.memory, job.list_base + 32 * i)
    count = job.memory.read(job.list_base + 32 * i, 1)[0]
    return (f"origin ({', '.join(f'{v / 65536:.4f}' for v in origin)}) "
            f"dir ({', '.join(f'{v / 16384:.4f}' for v in direction)}) "
            f"t {tmin / 65536:.4f} to {tmax / 65536:.4f} list {indices[:count]}")


def parting(job, i, smooth):
    """First step at which the rule of 7.3 differs, and the first visible aperture gap."""
    steps = []
    sdf_model.trace_ray(job.epoch, job.memory, job.atlas_base, job.ray_base + 32 * i,
                        job.list_base + 32 * i, smooth, steps)
    record = {}
    sdf_model.float_job(SingleRay(job, i), smooth, record)
    floats = record.get(0, [])
    rule_step = None
    gap_step = None
    previous = 0
    for n, (t, d, y, h, a) in enumerate(steps):
        simple = n == 0 or d >= 2 * previous
        before = previous
        previous = d
        if n >= len(floats):
            break
        _, float_d, float_simple, float_a = floats[n]
        if rule_step is None and simple != float_simple:
            rule_step = (n, d / 65536.0, float_d)
        if gap_step is None and abs(a / 65536.0 - min(float_a, 1.0)) * 255 > 1.0:
            ratio = d / (2.0 * before) if n > 0 and before > 0 else 0.0
            gap_step = (n, t / 65536.0, floats[n][0], d / 65536.0, float_d, ratio)
    return rule_step, gap_step, len(steps), len(floats)


def parted(gap_step):
    if gap_step is None:
        return "apertures within 1 LSB at every common step"
    n, t, float_t, d, float_d, _ = gap_step
    return (f"apertures part at step {n} (t {t:.6f} and {float_t:.6f}, "
            f"d {d:.6f} and {float_d:.6f})")


class SingleRay:
    """A one-ray view of a job for the float64 model."""

    def __init__(self, job, i):
        self.epoch = job.epoch
        self.memory = job.memory
        self.atlas_base = job.atlas_base
        self.ray_base = job.ray_base + 32 * i
        self.list_base = job.list_base + 32 * i
        self.count = 1


def visibility_figure(scene, results, floats, smooth, name, source="unit"):
    """Rays of one scene within the tolerance, with every miss printed."""
    jobs = {job.number: job for job in scene.posted_jobs()}
    within = 0
    measured = 0
    rule_misses = 0
    for (number, i), value in sorted(results.items()):
        if number not in floats or i >= len(floats[number]["visibility"]):
            continue
        unit = sdf_model.Result.decode(value)
        reference = int(floats[number]["visibility"][i])
        reference_status = int(floats[number]["status"][i])
        measured += 1
        if abs(unit.visibility - reference) <= VIS_TOLERANCE:
            within += 1
            continue
        rule_step, gap_step, steps, float_steps = parting(jobs[number], i, smooth)
        if rule_step is not None and (gap_step is None or rule_step[0] <= gap_step[0]):
            rule_misses += 1
            cause = (f"7.3 rule parts at step {rule_step[0]} (integer d {rule_step[1]:.6f}, "
                     f"float64 d {rule_step[2]:.6f} against 2 d_prev)")
        elif gap_step is not None and gap_step[5] >= NEAR_RULE:
            rule_misses += 1
            cause = (f"same 7.3 branch, but d / (2 d_prev) = {gap_step[5]:.3f} at the parting "
                     f"step, where h falls steeply toward 0")
        elif unit.status != reference_status:
            cause = "termination differs"
        else:
            cause = "rounding, the 7.3 rule agrees at every step"
        print(f"VISIBILITY {name} job {number} ray {i}: {source} {unit.visibility} "
              f"{sdf_model.status_name(unit.status)} steps {unit.steps}, float64 {reference} "
              f"{sdf_model.status_name(reference_status)} steps "
              f"{int(floats[number]['steps'][i])}, {parted(gap_step)}, {cause}; "
              f"{ray_image(jobs[number], i)}")
    fraction = within / measured if measured else 0.0
    print(f"VISIBILITY {name}: {within} of {measured} rays within {VIS_TOLERANCE} LSB, "
          f"{fraction:.4f}, {rule_misses} of the misses at or near d = 2 d_prev")
    return within, measured


def main():
    parser = argparse.ArgumentParser(description="Check a result dump against both models")
    parser.add_argument("scene")
    parser.add_argument("dump")
    parser.add_argument("--stripped", action="store_true", help="build without smooth blending")
    parser.add_argument("--directed", action="store_true",
                        help="a directed case, whose figure is not the visibility target's")
    parser.add_argument("--also", action="append", default=[], metavar="SCENE",
                        help="scene whose expect lines join the total, checked by its own run")
    args = parser.parse_args()
    smooth = not args.stripped

    scene = sdf_model.Scene.load(args.scene)
    try:
        dump, duplicates, problems = read_dump(args.dump)
    except OSError as error:
        print(f"cannot read the dump: {error}")
        print("TEST FAILED")
        return 1
    failures = list(problems)
    failures += [f"job {j} ray {i}: dumped more than once" for j, i in duplicates]

    # Integer model, exact match on every result
    expected = {}
    floats = {}
    for job in scene.posted_jobs():
        for i, result in enumerate(sdf_model.run_job(job, smooth)):
            expected[(job.number, i)] = result.value()
        floats[job.number] = sdf_model.float_job(job, smooth)
    for key in sorted(expected):
        if key not in dump:
            failures.append(f"job {key[0]} ray {key[1]}: missing from the dump")
        elif dump[key] != expected[key]:
            failures.append(f"job {key[0]} ray {key[1]}: dump "
                            f"{sdf_model.Result.decode(dump[key])}, model "
                            f"{sdf_model.Result.decode(expected[key])}")
    for key in sorted(set(dump) - set(expected)):
        failures.append(f"job {key[0]} ray {key[1]}: not a ray of the scene")

    # A stale case shows up as expect lines that the model no longer gives.
    # Expect lines are taken with smooth blending, so a blending case skips
    # them in a build without it.
    blends = any(epoch.blend_radius for epoch in scene.epochs.values())
    checked = scene.expects if smooth or not blends else {}
    if checked is not scene.expects:
        print(f"{args.scene}: blends, so its expect lines do not apply to this build")
    for key, value in sorted(checked.items()):
        if expected.get(key) != value:
            failures.append(f"job {key[0]} ray {key[1]}: expect line "
                            f"{sdf_model.Result.decode(value)} differs from the model")

    # Visibility against the float64 model
    within, measured = visibility_figure(scene, dump, floats, smooth, args.scene)
    total_within, total_measured = within, measured
    for other in args.also:
        other_scene = sdf_model.Scene.load(other)
        if not smooth and any(epoch.blend_radius for epoch in other_scene.epochs.values()):
            print(f"VISIBILITY {other}: blends, so its expect lines do not apply to this build")
            continue
        other_floats = {job.number: sdf_model.float_job(job, smooth)
                        for job in other_scene.posted_jobs()}
        if not other_scene.expects:
            failures.append(f"{other}: no expect lines to stand for the unit")
            continue
        counts = visibility_figure(other_scene, other_scene.expects, other_floats, smooth, other,
                                   "model")
        total_within += counts[0]
        total_measured += counts[1]
    fraction = total_within / total_measured if total_measured else 0.0
    verdict = "MET" if total_measured and fraction >= VIS_TARGET else "MISSED"
    if args.also:
        print(f"VISIBILITY total: {total_within} of {total_measured} rays within "
              f"{VIS_TOLERANCE} LSB, {fraction:.4f}")
    print(f"METRIC visibility_within_2lsb {fraction:.4f}")

    # A directed case aims its rays at one feature, so its figure is printed
    # but is not the target's, which is taken over the general scenes
    if not args.directed:
        print(f"TARGET visibility_within_2lsb {fraction:.4f} {VIS_TARGET} {verdict}")
    if verdict == "MISSED" and not args.directed:
        failures.append(f"visibility {fraction:.4f} within {VIS_TOLERANCE} LSB, "
                        f"below {VIS_TARGET}")

    print(f"{len(dump)} results dumped, {len(expected)} expected, {len(failures)} problems")
    if failures:
        for line in failures[:SHOW_LIMIT]:
            print(f"DIFF {line}")
        if len(failures) > SHOW_LIMIT:
            print(f"DIFF ... {len(failures) - SHOW_LIMIT} more")
        print("TEST FAILED")
        return 1
    if not expected:
        print("no ray to check")
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
