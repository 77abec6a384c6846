#!/usr/bin/env python3
"""Scene and codebook generator for the top-level testbench."""

import argparse
import struct
import zlib

import numpy as np

import hd_model

BUILDS = {
    "small": {"nmax": 8, "kbmax": 4, "kmax": 3, "codewords": 128, "lmax": 32, "vmax": 16,
              "slot": 256, "num_ch": 8, "num_basis": 4, "num_snap": 16},
    "large": {"nmax": 16, "kbmax": 8, "kmax": 4, "codewords": 256, "lmax": 64, "vmax": 32,
              "slot": 1024, "num_ch": 16, "num_basis": 8, "num_snap": 32},
}

GRID_LOW = -0.95
GRID_HIGH = 0.95
THR_FRAC = 0x2000


def quantize(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


def make_codebook(build):
    count = build["codewords"]
    sines = np.linspace(GRID_LOW, GRID_HIGH, count)
    n = np.arange(build["nmax"])
    steering = np.exp(1j * np.pi * np.outer(sines, n))
    re = quantize(32767 * steering.real)
    im = quantize(32767 * steering.imag)
    return re + 1j * im


def pack(values):
    """Complex integer array to little-endian sample bytes."""
    flat = np.ravel(values)
    words = [(int(v.real) & 0xFFFF) | ((int(v.imag) & 0xFFFF) << 16) for v in flat]
    return b"".join(struct.pack("<I", w) for w in words), words


def canonical_crc(counter, payload):
    header = struct.pack("<IHHII", 0, counter & 0xFFFF, len(payload), 0, 0)
    return zlib.crc32(header + payload) & 0xFFFFFFFF


def random_samples(rng, build, num_virt, num_snap):
    step = (GRID_HIGH - GRID_LOW) / (build["codewords"] - 1)
    sources = int(rng.integers(1, 5))
    separation = 2.4 / build["num_ch"]
    sines = []
    attempts = 0
    while len(sines) < sources:
        candidate = rng.uniform(GRID_LOW + 8 * step, GRID_HIGH - 8 * step)
        attempts += 1
        if all(abs(candidate - s) >= separation for s in sines):
            sines.append(candidate)
        elif attempts > 100:
            # the sources placed so far leave no room, so start over
            sines = []
            attempts = 0
    v = np.arange(num_virt)
    data = (rng.standard_normal((num_snap, num_virt))
            + 1j * rng.standard_normal((num_snap, num_virt))) / np.sqrt(2)
    for sine in sines:
        amplitude = np.sqrt(10 ** (rng.uniform(10, 30) / 10))
        phases = np.exp(2j * np.pi * rng.random(num_snap))
        data += amplitude * np.outer(phases, np.exp(1j * np.pi * v * sine))
    top = max(np.abs(data.real).max(), np.abs(data.imag).max())
    data *= rng.uniform(0.3, 0.9) * 32767 / top
    return quantize(data.real) + 1j * quantize(data.imag)


def source_samples(rng, sine, num_virt, num_snap, snr_db=30):
    v = np.arange(num_virt)
    data = (rng.standard_normal((num_snap, num_virt))
            + 1j * rng.standard_normal((num_snap, num_virt))) / np.sqrt(2)
    phases = np.exp(2j * np.pi * rng.random(num_snap))
    data += np.sqrt(10 ** (snr_db / 10)) * np.outer(phases, np.exp(1j * np.pi * v * sine))
    top = max(np.abs(data.real).max(), np.abs(data.imag).max())
    data *= rng.uniform(0.3, 0.9) * 32767 / top
    return quantize(data.real) + 1j * quantize(data.imag)


def corner_cases(build):
    """Codebook with runs of equal codewords, and the source codeword, scored range and angle count
    of each scene.

    Runs of width 2, 3 and 4 sit inside the codebook, a run of 2 at the first codeword and a run of
    3 at the last. A run of 2 on the slope of the width-4 run is no peak, and a copy of the run of 3
    at codeword 90 ties with it. The last scenes cut the top run to width 2 with the scored range,
    put a source past the end of a shorter range and score the tie."""
    count = build["codewords"]
    unit = count // 128
    plain = make_codebook(build)
    codebook = plain.copy()
    runs = [(0, 2, 0), (30 * unit, 2, 30 * unit), (50 * unit, 3, 51 * unit),
            (70 * unit, 4, 71 * unit), (count - 3, 3, count - 1)]
    slope = [(66 * unit, 2, 66 * unit), (20 * unit, 3, 90 * unit), (90 * unit - 1, 3, 90 * unit)]
    for start, width, source in runs + slope:
        codebook[start:start + width] = plain[source]
    scenes = [(source, count, 1) for _, _, source in runs]
    scenes[3] = (71 * unit, count, build["kmax"])
    scenes += [(count - 1, count - 1, 1), (100 * unit, 95 * unit, 1), (90 * unit, count, 1)]
    return codebook, scenes


def special_samples(kind, rng, build, num_virt, num_snap):
    if kind == "zero":
        return np.zeros((num_snap, num_virt), dtype=complex)
    if kind == "fullscale":
        return np.full((num_snap, num_virt), -32768 - 32768j)
    data = random_samples(rng, build, num_virt, num_snap)
    if kind == "zero_channel":
        data[:, 1] = 0
    elif kind == "same_channels":
        data[:, 1] = data[:, 0]
    return data


def job_fields(build, kind):
    job = {
        "num_ch": build["num_ch"],
        "num_basis": build["num_basis"],
        "num_angles": build["kmax"],
        "num_sub": 1,
        "num_snap": build["num_snap"],
        "num_virt": build["num_ch"],
        "fb_en": 1,
        "cw_count": build["codewords"],
        "thr_frac": THR_FRAC,
        "bank": 0,
    }
    if kind in ("zero_channel", "same_channels"):
        job["fb_en"] = 0
    if kind == "corner":
        # one basis column and one angle, so the strongest peak alone is reported
        job.update(num_basis=1, num_angles=1)
    if kind == "fullscale":
        # L x S = 256 with V x L inside the small slot needs a one-channel subarray
        job.update(num_ch=1, num_basis=1, num_sub=16, num_snap=16, num_virt=16)
    return job


def write_words(out, words):
    for start in range(0, len(words), 8):
        out.write(" ".join(f"{w:08x}" for w in words[start:start + 8]) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=BUILDS, default="small")
    parser.add_argument("--jobs", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", default="random",
                        choices=["random", "zero", "zero_channel", "same_channels", "fullscale",
                                 "rank", "corner"])
    parser.add_argument("--rank-floor", type=lambda v: int(v, 0), default=hd_model.RANK_FLOOR,
                        help="absolute floor on r_kk in the scale of the basis, as RANK_FLOOR")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    build = BUILDS[args.build]
    rng = np.random.default_rng(args.seed)
    codebook = make_codebook(build)
    corner = []
    if args.kind == "corner":
        codebook, corner = corner_cases(build)
    kinds = {"rank": ["zero", "zero_channel", "same_channels"]}.get(args.kind, [args.kind])

    qualifying = 0
    with open(args.out, "w") as out:
        out.write(f"build {args.build}\n")
        payload, words = pack(codebook)
        out.write(f"codebook {build['codewords']} {build['nmax']} {canonical_crc(0, payload):08x}\n")
        write_words(out, words)

        for index in range(args.jobs):
            kind = kinds[index % len(kinds)]
            job = job_fields(build, kind)
            if kind == "random":
                samples = random_samples(rng, build, job["num_virt"], job["num_snap"])
            elif kind == "corner":
                source, job["cw_count"], job["num_angles"] = corner[index % len(corner)]
                sine = np.linspace(GRID_LOW, GRID_HIGH, build["codewords"])[source]
                samples = source_samples(rng, sine, job["num_virt"], job["num_snap"])
            else:
                samples = special_samples(kind, rng, build, job["num_virt"], job["num_snap"])
            result = hd_model.estimate(samples.astype(complex), codebook, job,
                                       rank_floor=args.rank_floor)
            payload, words = pack(samples)
            out.write("scene {} {num_ch} {num_basis} {num_angles} {num_sub} {num_snap} {num_virt} "
                      "{fb_en} {cw_count} {thr_frac} {bank} ".format(index, **job))
            out.write(f"{canonical_crc(index, payload):08x}\n")
            write_words(out, words)
            peaks = result["peaks"]
            out.write(f"expect {result['exponent']} {result['rank']} {int(result['rank_clear'])} "
                      f"{len(peaks)} {int(result['qualifies'])}")
            for p in range(4):
                if p < len(peaks):
                    position, offset, edge = peaks[p]
                    out.write(f" {position} {int(round(offset * 32768))} {int(edge)}")
                else:
                    out.write(" 0 0 0")
            out.write("\n")
            qualifying += result["qualifies"]
    print(f"{args.jobs} scenes, {qualifying} qualify for accuracy, written to {args.out}")


if __name__ == "__main__":
    main()
