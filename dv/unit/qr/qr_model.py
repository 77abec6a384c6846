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
RANK_FLOOR = 40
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

    # jobs that pass as one beat
    cases.append(Case("fault", np.zeros((num_ch, num_basis), dtype=complex), fault=FAULT_SNAP_CRC))
    cases.append(Case("fault_after", random_basis(num_ch, num_basis, rng)))

    # full-scale single source
    for n in sorted({num_ch, 8}):
        cases.append(Case(f"full_scale_worst_n{n}", single_source(n, num_basis, rng, True)))
        cases.append(Case(f"full_scale_n{n}", single_source(n, num_basis, rng, False)))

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


if __name__ == "__main__":
    main()
