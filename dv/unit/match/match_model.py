#!/usr/bin/env python3
"""Codebook, Q^H rows and expected scores for the match engine smoke test."""

import argparse
import re
from fractions import Fraction
from pathlib import Path

import numpy as np

BUILDS = {
    "large": {"channels": 16, "rows": 8, "elems": 8, "banks": 4, "codewords": 256},
    "small": {"channels": 8, "rows": 4, "elems": 4, "banks": 2, "codewords": 128},
}

FAULT_NONE = 0x00
FAULT_SNAP_CRC = 0x21
FAULT_ECC_UNCORR = 0x42
HIGH_W = 24
SQUARE_DROP = 12
FRAC_BITS = 2
SCORE_MAX = 2**32 - 1


class Scale:
    """Fixed-point constants of the score for Q^H parts of qh_width bits."""

    def __init__(self, qh_width):
        self.qh_width = qh_width
        self.qh_unit = 2**(qh_width - 3)
        self.qh_max = 2**(qh_width - 1) - 1
        self.score_shift = 2 * qh_width - 4
        self.acc_shift = (self.score_shift - SQUARE_DROP) // 2
        self.square_shift = SQUARE_DROP - FRAC_BITS
        self.cross_shift = self.score_shift - self.acc_shift - 1 - FRAC_BITS


def package_qh_width(root):
    """QhW as the package defines it."""
    text = (root / "rtl" / "pkg" / "hd_pkg.sv").read_text(encoding="ascii")
    match = re.search(r"localparam\s+int\s+unsigned\s+QhW\s*=\s*(\d+)\s*;", text)
    if match is None:
        raise SystemExit("match_model: QhW not found in hd_pkg.sv")
    return int(match.group(1))


def codebook(build, rng):
    """Steering vectors on a sine grid, one phase offset per bank and channel."""
    channels = build["channels"]
    grid = np.linspace(-0.95, 0.95, build["codewords"])
    banks = []
    for _ in range(build["banks"]):
        offset = rng.uniform(-0.3, 0.3, channels)
        phase = np.pi * np.outer(grid, np.arange(channels)) + offset
        vectors = 32767 * np.exp(1j * phase)
        banks.append(np.round(vectors.real).astype(np.int64) +
                     1j * np.round(vectors.imag).astype(np.int64))
    return banks


def basis_rows(build, scale, rng, num_ch, num_basis, banks, bank):
    """Q^H of a few sources from the bank's own codewords plus noise, scaled and rounded."""
    sources = rng.integers(0, build["codewords"], int(rng.integers(1, num_basis + 1)))
    snapshots = 32
    signal = banks[bank][sources][:, :num_ch].T / 32767.0
    amplitudes = rng.normal(size=(len(sources), snapshots)) + 1j * rng.normal(
        size=(len(sources), snapshots))
    noise = 0.05 * (rng.normal(size=(num_ch, snapshots)) + 1j * rng.normal(
        size=(num_ch, snapshots)))
    block = signal @ amplitudes + noise
    covariance = block @ block.conj().T
    q_matrix, _ = np.linalg.qr(covariance[:, :num_basis])
    qh = np.round(q_matrix.conj().T * scale.qh_unit)
    rows = np.zeros((num_basis, build["channels"]), dtype=complex)
    rows[:, :num_ch] = np.clip(qh.real, -scale.qh_max - 1, scale.qh_max) + 1j * np.clip(
        qh.imag, -scale.qh_max - 1, scale.qh_max)
    return rows


def rounded_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def square_term(scale, value):
    """value^2 in quarter score LSBs, from the high part of value and its cross product."""
    high = min(max(value >> scale.acc_shift, -(1 << (HIGH_W - 1))), (1 << (HIGH_W - 1)) - 1)
    low = value & ((1 << scale.acc_shift) - 1)
    return (rounded_shift(high * high, scale.square_shift) +
            rounded_shift(high * low, scale.cross_shift))


def inner_products(rows, row_valid, codeword, num_ch):
    products = []
    for row, valid in zip(rows, row_valid):
        if not valid:
            continue
        acc_re = 0
        acc_im = 0
        for n in range(num_ch):
            q_re, q_im = int(row[n].real), int(row[n].imag)
            a_re, a_im = int(codeword[n].real), int(codeword[n].imag)
            acc_re += q_re * a_re - q_im * a_im
            acc_im += q_re * a_im + q_im * a_re
        products.append((acc_re, acc_im))
    return products


def score(scale, rows, row_valid, codeword, num_ch):
    """The documented fixed-point score, in exact integer arithmetic."""
    total = 0
    for acc_re, acc_im in inner_products(rows, row_valid, codeword, num_ch):
        total += square_term(scale, acc_re) + square_term(scale, acc_im)
    return min(max(rounded_shift(total, FRAC_BITS), 0), SCORE_MAX)


def exact_score(scale, rows, row_valid, codeword, num_ch):
    """The sum of |q_k^H a|^2 / 2^(2 QhW - 4) without rounding or saturation."""
    total = sum(re * re + im * im for re, im in inner_products(rows, row_valid, codeword, num_ch))
    return Fraction(total, 2**scale.score_shift)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("out_dir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--qh-width", type=int, default=None,
                        help="width of the Q^H parts, QhW of the package by default")
    args = parser.parse_args()
    build = BUILDS[args.build]
    qh_width = args.qh_width or package_qh_width(Path(__file__).resolve().parents[3])
    scale = Scale(qh_width)
    rng = np.random.default_rng(args.seed)
    banks = codebook(build, rng)
    channels = build["channels"]
    rows_max = build["rows"]
    elems = build["elems"]
    words_per_cw = channels // elems
    full = build["codewords"]

    # bank words as hex, lane e holds {im, re} in bits 32e+31:32e
    with open(f"{args.out_dir}/codebook.hex", "w", encoding="ascii") as out:
        for bank in banks:
            for codeword in bank:
                for word in range(words_per_cw):
                    value = 0
                    for lane in range(elems):
                        element = codeword[word * elems + lane]
                        packed = ((int(element.imag) & 0xFFFF) << 16) | (int(element.real) & 0xFFFF)
                        value |= packed << (32 * lane)
                    out.write(f"{value:0{elems * 8}x}\n")

    # jobs: (num_ch, num_basis, cw_count, bank, fault, bank_held, ecc_read, phase)
    plan = []
    for job in range(6):
        plan.append((channels, rows_max, full, job % build["banks"], FAULT_NONE, 1, -1, 0))
    plan.append((channels, rows_max, full, 1, FAULT_NONE, 1, 37, 1))
    plan.append((channels, rows_max, 1, 0, FAULT_SNAP_CRC, 1, -1, 1))
    plan.append((channels, rows_max, full, 1, FAULT_SNAP_CRC, 1, -1, 1))
    plan.append((channels - 3, rows_max - 1, 40, 0, FAULT_NONE, 1, -1, 1))
    plan.append((elems, 2, 17, 1, FAULT_NONE, 0, -1, 1))
    plan.append((elems - 1, 1, 3, 0, FAULT_NONE, 1, -1, 1))
    plan.append((channels, rows_max, 1, 1, FAULT_SNAP_CRC, 0, -1, 1))
    plan.append((channels, rows_max, full // 2, 1, FAULT_NONE, 1, -1, 1))
    plan.append((channels, rows_max, full, 0, FAULT_NONE, 1, -1, 3))
    for _ in range(6):
        num_ch = int(rng.integers(2, channels + 1))
        plan.append((num_ch, int(rng.integers(1, min(rows_max, num_ch) + 1)),
                     int(rng.integers(1, full + 1)), int(rng.integers(0, build["banks"])),
                     FAULT_NONE, 1, -1, 2))

    worst_error = Fraction(0)
    worst_gap = None
    with open(f"{args.out_dir}/jobs.txt", "w", encoding="ascii") as out:
        out.write(f"{len(plan)} {qh_width}\n")
        for tag, (num_ch, num_basis, cw_count, bank, fault, held, ecc_read, phase) in enumerate(plan):
            if fault != FAULT_NONE:
                out.write(f"{tag} {num_ch} {num_basis} {cw_count} {bank} {fault} {held} "
                          f"{ecc_read} {phase} 1 {fault}\n")
                out.write(" ".join(["0 0"] * channels) + " 0\n")
                out.write("0\n")
                continue
            if phase == 3:
                # rows at the full range drive the rounding and the score into saturation
                picks = banks[bank][np.arange(num_basis) * 7][:, :num_ch]
                rows = np.zeros((num_basis, channels), dtype=complex)
                rows[:, :num_ch] = np.round(np.conj(picks) / 32767 * scale.qh_max)
            else:
                rows = basis_rows(build, scale, rng, num_ch, num_basis, banks, bank)
            row_valid = [1] * num_basis
            if num_basis > 2:
                drop = int(rng.integers(0, num_basis))
                row_valid[drop] = 0
                rows[drop, :] = 0
            expected_fault = FAULT_ECC_UNCORR if ecc_read >= 0 else FAULT_NONE
            out.write(f"{tag} {num_ch} {num_basis} {cw_count} {bank} {fault} {held} "
                      f"{ecc_read} {phase} {num_basis} {expected_fault}\n")
            for row, valid in zip(rows, row_valid):
                parts = [f"{int(v.real)} {int(v.imag)}" for v in row]
                out.write(" ".join(parts) + f" {valid}\n")
            scores = [score(scale, rows, row_valid, banks[bank][c], num_ch)
                      for c in range(cw_count)]
            out.write(" ".join(str(s) for s in scores) + "\n")
            if phase == 3:
                continue
            exact = [exact_score(scale, rows, row_valid, banks[bank][c], num_ch)
                     for c in range(cw_count)]
            worst_error = max([worst_error] + [abs(s - e) for s, e in zip(scores, exact)])
            for c in range(1, cw_count - 1):
                if exact[c - 1] < exact[c] > exact[c + 1]:
                    gap = min(exact[c] - exact[c - 1], exact[c] - exact[c + 1])
                    worst_gap = gap if worst_gap is None else min(worst_gap, gap)

    # rows at the full range saturate on purpose and are left out of the figures
    print(f"match_model: QhW {qh_width}, worst score error {float(worst_error):.2f} LSB against "
          f"the exact sum of squares, smallest step from a peak to a neighbour "
          f"{float(worst_gap or 0):.0f} LSB")


if __name__ == "__main__":
    main()
