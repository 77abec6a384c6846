#!/usr/bin/env python3
"""Adversarial search for the largest r_kk that hd_qr leaves in an exactly dependent column."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit", "qr"))
import qr_model  # noqa: E402

FULL_SCALE = qr_model.FULL_SCALE
FRAC = qr_model.FRAC
CORDIC_W = qr_model.CORDIC_W

# coefficients of a dependent column on the independent ones
UNITS = np.array([1, -1, 1j, -1j])
WIDE = np.array([1 + 1j, 1 - 1j, -1 + 1j, -1 - 1j, 2, -2, 2j, -2j])

ENTRY_KINDS = ("gauss", "phase", "flat", "steer", "corner")


def wrap(value):
    half = 1 << (CORDIC_W - 1)
    return ((value + half) & ((1 << CORDIC_W) - 1)) - half


def gain(value, identity, out_frac):
    """qr_model.gain on a batch, each basis with its own identity flag."""
    sum_frac = out_frac + qr_model.GAIN_KEEP
    drop = FRAC + qr_model.GAIN_FRAC - sum_frac
    sum_w = CORDIC_W + qr_model.GAIN_FRAC - drop + 1
    half = 1 << (sum_w - 1)

    def narrow(v):
        return ((v + half) & ((1 << sum_w) - 1)) - half

    if sum_frac >= FRAC:
        plain = narrow(value << (sum_frac - FRAC))
    else:
        plain = narrow(value >> (FRAC - sum_frac))
    scaled = np.zeros_like(value)
    for start in range(0, qr_model.GAIN_FRAC, qr_model.GAIN_SLICE):
        part = (qr_model.GAIN_INV >> start) & ((1 << qr_model.GAIN_SLICE) - 1)
        scaled = scaled + narrow((value * part) >> (drop - start))
    total = np.where(identity[:, None], plain, scaled)
    total = narrow(total + (1 << (qr_model.GAIN_KEEP - 1)))
    limit = (1 << (qr_model.QR_W + out_frac - 1)) - 1
    return np.clip(total >> qr_model.GAIN_KEEP, -limit, limit)


def vector(x, y, in_frac, half_turn):
    """qr_model.vector_control on a batch of vectoring inputs."""
    identity = (x == 0) & (y == 0)
    negate = ~identity & (x < 0)
    if not half_turn and negate.any():
        raise SystemExit("hd_floor_search: negative x in a Givens pipeline")
    xs = wrap(x << (FRAC - in_frac))
    ys = wrap(y << (FRAC - in_frac))
    xs, ys = np.where(negate, wrap(-xs), xs), np.where(negate, wrap(-ys), ys)
    directions = []
    for i in range(qr_model.ITERS):
        clockwise = ys >= 0
        directions.append(clockwise[:, None])
        xs, ys = (np.where(clockwise, wrap(xs + (ys >> i)), wrap(xs - (ys >> i))),
                  np.where(clockwise, wrap(ys - (xs >> i)), wrap(ys + (xs >> i))))
    return identity, negate, directions


def rotate(x, y, control, in_frac, out_frac):
    """qr_model.rotate on a batch of rows, each with its own control."""
    identity, negate, directions = control
    xs = wrap(x << (FRAC - in_frac))
    ys = wrap(y << (FRAC - in_frac))
    flip = negate[:, None]
    xs, ys = np.where(flip, wrap(-xs), xs), np.where(flip, wrap(-ys), ys)
    start_x, start_y = xs, ys
    for i, clockwise in enumerate(directions):
        xs, ys = (np.where(clockwise, wrap(xs + (ys >> i)), wrap(xs - (ys >> i))),
                  np.where(clockwise, wrap(ys - (xs >> i)), wrap(ys + (xs >> i))))
    keep = identity[:, None]
    xs, ys = np.where(keep, start_x, xs), np.where(keep, start_y, ys)
    return gain(xs, identity, out_frac), gain(ys, identity, out_frac)


def batch_rdiag(basis):
    """r_kk of qr_model.array_qr for a batch of bases (count x N x Kb).

    The identity columns of [B | I] never reach a vectoring element, so they are left out.
    """
    count, num_ch, num_basis = basis.shape
    basis_re = np.round(basis.real).astype(np.int64)
    basis_im = np.round(basis.imag).astype(np.int64)
    store_re = np.zeros((num_basis, count, num_basis), dtype=np.int64)
    store_im = np.zeros((num_basis, count, num_basis), dtype=np.int64)
    rdiag = np.zeros((count, num_basis), dtype=np.int64)
    for i in range(num_ch):
        res_re = basis_re[:, i, :].copy()
        res_im = basis_im[:, i, :].copy()
        for k in range(num_basis):
            phase = vector(res_re[:, k], res_im[:, k], 0, True)
            phase_re, phase_im = rotate(res_re[:, k:], res_im[:, k:], phase, 0,
                                        qr_model.PHASE_FRAC)
            if i:
                old_re = store_re[k][:, k:] << qr_model.PHASE_FRAC
                old_im = store_im[k][:, k:] << qr_model.PHASE_FRAC
            else:
                old_re = np.zeros_like(phase_re)
                old_im = np.zeros_like(phase_im)
            old_im[:, 0] = 0
            phase_im[:, 0] = 0
            givens = vector(old_re[:, 0], phase_re[:, 0], qr_model.PHASE_FRAC, False)
            new_re, out_re = rotate(old_re, phase_re, givens, qr_model.PHASE_FRAC, 0)
            new_im, out_im = rotate(old_im, phase_im, givens, qr_model.PHASE_FRAC, 0)
            if i < num_ch - 1:
                store_re[k][:, k:] = new_re
                store_im[k][:, k:] = new_im
            else:
                rdiag[:, k] = np.maximum(new_re[:, 0], 0)
            res_re[:, k + 1:] = out_re[:, 1:]
            res_im[:, k + 1:] = out_im[:, 1:]
    return rdiag


class Candidate:
    """A basis B = L R of exact rank below Kb, with one factor a small Gaussian-integer matrix.

    In a column candidate L holds the independent columns (N x r) and R repeats or sums them
    into the dependent columns. In a row candidate R holds the independent channels (r x Kb)
    and L copies, negates or zeroes them into N channels.
    """

    def __init__(self, kind, free, coeffs, magnitude, phase):
        self.kind = kind
        self.free = free
        self.coeffs = coeffs
        self.magnitude = magnitude
        self.phase = phase

    def basis(self):
        rotated = self.free * np.exp(1j * self.phase)
        product = rotated @ self.coeffs if self.kind == "column" else self.coeffs @ rotated
        top = max(np.abs(product.real).max(), np.abs(product.imag).max())
        if top == 0:
            return None
        scale = self.magnitude * FULL_SCALE / top
        for _ in range(8):
            free = rotated * scale
            free = np.round(free.real) + 1j * np.round(free.imag)
            product = free @ self.coeffs if self.kind == "column" else self.coeffs @ free
            top = max(np.abs(product.real).max(), np.abs(product.imag).max())
            if top <= FULL_SCALE:
                return product
            scale *= FULL_SCALE / top * (1 - 1e-6)
        return None

    def mutate(self, rng, limit):
        step = rng.choice([0.3, 0.1, 0.03, 0.01, 0.003])
        free = self.free.copy()
        mask = rng.random(free.shape) < rng.choice([1.0, 0.3, 0.1])
        noise = rng.standard_normal(free.shape) + 1j * rng.standard_normal(free.shape)
        free = free + mask * step * np.abs(free).max() * noise
        magnitude = min(1.0, self.magnitude * (1 + rng.choice([0, 0, 0.05, -0.05, 0.001, -0.001])))
        phase = self.phase + rng.choice([0, 0, step, -step])
        coeffs = self.coeffs.copy()
        if rng.random() < 0.1:
            if self.kind == "column":
                dependent = [c for c in range(coeffs.shape[1]) if c not in self.pivots()]
                if dependent:
                    column = rng.choice(dependent)
                    coeffs[:, column] = combination(rng, coeffs.shape[0], self.earlier(column),
                                                    limit)
            else:
                row = rng.integers(coeffs.shape[0])
                coeffs[row] = 0
                coeffs[row, rng.integers(coeffs.shape[1])] = rng.choice(np.append(UNITS, 0))
        return Candidate(self.kind, free, coeffs, magnitude, phase)

    def pivots(self):
        return [int(np.flatnonzero(self.coeffs[j])[0]) for j in range(self.coeffs.shape[0])]

    def earlier(self, column):
        return sum(1 for p in self.pivots() if p < column)


def combination(rng, rank, earlier, limit):
    """Gaussian-integer coefficients on the first earlier independent columns, moduli summing
    to at most limit."""
    coeffs = np.zeros(rank, dtype=complex)
    while True:
        coeffs[:] = 0
        terms = int(rng.integers(1, min(earlier, 4) + 1))
        for j in rng.choice(earlier, terms):
            coeffs[j] += rng.choice(UNITS if rng.random() < 0.7 else WIDE)
        total = np.abs(coeffs).sum()
        if 0 < total <= limit:
            return coeffs


def entries(kind, shape, rng):
    rows, cols = shape
    if kind == "gauss":
        return rng.standard_normal(shape) + 1j * rng.standard_normal(shape)
    if kind == "phase":
        return np.exp(2j * np.pi * rng.random(shape))
    if kind == "flat":
        out = np.exp(2j * np.pi * rng.random(shape))
        out[:, 0] = 1
        return out
    if kind == "steer":
        sines = rng.uniform(-1, 1, cols)
        return np.exp(1j * np.pi * np.outer(np.arange(rows), sines))
    return rng.choice(UNITS * (1 + 1j), shape)


def random_candidate(num_ch, num_basis, rng, limit):
    magnitude = 1.0 if rng.random() < 0.6 else float(2.0 ** -rng.uniform(0, 12))
    phase = rng.choice([np.pi / 4, rng.uniform(0, 2 * np.pi)])
    entry_kind = rng.choice(ENTRY_KINDS)
    if rng.random() < 0.7:
        # column 0 is independent, every dependent column uses independent ones before it
        rank = int(rng.integers(1, min(num_ch, num_basis - 1) + 1))
        pivots = np.arange(rank)
        if rng.random() < 0.5:
            pivots = np.sort(np.append(0, rng.choice(np.arange(1, num_basis), rank - 1,
                                                      replace=False)))
        coeffs = np.zeros((rank, num_basis), dtype=complex)
        for column in range(num_basis):
            if column in pivots:
                coeffs[list(pivots).index(column), column] = 1
            else:
                earlier = int(np.searchsorted(pivots, column))
                coeffs[:, column] = combination(rng, rank, earlier, limit)
        return Candidate("column", entries(entry_kind, (num_ch, rank), rng), coeffs, magnitude,
                         phase)
    rank = int(rng.integers(1, min(num_ch, num_basis)))
    coeffs = np.zeros((num_ch, rank), dtype=complex)
    coeffs[np.arange(rank), np.arange(rank)] = 1
    for row in range(rank, num_ch):
        if rng.random() < 0.8:
            coeffs[row, rng.integers(rank)] = rng.choice(UNITS)
    coeffs = coeffs[rng.permutation(num_ch)]
    return Candidate("row", entries(entry_kind, (num_basis, rank), rng).T, coeffs, magnitude,
                     phase)


def score(candidates, num_ch, num_basis, limit):
    """Largest r_kk of a dependent column within the coefficient limit, -1 where there is none."""
    bases = [c.basis() for c in candidates]
    keep = [i for i, b in enumerate(bases) if b is not None]
    result = np.full(len(candidates), -1, dtype=np.int64)
    if not keep:
        return result, bases
    stack = np.stack([bases[i] for i in keep]).reshape(len(keep), num_ch, num_basis)
    rdiag = batch_rdiag(stack)
    for row, index in enumerate(keep):
        result[index] = residue(stack[row], rdiag[row], limit)[0]
    return result, bases


def residue(basis, rdiag, limit):
    """Largest r_kk of a dependent column within the coefficient limit, and its column."""
    worst = (-1, -1)
    for column, (dependent, total) in enumerate(qr_model.dependencies(basis)):
        if dependent and total <= limit + 1e-9 and rdiag[column] > worst[0]:
            worst = (int(rdiag[column]), column)
    return worst


def search_shape(num_ch, num_basis, rng, args):
    pool = [random_candidate(num_ch, num_basis, rng, args.limit) for _ in range(args.starts)]
    values, bases = score(pool, num_ch, num_basis, args.limit)
    evaluated = len(pool)
    order = np.argsort(-values)[:args.elites]
    best = [(int(values[i]), pool[i], bases[i]) for i in order]
    for _ in range(args.generations):
        children = [best[int(rng.integers(len(best)))][1].mutate(rng, args.limit)
                    for _ in range(args.brood)]
        values, bases = score(children, num_ch, num_basis, args.limit)
        evaluated += len(children)
        best += [(int(values[i]), children[i], bases[i]) for i in range(len(children))]
        best.sort(key=lambda item: -item[0])
        best = best[:args.elites]
    return best[0], evaluated


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--min-ch", type=int, default=2, help="smallest N searched")
    parser.add_argument("--max-ch", type=int, default=16, help="largest N searched")
    parser.add_argument("--max-basis", type=int, default=8, help="largest Kb searched")
    parser.add_argument("--starts", type=int, default=512, help="random bases per shape")
    parser.add_argument("--generations", type=int, default=20)
    parser.add_argument("--brood", type=int, default=256, help="mutants per generation")
    parser.add_argument("--elites", type=int, default=8)
    parser.add_argument("--check", type=int, default=64,
                        help="random bases per shape also run through qr_model.array_qr")
    parser.add_argument("--limit", type=float, default=2.0,
                        help="largest sum of coefficient moduli of a dependent column")
    parser.add_argument("--out", help="file for the worst basis, one channel a line")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    worst = None
    total = 0
    for num_ch in range(args.min_ch, args.max_ch + 1):
        for num_basis in range(2, min(num_ch, args.max_basis) + 1):
            # the batch emulation must agree with the array's model before it is trusted
            sample = [random_candidate(num_ch, num_basis, rng, args.limit)
                      for _ in range(args.check)]
            values, bases = score(sample, num_ch, num_basis, args.limit)
            for value, basis in zip(values, bases):
                if basis is None:
                    continue
                reference, _, _ = qr_model.array_qr(basis, qr_model.RANK_FLOOR)
                stack = basis.reshape(1, num_ch, num_basis)
                if not np.array_equal(batch_rdiag(stack)[0], reference):
                    raise SystemExit(f"hd_floor_search: batch emulation differs from the model "
                                     f"at N = {num_ch}, Kb = {num_basis}")

            (value, candidate, basis), evaluated = search_shape(num_ch, num_basis, rng, args)
            total += evaluated + len(sample)
            reference, _, _ = qr_model.array_qr(basis, qr_model.RANK_FLOOR)
            confirmed, column = residue(basis, reference, args.limit)
            if confirmed != value:
                raise SystemExit(f"hd_floor_search: model gives {confirmed}, search {value}")
            print(f"N {num_ch:2d} Kb {num_basis} worst r_kk {value:3d} in column {column}, "
                  f"coefficient sum {qr_model.dependencies(basis)[column][1]:.2f}, "
                  f"{candidate.kind} candidate, magnitude {candidate.magnitude:.3f}, "
                  f"{evaluated} bases", flush=True)
            if worst is None or value > worst[0]:
                worst = (value, num_ch, num_basis, column, basis)

    value, num_ch, num_basis, column, basis = worst
    print(f"hd_floor_search: {total} bases searched, largest residue {value} at N = {num_ch}, "
          f"Kb = {num_basis}, column {column}")
    if args.out:
        with open(args.out, "w", encoding="ascii") as handle:
            for row in basis:
                handle.write(" ".join(f"{int(v.real)} {int(v.imag)}" for v in row) + "\n")


if __name__ == "__main__":
    main()
