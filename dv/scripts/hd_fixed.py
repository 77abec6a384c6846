#!/usr/bin/env python3
"""Bit-level emulation of the estimator datapath, with each stage's precision as an option."""

import argparse
import struct
import zlib

import numpy as np
import scipy.linalg

import hd_model

# datapath as built, a stage set to None runs in floating point
DESIGN = {
    "cond": True,
    "basis": {"msb": hd_model.BASIS_MSB, "round": True},
    "qr": {"iters": 24, "frac": 5, "guard": 2, "round_steps": False, "word": 27,
           "phase_frac": 4, "gain_frac": 24, "gain_slice": 8, "keep": 6},
    "qh": {"width": 20},
    "match": {"frac_bits": 2, "extra": 0},
    "peak": {"quot_bits": 16, "round": True},
}

IDENTITY = 1 << 17
TOLERANCE = 1638


def read_scenes(path):
    """Scene file written by hd_scene.py: codebook, jobs, samples and the model's expectation."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    build = lines[0].split()[1]
    count, nmax = (int(v) for v in lines[1].split()[1:3])
    position = 2

    def words(total):
        nonlocal position
        values = []
        while len(values) < total:
            values += [int(w, 16) for w in lines[position].split()]
            position += 1
        raw = np.array(values, dtype=np.int64)
        re = ((raw & 0xFFFF) ^ 0x8000) - 0x8000
        im = (((raw >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
        return re + 1j * im

    codebook = words(count * nmax).reshape(count, nmax)
    scenes = []
    while position < len(lines) and lines[position].startswith("scene"):
        fields = [int(v) for v in lines[position].split()[1:12]]
        position += 1
        names = ["index", "num_ch", "num_basis", "num_angles", "num_sub", "num_snap", "num_virt",
                 "fb_en", "cw_count", "thr_frac", "bank"]
        job = dict(zip(names, fields))
        samples = words(job["num_snap"] * job["num_virt"]).reshape(job["num_snap"], job["num_virt"])
        expect = [int(v) for v in lines[position].split()[1:]]
        position += 1
        peaks = [(expect[5 + 3 * p], expect[6 + 3 * p], expect[7 + 3 * p])
                 for p in range(expect[3])]
        scenes.append({"job": job, "samples": samples, "rank": expect[1],
                       "qualifies": bool(expect[4]), "peaks": peaks})
    return build, codebook, scenes


def condition(samples):
    """Block exponent and normalization of hd_cond with unity calibration."""
    exponent = hd_model.block_exponent(samples)
    out = []
    for part in (samples.real, samples.imag):
        if exponent < 0:
            value = part * 2.0 ** -exponent
        elif exponent > 0:
            value = np.floor((part + 2.0 ** (exponent - 1)) / 2.0 ** exponent)
        else:
            value = part.copy()
        out.append(np.clip(value, -32767, 32767))
    return out[0] + 1j * out[1]


def basis(cov, num_basis, fb_en, option):
    """Twice the forward-backward basis, scaled so its largest part lands at bit msb."""
    if option is None:
        return hd_model.basis(cov, num_basis, fb_en)
    if option["round"] is None:
        scale = 2.0 ** (option["msb"] - hd_model.BASIS_MSB)
        return hd_model.basis(cov, num_basis, fb_en) * scale
    mirror = np.conj(cov[::-1, ::-1]) if fb_en else cov
    total = cov[:, :num_basis] + mirror[:, :num_basis]
    top = max(np.abs(total.real).max(), np.abs(total.imag).max())
    if top == 0:
        return total
    shift = option["msb"] - int(np.floor(np.log2(top)))
    if shift >= 0:
        return total * 2.0 ** shift
    parts = []
    for part in (total.real, total.imag):
        if option["round"]:
            parts.append(np.floor((np.floor(part / 2.0 ** (-shift - 1)) + 1) / 2))
        else:
            parts.append(np.floor(part / 2.0 ** -shift))
    return parts[0] + 1j * parts[1]


def _wrap(value, width):
    half = 1 << (width - 1)
    return ((value + half) & ((1 << width) - 1)) - half


def _shift(value, amount, nearest):
    if nearest and amount > 0:
        return (value + (1 << (amount - 1))) >> amount
    return value >> amount


class Cordic:
    """One pipeline of hd_qr_cordic, applied to a batch of elements sharing one control.

    Values go in and out in units of the word's LSB, with in_frac and out_frac bits below it.
    """

    def __init__(self, option, in_frac, out_frac):
        self.iters = option["iters"]
        self.frac = option["frac"]
        self.in_frac = in_frac
        self.out_frac = out_frac
        self.width = option["word"] + option["guard"] + option["frac"]
        self.nearest = option["round_steps"]
        self.sat = (1 << (option["word"] + out_frac - 1)) - 1
        gain = np.prod([np.sqrt(1 + 2.0 ** (-2 * i)) for i in range(self.iters)])
        self.gain_frac = option["gain_frac"]
        self.gain_inv = int(round(2 ** self.gain_frac / gain))
        self.slice = option["gain_slice"]
        self.keep = option["keep"]

    def vector(self, x, y):
        """Vectoring on (x, y), returns the control that rotates the rest of the row."""
        identity = (x == 0) & (y == 0)
        negate = ~identity & (x < 0)
        return identity, negate, self._run(x, y, identity, negate, None)

    def rotate(self, x, y, control):
        identity, negate, directions = control
        return self._run(x, y, identity[:, None], negate[:, None], directions)

    def _gain(self, value, identity):
        sum_frac = self.out_frac + self.keep
        drop = self.frac + self.gain_frac - sum_frac
        if self.slice:
            # every slice product is truncated on its own before the sum
            total = 0
            for start in range(0, self.gain_frac, self.slice):
                part = (self.gain_inv >> start) & ((1 << self.slice) - 1)
                total = total + ((value * part) >> (drop - start))
        else:
            total = (value * self.gain_inv) >> drop
        if sum_frac >= self.frac:
            unscaled = value << (sum_frac - self.frac)
        else:
            unscaled = value >> (self.frac - sum_frac)
        total = np.where(identity, unscaled, total)
        rounded = (total + (1 << (self.keep - 1))) >> self.keep
        return np.clip(rounded, -self.sat, self.sat) / 2.0 ** self.out_frac

    def _run(self, x, y, identity, negate, directions):
        # an input with more fraction bits than the CORDIC keeps is rounded to its resolution
        xs = np.round(np.where(negate, -x, x) * 2.0 ** self.frac).astype(np.int64)
        ys = np.round(np.where(negate, -y, y) * 2.0 ** self.frac).astype(np.int64)
        steps = []
        for i in range(self.iters):
            clockwise = (ys >= 0) if directions is None else directions[i][:, None]
            dx = _shift(ys, i, self.nearest)
            dy = _shift(xs, i, self.nearest)
            nx = np.where(clockwise, xs + dx, xs - dx)
            ny = np.where(clockwise, ys - dy, ys + dy)
            xs = _wrap(np.where(identity, xs, nx), self.width)
            ys = _wrap(np.where(identity, ys, ny), self.width)
            steps.append(clockwise)
        out = [self._gain(xs, identity), self._gain(ys, identity)]
        if directions is None:
            return steps, out
        return out


def qr_fixed(b, option):
    """Row-wise Givens QR of [B | I] as the CORDIC array does it, for a batch of bases.

    b is S x N x Kb. Returns Q^H (S x Kb x N, a unit row scaled to a quarter of the word) and r_kk.
    """
    count, num_ch, num_basis = b.shape
    width = num_basis + num_ch
    phase_cordic = Cordic(option, 0, option["phase_frac"])
    givens_cordic = Cordic(option, option["phase_frac"], 0)
    store_re = np.zeros((num_basis, count, width))
    store_im = np.zeros((num_basis, count, width))
    rdiag = np.zeros((count, num_basis))
    for row in range(num_ch):
        residual_re = np.zeros((count, width))
        residual_im = np.zeros((count, width))
        residual_re[:, :num_basis] = b[:, row, :].real
        residual_im[:, :num_basis] = b[:, row, :].imag
        residual_re[:, num_basis + row] = 1 << (option["word"] - 3)
        for k in range(num_basis):
            rest = slice(k + 1, width)

            # phase of the leading element
            identity, negate, (directions, (magnitude, _)) = phase_cordic.vector(
                residual_re[:, k], residual_im[:, k])
            phase = (identity, negate, directions)
            phase_re, phase_im = phase_cordic.rotate(
                residual_re[:, rest], residual_im[:, rest], phase)

            # real Givens rotation against r_kk
            old_rdiag = store_re[k][:, k] if row else np.zeros(count)
            givens_identity, givens_negate, (givens_directions, (r_kk, _)) = \
                givens_cordic.vector(old_rdiag, magnitude)
            old_re = store_re[k][:, rest] if row else np.zeros_like(phase_re)
            old_im = store_im[k][:, rest] if row else np.zeros_like(phase_im)
            control = (givens_identity, givens_negate, givens_directions)
            new_re, out_re = givens_cordic.rotate(old_re, phase_re, control)
            new_im, out_im = givens_cordic.rotate(old_im, phase_im, control)

            store_re[k][:, k] = r_kk
            store_im[k][:, k] = 0
            store_re[k][:, rest] = new_re
            store_im[k][:, rest] = new_im
            residual_re[:, rest] = out_re
            residual_im[:, rest] = out_im
            if row == num_ch - 1:
                rdiag[:, k] = np.maximum(r_kk, 0)
    qh = np.stack([store_re[k][:, num_basis:] + 1j * store_im[k][:, num_basis:]
                   for k in range(num_basis)], axis=1)
    return qh, rdiag


def qr_float(b):
    """Full QR in floating point, scaled like the array output."""
    q, r = np.linalg.qr(b)
    qh = np.conj(np.swapaxes(q, 1, 2)) * IDENTITY
    return qh, np.abs(np.diagonal(r, axis1=1, axis2=2))


def round_qh(qh, width):
    """Rows of Q^H rounded to the width handed to hd_match, at the scale of a 20-bit word."""
    scale = 2.0 ** (width - 20)
    limit = 2.0 ** (width - 1) - 1
    parts = [np.clip(np.floor(part * scale + 0.5), -limit, limit) / scale
             for part in (qh.real, qh.imag)]
    return parts[0] + 1j * parts[1]


def qr_drop(b, rank_floor):
    """The model's QR, which leaves a column below the floor out and orthogonalizes the rest."""
    kept = []
    q = np.zeros((b.shape[0], 0), dtype=complex)
    r_kk = []
    for k in range(b.shape[1]):
        q_trial, r_trial = scipy.linalg.qr(b[:, kept + [k]], mode="economic")
        value = abs(r_trial[-1, -1])
        if value >= rank_floor and value > 0:
            kept.append(k)
            q = q_trial
            r_kk = list(np.abs(np.diag(r_trial)))
    return kept, q, np.array(r_kk)


def scores(qh, valid, codebook, option, width=20):
    """Scores of a batch in the unit of the design's score, |q^H a|^2 / 2^36 with q scaled by 2^17.

    qh is at the scale of a 20-bit word and enters hd_match as parts of the given width. Returns
    the raw values and their unit, which is finer than one when the score is widened.
    """
    words = codebook.T
    mask = valid[:, :, None]
    if option is None:
        return (np.abs(qh @ words) ** 2 * mask).sum(axis=1) / 2.0 ** 36, 1.0

    # every product and sum is an integer below 2^53, so float64 keeps them exact
    acc = (qh * 2.0 ** (width - 20)) @ words
    frac = option["frac_bits"]
    extra = option["extra"]
    score_shift = 2 * width - 4
    acc_shift = (score_shift - 12) // 2
    square_shift = 12 - frac
    cross_shift = score_shift - acc_shift - 1 - frac
    total = 0
    for part in (acc.real, acc.imag):
        # acc = high * 2^acc_shift + low, and low^2 is left out
        high = np.floor(part / 2.0 ** acc_shift)
        low = part - high * 2.0 ** acc_shift
        high = np.clip(high, -2.0 ** 23, 2.0 ** 23 - 1)
        square = np.floor((high * high + 2.0 ** (square_shift - 1)) / 2.0 ** square_shift)
        cross = np.floor((high * low + 2.0 ** (cross_shift - 1)) / 2.0 ** cross_shift)
        total = total + square + cross
    total = (total * mask).sum(axis=1)
    if frac > extra:
        total = np.floor((total + 2.0 ** (frac - extra - 1)) / 2.0 ** (frac - extra))
    return np.clip(total, 0, 2.0 ** (32 + extra) - 1), 2.0 ** -extra


def find_peaks(score, job, option):
    """Peak search of hd_peak on one score vector, offsets in units of 2^-15 step."""
    count = len(score)
    top = score.max()
    threshold = top * job["thr_frac"] / 65536.0
    if option is not None:
        threshold = np.floor(threshold)
    candidates = []
    start = 0
    while start < count:
        end = start
        while end + 1 < count and score[end + 1] == score[start]:
            end += 1
        left = score[start - 1] if start > 0 else -np.inf
        right = score[end + 1] if end + 1 < count else -np.inf
        if left < score[start] and right < score[start] and score[start] >= threshold:
            candidates.append((score[start], start + (end - start) // 2, end - start + 1))
        start = end + 1
    candidates.sort(key=lambda c: (-c[0], c[1]))
    peaks = []
    for value, index, width in candidates[:job["num_angles"]]:
        edge = index in (0, count - 1)
        if edge:
            offset = 0
        elif width > 1:
            offset = 0 if width % 2 else 16384
        else:
            rise = value - score[index - 1]
            fall = value - score[index + 1]
            if option is None:
                magnitude = abs(rise - fall) / (2 * (rise + fall)) * 32768
            else:
                # restoring division truncates the quotient, which may then round to 15 bits
                bits = option["quot_bits"]
                numerator = int(abs(rise - fall) * 2 ** 20) << bits
                denominator = int(2 * (rise + fall) * 2 ** 20)
                quotient = numerator // denominator
                if bits > 15 and option["round"]:
                    quotient += 1 << (bits - 16)
                magnitude = (quotient >> (bits - 15)) if bits >= 15 else quotient << (15 - bits)
            magnitude = min(magnitude, 16384)
            offset = -magnitude if rise < fall else magnitude
        peaks.append((index, offset, edge))
    return peaks


def run(scenes, codebook, precision, rank_floor=hd_model.RANK_FLOOR, drop=False):
    """Emulate every scene at the given precision.

    With drop set and every stage in floating point, a column below the floor is left out of
    the QR as the model does, instead of being rotated and masked as the array does.
    """
    job = scenes[0]["job"]
    bases = []
    for scene in scenes:
        samples = scene["samples"]
        if precision["cond"]:
            samples = condition(samples)
        cov = hd_model.covariance(samples, job["num_ch"], job["num_sub"])
        bases.append(basis(cov, job["num_basis"], job["fb_en"], precision["basis"]))
    b = np.array(bases)
    if precision["qr"] is not None:
        qh, rdiag = qr_fixed(b, precision["qr"])
        # a wider word keeps the match input at the scale of the 20-bit one
        qh = qh / 2.0 ** (precision["qr"]["word"] - 20)
    elif drop:
        qh = np.zeros((len(scenes), job["num_basis"], job["num_ch"]), dtype=complex)
        rdiag = np.zeros((len(scenes), job["num_basis"]))
        for number in range(len(scenes)):
            kept, q, r_kk = qr_drop(b[number], rank_floor)
            qh[number, kept] = np.conj(q.T) * IDENTITY
            rdiag[number, kept] = r_kk
    else:
        qh, rdiag = qr_float(b)
    if precision.get("qh") is not None:
        qh = round_qh(qh, precision["qh"]["width"])
    # the floor is set in the scale of the basis as built
    if precision["basis"] is not None:
        rank_floor = rank_floor * 2.0 ** (precision["basis"]["msb"] - hd_model.BASIS_MSB)
    valid = (rdiag >= rank_floor) & (rdiag > 0)
    words = codebook[:job["cw_count"], :job["num_ch"]]
    width = precision["qh"]["width"] if precision.get("qh") is not None else 20
    values, unit = scores(qh, valid, words, precision["match"], width)
    results = []
    for number in range(len(scenes)):
        score = values[number]
        peaks = find_peaks(score, job, precision["peak"]) if valid[number].any() else []
        results.append({"peaks": peaks, "score": score * unit, "valid": valid[number],
                        "rdiag": rdiag[number]})
    return results


def compare(expected, seen):
    """Index match of one scene and the offset misses among its matched peaks."""
    found = {index: offset for index, offset, _ in seen}
    matched = len(seen) == len(expected)
    offset_misses = []
    for index, offset, _ in expected:
        if index not in found:
            matched = False
        elif abs(found[index] - offset) > TOLERANCE:
            offset_misses.append(index)
    return matched, offset_misses


def rank(rdiag, num_basis, rank_frac, rank_floor):
    """Rank as hd_qr forms it, both limits in the scale of the basis."""
    values = [int(v) for v in rdiag[:num_basis]]
    threshold = (rank_frac * max(values)) >> 16
    return sum(1 for v in values if v >= rank_floor and v >= threshold)


def signature(scene, codebook, rank_frac=0x100, rank_floor=hd_model.RANK_FLOOR):
    """Self-test signature of one scene: CRC-32 over its scores and the record's result bytes."""
    job = scene["job"]
    result = run([scene], codebook, DESIGN, rank_floor)[0]
    job_rank = rank(result["rdiag"], job["num_basis"], rank_frac, rank_floor)
    peaks = result["peaks"]
    score = [int(v) for v in result["score"]]
    edge_mask = sum(1 << p for p, (_, _, edge) in enumerate(peaks) if edge)
    exponent = hd_model.block_exponent(scene["samples"])
    data = b"".join(struct.pack("<I", v) for v in score)
    data += struct.pack("<BBbB4x", job_rank, len(peaks), exponent, edge_mask)
    for p in range(4):
        if p < len(peaks):
            index, offset, _ = peaks[p]
            data += struct.pack("<HhI", index, int(offset), score[index])
        else:
            data += bytes(8)
    return zlib.crc32(data) & 0xFFFFFFFF


def main():
    parser = argparse.ArgumentParser(description="Expected self-test signature of a scene.")
    parser.add_argument("--scenes", required=True, help="scene file the testbench loads")
    parser.add_argument("--scene", type=int, default=0, help="scene placed as the self-test object")
    parser.add_argument("--rank-frac", type=lambda v: int(v, 0), default=0x100)
    parser.add_argument("--rank-floor", type=lambda v: int(v, 0), default=hd_model.RANK_FLOOR)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    _, codebook, scenes = read_scenes(args.scenes)
    value = signature(scenes[args.scene], codebook, args.rank_frac, args.rank_floor)
    with open(args.out, "w") as out:
        out.write(f"{value:08x}\n")
    print(f"self-test signature {value:08x} of scene {args.scene} of {args.scenes}")


if __name__ == "__main__":
    main()
