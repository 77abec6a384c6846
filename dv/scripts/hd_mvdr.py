#!/usr/bin/env python3
"""MVDR weights: floating-point model, bit-level emulation of the chain and its error budget."""

import argparse
import multiprocessing
import os
import sys

import numpy as np
import scipy.linalg

import hd_fixed
import hd_model
import hd_scene

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit", "qr"))
import qr_model  # noqa: E402

QR_W = 27
QR_MAX = (1 << (QR_W - 1)) - 1
MATRIX_MSB = hd_model.BASIS_MSB
LOAD_FRAC_W = 16
SAMPLE_W = 16

# hd_mvdr words
WIDTHS = {
    "y_drop": 8,
    "acc": 40,
    "headroom": 6,
    "mant": 18,
    "exp": 10,
    "recip": 18,
    "d_mant": 18,
    "c_mant": 18,
}

OUT_EXP_MIN = -128
OUT_EXP_MAX = 127
OUT_MAX = 32767

STATUS_OK = 1
STATUS_SINGULAR = 2


def bitlen(value):
    return int(abs(int(value))).bit_length()


def floor_shift(value, amount):
    """value * 2^-amount rounded down, a left shift for a negative amount."""
    value = int(value)
    return value >> amount if amount >= 0 else value << -amount


def round_shift(value, amount):
    """value * 2^-amount rounded to nearest, a half upward."""
    if amount <= 0:
        return int(value) << -amount
    return ((int(value) >> (amount - 1)) + 1) >> 1


# MVDR matrix of hd_cov

def mvdr_matrix(cov, fb_en, load_frac):
    """Twice R_l from the exact covariance, scaled to the QR word as hd_cov writes it.

    cov is the N x N Hermitian accumulator content (integers). Returns the matrix and its shift.
    """
    num_ch = cov.shape[0]
    acc = [[complex(cov[i, k]) for k in range(num_ch)] for i in range(num_ch)]
    total = np.zeros((num_ch, num_ch), dtype=object)
    for i in range(num_ch):
        for k in range(num_ch):
            if fb_en:
                mirror = acc[num_ch - 1 - i][num_ch - 1 - k].conjugate()
            else:
                mirror = acc[i][k]
            total[i, k] = (int(acc[i][k].real) + int(mirror.real),
                           int(acc[i][k].imag) + int(mirror.imag))

    # loading from the trace of R_fb, which is the trace of the accumulators
    trace = sum(int(acc[i][i].real) for i in range(num_ch))
    load = (trace * int(load_frac)) >> LOAD_FRAC_W
    for i in range(num_ch):
        total[i, i] = (total[i, i][0] + 2 * load, total[i, i][1])

    top = max(total[i, i][0] for i in range(num_ch))
    shift = MATRIX_MSB - (bitlen(top) - 1) if top > 0 else 0
    out = np.zeros((num_ch, num_ch), dtype=complex)
    for i in range(num_ch):
        for k in range(num_ch):
            re, im = (max(-QR_MAX, min(QR_MAX, round_shift(part, -shift))) for part in total[i, k])
            out[i, k] = complex(re, im)
    return out, shift


# hd_mvdr

def reciprocal(value, bits):
    """Restoring division of 2^(n-1) by the value normalized to n bits, n its bit length.

    Returns the quotient q and its exponent e, 1 / value ~ q * 2^e, q in [2^(bits-1), 2^bits).
    A power of two, and zero, saturate the quotient to all ones.
    """
    length = bitlen(value)
    if value <= 0 or value == 1 << (length - 1):
        quotient = (1 << bits) - 1
    else:
        quotient = (1 << (bits + length - 1)) // int(value)
    return quotient, -(bits + length - 1)


def normalize(re, im, bits, exponent):
    """Floating-point value with the largest part's leading one at bit bits - 2, truncated."""
    length = max(bitlen(re), bitlen(im))
    if length == 0:
        return 0, 0, None
    amount = length - (bits - 1)
    return floor_shift(re, amount), floor_shift(im, amount), exponent + amount


class Float:
    """Complex mantissa pair and exponent, value (re + j im) * 2^exp."""

    def __init__(self, re, im, exp):
        self.re, self.im, self.exp = re, im, exp


def exp_limits(widths):
    half = 1 << (widths["exp"] - 1)
    return -half, half - 1


def to_float(re, im, exp, widths):
    """z in its floating-point format: flushed to zero below the exponent range, saturated above."""
    low, high = exp_limits(widths)
    bits = widths["mant"]
    re, im, exp = normalize(re, im, bits, exp)
    if exp is None or exp < low:
        return Float(0, 0, low)
    if exp > high:
        top = (1 << (bits - 1)) - 1
        return Float(int(np.sign(re)) * top, int(np.sign(im)) * top, high)
    return Float(re, im, exp)


def frame_sum(terms, widths):
    """Sum of the addends (value, exponent, bound) on one accumulator frame.

    Every addend satisfies |value| < 2^bound. The frame's LSB lies acc - headroom bits below the
    largest exponent + bound, and every addend is truncated to it on its own.
    """
    top = max(exp + bound for _, exp, bound in terms)
    lsb = top + widths["headroom"] - widths["acc"]
    total = sum(floor_shift(value, lsb - exp) for value, exp, _ in terms)
    assert -(1 << (widths["acc"] - 1)) <= total < 1 << (widths["acc"] - 1)
    return total, lsb


def product_terms(first, second, exp, bound, conjugate=False):
    """The four real products of first * second (or conj(first) * second) as addends."""
    (ar, ai), (br, bi) = first, second
    if conjugate:
        ai = -ai
    return ([(ar * br, exp, bound), (-ai * bi, exp, bound)],
            [(ar * bi, exp, bound), (ai * br, exp, bound)])


def back_substitution(u, recips, y, widths):
    n = len(y)
    mant = widths["mant"]
    low, _ = exp_limits(widths)
    bound = QR_W - 1 + mant - 1
    z = [None] * n
    for k in range(n - 1, -1, -1):
        top = max(bitlen(y[k][0]), bitlen(y[k][1]))
        terms_re = [(y[k][0], 0, top)]
        terms_im = [(y[k][1], 0, top)]
        for j in range(k + 1, n):
            ur, ui = u[k][j]
            more_re, more_im = product_terms((-ur, -ui), (z[j].re, z[j].im), z[j].exp, bound)
            terms_re += more_re
            terms_im += more_im
        s_re, lsb = frame_sum(terms_re, widths)
        s_im, _ = frame_sum(terms_im, widths)
        sm_re, sm_im, s_exp = normalize(s_re, s_im, mant, lsb)
        if s_exp is None:
            z[k] = Float(0, 0, low)
            continue
        quotient, r_exp = recips[k]
        z[k] = to_float(sm_re * quotient, sm_im * quotient, s_exp + r_exp, widths)
    return z


def weights_fixed(u, qh, codewords, num_ch, rank_floor, widths=WIDTHS):
    """hd_mvdr on one factor. Returns the status and, per codeword, E and N complex weights."""
    n = num_ch
    diag = [int(u[k, k].real) for k in range(n)]
    if any(value < rank_floor for value in diag):
        return STATUS_SINGULAR, []
    recips = [reciprocal(value, widths["recip"]) for value in diag]
    u_int = [[(int(u[k, j].real), int(u[k, j].imag)) for j in range(n)] for k in range(n)]
    q_int = [[(int(qh[k, j].real), int(qh[k, j].imag)) for j in range(n)] for k in range(n)]
    mant = widths["mant"]
    drop = widths["y_drop"]
    results = []
    for word in codewords:
        a = [(int(word[j].real), int(word[j].imag)) for j in range(n)]

        # y = Q^H a, every product truncated
        y = []
        for k in range(n):
            re = im = 0
            for j in range(n):
                (qr_, qi), (ar, ai) = q_int[k][j], a[j]
                re += (qr_ * ar >> drop) - (qi * ai >> drop)
                im += (qr_ * ai >> drop) + (qi * ar >> drop)
            y.append((re, im))

        z = back_substitution(u_int, recips, y, widths)

        # d = a^H z
        terms_re, terms_im = [], []
        for j in range(n):
            more_re, more_im = product_terms(a[j], (z[j].re, z[j].im), z[j].exp,
                                             SAMPLE_W - 1 + mant, conjugate=True)
            terms_re += more_re
            terms_im += more_im
        d_re, lsb = frame_sum(terms_re, widths)
        d_im, _ = frame_sum(terms_im, widths)
        dm_re, dm_im, d_exp = normalize(d_re, d_im, widths["d_mant"], lsb)
        if d_exp is None:
            results.append((OUT_EXP_MIN, [0j] * n))
            continue

        # c = conj(d) / |d|^2
        quotient, m_exp = reciprocal(dm_re * dm_re + dm_im * dm_im, widths["recip"])
        cm_re, cm_im, c_exp = normalize(dm_re * quotient, -dm_im * quotient, widths["c_mant"],
                                        m_exp - d_exp)

        # w = z c, exact
        w = [(zj.re * cm_re - zj.im * cm_im, zj.re * cm_im + zj.im * cm_re, zj.exp + c_exp)
             for zj in z]
        results.append(quantize(w))
    return STATUS_OK, results


def quantize(w):
    """One exponent E for the vector, the smallest with every rounded part within 32767."""
    top = max((max(bitlen(re), bitlen(im)) + exp for re, im, exp in w if re or im), default=None)
    if top is None:
        return OUT_EXP_MIN, [0j] * len(w)
    exponent = max(OUT_EXP_MIN, min(OUT_EXP_MAX, top - 16))
    while True:
        parts = [(round_shift(re, exponent - exp), round_shift(im, exponent - exp))
                 for re, im, exp in w]
        if exponent == OUT_EXP_MAX or all(abs(p) <= OUT_MAX for pair in parts for p in pair):
            break
        exponent += 1
    parts = [(max(-OUT_MAX, min(OUT_MAX, re)), max(-OUT_MAX, min(OUT_MAX, im)))
             for re, im in parts]
    return exponent, [complex(re, im) for re, im in parts]


# floating-point model

def weights_float(cov, fb_en, load_frac, codewords):
    """w = R_l^-1 a / (a^H R_l^-1 a) through scipy's QR and a triangular solve."""
    num_ch = cov.shape[0]
    r_fb = (cov + np.conj(cov[::-1, ::-1])) / 2 if fb_en else cov.copy()
    load = np.trace(r_fb).real * load_frac / 2.0 ** LOAD_FRAC_W
    q, r = scipy.linalg.qr(r_fb + load * np.eye(num_ch))
    out = []
    for word in codewords:
        a = np.asarray(word[:num_ch], dtype=complex)
        z = scipy.linalg.solve_triangular(r, q.conj().T @ a)
        out.append(z / np.vdot(a, z))
    return out


# the chain

def job_covariance(samples, job):
    """hd_cov's accumulators for the conditioned samples, unity calibration."""
    return hd_model.covariance(hd_fixed.condition(samples), job["num_ch"], job["num_sub"])


def peak_indices(scene, codebook, rank_floor):
    result = hd_fixed.run([scene], codebook, hd_fixed.DESIGN, rank_floor)[0]
    return [index for index, _, _ in result["peaks"]]


def chain(samples, job, load_frac, codewords, procs, rank_floor):
    """Weights of one job as the engine forms them, with the factor for the budget."""
    matrix, _ = mvdr_matrix(job_covariance(samples, job), job["fb_en"], load_frac)
    u, qh = qr_model.mvdr_pass(matrix, rank_floor, procs)
    status, weights = weights_fixed(u, qh, codewords, job["num_ch"], rank_floor)
    return status, weights, matrix, u, qh


def build_of(name):
    build = hd_scene.BUILDS[name]
    return build, hd_scene.job_fields(build, "random")


# error budget

STAGES = ["R_l word", "QR words", "hd_mvdr", "hd_mvdr alone"]


def normalized(z, a):
    return z / np.vdot(a, z)


def budget_scene(task):
    """Relative errors of every vector of one scene, by stage, and the distortionless errors."""
    name, samples, load_frac = task
    build, job = build_of(name)
    codebook = hd_scene.make_codebook(build)
    num_ch = job["num_ch"]
    indices = peak_indices({"job": job, "samples": samples}, codebook, hd_model.RANK_FLOOR)
    words = [codebook[index, :num_ch] for index in indices]
    if not words:
        return None
    status, weights, matrix, u, qh = chain(samples, job, load_frac, words, build["kbmax"],
                                           hd_model.RANK_FLOOR)
    model = weights_float(hd_model.covariance(samples, num_ch, job["num_sub"]), job["fb_en"],
                          load_frac, words)
    if status != STATUS_OK:
        return {"singular": len(words)}
    rows = []
    for (exponent, parts), a, reference in zip(weights, words, model):
        stage_matrix = normalized(np.linalg.solve(matrix, a), a)
        stage_qr = normalized(scipy.linalg.solve_triangular(u, qh @ a), a)
        final = np.array(parts) * 2.0 ** exponent
        norm = np.linalg.norm(reference)
        rows.append([np.linalg.norm(stage_matrix - reference) / norm,
                     np.linalg.norm(stage_qr - reference) / norm,
                     np.linalg.norm(final - reference) / norm,
                     np.linalg.norm(final - stage_qr) / np.linalg.norm(stage_qr),
                     abs(np.vdot(final, a) - 1)])
    return {"rows": rows}


def budget(name, count, seed, jobs):
    build, job = build_of(name)
    rng = np.random.default_rng(seed)
    load_rng = np.random.default_rng(seed + 1000)
    scenes = [hd_scene.random_samples(rng, build, job["num_virt"], job["num_snap"]).astype(complex)
              for _ in range(count)]
    # load_frac log-uniform over 1 to 4096, rounded to the 16-bit field
    loads = [int(round(2.0 ** load_rng.uniform(0, 12))) for _ in range(count)]
    for label, tasks in (("load_frac 1 to 4096", [(name, s, lf) for s, lf in zip(scenes, loads)]),
                         ("load_frac 0", [(name, s, 0) for s in scenes])):
        if jobs > 1:
            with multiprocessing.Pool(jobs) as pool:
                results = pool.map(budget_scene, tasks, chunksize=8)
        else:
            results = [budget_scene(task) for task in tasks]
        rows = np.array([row for r in results if r and "rows" in r for row in r["rows"]])
        singular = sum(r["singular"] for r in results if r and "singular" in r)
        peakless = sum(1 for r in results if r is None)
        print(f"{name}, {label}: {count} scenes, {len(rows)} vectors, {peakless} scenes without "
              f"peaks, {singular} vectors singular")
        if not len(rows):
            continue
        for column, stage in enumerate(STAGES):
            error = rows[:, column]
            print(f"  {stage:14s} relative error rms {np.sqrt(np.mean(error ** 2)):.2e}, "
                  f"99th percentile {np.percentile(error, 99):.2e}, max {error.max():.2e}")
        within = np.mean(rows[:, 2] <= 0.01)
        print(f"  within 1% of the model: {100 * within:.2f}% of vectors, "
              f"worst abs(w^H a - 1) {rows[:, 4].max():.2e}")


# files for the testbenches

def pairs(values):
    return " ".join(f"{int(v.real)} {int(v.imag)}" for v in values)


def write_expect(path, scenes_path, loads, rank_floor):
    """Expected weights of every job of a scene file, in the engine's arithmetic."""
    name, codebook, scenes = hd_fixed.read_scenes(scenes_path)
    procs = hd_scene.BUILDS[name]["kbmax"]
    counts = {STATUS_OK: 0, STATUS_SINGULAR: 0}
    with open(path, "w", encoding="ascii") as out:
        for number, scene in enumerate(scenes):
            job = scene["job"]
            load_frac = loads[number % len(loads)]
            indices = peak_indices(scene, codebook, rank_floor)
            if not indices:
                out.write(f"weights {job['index']} {load_frac} 0 0\n")
                continue
            words = [codebook[index, :job["num_ch"]] for index in indices]
            status, weights, _, _, _ = chain(scene["samples"], job, load_frac, words, procs,
                                             rank_floor)
            counts[status] += 1
            out.write(f"weights {job['index']} {load_frac} {status} {len(indices)}\n")
            for angle, (exponent, parts) in enumerate(weights):
                out.write(f"angle {angle} {exponent} {pairs(parts)}\n")
    print(f"hd_mvdr: weights of {len(scenes)} jobs written to {path}, {counts[STATUS_OK]} ok, "
          f"{counts[STATUS_SINGULAR]} singular")


def vector_cases(name, count, rng):
    """Factors of random scenes at every size, and the corner cases, for the hd_mvdr unit test."""
    build, job = build_of(name)
    nmax = build["nmax"]
    cases = []
    for number in range(count):
        num_ch = nmax if number % 3 else int(rng.integers(1, nmax + 1))
        load_frac = 0 if number % 5 == 4 else int(round(2.0 ** rng.uniform(0, 12)))
        fields = dict(job, num_ch=num_ch, num_virt=num_ch, fb_en=int(rng.integers(2)))
        samples = hd_scene.random_samples(rng, build, num_ch, fields["num_snap"]).astype(complex)
        tag = f"random_{number}_n{num_ch}"
        cases.append((tag, samples, fields, load_frac, hd_model.RANK_FLOOR))

    # all zero, singular at the floor and defined without it, and a dead channel
    zero = np.zeros((job["num_snap"], nmax), dtype=complex)
    cases.append(("zero", zero, job, 0x100, hd_model.RANK_FLOOR))
    cases.append(("zero_no_floor", zero, job, 0x100, 0))
    dead = hd_scene.random_samples(rng, build, nmax, job["num_snap"]).astype(complex)
    dead[:, 1] = 0
    cases.append(("dead_channel", dead, dict(job, fb_en=0), 0, hd_model.RANK_FLOOR))
    cases.append(("dead_channel_loaded", dead, dict(job, fb_en=0), 0x10, hd_model.RANK_FLOOR))
    full = np.full((job["num_snap"], nmax), 32767 - 32767j)
    cases.append(("full_scale_loaded", full, job, 0xFFFF, hd_model.RANK_FLOOR))
    return cases


def write_vectors(path, name, count, seed):
    build, _ = build_of(name)
    rng = np.random.default_rng(seed)
    codebook = hd_scene.make_codebook(build)
    blocks = []
    for tag, samples, job, load_frac, rank_floor in vector_cases(name, count, rng):
        num_ch = job["num_ch"]
        angles = int(rng.integers(1, build["kmax"] + 1))
        indices = [int(i) for i in rng.integers(0, build["codewords"], angles)]
        words = [codebook[index, :num_ch] for index in indices]
        status, weights, _, u, qh = chain(samples, job, load_frac, words, build["kbmax"],
                                          rank_floor)
        lines = [f"case {tag} {num_ch} {rank_floor} {angles} {status}"]
        lines += [f"u {k} {pairs(u[k, k:])}" for k in range(num_ch)]
        lines += [f"q {k} {pairs(qh[k])}" for k in range(num_ch)]
        lines += [f"a {p} {index} {pairs(words[p])}" for p, index in enumerate(indices)]
        lines += [f"w {p} {exponent} {pairs(parts)}" for p, (exponent, parts) in enumerate(weights)]
        blocks.append("\n".join(lines + ["end"]))
    with open(path, "w", encoding="ascii") as out:
        out.write("\n".join(blocks) + "\n")
    print(f"hd_mvdr: {len(blocks)} cases for the {name} build written to {path}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("budget", help="error budget against the floating-point model")
    command.add_argument("--build", choices=sorted(hd_scene.BUILDS), default="large")
    command.add_argument("--scenes", type=int, default=2000)
    command.add_argument("--seed", type=int, default=1)
    command.add_argument("--jobs", type=int, default=1, help="worker processes")

    command = commands.add_parser("expect", help="expected weights of a scene file")
    command.add_argument("--scenes", required=True)
    command.add_argument("--load-frac", default="0x100",
                         help="load_frac of the jobs, a comma list taken in turn")
    command.add_argument("--rank-floor", type=lambda v: int(v, 0), default=hd_model.RANK_FLOOR)
    command.add_argument("--out", required=True)

    command = commands.add_parser("vectors", help="cases of the hd_mvdr unit test")
    command.add_argument("--build", choices=sorted(hd_scene.BUILDS), default="large")
    command.add_argument("--cases", type=int, default=40)
    command.add_argument("--seed", type=int, default=1)
    command.add_argument("--out", required=True)

    args = parser.parse_args()
    if args.command == "budget":
        budget(args.build, args.scenes, args.seed, args.jobs)
    elif args.command == "expect":
        loads = [int(v, 0) for v in args.load_frac.split(",")]
        write_expect(args.out, args.scenes, loads, args.rank_floor)
    else:
        write_vectors(args.out, args.build, args.cases, args.seed)


if __name__ == "__main__":
    main()
