#!/usr/bin/env python3
"""Expected weights records of a scene file for the top-level testbench.

The angles and the weights come from the emulation of dv/scripts/hd_fixed.py and
dv/scripts/hd_mvdr.py, the float weights of the same angles from hd_mvdr's float model.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
import hd_fixed  # noqa: E402
import hd_model  # noqa: E402
import hd_mvdr  # noqa: E402

BUILDS = {"small": {"kmax": 3, "nmax": 8, "procs": 4}, "large": {"kmax": 4, "nmax": 16, "procs": 8}}
RANK_FRAC = 0x100
LOAD_DRAW_MAX = 4096


def split_weights(result):
    """weights_fixed's result as (status, exponents, weight lists)."""
    if len(result) == 3:
        status, exponents, weights = result
        return status, list(exponents), [list(w) for w in weights]
    status, pairs = result
    return status, [e for e, _ in pairs], [list(w) for _, w in pairs]


def weight_word(value):
    if isinstance(value, (tuple, list)):
        re, im = value
    else:
        re, im = int(value.real), int(value.imag)
    return (int(re) & 0xFFFF) | ((int(im) & 0xFFFF) << 16)


def expect(scene, codebook, job, load_frac, build, rank_floor):
    nmax = build["nmax"]
    num_ch = job["num_ch"]
    result = hd_fixed.run([dict(scene, job=job)], codebook, hd_fixed.DESIGN, rank_floor)[0]
    peaks = result["peaks"]
    rank = hd_fixed.rank(result["rdiag"], job["num_basis"], RANK_FRAC, rank_floor)
    words = [0] * (build["kmax"] * (nmax + 1))
    floats = []
    status = 0
    if peaks:
        steering = [codebook[index, :num_ch] for index, _, _ in peaks]
        chain = hd_mvdr.chain(scene["samples"], job, load_frac, steering, build["procs"],
                              rank_floor)
        status, exponents, weights = split_weights(chain[:2])
        if status == hd_mvdr.STATUS_OK:
            for k, (exponent, vector) in enumerate(zip(exponents, weights)):
                words[k * (nmax + 1)] = int(exponent) & 0xFF
                for n in range(num_ch):
                    words[k * (nmax + 1) + 1 + n] = weight_word(vector[n])
            raw = hd_model.covariance(scene["samples"].astype(complex), num_ch, job["num_sub"])
            floats = hd_mvdr.weights_float(raw, job["fb_en"], load_frac, steering)
    return {"status": status, "rank": rank, "peaks": peaks, "words": words, "floats": floats}


def write_entry(out, source, index, job, load_frac, entry):
    out.write(f"weights {source} {index} {job['num_ch']} {job['num_basis']} {job['num_sub']} "
              f"{job['fb_en']} {load_frac} {entry['status']} {entry['rank']} "
              f"{len(entry['peaks'])}\n")
    fields = []
    for p in range(4):
        if p < len(entry["peaks"]):
            position, offset, edge = entry["peaks"][p]
            fields += [str(int(position)), str(int(offset)), str(int(edge))]
        else:
            fields += ["0", "0", "0"]
    out.write(" ".join(fields) + "\n")
    words = entry["words"]
    for start in range(0, len(words), 8):
        out.write(" ".join(f"{w:08x}" for w in words[start:start + 8]) + "\n")
    values = []
    for vector in entry["floats"]:
        for value in vector:
            values += [f"{value.real:.9e}", f"{value.imag:.9e}"]
    out.write("float " + " ".join(values) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenes", required=True, help="scene file the testbench loads")
    parser.add_argument("--source", required=True, help="name the testbench looks the scenes up by")
    parser.add_argument("--loads", default="0", help="load_frac values, comma separated")
    parser.add_argument("--draw", type=int, default=None,
                        help="seed of one load_frac per scene, log-uniform over 1 to 4,096, "
                             "given beside load_frac 0")
    parser.add_argument("--shape", action="append", default=[],
                        help="N,Kb of a further shape of every scene")
    parser.add_argument("--rank-floor", type=lambda v: int(v, 0), default=hd_model.RANK_FLOOR)
    parser.add_argument("--append", action="store_true")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    build_name, codebook, scenes = hd_fixed.read_scenes(args.scenes)
    build = BUILDS[build_name]
    loads = [int(v, 0) for v in args.loads.split(",")]
    rng = np.random.default_rng(args.draw) if args.draw is not None else None
    count = 0
    with open(args.out, "a" if args.append else "w") as out:
        if not args.append:
            out.write(f"wbuild {build_name} {build['kmax']} {build['nmax']}\n")
        for scene in scenes:
            index = scene["job"]["index"]
            jobs = [dict(scene["job"])]
            for shape in args.shape:
                num_ch, num_basis = (int(v) for v in shape.split(","))
                jobs.append(dict(scene["job"], num_ch=num_ch, num_basis=num_basis))
            scene_loads = loads
            if rng is not None:
                scene_loads = [0, int(np.floor(np.exp(rng.uniform(0, np.log(LOAD_DRAW_MAX + 1)))))]
                scene_loads[1] = max(1, min(LOAD_DRAW_MAX, scene_loads[1]))
            for job in jobs:
                for load_frac in scene_loads:
                    entry = expect(scene, codebook, job, load_frac, build, args.rank_floor)
                    write_entry(out, args.source, index, job, load_frac, entry)
                    count += 1
    print(f"{count} weights records of {args.scenes} written to {args.out}")


if __name__ == "__main__":
    main()
