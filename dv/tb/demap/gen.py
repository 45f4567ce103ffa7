#!/usr/bin/env python3
"""Demapper stimulus and expected LLRs from the integer formula in the unit notes."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))
from dvr_model import demap as model_demap  # noqa: E402

BITS = {1: 1, 2: 2, 4: 4, 6: 6}
ROOT = {1: 4096, 2: 5793, 4: 12953, 6: 26545}
GAIN = {1: 16384, 2: 8192, 4: 1638, 6: 390}
NORM = {1: 1, 2: 2, 4: 10, 6: 42}


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def llrs(re, im, sinr, nbpsc):
    """LLRs of one subcarrier, element 0 first, unused elements 0."""
    y = [round_shift(v * ROOT[nbpsc], 16) for v in (re, im)]
    weight = min(round_shift(sinr * GAIN[nbpsc], 10), (1 << 18) - 1)
    metrics = []
    for part in (y if nbpsc > 1 else y[:1]):
        if nbpsc <= 2:
            metrics.append(part)
        elif nbpsc == 4:
            metrics += [part, 512 - abs(part)]
        else:
            metrics += [part, 1024 - abs(part), 512 - abs(abs(part) - 1024)]
    out = [max(-15, min(15, round_shift(m * weight, 14))) for m in metrics]
    return out + [0] * (6 - len(out))


def model_agrees(re, im, sinr, nbpsc, values):
    """The integer LLRs stay within the rounding of y and w of the model's float LLRs."""
    ideal = model_demap.demap(np.array([complex(re, im) / 4096]), np.array([sinr / 16]), nbpsc)[0]
    weight = 4 / NORM[nbpsc] * sinr / 16
    error = np.abs(np.array(values[:nbpsc]) - np.clip(ideal, -15, 15))
    return bool(np.all(error <= 1 + weight / 256))


def clip16(value):
    return int(max(-32768, min(32767, value)))


def points(nbpsc):
    """Constellation levels per axis in soft units (1.0 = 4096)."""
    levels = {1: [-1, 1], 2: [-1, 1], 4: [-3, -1, 1, 3], 6: [-7, -5, -3, -1, 1, 3, 5, 7]}[nbpsc]
    return [lv * 4096 / np.sqrt(NORM[nbpsc]) for lv in levels]


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(7)
    rows = []

    def add(re, im, sinr, nbpsc):
        rows.append((clip16(round(re)), clip16(round(im)), int(sinr), nbpsc))

    sinr_corner = [0, 1, 16, 160, 1600, 16000, 65535]
    for nbpsc in BITS:
        unit = 4096 / np.sqrt(NORM[nbpsc])

        # Constellation points
        for re in points(nbpsc):
            for im in points(nbpsc):
                for sinr in (16, 64, 320, 3200):
                    add(re, im, sinr, nbpsc)

        # Decision boundaries, exactly and one LSB either side
        for level in (0, 2, 4, 6, -2, -4, -6):
            for delta in (-1, 0, 1):
                for sinr in sinr_corner:
                    add(level * unit + delta, -level * unit - delta, sinr, nbpsc)

        # Full-scale inputs for saturation
        for re in (-32768, -32767, 32767, 0):
            for im in (-32768, 32767, 1, -1):
                for sinr in sinr_corner:
                    add(re, im, sinr, nbpsc)

        # Final rounding edges, from either side, where a change of one LSB in w flips the LLR
        if nbpsc == 1:
            level, sinr = np.meshgrid(np.r_[-40:0, 1:41], np.arange(16, 16384))
            level, sinr = level.ravel(), sinr.ravel()
            weight = np.minimum((sinr * GAIN[nbpsc] + (1 << 9)) >> 10, (1 << 18) - 1)
            residue = (level * weight + (1 << 13)) % (1 << 14)
            near_edge = (residue < np.abs(level)) | (residue >= (1 << 14) - np.abs(level))
            keep = np.flatnonzero(near_edge & (np.abs(level * weight) < 15 << 14))
            for index in rng.choice(keep, min(400, len(keep)), replace=False):
                add(16 * level[index], rng.integers(-32768, 32768), sinr[index], nbpsc)

        # Noisy points with SINR spread over 0..36 dB
        for _ in range(1500):
            levels = points(nbpsc)
            snr_db = rng.uniform(-3, 36)
            sinr = min(65535, int(round(16 * 10 ** (snr_db / 10))))
            sigma = 4096 / np.sqrt(2 * 10 ** (snr_db / 10))
            add(rng.choice(levels) + rng.normal(0, sigma), rng.choice(levels) + rng.normal(0, sigma),
                sinr, nbpsc)

        # Uniform over the whole input range
        for _ in range(500):
            add(rng.integers(-32768, 32768), rng.integers(-32768, 32768),
                rng.integers(0, 65536), nbpsc)

    # Mix modulations in one run and give each row a stream, tag and last
    order = rng.permutation(len(rows))
    with open(outdir / "demap.txt", "w") as out:
        for count, index in enumerate(order):
            re, im, sinr, nbpsc = rows[index]
            stream = count % 4
            tag = (count // 192) % 4
            last = int(count % 48 == 47)
            values = llrs(re, im, sinr, nbpsc)
            if not model_agrees(re, im, sinr, nbpsc, values):
                sys.exit(f"formula and model disagree at {re} {im} {sinr} {nbpsc}")
            out.write(" ".join(str(v) for v in [re, im, sinr, nbpsc, stream, last, tag] + values) + "\n")
    print(f"{len(rows)} subcarriers")


if __name__ == "__main__":
    main()
