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


def main():
    parser = argparse.ArgumentParser(description="Check a result dump against both models")
    parser.add_argument("scene")
    parser.add_argument("dump")
    parser.add_argument("--stripped", action="store_true", help="build without smooth blending")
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

    # A stale case shows up as expect lines that the model no longer gives
    for key, value in sorted(scene.expects.items()):
        if expected.get(key) != value:
            failures.append(f"job {key[0]} ray {key[1]}: expect line "
                            f"{sdf_model.Result.decode(value)} differs from the model")

    # Visibility against the float64 model
    within = 0
    measured = 0
    for (number, i), value in sorted(dump.items()):
        if number not in floats or i >= len(floats[number]["visibility"]):
            continue
        unit = sdf_model.Result.decode(value)
        reference = int(floats[number]["visibility"][i])
        reference_status = int(floats[number]["status"][i])
        measured += 1
        if abs(unit.visibility - reference) <= VIS_TOLERANCE:
            within += 1
        else:
            print(f"VISIBILITY job {number} ray {i}: unit {unit.visibility} "
                  f"{sdf_model.status_name(unit.status)}, float64 {reference} "
                  f"{sdf_model.status_name(reference_status)}")
    fraction = within / measured if measured else 0.0
    verdict = "MET" if measured and fraction >= VIS_TARGET else "MISSED"
    print(f"METRIC visibility_within_2lsb {fraction:.4f}")
    print(f"TARGET visibility_within_2lsb {fraction:.4f} {VIS_TARGET} {verdict}")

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
