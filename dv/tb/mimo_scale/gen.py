#!/usr/bin/env python3
"""Pivot columns, 1/sqrt words and the q they scale to, for the prep scaler bench."""

import sys
from pathlib import Path

import numpy as np

ENTRY_W = 24
ENTRY_FRAC = 6
MANT_W = 16
CH_W = 16
ROWS = 8
NUM_COLUMNS = 6000
NUM_ZERO = 60
# Exponents of a 1/sqrt word. The largest is the code of a zero pivot, whose
# mantissa is 0. Up to 29 a left shift keeps every product bit.
EXP_LOW = -128
EXP_HIGH = 29
ZERO_EXP = 127


def q_of(entry, mant, exponent):
    """entry x mant x 2^(exponent - ENTRY_FRAC), rounded half up and saturated to CH_W bits."""
    product = entry * mant
    shift = ENTRY_FRAC - exponent
    if shift <= 0:
        value = product << -shift
    else:
        value = (product + (1 << (shift - 1))) >> shift
    top = (1 << (CH_W - 1)) - 1
    return max(-top - 1, min(top, value))


def entries(rng, count):
    """Full-range, log-uniform and edge values of a column entry."""
    top = (1 << (ENTRY_W - 1)) - 1
    kind = rng.integers(0, 4, count)
    bits = rng.integers(0, ENTRY_W, count)
    small = rng.integers(0, 1 << 23, count) >> (ENTRY_W - 1 - bits)
    sign = np.where(rng.integers(0, 2, count) == 1, -1, 1)
    edges = rng.choice([0, 1, -1, top, -top - 1, top - 1, -top], count)
    full = rng.integers(-top - 1, top + 1, count)
    return np.select([kind == 0, kind == 1, kind == 2], [full, sign * small, edges], full)


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(11)
    lines = []
    exponents = list(range(EXP_LOW, EXP_HIGH + 1)) * 8 + [ZERO_EXP] * NUM_ZERO
    exponents += [int(e) for e in rng.integers(-20, 8, NUM_COLUMNS - len(exponents))]
    for number, exponent in enumerate(rng.permutation(exponents)):
        exponent = int(exponent)
        if exponent == ZERO_EXP:
            mant = 0
        elif number % 16 == 0:
            mant = int(rng.choice([1 << (MANT_W - 1), (1 << MANT_W) - 1, 1]))
        else:
            mant = int(rng.integers(1 << (MANT_W - 1), 1 << MANT_W))
        column = entries(rng, 2 * ROWS).reshape(ROWS, 2)
        words = [mant, exponent]
        for re, im in column:
            q_re, q_im = q_of(int(re), mant, exponent), q_of(int(im), mant, exponent)
            words += [int(re), int(im), q_re, q_im]
        lines.append(" ".join(str(w) for w in words))
    (outdir / "scale.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
