#!/usr/bin/env python3
"""Inputs and NumPy reference values for the reciprocal and rsqrt bench."""

import sys
from pathlib import Path

import numpy as np

# (IN_W, IN_FRAC, MANT_W), one file each, picked by the bench from its parameters
CONFIGS = [(16, 0, 16), (24, 8, 16), (10, 3, 12), (32, 16, 16)]
NUM_RANDOM = 40000

# Bound on |result - exact| in units of the last mantissa place of the exact value
ULP_TOL = 1.0


def inputs(in_w, rng):
    top = (1 << in_w) - 1
    if in_w <= 16:
        return np.arange(top + 1, dtype=np.uint64)
    powers = [1 << i for i in range(in_w)]
    edges = [0, 1, 2, 3, top, top - 1] + powers + [p + 1 for p in powers] + [p - 1 for p in powers[2:]]
    # Log-uniform draws so that every exponent is covered
    bits = rng.integers(1, in_w + 1, NUM_RANDOM)
    rand = np.array([int(rng.integers(1 << (b - 1), 1 << b)) for b in bits], dtype=np.uint64)
    return np.concatenate([np.array(edges, dtype=np.uint64), rand])


def split(value):
    mant, exp = np.frexp(value)
    return mant * 2.0, exp - 1


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(3)
    for in_w, in_frac, mant_w in CONFIGS:
        x = inputs(in_w, rng)
        value = x.astype(np.float64) / 2.0**in_frac
        nonzero = value > 0
        safe = np.where(nonzero, value, 1.0)
        r_mant, r_exp = split(1.0 / safe)
        s_mant, s_exp = split(1.0 / np.sqrt(safe))
        name = outdir / f"recip_{in_w}_{in_frac}_{mant_w}.txt"
        with open(name, "w") as f:
            for row in zip(x, r_mant, r_exp, s_mant, s_exp, nonzero):
                xi, rm, re, sm, se, nz = row
                if nz:
                    f.write("%d %.17f %d %.17f %d\n" % (xi, rm, re, sm, se))
                else:
                    f.write("0 0 0 0 0\n")
    with open(outdir / "recip_tol.txt", "w") as f:
        f.write("%.6f\n" % ULP_TOL)


if __name__ == "__main__":
    main()
