#!/usr/bin/env python3
"""Assign every miss of an accuracy run to the stage that explains it."""

import argparse
import re
import sys

import numpy as np

import hd_fixed
import hd_model

SCENE_NOTE = re.compile(r"note: ring (\d) index (\d+) scene (\d+) peaks([ \d]*), model([ \d]*)$")
OFFSET_NOTE = re.compile(r"note: ring (\d) index (\d+) peak (\d+) offset (-?\d+), model (-?\d+) \(")
SUMMARY = re.compile(r"accuracy: (?:peak indices match in )?(\d+) of (\d+)")

FLOAT = {"cond": False, "basis": None, "qr": None, "qh": None, "match": None, "peak": None}
STAGES = ["none", "cond", "basis", "qr", "qh", "match", "peak"]
CLASSES = {
    "a": "column kept on one side and dropped on the other at the rank floor",
    "b": "peak moves by up to two codewords, model gap below the score error",
    "c": "top-K or threshold decision flips",
    "d": "index matches, offset beyond 0.05 step",
    "e": "other",
    "f": "same columns kept, but one dropped ahead of a kept one and the model leaves it out",
}


def read_log(path):
    scene_misses = {}
    offset_misses = []
    summary = []
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("accuracy:"):
                found = SUMMARY.match(line)
                if not found:
                    sys.exit(f"unparsed line: {line}")
                summary.append((int(found.group(1)), int(found.group(2))))
            if not line.startswith("note:"):
                continue
            found = SCENE_NOTE.match(line)
            if found:
                seen = [int(v) for v in found.group(4).split()]
                model = [int(v) for v in found.group(5).split()]
                scene_misses[int(found.group(3))] = (seen, model)
                continue
            found = OFFSET_NOTE.match(line)
            if not found:
                sys.exit(f"unparsed line: {line}")
            ring, index, peak, seen, model = (int(v) for v in found.groups())
            offset_misses.append((4 * index + ring, peak, seen, model))
    if len(summary) != 2:
        sys.exit("the log has no accuracy summary")
    return scene_misses, offset_misses, summary


def kept_set(result):
    return set(np.flatnonzero(result["valid"]))


def peak_class(index, design, model):
    """Class of one model peak that the design does not report."""
    seen = [p[0] for p in design["peaks"]]
    score_d = design["score"]
    score_m = model["score"]
    last = len(score_m) - 1
    for other in seen:
        if 0 < abs(other - index) <= 2:
            gap = score_m[index] - score_m[other]
            error = abs(score_d[index] - score_m[index]) + abs(score_d[other] - score_m[other])
            if gap < error:
                return "b"
    if 0 < index < last and score_d[index] > score_d[index - 1] and \
            score_d[index] > score_d[index + 1]:
        return "c"
    return "e"


def classify(scene, design, model, exact):
    if kept_set(design) != kept_set(model):
        return "a"
    dropped = np.flatnonzero(~design["valid"])
    kept = np.flatnonzero(design["valid"])
    ahead = dropped.size > 0 and kept.size > 0 and dropped.min() < kept.max()
    if ahead and not hd_fixed.compare(scene["peaks"], exact["peaks"])[0]:
        return "f"
    seen = [p[0] for p in design["peaks"]]
    missing = [p[0] for p in scene["peaks"] if p[0] not in seen]
    if not missing:
        return "c"
    classes = [peak_class(index, design, model) for index in missing]
    for name in ("c", "b"):
        if name in classes:
            return name
    return "e"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--log", required=True)
    parser.add_argument("--scenes", required=True)
    parser.add_argument("--floor", type=lambda v: int(v, 0), default=hd_model.RANK_FLOOR)
    parser.add_argument("--drop", action="store_true",
                        help="the model leaves a column below the floor out of the QR, as it did "
                             "before it followed the specification")
    args = parser.parse_args()

    scene_misses, offset_misses, summary = read_log(args.log)
    build, codebook, scenes = hd_fixed.read_scenes(args.scenes)
    numbers = [n for n, scene in enumerate(scenes) if scene["qualifies"]]
    chosen = [scenes[n] for n in numbers]
    design = dict(zip(numbers, hd_fixed.run(chosen, codebook, hd_fixed.DESIGN, args.floor)))
    model = dict(zip(numbers, hd_fixed.run(chosen, codebook, FLOAT, args.floor,
                                           drop=args.drop)))
    alone = {}
    for stage in STAGES:
        precision = dict(FLOAT, **{stage: hd_fixed.DESIGN.get(stage)})
        if stage == "qr":
            # the array alone takes the basis unrounded, with its largest part where hd_cov puts it
            precision["basis"] = {"msb": hd_fixed.DESIGN["basis"]["msb"], "round": None}
        alone[stage] = dict(zip(numbers, hd_fixed.run(chosen, codebook, precision, args.floor)))

    # the emulation must reproduce the run and the model before its classes mean anything
    failures = 0
    for n in numbers:
        expected = [(i, round(o), e) for i, o, e in model[n]["peaks"]]
        if expected != scenes[n]["peaks"]:
            print(f"scene {n}: scene file {scenes[n]['peaks']}, model emulation {expected}")
            failures += 1
    emulated = {}
    emulated_offsets = []
    for n in numbers:
        matched, offsets = hd_fixed.compare(scenes[n]["peaks"], design[n]["peaks"])
        if not matched:
            emulated[n] = [p[0] for p in design[n]["peaks"]]
        emulated_offsets += [(n, index) for index in offsets]
    for n in sorted(set(emulated) | set(scene_misses)):
        if n not in emulated or n not in scene_misses or emulated[n] != scene_misses[n][0]:
            print(f"scene {n}: run {scene_misses.get(n, ('match',))[0]}, "
                  f"emulation {emulated.get(n, 'match')}")
            failures += 1
    if sorted(emulated_offsets) != sorted((n, peak) for n, peak, _, _ in offset_misses):
        print("offset misses of the emulation differ from the run")
        failures += 1
    qualifying = summary[0][1]
    if qualifying != len(numbers) or qualifying - summary[0][0] != len(scene_misses):
        print("the run's summary does not agree with its notes or the scene file")
        failures += 1

    counts = {name: 0 for name in CLASSES}
    other = []
    by_stage = {name: {stage: 0 for stage in STAGES} for name in CLASSES}
    for n in sorted(scene_misses):
        name = classify(scenes[n], design[n], model[n], alone["none"][n])
        counts[name] += 1
        if name == "e":
            other.append(n)
        for stage in STAGES:
            if not hd_fixed.compare(scenes[n]["peaks"], alone[stage][n]["peaks"])[0]:
                by_stage[name][stage] += 1
    offset_kept = 0
    for n, peak, _, _ in offset_misses:
        counts["d"] += 1
        offset_kept += kept_set(design[n]) != kept_set(model[n])
        for stage in STAGES:
            if peak in hd_fixed.compare(scenes[n]["peaks"], alone[stage][n]["peaks"])[1]:
                by_stage["d"][stage] += 1

    print(f"build {build}, floor 0x{args.floor:x}, {len(numbers)} qualifying scenes, "
          f"{len(scene_misses)} index misses, {len(offset_misses)} offset misses")
    print("class  count  " + "  ".join(f"{stage:>5}" for stage in STAGES) + "  meaning")
    for name, meaning in CLASSES.items():
        row = "  ".join(f"{by_stage[name][stage]:5d}" for stage in STAGES)
        print(f"{name:5}  {counts[name]:5d}  {row}  {meaning}")
    print(f"offset misses with a column kept on one side only: {offset_kept}")

    # a kept column close to the floor carries few significant bits into the QR
    def low(n):
        r_kk = design[n]["rdiag"][design[n]["valid"]]
        return r_kk.size > 0 and r_kk.min() < 4 * args.floor

    offset_scenes = {n for n, _, _, _ in offset_misses}
    print(f"kept r_kk below 4 x floor: {sum(low(n) for n in numbers)} of {len(numbers)} "
          f"qualifying scenes, {sum(low(n) for n in scene_misses)} of {len(scene_misses)} "
          f"index misses, {sum(low(n) for n in offset_scenes)} of {len(offset_scenes)} "
          "scenes with offset misses")
    print("other scenes: " + (" ".join(str(n) for n in other) or "none"))
    if failures:
        sys.exit(f"{failures} differences between the emulation and the run")


if __name__ == "__main__":
    main()
