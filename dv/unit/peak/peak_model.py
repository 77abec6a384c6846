#!/usr/bin/env python3
"""Reference model of the peak search and the case generator for its unit testbench."""

import argparse
from fractions import Fraction

import numpy as np

BUILDS = {
    "large": {"angles": 4, "codewords": 256},
    "small": {"angles": 3, "codewords": 128},
}

HALF_STEP = 16384
SCORE_MAX = 2**32 - 1
FAULT_NONE = 0x00
FAULT_SNAP_CRC = 0x21
FAULT_ECC_UNCORR = 0x42


def interpolate(a, b, c):
    """Offset of the parabola's vertex through three integer scores, as an exact fraction."""
    offset = Fraction(a - c, 2 * (a - 2 * b + c))
    return min(max(offset, Fraction(-1, 2)), Fraction(1, 2))


def to_q15(offset):
    """Nearest Q0.15 value, a tie rounded away from zero."""
    magnitude = int((abs(offset) * 32768 + Fraction(1, 2)) // 1)
    return -magnitude if offset < 0 else magnitude


def find_peaks(scores, thr_frac, num_angles, fault, rank, build_angles):
    """Peaks of one job: (index, score, edge, offset, interpolated) ordered as reported."""
    if fault != FAULT_NONE or rank == 0:
        return []
    limit = min(num_angles, build_angles)
    length = len(scores)
    threshold = (max(scores) * thr_frac) >> 16
    found = []
    start = 0
    while start < length:
        end = start
        while end + 1 < length and scores[end + 1] == scores[start]:
            end += 1
        value = scores[start]
        left_lower = start == 0 or scores[start - 1] < value
        right_lower = end == length - 1 or scores[end + 1] < value
        if left_lower and right_lower and value >= threshold:
            centre = (start + end) // 2
            edge = centre == 0 or centre == length - 1
            if edge:
                offset = Fraction(0)
            elif start == end:
                offset = interpolate(*scores[centre - 1:centre + 2])
            elif (end - start) % 2 == 1:
                offset = Fraction(1, 2)
            else:
                offset = Fraction(0)
            found.append((centre, value, edge, offset, start == end and not edge))
        start = end + 1
    # stable sort keeps the lower index first among equal scores
    found.sort(key=lambda peak: -peak[1])
    return found[:limit]


class CaseWriter:
    def __init__(self, build):
        self.build = BUILDS[build]
        self.jobs = []

    def add(self, scores, thr_frac=0x4000, num_angles=None, fault=FAULT_NONE, rank=4,
            beats=None, gap=0, paced=False):
        scores = [int(s) for s in scores]
        assert all(0 <= s <= SCORE_MAX for s in scores)
        assert 1 <= len(scores) <= self.build["codewords"]
        if num_angles is None:
            num_angles = self.build["angles"]
        stream = scores if beats is None else scores[:beats]
        peaks = find_peaks(scores, thr_frac, num_angles, fault, rank, self.build["angles"])
        self.jobs.append((len(scores), thr_frac, num_angles, fault, rank, gap, int(paced), stream,
                          peaks))

    def write(self, path):
        with open(path, "w", encoding="ascii") as out:
            out.write(f"{len(self.jobs)}\n")
            for tag, job in enumerate(self.jobs):
                cw_count, thr_frac, num_angles, fault, rank, gap, paced, stream, peaks = job
                out.write(f"{tag} {cw_count} {thr_frac} {num_angles} {fault} {rank} {gap} "
                          f"{paced} {len(stream)}\n")
                out.write(" ".join(str(s) for s in stream) + "\n")
                out.write(f"{len(peaks)}\n")
                # the last field is the unrounded offset in units of 2^-31 step
                for index, score, edge, offset, interpolated in peaks:
                    fine = int((offset * 2**31 + Fraction(1, 2)) // 1)
                    out.write(f"{index} {score} {int(edge)} {to_q15(offset)} {fine} "
                              f"{int(interpolated)}\n")


def lobe_curve(rng, length, sources, floor):
    grid = np.arange(length)
    curve = np.full(length, float(floor))
    for _ in range(sources):
        centre = rng.uniform(0, length - 1)
        width = rng.uniform(1.5, 6.0)
        height = rng.uniform(0.05, 1.0)
        curve += height * np.sinc((grid - centre) / width) ** 2
    curve /= curve.max()
    curve *= rng.uniform(2**20, 2**32 - 1)
    curve += rng.normal(0, curve.max() * 1e-4, length)
    return np.clip(np.round(curve), 0, SCORE_MAX).astype(np.int64)


def build_cases(build, seed):
    rng = np.random.default_rng(seed)
    cases = CaseWriter(build)
    length = BUILDS[build]["codewords"]
    angles = BUILDS[build]["angles"]

    # plateaus of width 2, 3 and 4 in the middle of the curve
    for width in (2, 3, 4):
        curve = [100] * 32
        curve[9:12] = [300, 600, 800]
        curve[12:12 + width] = [1000] * width
        curve[12 + width:15 + width] = [700, 400, 200]
        cases.add(curve, thr_frac=0)

    # single peaks at both edges
    cases.add([900, 500, 300, 200, 250, 260, 200, 100, 150, 870], thr_frac=0)
    cases.add([5, 9, 4, 3, 2, 1, 0, 0], thr_frac=0)

    # plateaus touching an edge
    cases.add([800, 800, 300, 200, 500, 100, 700, 700], thr_frac=0)
    cases.add([800, 800, 800, 300, 200, 500, 100, 700, 700, 700], thr_frac=0)
    cases.add([600, 600, 600, 600, 100, 200, 100, 50, 650, 650, 650, 650], thr_frac=0)
    cases.add([7, 7, 7, 7, 7, 7, 7])
    cases.add([7, 7])
    cases.add([42])
    cases.add([0] * 16)

    # ties, the lower index wins
    cases.add([0, 50, 0, 80, 0, 80, 0, 80, 0, 50, 0], num_angles=1, thr_frac=0)
    cases.add([0, 50, 0, 80, 0, 80, 0, 80, 0, 50, 0, 80, 0], num_angles=2, thr_frac=0)
    cases.add([0, 80, 0, 80, 80, 0, 80, 80, 80, 0, 90, 0], thr_frac=0)

    # candidates exactly at the threshold and one below it
    peak_max = 1_000_003
    frac = 12_345
    threshold = (peak_max * frac) >> 16
    curve = [0, threshold, 0, peak_max, 0, threshold - 1, 0, threshold, threshold, 0]
    cases.add(curve, thr_frac=frac)
    cases.add([0, 65536, 0, 65535, 0, 32768, 0, 32767, 0], thr_frac=32768)
    cases.add([0, 2**32 - 1, 0, 2**32 - 2, 0], thr_frac=0xFFFF)

    # top-k ordering with more peaks than kept
    curve = np.zeros(48, dtype=np.int64)
    heights = rng.permutation(np.arange(1, 13) * 1000)
    curve[2:48:4] = heights
    curve[3:48:4] = heights // 3
    cases.add(curve, thr_frac=0)
    cases.add(curve, thr_frac=0, num_angles=7)
    cases.add(curve, thr_frac=0, num_angles=2)

    # extreme neighbours for the divider width
    cases.add([0, 2**32 - 1, 1, 5, 3], thr_frac=0)
    cases.add([2**32 - 2, 2**32 - 1, 0, 5, 3], thr_frac=0)

    # full-length jobs at the match engine's rate, with no result back-pressure
    for job in range(8):
        curve = lobe_curve(rng, length, int(rng.integers(1, 6)), rng.uniform(0.0, 0.05))
        cases.add(curve, thr_frac=0x1000, paced=True)

    # jobs that report nothing
    curve = lobe_curve(rng, length, 2, 0.01)
    cases.add(curve, fault=FAULT_ECC_UNCORR)
    cases.add([0], fault=FAULT_SNAP_CRC, rank=0, beats=1)
    cases.add(curve, rank=0)
    cases.add(curve, num_angles=0)

    # random curves, full length and short, back to back
    for job in range(60):
        size = length if job % 3 else int(rng.integers(3, length))
        curve = lobe_curve(rng, size, int(rng.integers(1, 6)), rng.uniform(0.0, 0.05))
        frac = int(rng.integers(0, 65536)) if job % 4 else 0x2000
        cases.add(curve, thr_frac=frac, num_angles=int(rng.integers(1, angles + 1)),
                  gap=int(rng.integers(0, 3)))

    # coarse steps give many plateaus
    for job in range(20):
        size = int(rng.integers(4, length + 1))
        curve = rng.integers(0, 6, size) * 1000
        cases.add(curve, thr_frac=int(rng.integers(0, 65536)), gap=0)
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    build_cases(args.build, args.seed).write(args.out)


if __name__ == "__main__":
    main()
