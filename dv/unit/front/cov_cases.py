#!/usr/bin/env python3
"""Weights jobs for tb_cov with the MVDR matrix that the emulation expects of each."""

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
import hd_mvdr  # noqa: E402

BUILDS = {"large": (16, 8, 32), "small": (8, 4, 16)}
LOAD_FRAC_MAX = (1 << 16) - 1


def vectors(rng, n, count, amplitude):
    block = []
    for _ in range(count):
        if amplitude < 0:
            row = [(-32767, -32767)] * n
        else:
            row = [(rng.randint(-amplitude, amplitude), rng.randint(-amplitude, amplitude))
                   for _ in range(n)]
        block.append(row)
    return block


def covariance(block, n):
    cov = np.zeros((n, n), dtype=complex)
    for i in range(n):
        for k in range(n):
            re = im = 0
            for row in block:
                xr, xi = row[i]
                yr, yi = row[k]
                re += xr * yr + xi * yi
                im += xi * yr - xr * yi
            cov[i, k] = complex(re, im)
    return cov


def log_uniform(rng):
    return min(LOAD_FRAC_MAX, int(2 ** rng.uniform(0, 16)))


def cases(build, rng):
    n_max, kb_max, snaps = BUILDS[build]
    # n, kb, vectors, fb, load_frac, amplitude, poisoned
    out = [
        (n_max, kb_max, snaps, 1, 3000, 20000, 0),
        (n_max, kb_max, snaps, 0, 0, 20000, 0),
        (n_max, kb_max, snaps, 1, 1, 32767, 0),
        (n_max, kb_max, snaps, 0, 1, 300, 0),
        (n_max, kb_max, snaps, 1, LOAD_FRAC_MAX, 20000, 0),
        (n_max, kb_max, snaps, 1, 0, 0, 0),
        (n_max, kb_max, snaps, 0, 4000, 0, 0),
        (n_max, kb_max, 256, 1, LOAD_FRAC_MAX, -1, 0),
        (n_max, kb_max, 256, 0, 0, -1, 0),
        (n_max, kb_max, snaps, 1, 500, 0, 1),
        (1, 1, 3, 1, 0, 30000, 0),
        (1, 1, 3, 0, LOAD_FRAC_MAX, 30000, 0),
        (3, 2, 1, 1, 0, 1, 0),
        (5, 3, 7, 1, 777, 300, 0),
    ]
    for _ in range(10):
        n = rng.randint(1, n_max)
        kb = rng.randint(1, min(n, kb_max))
        load = rng.choice([0, 1, log_uniform(rng), log_uniform(rng), LOAD_FRAC_MAX])
        out.append((n, kb, rng.randint(1, 40), rng.randint(0, 1), load,
                    rng.randint(1, 32767), 0))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    jobs = cases(args.build, rng)
    lines = [str(len(jobs))]
    for n, kb, count, fb, load_frac, amplitude, poisoned in jobs:
        block = [] if poisoned else vectors(rng, n, count, amplitude)
        lines.append(f"{n} {kb} {len(block)} {fb} {load_frac} {poisoned}")
        for row in block:
            lines.append(" ".join(f"{re} {im}" for re, im in row))
        if not poisoned:
            matrix, _ = hd_mvdr.mvdr_matrix(covariance(block, n), fb, load_frac)
            for i in range(n):
                lines.append(" ".join(f"{int(v.real)} {int(v.imag)}" for v in matrix[i]))
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
