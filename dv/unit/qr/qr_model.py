#!/usr/bin/env python3
"""Cases and expected rows of Q^H for the hd_qr unit testbench, from a bit-accurate model."""

import argparse
import os

import numpy as np

BUILDS = {
    "large": {"num_ch": 16, "num_basis": 8},
    "small": {"num_ch": 8, "num_basis": 4},
}

# array words
QR_W = 27
QH_W = 20
ITERS = 24
GUARD = 2
FRAC = 5
CORDIC_W = QR_W + GUARD + FRAC
PHASE_FRAC = 4
GAIN_FRAC = 24
GAIN_SLICE = 8
GAIN_INV = 10188014
GAIN_KEEP = 6
IDENTITY = 1 << (QR_W - 3)
QH_SCALE = IDENTITY >> (QR_W - QH_W)

# the basis has its largest part four bits below the top of the word
FULL_SCALE = 2 ** (QR_W - 4) - 1
RANK_FLOOR = 0x40

# rows whose r_kk lies at least this far up are held to the Q^H error bound
STRONG = 2 ** (QR_W - 8)
RANK_FRAC = 100
FAULT_SNAP_CRC = 0x21


def wrap(value, width):
    half = 1 << (width - 1)
    return ((value + half) & ((1 << width) - 1)) - half


def gain(value, identity, out_frac):
    """Gain correction by slices, rounding and saturation of one pipeline output."""
    sum_frac = out_frac + GAIN_KEEP
    drop = FRAC + GAIN_FRAC - sum_frac
    sum_w = CORDIC_W + GAIN_FRAC - drop + 1
    if identity:
        if sum_frac >= FRAC:
            total = wrap(value << (sum_frac - FRAC), sum_w)
        else:
            total = wrap(value >> (FRAC - sum_frac), sum_w)
    else:
        total = np.zeros_like(value)
        for start in range(0, GAIN_FRAC, GAIN_SLICE):
            part = (GAIN_INV >> start) & ((1 << GAIN_SLICE) - 1)
            total = total + wrap((value * part) >> (drop - start), sum_w)
    total = wrap(total + (1 << (GAIN_KEEP - 1)), sum_w)
    limit = (1 << (QR_W + out_frac - 1)) - 1
    return np.clip(total >> GAIN_KEEP, -limit, limit)


def vector_control(x, y, in_frac, half_turn):
    """Identity, half-turn and micro-rotation directions set by a vectoring element."""
    identity = x == 0 and y == 0
    negate = not identity and x < 0
    assert half_turn or not negate, "vectoring input with negative x in a Givens pipeline"
    xs = wrap(np.int64(x) << (FRAC - in_frac), CORDIC_W)
    ys = wrap(np.int64(y) << (FRAC - in_frac), CORDIC_W)
    if negate:
        xs, ys = wrap(-xs, CORDIC_W), wrap(-ys, CORDIC_W)
    directions = []
    for i in range(ITERS):
        clockwise = ys >= 0
        directions.append(clockwise)
        if clockwise:
            xs, ys = wrap(xs + (ys >> i), CORDIC_W), wrap(ys - (xs >> i), CORDIC_W)
        else:
            xs, ys = wrap(xs - (ys >> i), CORDIC_W), wrap(ys + (xs >> i), CORDIC_W)
    return identity, negate, directions


def rotate(x, y, control, in_frac, out_frac):
    """One CORDIC pipeline on a row of elements that all take the same control."""
    identity, negate, directions = control
    xs = wrap(np.asarray(x, dtype=np.int64) << (FRAC - in_frac), CORDIC_W)
    ys = wrap(np.asarray(y, dtype=np.int64) << (FRAC - in_frac), CORDIC_W)
    if negate:
        xs, ys = wrap(-xs, CORDIC_W), wrap(-ys, CORDIC_W)
    if not identity:
        for i, clockwise in enumerate(directions):
            if clockwise:
                xs, ys = wrap(xs + (ys >> i), CORDIC_W), wrap(ys - (xs >> i), CORDIC_W)
            else:
                xs, ys = wrap(xs - (ys >> i), CORDIC_W), wrap(ys + (xs >> i), CORDIC_W)
    return gain(xs, identity, out_frac), gain(ys, identity, out_frac)


def round_qh(value):
    drop = QR_W - QH_W
    if drop:
        value = (value + (1 << (drop - 1))) >> drop
    limit = (1 << (QH_W - 1)) - 1
    return np.clip(value, -limit, limit)


def givens_rows(rows_re, rows_im, procs):
    """Rows through the first procs row processors, processor k vectoring column k.

    Returns the final stored row of every processor (columns k on) and the residual rows that
    leave the last processor (columns procs on). Element 0 of every processor row is the
    vectoring element, the rest are rotated, and the first row finds the stored row at zero.
    """
    count, width = rows_re.shape
    store_re = np.zeros((procs, width), dtype=np.int64)
    store_im = np.zeros((procs, width), dtype=np.int64)
    final_re = np.zeros((procs, width), dtype=np.int64)
    final_im = np.zeros((procs, width), dtype=np.int64)
    left_re = np.zeros((count, width - procs), dtype=np.int64)
    left_im = np.zeros((count, width - procs), dtype=np.int64)
    for i in range(count):
        res_re = rows_re[i].astype(np.int64)
        res_im = rows_im[i].astype(np.int64)
        for k in range(procs):
            cols = slice(k, width)

            # phase of the leading element, then the whole row
            phase = vector_control(res_re[k], res_im[k], 0, True)
            phase_re, phase_im = rotate(res_re[cols], res_im[cols], phase, 0, PHASE_FRAC)

            # Givens rotation against the stored row, which reads as zero in the first row
            old_re = store_re[k, cols] << PHASE_FRAC if i else np.zeros_like(phase_re)
            old_im = store_im[k, cols] << PHASE_FRAC if i else np.zeros_like(phase_im)
            old_im[0] = 0
            phase_im = phase_im.copy()
            phase_im[0] = 0
            givens = vector_control(old_re[0], phase_re[0], PHASE_FRAC, False)
            new_re, out_re = rotate(old_re, phase_re, givens, PHASE_FRAC, 0)
            new_im, out_im = rotate(old_im, phase_im, givens, PHASE_FRAC, 0)

            if i < count - 1:
                store_re[k, cols] = new_re
                store_im[k, cols] = new_im
            else:
                final_re[k, cols] = new_re
                final_im[k, cols] = new_im
            res_re[k + 1:] = out_re[1:]
            res_im[k + 1:] = out_im[1:]
        left_re[i] = res_re[procs:]
        left_im[i] = res_im[procs:]
    return final_re, final_im, left_re, left_im


def array_qr(basis, floor):
    """Row-wise Givens QR of [B | I] as hd_qr computes it.

    Returns r_kk, the valid flag of every row and Q^H (Kb x N, a unit row has norm QH_SCALE).
    """
    num_ch, num_basis = basis.shape
    width = num_basis + num_ch
    rows_re = np.zeros((num_ch, width), dtype=np.int64)
    rows_im = np.zeros((num_ch, width), dtype=np.int64)
    rows_re[:, :num_basis] = basis.real.astype(np.int64)
    rows_im[:, :num_basis] = basis.imag.astype(np.int64)
    rows_re[:, num_basis:] = IDENTITY * np.eye(num_ch, dtype=np.int64)
    final_re, final_im, _, _ = givens_rows(rows_re, rows_im, num_basis)

    rdiag = np.zeros(num_basis, dtype=np.int64)
    valid = np.zeros(num_basis, dtype=bool)
    qh = np.zeros((num_basis, num_ch), dtype=complex)
    for k in range(num_basis):
        rdiag[k] = max(int(final_re[k, k]), 0)
        valid[k] = rdiag[k] >= floor
        if valid[k]:
            ident = slice(num_basis, num_basis + num_ch)
            qh[k] = round_qh(final_re[k, ident]) + 1j * round_qh(final_im[k, ident])
    return rdiag, valid, qh


def mvdr_pass(matrix, floor, procs):
    """QR of [R_l | I] as the MVDR pass of hd_qr computes it, with procs row processors.

    For N > procs the rows that leave the last processor, all but the first procs of them,
    enter the array again as a second sweep over the remaining columns, their augmented part
    as data. Every row is kept, so floor has no effect here. Returns U (N x N, upper, real
    non-negative diagonal) and Q^H (N x N, a unit row has norm IDENTITY) at the QR word.
    """
    del floor
    num_ch = matrix.shape[0]
    rows_re = np.zeros((num_ch, 2 * num_ch), dtype=np.int64)
    rows_im = np.zeros((num_ch, 2 * num_ch), dtype=np.int64)
    rows_re[:, :num_ch] = np.asarray(matrix).real.astype(np.int64)
    rows_im[:, :num_ch] = np.asarray(matrix).imag.astype(np.int64)
    rows_re[:, num_ch:] = IDENTITY * np.eye(num_ch, dtype=np.int64)

    upper = np.zeros((num_ch, num_ch), dtype=complex)
    qh = np.zeros((num_ch, num_ch), dtype=complex)
    base = 0
    while base < num_ch:
        used = min(num_ch - base, procs)
        final_re, final_im, left_re, left_im = givens_rows(rows_re, rows_im, used)
        width = num_ch - base
        for k in range(used):
            row = base + k
            upper[row, row:] = final_re[k, k:width] + 1j * final_im[k, k:width]
            upper[row, row] = max(int(final_re[k, k]), 0)
            qh[row] = final_re[k, width:] + 1j * final_im[k, width:]
        rows_re, rows_im = left_re[used:], left_im[used:]
        base += used
    return upper, qh


def rank_of(rdiag, floor, frac):
    top = int(rdiag.max())
    threshold = ((frac * top) >> 16) & ((1 << QR_W) - 1)
    return int(sum(1 for value in rdiag if value >= floor and value >= threshold))


def float_qr(basis):
    """Q^H and r_kk of numpy.linalg.qr with r_kk made real and non-negative, in the array scale."""
    q, r = np.linalg.qr(basis.astype(complex))
    diag = np.diag(r)
    phase = np.where(np.abs(diag) > 0, diag / np.where(np.abs(diag) > 0, np.abs(diag), 1), 1)
    return np.abs(diag), (q * phase).conj().T * QH_SCALE


def dependencies(basis):
    """For every column, whether it lies exactly in the span of the columns before it, and the
    sum of the moduli of its coefficients on the independent ones among them.

    The r_kk of a floating-point QR cannot tell, because after one dependent column the
    reflection of the next is taken from rounding noise.
    """
    scale = max(1.0, float(np.linalg.norm(basis)))
    independent = []
    result = []
    for k in range(basis.shape[1]):
        coeffs = np.zeros(0, dtype=complex)
        miss = np.linalg.norm(basis[:, k])
        if independent:
            coeffs = np.linalg.lstsq(basis[:, independent], basis[:, k], rcond=None)[0]
            miss = np.linalg.norm(basis[:, independent] @ coeffs - basis[:, k])
        dependent = miss < 1e-9 * scale
        if not dependent:
            independent.append(k)
        result.append((dependent, float(np.abs(coeffs).sum())))
    return result


class ErrorFigures:
    """Error of the array model against the floating-point QR, rows grouped by r_kk."""

    def __init__(self):
        self.parts = {True: [], False: []}
        self.rdiag = []

    def add(self, rdiag, qh, basis, floor):
        ref_rdiag, ref_qh = float_qr(basis)
        for k, expected in enumerate(ref_rdiag):
            self.rdiag.append(rdiag[k] - expected)
            if expected < 4 * floor:
                continue
            diff = qh[k] - ref_qh[k]
            self.parts[expected >= STRONG].extend(np.concatenate([diff.real, diff.imag]))

    def report(self, label):
        for strong in (True, False):
            parts = np.asarray(self.parts[strong])
            if parts.size:
                print(f"qr_model: {label}, rows with r_kk {'at least' if strong else 'below'} "
                      f"2^{QR_W - 8}: Q^H error rms {np.sqrt(np.mean(parts**2)):.2f}, "
                      f"max {np.abs(parts).max():.1f} LSB over {parts.size} parts")
        rdiag = np.asarray(self.rdiag)
        if rdiag.size:
            print(f"qr_model: {label}, r_kk error rms {np.sqrt(np.mean(rdiag**2)):.2f}, "
                  f"max {np.abs(rdiag).max():.2f} over {rdiag.size} rows")

    def worst_strong(self):
        parts = np.asarray(self.parts[True])
        return np.abs(parts).max() if parts.size else 0.0


def quantize(basis, rng):
    """Scale so that the largest real or imaginary part lies four bits below the top."""
    peak = max(np.abs(basis.real).max(), np.abs(basis.imag).max())
    if peak == 0:
        return np.zeros(basis.shape, dtype=complex)
    target = rng.uniform((FULL_SCALE + 1) // 2, FULL_SCALE)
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
    """Full-scale basis of one source: the first columns of a a^H."""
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
    independent = np.round(independent * ((FULL_SCALE + 1) / 4 / peak))
    basis[:, :rank] = independent
    units = (1, -1, 1j, -1j)
    for k in range(rank, num_basis):
        first, second = rng.choice(rank, 2) if rank > 1 else (0, 0)
        basis[:, k] = (units[rng.integers(4)] * independent[:, first]
                       + units[rng.integers(4)] * independent[:, second] * (rank > 1))
    while max(np.abs(basis.real).max(), np.abs(basis.imag).max()) < (FULL_SCALE + 1) // 2:
        basis *= 2
    return basis


# column 0 of a basis whose column 1 is its negative, as offsets below full scale (real,
# imaginary), searched for a large residue in r_11
ISSUE_OFFSETS = [(827, 8192), (3511, 8176), (81, 8190), (1086, 8178), (3698, 8190), (3667, 8177),
                 (940, 8192), (398, 8177), (3701, 8192), (1267, 8192), (1214, 8176), (3519, 8175),
                 (3175, 8192), (2843, 8192), (1794, 8176), (2848, 8192)]


def issue_basis(num_ch):
    column = np.array([complex(FULL_SCALE - re, FULL_SCALE - im) for re, im in ISSUE_OFFSETS])
    return np.stack([column, -column], axis=1)[:num_ch]


def searched_basis(build):
    """Largest residue of the floor search over the build's sizes, one channel a line."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), f"floor_worst_{build}.txt")
    with open(path, encoding="ascii") as handle:
        rows = [[int(v) for v in line.split()] for line in handle if line.strip()]
    return np.array([[complex(row[2 * k], row[2 * k + 1]) for k in range(len(row) // 2)]
                     for row in rows])


class Case:
    def __init__(self, name, basis, fault=0, back_to_back=False, gaps=True, rank_case=False,
                 clear_mid=False, frac=RANK_FRAC):
        self.name = name
        self.basis = basis
        self.fault = fault
        self.back_to_back = back_to_back
        self.gaps = gaps
        self.rank_case = rank_case
        self.clear_mid = clear_mid
        self.frac = frac


def tuned_basis(num_ch, num_basis, rng, target, frac):
    """Basis whose last column has r_kk exactly at target, or at target above the threshold
    (max_r * frac) >> 16 when frac is given.

    The last column is the first one plus a step on the real part of the last channel.
    """
    goal = target
    for _ in range(20):
        basis = random_basis(num_ch, num_basis, rng)
        probe_step = 400
        trial = basis.copy()
        trial[:, num_basis - 1] = basis[:, 0]
        trial[num_ch - 1, num_basis - 1] += probe_step
        rdiag, _, _ = array_qr(trial, RANK_FLOOR)
        goal = target
        if frac:
            goal += (frac * int(rdiag[:num_basis - 1].max())) >> 16
        ratio = rdiag[num_basis - 1] / probe_step
        if ratio < 0.25:
            continue
        guess = int(round(goal / ratio))
        for step in sorted(range(max(guess - 40, 1), guess + 41), key=lambda v: abs(v - guess)):
            trial[num_ch - 1, num_basis - 1] = basis[num_ch - 1, 0] + step
            if abs(trial[num_ch - 1, num_basis - 1].real) > FULL_SCALE:
                continue
            rdiag, _, _ = array_qr(trial, RANK_FLOOR)
            if rdiag[num_basis - 1] == goal:
                return trial
    raise SystemExit(f"qr_model: no basis found with r_kk at {goal}")


def edge_cases(cfg, rng):
    """Last column with r_kk at and one below RANK_FLOOR, then at and one below the threshold."""
    num_ch, num_basis = cfg["num_ch"], cfg["num_basis"]
    cases = []
    for offset, label in ((0, "at"), (-1, "below")):
        cases.append(Case(f"floor_{label}", tuned_basis(num_ch, num_basis, rng,
                                                        RANK_FLOOR + offset, 0), frac=0))
    for offset, label in ((0, "at"), (-1, "below")):
        cases.append(Case(f"threshold_{label}", tuned_basis(num_ch, num_basis, rng, offset, 1),
                          frac=1))
    return cases


def floor_cases(build):
    cfg = BUILDS[build]
    return [Case("floor_issue", issue_basis(cfg["num_ch"]), rank_case=True),
            Case("floor_searched", searched_basis(build), rank_case=True)]


def make_cases(cfg, rng):
    num_ch, num_basis = cfg["num_ch"], cfg["num_basis"]
    cases = []

    # every size
    for n in range(1, num_ch + 1):
        for kb in range(1, min(n, num_basis) + 1):
            cases.append(Case(f"random_n{n}_kb{kb}", random_basis(n, kb, rng)))

    # rank-deficient bases
    cases.append(Case("all_zero", np.zeros((num_ch, num_basis), dtype=complex), rank_case=True))
    for n in (num_basis, num_ch):
        basis = random_basis(n, num_basis, rng)
        basis[rng.integers(n)] = 0
        cases.append(Case(f"zero_channel_n{n}", basis, rank_case=True))
        basis = random_basis(n, num_basis, rng)
        pair = rng.choice(n, 2, replace=False)
        basis[pair[1]] = basis[pair[0]]
        cases.append(Case(f"equal_channels_n{n}", basis, rank_case=True))
    basis = random_basis(num_ch, num_basis, rng)
    basis[:, num_basis - 1] = basis[:, 0]
    cases.append(Case("equal_columns", basis, rank_case=True))

    # a column above the floor but below the rank fraction
    basis = random_basis(num_ch, num_basis, rng)
    basis[:, num_basis - 1] = basis[:, 0]
    basis[num_ch - 1, num_basis - 1] += 15 * (FULL_SCALE + 1) // 8192
    cases.append(Case("weak_column", basis))

    # a column whose every entry lies below the floor while its norm stays above it
    basis = random_basis(num_ch, num_basis, rng)
    part = RANK_FLOOR - 1
    small = rng.uniform(-part, part, num_ch) + 1j * rng.uniform(-part, part, num_ch)
    basis[:, num_basis - 1] = np.round(small.real) + 1j * np.round(small.imag)
    cases.append(Case("small_column", basis))

    # bases of exact rank below Kb at full scale
    for rank in range(1, num_basis):
        for index in range(3):
            cases.append(Case(f"exact_rank{rank}_{index}",
                              exact_rank_basis(num_ch, num_basis, rank, rng), rank_case=True))

    # jobs that pass as one beat
    cases.append(Case("fault", np.zeros((num_ch, num_basis), dtype=complex), fault=FAULT_SNAP_CRC))
    cases.append(Case("fault_after", random_basis(num_ch, num_basis, rng)))

    # engine reset with half of a basis taken, then a basis at once
    cases.append(Case("clear_mid", random_basis(num_ch, num_basis, rng), clear_mid=True))
    cases.append(Case("after_clear", random_basis(num_ch, num_basis, rng), gaps=False))

    # full-scale single source
    for n in sorted({num_ch, 8}):
        cases.append(Case(f"full_scale_worst_n{n}", single_source(n, num_basis, rng, True)))
        cases.append(Case(f"full_scale_n{n}", single_source(n, num_basis, rng, False)))

    # one source at 30 dB with Kb = N
    cases.append(Case(f"scene_one_source_n{num_basis}",
                      scene_basis(num_basis, num_basis, 1, [30.0], rng), gaps=False))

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

    # These take a generator of their own, so that the other cases keep their bases.
    cases += edge_cases(cfg, np.random.Generator(rng.bit_generator.jumped()))

    # back to back at the largest size, no gaps and no back-pressure
    for index in range(8):
        cases.append(Case(f"back_to_back_{index}", random_basis(num_ch, num_basis, rng),
                          back_to_back=True, gaps=False))
    return cases


# MVDR passes

# the MVDR matrix has its largest diagonal entry at the basis's top bit
MATRIX_TOP = 1 << (QR_W - 5)


class WeightsCase(Case):
    """Case of a weights job: its basis pass, then the MVDR pass of its matrix.

    run names a group driven back to back with every output ready: 1 a mix with DoA jobs,
    2 the occupancy run, 3 a group whose factor port is held until its last Q^H row is taken.
    """

    def __init__(self, name, basis, matrix, fault=0, run=0, weights=True):
        super().__init__(name, basis, fault=fault, gaps=(run == 0))
        self.weights = weights
        self.matrix = matrix
        self.run = run
        self.wseq = 0
        self.procs = 0


def hermitian_matrix(cov):
    """Matrix scaled by a power of two to put its largest diagonal entry at MATRIX_TOP."""
    top = float(np.max(np.real(np.diag(cov))))
    if top <= 0:
        return np.zeros(cov.shape, dtype=complex)
    scaled = cov * 2.0 ** np.floor(np.log2(MATRIX_TOP / top))
    upper = np.triu(np.round(scaled.real) + 1j * np.round(scaled.imag), 1)
    diag = np.diag(np.round(np.real(np.diag(scaled))))
    return upper + upper.conj().T + diag


def random_matrix(num_ch, rng):
    data = rng.standard_normal((num_ch, 2 * num_ch)) + 1j * rng.standard_normal((num_ch, 2 * num_ch))
    return hermitian_matrix(data @ data.conj().T)


def rank_one_matrix(num_ch, rng):
    steer = steering(num_ch, rng.uniform(-1.0, 1.0))
    return hermitian_matrix(np.outer(steer, steer.conj()))


def scene_matrix(num_ch, snr_db, rng, snapshots=32):
    """Forward-backward covariance of one source at snr_db, without loading."""
    steer = steering(num_ch, rng.uniform(-1.0, 1.0))[:, None]
    power = 10.0 ** (snr_db / 10.0)
    signal = (rng.standard_normal((1, snapshots))
              + 1j * rng.standard_normal((1, snapshots))) * np.sqrt(power / 2)
    noise = (rng.standard_normal((num_ch, snapshots))
             + 1j * rng.standard_normal((num_ch, snapshots))) * np.sqrt(0.5)
    data = steer @ signal + noise
    cov = data @ data.conj().T / snapshots
    flip = np.eye(num_ch)[::-1]
    return hermitian_matrix((cov + flip @ cov.conj() @ flip) / 2)


def mvdr_cases(cfg, rng):
    num_ch, num_basis = cfg["num_ch"], cfg["num_basis"]
    procs = num_basis
    cases = []

    def weights(name, matrix, **options):
        size = matrix.shape[0]
        kb = min(size, num_basis)
        cases.append(WeightsCase(name, random_basis(size, kb, rng), matrix, **options))

    # sizes around the processor count, then the special matrices
    for size in sorted({1, 2, procs - 1, procs, procs + 1, num_ch}):
        weights(f"mvdr_random_n{size}", random_matrix(size, rng))
    for size in sorted({procs, procs + 1, num_ch}):
        weights(f"mvdr_zero_n{size}", np.zeros((size, size), dtype=complex))
        weights(f"mvdr_rank_one_n{size}", rank_one_matrix(size, rng))
        weights(f"mvdr_one_source_n{size}", scene_matrix(size, 30.0, rng))

    # a weights token poisoned before the array, between two good ones
    weights("mvdr_poisoned", np.zeros((num_ch, num_ch), dtype=complex), fault=FAULT_SNAP_CRC)
    weights("mvdr_after_poisoned", random_matrix(num_ch, rng))

    # DoA and weights jobs back to back
    for index, kind in enumerate("dwddwwdw"):
        matrix = scene_matrix(num_ch, 30.0, rng) if kind == "w" else None
        basis = random_basis(num_ch, num_basis, rng)
        if matrix is None:
            cases.append(WeightsCase(f"mix_{index}_doa", basis, None, run=1, weights=False))
        else:
            cases.append(WeightsCase(f"mix_{index}_weights", basis, matrix, run=1))

    # factor port held while DoA jobs pass behind a weights job
    cases.append(WeightsCase("hold_weights", random_basis(num_ch, num_basis, rng),
                             random_matrix(num_ch, rng), run=3))
    for index in range(3):
        cases.append(WeightsCase(f"hold_doa_{index}", random_basis(num_ch, num_basis, rng), None,
                                 run=3, weights=False))

    # occupancy of weights jobs at the largest size
    for index in range(4):
        cases.append(WeightsCase(f"occupancy_{index}", random_basis(num_ch, num_basis, rng),
                                 random_matrix(num_ch, rng), run=2))

    wseq = 0
    for case in cases:
        case.procs = procs
        if case.weights:
            case.wseq = wseq
            wseq = (wseq + 1) % 16
    return cases


def mvdr_lines(case):
    """Weights line, matrix, U and Q^H of a weights case, nothing for another case."""
    if not isinstance(case, WeightsCase):
        return []
    lines = [f"m {int(case.weights)} {case.wseq} {case.run}"]
    if not case.weights:
        return lines
    upper, qh = mvdr_pass(case.matrix, RANK_FLOOR, case.procs)
    for label, rows in (("r", case.matrix), ("u", upper), ("h", qh)):
        for row in rows:
            lines.append(f"{label} " + " ".join(f"{int(v.real)} {int(v.imag)}" for v in row))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    cfg = BUILDS[args.build]
    floor = RANK_FLOOR
    rng = np.random.default_rng(args.seed)
    cases = make_cases(cfg, rng) + floor_cases(args.build)
    cases += mvdr_cases(cfg, np.random.default_rng([args.seed, 1]))

    lines = []
    scenes = ErrorFigures()
    random = ErrorFigures()
    residues = []
    for tag, case in enumerate(cases):
        num_ch, num_basis = case.basis.shape
        rdiag, valid, qh = array_qr(case.basis, floor)
        rank = rank_of(rdiag, floor, case.frac)

        if case.fault == 0:
            if case.name.startswith("scene"):
                scenes.add(rdiag, qh, case.basis, floor)
            if case.name.startswith("random") or case.name.startswith("back_to_back"):
                random.add(rdiag, qh, case.basis, floor)
            if case.rank_case:
                residues += [int(rdiag[k]) for k, (dependent, _) in
                             enumerate(dependencies(case.basis)) if dependent]

        lines.append(f"job {tag} {num_ch} {num_basis} {floor} {case.frac} {case.fault} "
                     f"{int(case.back_to_back)} {int(case.gaps)} {int(case.clear_mid)} {rank} "
                     f"{case.name}")
        for i in range(num_ch):
            parts = " ".join(f"{int(v.real)} {int(v.imag)}" for v in case.basis[i])
            lines.append(f"b {parts}")
        for k in range(num_basis):
            parts = " ".join(f"{int(v.real)} {int(v.imag)}" for v in qh[k])
            lines.append(f"q {rdiag[k]} {int(valid[k])} {parts}")
        lines += mvdr_lines(case)
    lines.append("end")

    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")

    print(f"qr_model: {len(cases)} cases for the {args.build} build, {ITERS} micro-rotations, "
          f"{FRAC} fraction bits, Q^H of {QH_W} bits, RANK_FLOOR {floor:#x}")
    print(f"qr_model: {sum(1 for case in cases if getattr(case, 'weights', False))} weights jobs "
          f"with their MVDR pass")
    scenes.report("scenes")
    random.report("random bases")
    worst = max(residues)
    print(f"qr_model: largest r_kk of an exactly dependent column {worst} over {len(residues)} "
          f"rows, twice that is {2 * worst}")

    # the model must stay an orthonormalization, and the floor must clear the residues
    failed = False
    if random.worst_strong() > 8:
        print(f"qr_model: FAIL, Q^H error {random.worst_strong():.1f} LSB on random bases")
        failed = True
    if 2 * worst > floor:
        print(f"qr_model: FAIL, RANK_FLOOR {floor:#x} below twice the largest residue {worst}")
        failed = True
    if failed:
        raise SystemExit(1)


if __name__ == "__main__":
    main()
