#!/usr/bin/env python3
"""Cases and expected weights for the hd_mvdr unit testbench, from the bit-exact emulation."""

import argparse
import os
import sys

import numpy as np

sys.path.append(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))

import hd_mvdr  # noqa: E402
import hd_scene  # noqa: E402

BUILDS = {
    "large": {"num_ch": 16, "angles": 4, "banks": 4, "words": 2},
    "small": {"num_ch": 8, "angles": 3, "banks": 2, "words": 2},
}

QR_W = 27
IDENTITY = 1 << (QR_W - 3)
MATRIX_MSB = 22
RANK_FLOOR = 0x14
SEQ_MOD = 16
FAULT_SNAP_CRC = 0x21
FAULT_ECC_UNCORR = 0x42
STATUS_OK = 1
STATUS_SINGULAR = 2
ENTRY_NONE = 0
ENTRY_FULL = 1
ENTRY_EMPTY = 2


def loaded_covariance(num_ch, rng):
    """Covariance of a few sources in noise with diagonal loading, scaled to the matrix bit."""
    sources = int(rng.integers(1, 5))
    snapshots = 32
    sines = rng.uniform(-0.9, 0.9, sources)
    steer = np.exp(1j * np.pi * np.outer(np.arange(num_ch), sines))
    power = 10.0 ** (rng.uniform(0.0, 30.0, sources) / 10.0)
    signal = (rng.standard_normal((sources, snapshots))
              + 1j * rng.standard_normal((sources, snapshots))) * np.sqrt(power / 2)[:, None]
    noise = (rng.standard_normal((num_ch, snapshots))
             + 1j * rng.standard_normal((num_ch, snapshots))) * np.sqrt(0.5)
    data = steer @ signal + noise
    cov = data @ data.conj().T / snapshots
    load = np.trace(cov).real * 2.0 ** rng.uniform(-16.0, -4.0)
    cov = cov + load * np.eye(num_ch)
    top = np.abs(np.diag(cov)).max()
    cov = cov * (2.0 ** MATRIX_MSB * rng.uniform(1.0, 2.0) / top)
    return np.round(cov.real) + 1j * np.round(cov.imag)


def factor(matrix):
    """U and Q^H of [R | I] as integer words, U with a real non-negative diagonal."""
    q, u = np.linalg.qr(matrix)
    phase = np.ones(len(u), dtype=complex)
    for k in range(len(u)):
        if abs(u[k, k]) > 0:
            phase[k] = np.conj(u[k, k]) / abs(u[k, k])
    u = phase[:, None] * u
    qh = phase[:, None] * q.conj().T * IDENTITY
    limit = (1 << (QR_W - 1)) - 1

    def words(values):
        re = np.clip(np.round(values.real), -limit, limit).astype(np.int64)
        im = np.clip(np.round(values.imag), -limit, limit).astype(np.int64)
        return re + 1j * im

    u = np.triu(words(u))
    for k in range(len(u)):
        u[k, k] = abs(u[k, k].real)
    return u, words(qh)


def read_vectors(path, build, codebook, rng):
    """Cases of the emulation's vector command: factors of the whole chain and their weights."""
    banks = BUILDS[build]["banks"]
    nmax = BUILDS[build]["num_ch"]
    cases = []
    with open(path, encoding="ascii") as handle:
        blocks = handle.read().split("end\n")
    for block in blocks:
        rows = [line.split() for line in block.splitlines() if line.strip()]
        if not rows:
            continue
        _, tag, num_ch, floor, count, status = rows[0]
        num_ch, floor, count, status = int(num_ch), int(floor), int(count), int(status)
        u = np.zeros((num_ch, num_ch), dtype=complex)
        qh = np.zeros((num_ch, num_ch), dtype=complex)
        indices, exponents, values = [], [], []
        for row in rows[1:]:
            start = 2 if row[0] in ("u", "q") else 3
            numbers = [int(v) for v in row[start:]]
            pairs = [complex(numbers[i], numbers[i + 1]) for i in range(0, len(numbers), 2)]
            k = int(row[1])
            if row[0] == "u":
                u[k, k:] = pairs
            elif row[0] == "q":
                qh[k, :] = pairs
            elif row[0] == "a":
                indices.append(int(row[2]))
                if list(codebook[int(row[2])][:num_ch]) != pairs:
                    raise SystemExit(f"mvdr_cases: codeword {row[2]} of {tag} differs from the bank")
            elif row[0] == "w":
                exponents.append(int(row[2]))
                values.append(pairs)
        case = Case(f"chain_{tag}", num_ch=num_ch, count=count, floor=floor, u=u, qh=qh,
                    indices=indices, bank=int(rng.integers(banks)),
                    bank_held=int(rng.integers(4) != 0))
        case.status = status
        case.exponents = exponents
        case.values = values
        case.known = True
        cases.append(case)
    if not cases or max(case.num_ch for case in cases) != nmax:
        raise SystemExit(f"mvdr_cases: no vector cases of the largest N in {path}")
    return cases


def redo_cases(build, rng, wanted=2, tries=400000):
    """Small factors whose weights need the exponent one above the first guess, found by search.

    A part that rounds up to 32768 at the first exponent is rare, so the search wraps the
    emulation's quantizer to see which vectors took the second exponent.
    """
    nmax = BUILDS[build]["num_ch"]
    kmax = BUILDS[build]["angles"]
    found = []
    quantize = hd_mvdr.quantize
    second = []

    def watched(w):
        top = max((max(hd_mvdr.bitlen(re), hd_mvdr.bitlen(im)) + exp
                   for re, im, exp in w if re or im), default=None)
        exponent, parts = quantize(w)
        second.append(top is not None and exponent > max(-128, min(127, top - 15)))
        return exponent, parts

    hd_mvdr.quantize = watched
    try:
        for _ in range(tries):
            n = 2
            u = np.triu(rng.integers(-2 ** 20, 2 ** 20, (n, n))
                        + 1j * rng.integers(-2 ** 20, 2 ** 20, (n, n)))
            for k in range(n):
                u[k, k] = rng.integers(2 ** 10, 2 ** 24)
            qh = (rng.integers(-2 ** 24, 2 ** 24, (n, n))
                  + 1j * rng.integers(-2 ** 24, 2 ** 24, (n, n)))
            word = np.zeros(nmax, dtype=complex)
            word[:n] = rng.integers(-32767, 32768, n) + 1j * rng.integers(-32767, 32768, n)
            second.clear()
            hd_mvdr.weights_fixed(u, qh, [word[:n]], n, RANK_FLOOR)
            if any(second):
                case = Case(f"redo_{len(found)}", num_ch=n, count=1, u=u, qh=qh, indices=[0],
                            bank=0, bank_held=1)
                case.words = [word] * kmax
                found.append(case)
                if len(found) == wanted:
                    return found
    finally:
        hd_mvdr.quantize = quantize
    raise SystemExit(f"mvdr_cases: no factor needing the second exponent in {tries} tries")


class Case:
    def __init__(self, name, **fields):
        self.name = name
        self.weights = fields.get("weights", 1)
        self.fault = fields.get("fault", 0)
        self.bank = fields.get("bank", 0)
        self.bank_held = fields.get("bank_held", 1)
        self.num_ch = fields["num_ch"]
        self.count = fields.get("count", 0)
        self.floor = fields.get("floor", RANK_FLOOR)
        self.entry = fields.get("entry", ENTRY_FULL if self.weights else ENTRY_NONE)
        self.uncorr_at = fields.get("uncorr_at", -1)
        self.timed = fields.get("timed", 0)
        self.u = fields.get("u")
        self.qh = fields.get("qh")
        self.indices = fields.get("indices", [])
        self.wseq = 0
        self.status = 0
        self.exponents = []
        self.values = []
        self.known = False
        self.words = None


def make_cases(build, rng):
    cfg = BUILDS[build]
    nmax = cfg["num_ch"]
    kmax = cfg["angles"]
    banks = cfg["banks"]
    codewords = hd_scene.BUILDS[build]["codewords"]

    def full(name, num_ch=nmax, count=None, **fields):
        if count is None:
            count = int(rng.integers(1, kmax + 1))
        u, qh = factor(loaded_covariance(num_ch, rng))
        indices = [int(i) for i in rng.choice(codewords, count, replace=False)]
        return Case(name, num_ch=num_ch, count=count, u=u, qh=qh, indices=indices,
                    bank=int(rng.integers(banks)), bank_held=int(rng.integers(4) != 0), **fields)

    def plain(name):
        return Case(name, weights=0, num_ch=nmax, count=int(rng.integers(0, kmax + 1)),
                    indices=[int(i) for i in rng.choice(codewords, kmax, replace=False)],
                    bank=int(rng.integers(banks)), bank_held=int(rng.integers(2)))

    cases = []
    for index in range(6):
        cases.append(full(f"random_{index}", count=(index % kmax) + 1))
        if index % 2:
            cases.append(plain(f"plain_{index}"))
    for num_ch in sorted({2, nmax // 2 - 1, nmax // 2 + 1, nmax - 1}):
        cases.append(full(f"small_n{num_ch}", num_ch=num_ch))

    # singular: one u_kk below the floor, and one exactly at it
    below = full("singular", count=kmax)
    below.u[nmax - 3, nmax - 3] = RANK_FLOOR - 1
    cases.append(below)
    at_floor = full("at_floor", count=kmax)
    at_floor.u[2, 2] = RANK_FLOOR
    cases.append(at_floor)
    zero_diag = full("zero_diag", count=1)
    zero_diag.u[0, 0] = 0
    cases.append(zero_diag)

    cases.append(full("no_peaks", count=0))
    cases.append(plain("plain_mid"))
    cases.append(full("poisoned_full", fault=FAULT_ECC_UNCORR))
    cases.append(Case("poisoned_empty", num_ch=nmax, fault=FAULT_SNAP_CRC, entry=ENTRY_EMPTY,
                      bank=1, bank_held=1))
    cases.append(Case("poisoned_empty_free", num_ch=nmax, fault=FAULT_SNAP_CRC,
                      entry=ENTRY_EMPTY, bank=0, bank_held=0))
    cases.append(full("after_poison"))

    # uncorrectable words at the first, a middle and the last word
    words = kmax * cfg["words"]
    for index, at in enumerate((0, words // 2, words - 1)):
        case = full(f"uncorr_{index}", count=kmax, uncorr_at=at)
        case.bank_held = 1
        cases.append(case)

    # back to back, full size, no delay anywhere, for the cycle count
    for index in range(6):
        cases.append(full(f"timed_{index}", count=kmax, timed=1))
    cases.append(plain("plain_timed"))

    # a longer random mix
    for index in range(24):
        pick = int(rng.integers(10))
        if pick < 5:
            cases.append(full(f"mix_{index}", num_ch=int(rng.integers(2, nmax + 1))))
        elif pick < 7:
            cases.append(plain(f"mix_plain_{index}"))
        elif pick == 7:
            cases.append(full(f"mix_poison_{index}", fault=FAULT_ECC_UNCORR))
        elif pick == 8:
            cases.append(Case(f"mix_empty_{index}", num_ch=nmax, fault=FAULT_SNAP_CRC,
                              entry=ENTRY_EMPTY, bank=int(rng.integers(banks)), bank_held=1))
        else:
            cases.append(full(f"mix_nopeak_{index}", count=0))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    cfg = BUILDS[args.build]
    nmax = cfg["num_ch"]
    kmax = cfg["angles"]
    rng = np.random.default_rng(args.seed)
    codebook = hd_scene.make_codebook(hd_scene.BUILDS[args.build])
    cases = make_cases(args.build, rng)

    # factors of the whole emulated chain, with the weights of its vector command
    vectors = os.path.join(os.path.dirname(os.path.abspath(args.out)), "vectors.txt")
    hd_mvdr.write_vectors(vectors, args.build, 24, args.seed)
    chain = read_vectors(vectors, args.build, codebook, rng)
    for index, case in enumerate(chain):
        cases.insert(int(rng.integers(len(cases) + 1)) if index % 4 else len(cases), case)
    for case in redo_cases(args.build, rng):
        cases.insert(int(rng.integers(len(cases) + 1)), case)

    lines = []
    wseq = 0
    for case in cases:
        if case.weights:
            case.wseq = wseq
            wseq = (wseq + 1) % SEQ_MOD
        cws = [codebook[i][:nmax] for i in case.indices[:case.count]]
        if case.words is not None:
            cws = case.words[:case.count]
        fetches = (case.weights and case.fault == 0 and case.count > 0
                   and case.entry == ENTRY_FULL)
        if fetches and not case.known:
            n = case.num_ch
            status, results = hd_mvdr.weights_fixed(
                case.u[:n, :n], case.qh[:n, :n], [cw[:n] for cw in cws], n, case.floor)
            case.status = status
            if status == STATUS_OK:
                case.exponents = [int(exponent) for exponent, _ in results]
                case.values = [parts for _, parts in results]
        lines.append(f"case {case.name} {case.weights} {case.wseq} {case.fault} {case.bank} "
                     f"{case.bank_held} {case.num_ch} {case.count} {case.floor} {case.entry} "
                     f"{case.uncorr_at} {case.timed} {case.status}")
        indices = list(case.indices[:case.count]) + [0] * (kmax - case.count)
        lines.append("p " + " ".join(str(i) for i in indices))
        for cw in cws:
            lines.append("c " + " ".join(f"{int(v.real)} {int(v.imag)}" for v in cw))
        if case.entry == ENTRY_FULL:
            n = case.num_ch
            lines.append("u " + " ".join(f"{int(case.u[k, j].real)} {int(case.u[k, j].imag)}"
                                         for k in range(n) for j in range(k, n)))
            lines.append("q " + " ".join(f"{int(case.qh[k, j].real)} {int(case.qh[k, j].imag)}"
                                         for k in range(n) for j in range(n)))
        if case.status == STATUS_OK:
            for k in range(case.count):
                parts = " ".join(f"{int(np.real(v))} {int(np.imag(v))}" for v in case.values[k])
                lines.append(f"w {case.exponents[k]} {parts}")
    lines.append("end")

    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")

    counts = {}
    for case in cases:
        counts[case.status] = counts.get(case.status, 0) + 1
    print(f"mvdr_cases: {len(cases)} cases for the {args.build} build, "
          f"{counts.get(STATUS_OK, 0)} with weights, {counts.get(STATUS_SINGULAR, 0)} singular")


if __name__ == "__main__":
    main()
