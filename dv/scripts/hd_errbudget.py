#!/usr/bin/env python3
"""Score error and miss rates of the accuracy scenes, by stage and by datapath width."""

import argparse
import itertools

import numpy as np

import hd_fixed
import hd_model

FLOAT = {"cond": False, "basis": None, "qr": None, "qh": None, "match": None, "peak": None}
DESIGN = hd_fixed.DESIGN
QR = DESIGN["qr"]

# the datapath before the QR word was widened
NARROW_BASIS = {"msb": 15, "round": True}
NARROW_QR = dict(QR, word=20, iters=20, frac=10, phase_frac=4, keep=6)
NARROW = dict(DESIGN, basis=NARROW_BASIS, qr=NARROW_QR, qh=None)

ITERS = [22, 24, 26, 28]
FRACS = [4, 5, 6, 7, 8]
QH_WIDTHS = [16, 18, 20, 22, 24]


def word_design(word, iters, frac, qh_width):
    """The datapath as built with other basis and QR words, the basis four bits below the top."""
    return dict(DESIGN, basis=dict(DESIGN["basis"], msb=word - 5),
                qr=dict(QR, word=word, iters=iters, frac=frac), qh={"width": qh_width})


def cordic(iters, frac):
    """QR option for a CORDIC of the given length and fraction bits, the gain sum as built."""
    return dict(QR, iters=iters, frac=frac)


def stage_rows():
    unrounded = {"msb": DESIGN["basis"]["msb"], "round": None}
    narrow_unrounded = {"msb": 15, "round": None}
    return [
        ("none (floating point)", {}),
        ("hd_cond normalization", {"cond": True}),
        ("basis, 20-bit word", {"basis": NARROW_BASIS}),
        (f"basis, {QR['word']}-bit word", {"basis": DESIGN["basis"]}),
        ("QR, 20-bit words, 20 steps", {"basis": narrow_unrounded, "qr": NARROW_QR}),
        (f"QR, {QR['word']}-bit words, {QR['iters']} steps, {QR['frac']} fraction bits",
         {"basis": unrounded, "qr": QR}),
        (f"Q^H to hd_match, {DESIGN['qh']['width']} bits", {"qh": DESIGN["qh"]}),
        ("score", {"match": DESIGN["match"]}),
        ("quotient", {"peak": DESIGN["peak"]}),
    ]


def width_rows(qh_width):
    return [(f"{iters} steps, {frac} fraction bits, Q^H {qh_width} bits",
             dict(DESIGN, qr=cordic(iters, frac), qh={"width": qh_width}))
            for iters in ITERS for frac in FRACS]


def qh_rows(iters, frac):
    return [(f"{iters} steps, {frac} fraction bits, Q^H {width} bits",
             dict(DESIGN, qr=cordic(iters, frac), qh={"width": width})) for width in QH_WIDTHS]


def misses(reference, results):
    index = offset = matched = qualifying = 0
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


def worst_offset(reference, results):
    """Largest offset error of a peak found at a model peak's index, in grid steps."""
    worst = 0.0
    for (peaks, qualifies), result in zip(reference, results):
        if not qualifies:
            continue
        found = {index: offset for index, offset, _ in result["peaks"]}
        for index, offset, _ in peaks:
            if index in found:
                worst = max(worst, abs(found[index] - offset) / 32768.0)
    return worst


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
    print(flush=True)


def rate(count, total):
    return f"{count} ({100.0 * count / total:.2f}%)" if total else "none"


def measure(name, precision, scenes, codebook, reference, exact, floor):
    results = hd_fixed.run(scenes, codebook, precision, floor)
    median, high = score_error(reference, exact, results)
    index, qualifying, offset, matched = misses(reference, results)
    return (name, f"{median:.3g}", f"{high:.3g}", rate(index, qualifying), rate(offset, matched))


HEADER = ("quantized", "error median", "error p95", "index misses", "offset misses")


def word_sweep(runs, words, iters, fracs, qh_widths, floor):
    """Worst offset error and index matches over several accuracy runs, per word and CORDIC."""
    rows = []
    for word, count, frac, qh_width in itertools.product(words, iters, fracs, qh_widths):
        precision = word_design(word, count, frac, qh_width)
        worst = 0.0
        lowest = 100.0
        offsets = 0
        for _, codebook, scenes in runs:
            reference = [(s["peaks"], s["qualifies"]) for s in scenes]
            results = hd_fixed.run(scenes, codebook, precision, floor)
            index, qualifying, offset, _ = misses(reference, results)
            lowest = min(lowest, 100.0 * (qualifying - index) / qualifying)
            offsets += offset
            worst = max(worst, worst_offset(reference, results))
        rows.append((word, count, frac, word + QR["guard"] + frac, qh_width,
                     f"{lowest:.2f}%", offsets, f"{worst:.4f}"))
        print(*rows[-1], flush=True)
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenes", required=True, action="append",
                        help="scene file of an accuracy run, given more than once for --words")
    parser.add_argument("--floor", type=lambda v: int(v, 0), default=hd_model.RANK_FLOOR,
                        help="RANK_FLOOR in the scale of the basis as built")
    parser.add_argument("--sweep", action="store_true",
                        help="also sweep micro-rotations, fraction bits and the Q^H width")
    parser.add_argument("--words", type=lambda v: [int(w) for w in v.split(",")],
                        help="sweep these basis and QR words over every scene file instead")
    parser.add_argument("--iters", type=lambda v: [int(w) for w in v.split(",")],
                        default=[QR["iters"]], help="micro-rotation counts of the word sweep")
    parser.add_argument("--fracs", type=lambda v: [int(w) for w in v.split(",")],
                        default=[QR["frac"]], help="CORDIC fraction bits of the word sweep")
    parser.add_argument("--qh-widths", type=lambda v: [int(w) for w in v.split(",")],
                        default=[DESIGN["qh"]["width"]], help="Q^H widths of the word sweep")
    args = parser.parse_args()

    if args.words:
        runs = [hd_fixed.read_scenes(path) for path in args.scenes]
        names = ", ".join(f"{build} {len([s for s in scenes if s['qualifies']])}"
                          for build, _, scenes in runs)
        table(f"Word sweep over {len(runs)} runs (qualifying scenes: {names})",
              ("word", "steps", "fraction bits", "adder bits", "Q^H bits", "lowest index match",
               "offset misses", "worst offset (step)"),
              word_sweep(runs, args.words, args.iters, args.fracs, args.qh_widths, args.floor))
        return

    build, codebook, scenes = hd_fixed.read_scenes(args.scenes[0])
    reference = [(s["peaks"], s["qualifies"]) for s in scenes]
    exact = hd_fixed.run(scenes, codebook, FLOAT, args.floor)
    for scene, result in zip(scenes, exact):
        peaks = [(i, round(o), e) for i, o, e in result["peaks"]]
        if scene["qualifies"] and peaks != scene["peaks"]:
            raise SystemExit(f"floating-point emulation differs from the scene file at scene "
                             f"{scene['job']['index']}")
    qualifying = sum(1 for s in scenes if s["qualifies"])

    def run(rows):
        return [measure(name, dict(FLOAT, **change), scenes, codebook, reference, exact,
                        args.floor) for name, change in rows]

    if args.sweep:
        table(f"Micro-rotations and fraction bits, {build} build, {qualifying} qualifying scenes",
              HEADER, run(width_rows(24)))
        table(f"Q^H width, {build} build", HEADER, run(qh_rows(QR["iters"], QR["frac"])))
    table(f"Stages alone, {build} build, floor 0x{args.floor:x}, {qualifying} qualifying scenes",
          HEADER, run(stage_rows()))
    table(f"Whole datapath, {build} build",
          HEADER, run([("as built", DESIGN),
                       ("24-bit words, 22 steps (previous)", word_design(24, 22, 6, 20)),
                       ("20-bit words, 20 steps (first)", NARROW)]))


if __name__ == "__main__":
    main()
