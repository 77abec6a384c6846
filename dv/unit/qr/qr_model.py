#!/usr/bin/env python3
"""Cases and expected rows of Q^H for the hd_qr unit testbench."""

import argparse

import numpy as np

BUILDS = {
    "large": {"num_ch": 16, "num_basis": 8},
    "small": {"num_ch": 8, "num_basis": 4},
}

IDENTITY_SCALE = 2.0**17
FULL_SCALE = 2**16 - 1
RANK_FLOOR = 16
RANK_FRAC = 100
FAULT_SNAP_CRC = 0x21


def is_zero(first, second):
    """Only a vectoring input whose parts are both zero keeps the identity rotation."""
    return first == 0 and second == 0


def givens_qr(basis):
    """Return (rdiag, qh, exact) with r_kk real and non-negative and qh scaled by 2^17.

    exact is false when a vectoring met a residual too small to give a defined rotation.
    """
    num_ch, num_basis = basis.shape
    stored = np.zeros((num_basis, num_basis + num_ch), dtype=complex)
    exact = True
    for i in range(num_ch):
        row = np.concatenate([basis[i].astype(complex), np.zeros(num_ch, dtype=complex)])
        row[num_basis + i] = IDENTITY_SCALE
        for k in range(num_basis):
            if abs(row[k]) < 1e-6:
                exact = exact and is_zero(row[k].real, row[k].imag)
                row[k] = 0.0
            else:
                row[k:] *= np.conj(row[k]) / abs(row[k])
            head = row[k].real
            r_kk = stored[k, k].real
            norm = np.hypot(r_kk, head)
            if norm < 1e-6:
                continue
            c, s = r_kk / norm, head / norm
            stored[k, k:], row[k:] = (c * stored[k, k:] + s * row[k:],
                                      -s * stored[k, k:] + c * row[k:])
            stored[k, k] = norm
            row[k] = 0.0
    return stored[:, :num_basis].diagonal().real.copy(), stored[:, num_basis:].copy(), exact


def round_word(values, extra=0):
    limit = 2**19 - 1
    step = 2.0**-extra
    return (np.clip(np.round(values.real / step) * step, -limit, limit)
            + 1j * np.clip(np.round(values.imag / step) * step, -limit, limit))


def givens_qr_rounded(basis, extra=0):
    """Givens QR with exact angles and every stored or passed element rounded to the word.

    With no extra fraction bits this is the best a 20-bit array can do, and the unit test reports
    the design against it.
    """
    num_ch, num_basis = basis.shape
    stored = np.zeros((num_basis, num_basis + num_ch), dtype=complex)
    for i in range(num_ch):
        row = np.concatenate([basis[i].astype(complex), np.zeros(num_ch, dtype=complex)])
        row[num_basis + i] = IDENTITY_SCALE
        for k in range(num_basis):
            if row[k] != 0:
                row[k:] *= np.conj(row[k]) / abs(row[k])
            head = row[k].real
            r_kk = stored[k, k].real
            norm = np.hypot(r_kk, head)
            if norm == 0:
                continue
            c, s = r_kk / norm, head / norm
            stored[k, k:], row[k:] = (round_word(c * stored[k, k:] + s * row[k:], extra),
                                      round_word(-s * stored[k, k:] + c * row[k:], extra))
            row[k] = 0.0
    return stored[:, :num_basis].diagonal().real.copy(), stored[:, num_basis:].copy()


class ErrorFigures:
    """Error of Q^H parts and r_kk against the floating-point QR, as the testbench groups them."""

    def __init__(self):
        self.parts = {True: [], False: []}
        self.rdiag = []

    def add(self, rdiag, qh, ref_rdiag, ref_qh, num_ch):
        for k, expected in enumerate(ref_rdiag):
            self.rdiag.append(rdiag[k] - expected)
            if expected < 64 or expected < RANK_FLOOR:
                continue
            diff = qh[k, :num_ch] - ref_qh[k, :num_ch]
            self.parts[expected >= 4096].extend(np.concatenate([diff.real, diff.imag]))

    def report(self, label):
        for strong in (True, False):
            parts = np.asarray(self.parts[strong])
            if parts.size:
                print(f"qr_model: {label}, rows with r_kk {'at least' if strong else 'below'} "
                      f"4096: Q^H error rms {np.sqrt(np.mean(parts**2)):.2f}, "
                      f"max {np.abs(parts).max():.1f} LSB over {parts.size} parts")
        rdiag = np.asarray(self.rdiag)
        print(f"qr_model: {label}, r_kk error rms {np.sqrt(np.mean(rdiag**2)):.2f}, "
              f"max {np.abs(rdiag).max():.2f} over {rdiag.size} rows")


def numpy_reference(basis):
    """Q^H from numpy.linalg.qr with the phase of every row fixed so that r_kk >= 0."""
    q, r = np.linalg.qr(basis.astype(complex))
    phase = np.diag(r) / np.abs(np.diag(r))
    return np.abs(np.diag(r)), (q * phase).conj().T * IDENTITY_SCALE


def rank_of(rdiag, floor, frac):
    """Rank and a flag that is false when some r_kk lies too close to a threshold."""
    top = int(np.floor(max(rdiag.max(), 0.0)))
    threshold = (frac * top) >> 16
    rank = 0
    clear = True
    for value in rdiag:
        if value >= floor and value >= threshold:
            rank += 1
        for limit in (floor, threshold):
            if limit > 0 and abs(value - limit) < max(8.0, 0.02 * limit):
                clear = False
    return rank, clear


def quantize(basis, rng):
    """Scale so that the largest real or imaginary part lies in [2^15, 2^16)."""
    peak = max(np.abs(basis.real).max(), np.abs(basis.imag).max())
    if peak == 0:
        return np.zeros(basis.shape, dtype=complex)
    target = rng.uniform(2**15, FULL_SCALE)
    scaled = basis * (target / peak)
    out = np.round(scaled.real) + 1j * np.round(scaled.imag)
    return np.clip(out.real, -FULL_SCALE, FULL_SCALE) + 1j * np.clip(out.imag, -FULL_SCALE,
                                                                        FULL_SCALE)


def random_basis(num_ch, num_basis, rng):
    """Complex Gaussian basis with singular values in [0.25, 1], so that Q is well defined."""
    shape = (num_ch, num_basis)
    left, _ = np.linalg.qr(rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    right, _ = np.linalg.qr(rng.standard_normal((num_basis, num_basis))
                            + 1j * rng.standard_normal((num_basis, num_basis)))
    sigma = rng.uniform(0.25, 1.0, num_basis)
    return quantize(left @ np.diag(sigma) @ right.conj().T, rng)


def single_source(num_ch, num_basis, rng, worst_phase):
    """Full-scale basis of one source: the first columns of P a a^H."""
    if worst_phase:
        steer = np.ones(num_ch, dtype=complex)
    else:
        steer = np.exp(1j * np.pi * np.sin(rng.uniform(-1.0, 1.0)) * np.arange(num_ch))
    basis = np.outer(steer, steer[:num_basis].conj())
    if worst_phase:
        basis *= np.exp(1j * np.pi / 4)
    peak = max(np.abs(basis.real).max(), np.abs(basis.imag).max())
    scaled = basis * (FULL_SCALE / peak)
    return np.round(scaled.real) + 1j * np.round(scaled.imag)


def steering(num_ch, angle):
    return np.exp(1j * np.pi * np.sin(angle) * np.arange(num_ch))


def scene_basis(num_ch, num_basis, sources, snr_db, rng, snapshots=32):
    """Basis as the covariance unit forms it: first Kb columns of the forward-backward average."""
    angles = rng.uniform(-1.0, 1.0, sources)
    steer = np.stack([steering(num_ch, a) for a in angles], axis=1)
    power = 10.0 ** (np.asarray(snr_db) / 10.0)
    signal = (rng.standard_normal((sources, snapshots))
              + 1j * rng.standard_normal((sources, snapshots))) * np.sqrt(power / 2)[:, None]
    noise = (rng.standard_normal((num_ch, snapshots))
             + 1j * rng.standard_normal((num_ch, snapshots))) * np.sqrt(0.5)
    data = steer @ signal + noise
    cov = data @ data.conj().T / snapshots
    flip = np.eye(num_ch)[::-1]
    cov = (cov + flip @ cov.conj() @ flip) / 2
    return quantize(cov[:, :num_basis], rng)


def exact_rank_basis(num_ch, num_basis, rank, rng):
    """Full-scale basis whose last columns are exact Gaussian-integer sums of the first ones."""
    basis = np.zeros((num_ch, num_basis), dtype=complex)
    independent = random_basis(num_ch, rank, rng)
    peak = max(np.abs(independent.real).max(), np.abs(independent.imag).max())
    independent = np.round(independent * (2**14 / peak))
    basis[:, :rank] = independent
    units = (1, -1, 1j, -1j)
    for k in range(rank, num_basis):
        first, second = rng.choice(rank, 2) if rank > 1 else (0, 0)
        basis[:, k] = (units[rng.integers(4)] * independent[:, first]
                       + units[rng.integers(4)] * independent[:, second] * (rank > 1))
    while max(np.abs(basis.real).max(), np.abs(basis.imag).max()) < 2**15:
        basis *= 2
    return basis


class Case:
    def __init__(self, name, basis, fault=0, back_to_back=False, gaps=True):
        self.name = name
        self.basis = basis
        self.fault = fault
        self.back_to_back = back_to_back
        self.gaps = gaps


def make_cases(cfg, rng):
    num_ch, num_basis = cfg["num_ch"], cfg["num_basis"]
    cases = []

    # every size
    for n in range(1, num_ch + 1):
        for kb in range(1, min(n, num_basis) + 1):
            cases.append(Case(f"random_n{n}_kb{kb}", random_basis(n, kb, rng)))

    # rank-deficient bases
    cases.append(Case("all_zero", np.zeros((num_ch, num_basis), dtype=complex)))
    for n in (num_basis, num_ch):
        basis = random_basis(n, num_basis, rng)
        basis[rng.integers(n)] = 0
        cases.append(Case(f"zero_channel_n{n}", basis))
        basis = random_basis(n, num_basis, rng)
        pair = rng.choice(n, 2, replace=False)
        basis[pair[1]] = basis[pair[0]]
        cases.append(Case(f"equal_channels_n{n}", basis))
    basis = random_basis(num_ch, num_basis, rng)
    basis[:, num_basis - 1] = basis[:, 0]
    cases.append(Case("equal_columns", basis))

    # a column above the floor but below the rank fraction
    basis = random_basis(num_ch, num_basis, rng)
    basis[:, num_basis - 1] = basis[:, 0]
    basis[num_ch - 1, num_basis - 1] += 120
    cases.append(Case("weak_column", basis))

    # a column whose every entry lies below the floor while its norm stays above it
    basis = random_basis(num_ch, num_basis, rng)
    small = rng.uniform(-60, 60, num_ch) + 1j * rng.uniform(-60, 60, num_ch)
    basis[:, num_basis - 1] = np.round(small.real) + 1j * np.round(small.imag)
    cases.append(Case("small_column", basis))

    # bases of exact rank below Kb at full scale
    for rank in range(1, num_basis):
        for index in range(3):
            cases.append(Case(f"exact_rank{rank}_{index}",
                              exact_rank_basis(num_ch, num_basis, rank, rng)))

    # jobs that pass as one beat
    cases.append(Case("fault", np.zeros((num_ch, num_basis), dtype=complex), fault=FAULT_SNAP_CRC))
    cases.append(Case("fault_after", random_basis(num_ch, num_basis, rng)))

    # full-scale single source
    for n in sorted({num_ch, 8}):
        cases.append(Case(f"full_scale_worst_n{n}", single_source(n, num_basis, rng, True)))
        cases.append(Case(f"full_scale_n{n}", single_source(n, num_basis, rng, False)))

    # scenes of 1 to 4 sources at 10 to 30 dB, Kb from the source count up, no input gaps
    max_sources = min(4, num_basis)
    scenes = [(1, 30.0, num_basis)]
    while len(scenes) < 48:
        sources = int(rng.integers(1, max_sources + 1))
        kb = int(rng.integers(sources, num_basis + 1))
        scenes.append((sources, float(rng.uniform(10.0, 30.0)), kb))
    for index, (sources, snr, kb) in enumerate(scenes):
        snr_db = rng.uniform(10.0, 30.0, sources)
        snr_db[0] = snr
        cases.append(Case(f"scene_{index}_s{sources}_kb{kb}",
                          scene_basis(num_ch, kb, sources, snr_db, rng), gaps=False))

    # back to back at the largest size, no gaps and no back-pressure
    for index in range(8):
        cases.append(Case(f"back_to_back_{index}", random_basis(num_ch, num_basis, rng),
                          back_to_back=True, gaps=False))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    cfg = BUILDS[args.build]
    rng = np.random.default_rng(args.seed)
    cases = make_cases(cfg, rng)

    lines = []
    figures = {"exact angles, 20-bit words": ErrorFigures(),
               "exact angles, 22-bit words": ErrorFigures(),
               "exact result rounded to 20 bits": ErrorFigures()}
    for tag, case in enumerate(cases):
        num_ch, num_basis = case.basis.shape
        rdiag, qh, exact = givens_qr(case.basis)
        kept = rdiag >= RANK_FLOOR
        qh[~kept] = 0
        rank, clear = rank_of(rdiag, RANK_FLOOR, RANK_FRAC)

        if case.fault == 0 and exact and kept.all():
            ref_diag, ref_qh = numpy_reference(case.basis)
            assert np.allclose(ref_diag, rdiag, rtol=1e-9, atol=1e-6), case.name
            assert np.allclose(ref_qh, qh, rtol=1e-9, atol=1e-6), case.name
        if case.name.startswith("scene"):
            for label, extra in (("exact angles, 20-bit words", 0),
                                 ("exact angles, 22-bit words", 2)):
                word_rdiag, word_qh = givens_qr_rounded(case.basis, extra)
                figures[label].add(word_rdiag, word_qh, rdiag, qh, num_ch)
            figures["exact result rounded to 20 bits"].add(np.round(rdiag), round_word(qh),
                                                           rdiag, qh, num_ch)

        lines.append(f"job {tag} {num_ch} {num_basis} {RANK_FLOOR} {RANK_FRAC} {case.fault} "
                     f"{int(case.back_to_back)} {int(case.gaps)} {int(clear)} {rank} "
                     f"{case.name}")
        for i in range(num_ch):
            parts = " ".join(f"{int(v.real)} {int(v.imag)}" for v in case.basis[i])
            lines.append(f"b {parts}")
        for k in range(num_basis):
            parts = " ".join(f"{v.real:.3f} {v.imag:.3f}" for v in qh[k])
            lines.append(f"q {rdiag[k]:.3f} {int(kept[k])} {parts}")
    lines.append("end")

    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"qr_model: {len(cases)} cases for the {args.build} build")
    for label, item in figures.items():
        item.report(label)


if __name__ == "__main__":
    main()
