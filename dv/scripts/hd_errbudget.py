#!/usr/bin/env python3
"""Score error and miss rates of the accuracy scenes with one stage quantized at a time."""

import argparse

import numpy as np

import hd_fixed
import hd_model

FLOAT = {"cond": False, "basis": None, "qr": None, "match": None, "peak": None}
DESIGN = hd_fixed.DESIGN
QR = DESIGN["qr"]
MATCH = DESIGN["match"]
PEAK = DESIGN["peak"]

PREVIOUS_QR = dict(QR, iters=18, frac=6, phase_frac=0, gain_frac=17, gain_slice=0, keep=23)

STAGE_ROWS = [
    ("none (floating point)", {}),
    ("hd_cond normalization", {"cond": True}),
    ("basis, rounded", {"basis": DESIGN["basis"]}),
    ("basis, truncated", {"basis": {"msb": 15, "round": False}}),
    ("QR as built", {"qr": QR}),
    ("QR, 18 steps, one rounding per pipeline", {"qr": PREVIOUS_QR}),
    ("QR, 28 steps", {"qr": dict(QR, iters=28)}),
    ("QR, 24-bit words", {"basis": {"msb": 19, "round": None}, "qr": dict(QR, word=24)}),
    ("QR, 24-bit words, 28 steps",
     {"basis": {"msb": 19, "round": None}, "qr": dict(QR, word=24, iters=28)}),
    ("score as built", {"match": MATCH}),
    ("score, 8 more bits", {"match": {"frac_bits": 10, "extra": 8}}),
    ("quotient as built", {"peak": PEAK}),
    ("quotient, 15 bits, truncated", {"peak": {"quot_bits": 15, "round": False}}),
]


def wider(bits, **qr):
    return {"basis": {"msb": 15 + bits, "round": True}, "qr": dict(QR, word=20 + bits, **qr)}


DESIGN_ROWS = [
    ("as built", {}),
    ("QR 28 steps", {"qr": dict(QR, iters=28)}),
    ("words 2 bits wider", wider(2)),
    ("words 4 bits wider", wider(4)),
    ("words 2 bits wider, QR 28 steps", wider(2, iters=28)),
    ("words 4 bits wider, QR 28 steps", wider(4, iters=28)),
]

FLOORS = [0x40, 0x20, 0x10, 0x8, 0x4, 0x100, 0x400, 0x1000]


def expected(scenes, codebook, floor, drop=True):
    """The model's peaks and qualification at a given floor, or with the array's floor rule."""
    out = []
    job = scenes[0]["job"]
    for result in hd_fixed.run(scenes, codebook, FLOAT, floor, drop=drop):
        if not result["valid"].any():
            out.append(([], True))
            continue
        peaks, qualifies = hd_model.find_peaks(result["score"], job["num_angles"], job["thr_frac"])
        peaks = [(index, int(round(offset * 32768)), edge) for index, offset, edge in peaks]
        out.append((peaks, qualifies))
    return out


def misses(reference, results):
    index = offset = matched = 0
    qualifying = 0
    for (peaks, qualifies), result in zip(reference, results):
        if not qualifies:
            continue
        qualifying += 1
        ok, offsets = hd_fixed.compare(peaks, result["peaks"])
        index += not ok
        offset += len(offsets)
        seen = {p[0] for p in result["peaks"]}
        matched += sum(1 for p in peaks if p[0] in seen)
    return index, qualifying, offset, matched


def score_error(reference, exact, results):
    """Error of the rise and fall of every model peak, in parts per million of the peak score.

    A scale common to all scores moves no peak, so only the differences to the neighbours count.
    """
    errors = []
    for (peaks, qualifies), base, result in zip(reference, exact, results):
        if not qualifies:
            continue
        for index, _, edge in peaks:
            if edge:
                continue
            for other in (index - 1, index + 1):
                step = base["score"][index] - base["score"][other]
                seen = result["score"][index] - result["score"][other]
                errors.append(abs(seen - step) / base["score"][index])
    errors = np.array(errors) * 1e6
    return np.median(errors), np.percentile(errors, 95)


def count_qualifying(reference):
    return sum(1 for _, qualifies in reference if qualifies)


def table(title, header, rows):
    widths = [max(len(str(r[c])) for r in [header] + rows) for c in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    print(title)
    print()
    print(rule)
    print("  ".join(str(h).ljust(w) for h, w in zip(header, widths)).rstrip())
    print(rule)
    for row in rows:
        print("  ".join(str(v).ljust(w) for v, w in zip(row, widths)).rstrip())
    print(rule)
    print()


def rate(count, total):
    return f"{count} ({100.0 * count / total:.1f}%)" if total else "none"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenes", required=True, help="scene file of the accuracy run")
    parser.add_argument("--near", type=int, default=400, help="scenes for the near-floor count")
    args = parser.parse_args()

    build, codebook, scenes = hd_fixed.read_scenes(args.scenes)
    random = [s for s in scenes if s["job"]["fb_en"]]
    reference = expected(random, codebook, 0x40)
    for scene, (peaks, qualifies) in zip(random, reference):
        if peaks != scene["peaks"] or qualifies != scene["qualifies"]:
            raise SystemExit(f"model differs from the scene file at scene {scene['job']['index']}")
    exact = hd_fixed.run(random, codebook, FLOAT, 0x40)
    masked = expected(random, codebook, 0x40, drop=False)

    rows = []
    for name, change in STAGE_ROWS:
        results = hd_fixed.run(random, codebook, dict(FLOAT, **change), 0x40)
        median, high = score_error(masked, exact, results)
        cells = [name, f"{median:.3g}", f"{high:.3g}"]
        for expectation in (reference, masked):
            index, qualifying, offset, matched = misses(expectation, results)
            cells += [rate(index, qualifying), rate(offset, matched)]
        rows.append(tuple(cells))
    table(f"Stages alone, {build} build, floor 0x40, {count_qualifying(reference)} "
          f"qualifying scenes ({count_qualifying(masked)} masked)",
          ("quantized", "error median", "error p95", "index misses", "offset misses",
           "masked index", "masked offset"), rows)

    rows = []
    counts = []
    for floor in (0x40, 0x400):
        model = expected(random, codebook, floor)
        masked = expected(random, codebook, floor, drop=False)
        counts.append(f"{count_qualifying(model)} ({count_qualifying(masked)} masked) "
                      f"at 0x{floor:x}")
        base = hd_fixed.run(random, codebook, FLOAT, floor)
        for name, change in DESIGN_ROWS:
            results = hd_fixed.run(random, codebook, dict(DESIGN, **change), floor)
            median, high = score_error(masked, base, results)
            cells = [name, f"0x{floor:x}", f"{median:.3g}", f"{high:.3g}"]
            for reference in (model, masked):
                index, qualifying, offset, matched = misses(reference, results)
                cells += [rate(index, qualifying), rate(offset, matched)]
            rows.append(tuple(cells))
    table(f"Whole datapath, {build} build, qualifying scenes " + ", ".join(counts),
          ("datapath", "floor", "error median", "error p95", "index misses", "offset misses",
           "masked index", "masked offset"), rows)

    rows = []
    for floor in FLOORS:
        model = expected(random, codebook, floor)
        masked = expected(random, codebook, floor, drop=False)
        design = hd_fixed.run(random, codebook, DESIGN, floor)
        exact = hd_fixed.run(random, codebook, FLOAT, floor)
        index, qualifying, offset, matched = misses(model, exact)
        cells = [f"0x{floor:x}", f"{qualifying} ({count_qualifying(masked)})",
                 rate(index, qualifying)]
        for reference in (model, masked):
            index, qualifying, offset, matched = misses(reference, design)
            cells += [rate(index, qualifying), rate(offset, matched)]
        rows.append(tuple(cells))
    table(f"Rank floor on both sides, {build} build",
          ("floor", "qualifying", "float index", "design index", "design offset", "masked index",
           "masked offset"), rows)

    # r_kk of a floating-point QR of the model's basis within a factor of two of the floor
    first = random[:args.near]
    full = np.array([r["rdiag"] for r in hd_fixed.run(first, codebook, FLOAT, 0x40)])
    near_full = int(np.sum(((full >= 0x20) & (full <= 0x80)).any(axis=1)))
    near_model = 0
    for scene in first:
        job = scene["job"]
        cov = hd_model.covariance(scene["samples"], job["num_ch"], job["num_sub"])
        basis = hd_model.basis(cov, job["num_basis"], job["fb_en"])
        kept = []
        near = False
        for k in range(job["num_basis"]):
            r_kk = np.abs(np.linalg.qr(basis[:, kept + [k]])[1][-1, -1])
            near |= 0x20 <= r_kk <= 0x80
            if r_kk >= 0x40:
                kept.append(k)
        near_model += near
    print(f"r_kk within a factor of two of 0x40 in the first {len(first)} scenes: "
          f"{near_full} (full QR), {near_model} (model QR, columns below the floor left out)")


if __name__ == "__main__":
    main()
