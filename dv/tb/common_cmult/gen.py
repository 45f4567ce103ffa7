#!/usr/bin/env python3
"""Stimulus and exact expected products for the complex multiplier bench."""

import itertools
import sys
from pathlib import Path

import numpy as np

# (A_W, B_W, OUT_W, SHIFT), one file each, picked by the bench from its parameters
CONFIGS = [(16, 16, 16, 15), (12, 10, 12, 9), (16, 16, 20, 14), (16, 16, 33, 0), (16, 12, 16, 13)]
NUM_RANDOM = 20000


def expected(a_re, a_im, b_re, b_im, conj, out_w, shift):
    sign = np.where(conj == 1, -1, 1)
    p_re = a_re * b_re - sign * a_im * b_im
    p_im = a_im * b_re + sign * a_re * b_im
    half = (1 << (shift - 1)) if shift > 0 else 0
    lo, hi = -(1 << (out_w - 1)), (1 << (out_w - 1)) - 1
    out_re = np.clip((p_re + half) >> shift, lo, hi)
    out_im = np.clip((p_im + half) >> shift, lo, hi)
    return out_re, out_im


def vectors(a_w, b_w, rng):
    def corners(w):
        return [-(1 << (w - 1)), -(1 << (w - 1)) + 1, -1, 0, 1, (1 << (w - 1)) - 1]

    rows = [(c, ar, ai, br, bi)
            for c in (0, 1)
            for ar, ai in itertools.product(corners(a_w), repeat=2)
            for br, bi in itertools.product(corners(b_w), repeat=2)]
    corner = np.array(rows, dtype=np.int64)
    n = NUM_RANDOM
    rand = np.stack([
        rng.integers(0, 2, n),
        rng.integers(-(1 << (a_w - 1)), 1 << (a_w - 1), n),
        rng.integers(-(1 << (a_w - 1)), 1 << (a_w - 1), n),
        rng.integers(-(1 << (b_w - 1)), 1 << (b_w - 1), n),
        rng.integers(-(1 << (b_w - 1)), 1 << (b_w - 1), n),
    ], axis=1).astype(np.int64)
    return np.concatenate([corner, rand])


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(7)
    for a_w, b_w, out_w, shift in CONFIGS:
        v = vectors(a_w, b_w, rng)
        out_re, out_im = expected(v[:, 1], v[:, 2], v[:, 3], v[:, 4], v[:, 0], out_w, shift)
        table = np.column_stack([v, out_re, out_im])
        name = outdir / f"cmult_{a_w}_{b_w}_{out_w}_{shift}.txt"
        np.savetxt(name, table, fmt="%d")


if __name__ == "__main__":
    main()
