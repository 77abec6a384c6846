"""Floating-point reference of the estimator datapath."""

import numpy as np
import scipy.linalg

MARGIN = 10 ** (0.5 / 10)

# the basis has its largest part at this bit, four below the top of the QR word
BASIS_MSB = 22

# reset value of RANK_FLOOR, in the scale of the basis
RANK_FLOOR = 0x40


def block_exponent(samples):
    peak = int(max(np.abs(samples.real).max(), np.abs(samples.imag).max()))
    for exponent in range(-8, 4):
        if peak * 2.0 ** (-exponent) <= 32767:
            return exponent
    return 3


def covariance(samples, num_ch, num_sub):
    """samples is L x V complex, returns the N x N covariance over L x S vectors."""
    cov = np.zeros((num_ch, num_ch), dtype=complex)
    for sub in range(num_sub):
        block = samples[:, sub:sub + num_ch]
        cov += block.T @ block.conj()
    return cov


def basis(cov, num_basis, fb_en):
    n = cov.shape[0]
    if fb_en:
        flipped = np.conj(cov[::-1, ::-1])
        out = (cov[:, :num_basis] + flipped[:, :num_basis]) / 2
    else:
        out = cov[:, :num_basis].copy()
    top = max(np.abs(out.real).max(), np.abs(out.imag).max())
    if top > 0:
        # scale the largest part into [2^BASIS_MSB, 2^(BASIS_MSB + 1)) as the hardware does
        out *= 2.0 ** (BASIS_MSB - np.floor(np.log2(top)))
    return out


def orthonormalize(b, rank_frac, rank_floor):
    """QR of every column, keeping the rows of Q^H whose r_kk reaches the floor.

    A column below the floor is still rotated, so later columns are orthogonalized against it,
    and only its row of Q^H is zeroed, as the interface specification orders."""
    q_full, r_full = scipy.linalg.qr(b, mode="economic")
    rdiag = [abs(r_full[k, k]) for k in range(b.shape[1])]
    kept = [k for k, r in enumerate(rdiag) if r >= rank_floor and r > 0]
    q = q_full[:, kept]
    top = max(rdiag) if rdiag else 0.0
    limit = rank_frac / 65536.0 * top
    rank = sum(1 for r in rdiag if r >= rank_floor and r >= limit and r > 0)
    # a rank near either limit may go either way in the array, so it is compared only when clear
    rank_clear = all(not 0.8 * rank_floor <= r <= 1.25 * rank_floor
                     and not 0.8 * limit <= r <= 1.25 * limit for r in rdiag)
    return q, rank, rank_clear


def scores(q, codebook, num_ch, cw_count):
    words = codebook[:cw_count, :num_ch]
    unique, inverse = np.unique(words, axis=0, return_inverse=True)
    if len(unique) < len(words):
        # a matrix product need not round equal columns alike, so equal codewords are scored once
        proj = q.conj().T @ unique.T
        return np.sum(np.abs(proj) ** 2, axis=0)[inverse.reshape(-1)]
    proj = q.conj().T @ words.T
    return np.sum(np.abs(proj) ** 2, axis=0)


def find_peaks(score, num_angles, thr_frac):
    count = len(score)
    top = score.max() if count else 0.0
    threshold = top * thr_frac / 65536.0
    candidates = []
    start = 0
    while start < count:
        end = start
        while end + 1 < count and score[end + 1] == score[start]:
            end += 1
        left = score[start - 1] if start > 0 else -np.inf
        right = score[end + 1] if end + 1 < count else -np.inf
        if left < score[start] and right < score[start]:
            width = end - start + 1
            centre = start + (width - 1) // 2
            candidates.append((score[start], centre, width))
        start = end + 1
    candidates.sort(key=lambda c: (-c[0], c[1]))
    above = [c for c in candidates if c[0] >= threshold]
    chosen = above[:num_angles]

    # the next candidate is the best peak above the threshold that is not reported
    qualifies = True
    if chosen and len(above) > len(chosen):
        qualifies = chosen[-1][0] >= above[len(chosen)][0] * MARGIN

    peaks = []
    for value, index, width in chosen:
        edge = index == 0 or index == count - 1
        if edge:
            offset = 0.0
        elif width > 1:
            offset = 0.0 if width % 2 else 0.5
        else:
            lower, upper = score[index - 1], score[index + 1]
            denom = 2 * (lower - 2 * value + upper)
            offset = 0.0 if denom == 0 else (lower - upper) / denom
            offset = min(0.5, max(-0.5, offset))
        peaks.append((index, offset, edge))
    return peaks, qualifies


def estimate(samples, codebook, job, rank_frac=0x100, rank_floor=RANK_FLOOR):
    exponent = block_exponent(samples)
    cov = covariance(samples, job["num_ch"], job["num_sub"])
    b = basis(cov, job["num_basis"], job["fb_en"])
    q, rank, rank_clear = orthonormalize(b, rank_frac, rank_floor)
    result = {
        "exponent": exponent,
        "rank": rank,
        "rank_clear": rank_clear,
        "peaks": [],
        "qualifies": True,
    }
    if rank == 0:
        return result
    s = scores(q, codebook, job["num_ch"], job["cw_count"])
    result["peaks"], result["qualifies"] = find_peaks(s, job["num_angles"], job["thr_frac"])
    return result
