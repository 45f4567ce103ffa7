#!/usr/bin/env python3
"""CORDIC bench stimulus, NumPy values with error bounds and an integer model."""

import sys
from pathlib import Path

import numpy as np

DATA_W = 16
PHASE_W = 16
NUM_RANDOM = 30000

# Error bounds in output LSBs. The angle bound grows as 1/|v| because the
# angle of a short vector is only as good as its x and y.
XY_TOL = 1.0
PHASE_TOL = 1.0
PHASE_TOL_SCALE = 0.25 * 2**PHASE_W / (2 * np.pi)


# Integer model formats. The unit note gives the guard bits and 1/K; the 24-bit
# arctangent table and the 16-bit gain fraction are the design's constants.
ITER = 18
GUARD = 5
Z_GUARD = 6
Z_W = PHASE_W + Z_GUARD
TABLE_W = 24
GAIN_FRAC = 16
GAIN = round(0.6072529 * 2**GAIN_FRAC)


def atan_steps():
    """atan(2^-i) in 2^24 per turn, then rounded half up to the angle accumulator."""
    table = [int(np.floor(np.arctan(2.0**-i) / (2 * np.pi) * 2**TABLE_W + 0.5)) for i in range(ITER)]
    drop = TABLE_W - Z_W
    return [(t + (1 << (drop - 1))) >> drop for t in table]


def cordic_model(mode, x, y, phase):
    """Bit-exact outputs (x, y, angle) of the pipeline for int64 arrays."""
    z_mask = (1 << Z_W) - 1
    half_turn = 1 << (Z_W - 1)
    vec = mode == 1

    # Half-turn pre-rotation
    top = (phase >> (PHASE_W - 1)) & 1
    next_bit = (phase >> (PHASE_W - 2)) & 1
    flip = np.where(vec, x < 0, top != next_bit)
    xs = np.where(flip, -(x << GUARD), x << GUARD)
    ys = np.where(flip, -(y << GUARD), y << GUARD)
    z = np.where(vec, 0, phase << Z_GUARD) ^ np.where(flip, half_turn, 0)

    # Micro-rotations
    for i, step in enumerate(atan_steps()):
        up = np.where(vec, ys < 0, z < half_turn)
        dx, dy = ys >> i, xs >> i
        xs, ys = np.where(up, xs - dx, xs + dx), np.where(up, ys + dy, ys - dy)
        z = np.where(up, z - step, z + step) & z_mask

    # Gain and rounding
    drop = GAIN_FRAC + GUARD
    out_x = (xs * GAIN + (1 << (drop - 1))) >> drop
    out_y = (ys * GAIN + (1 << (drop - 1))) >> drop
    out_phase = ((z + (1 << (Z_GUARD - 1))) & z_mask) >> Z_GUARD
    return out_x, out_y, out_phase


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(5)
    full = 1 << (DATA_W - 1)
    turn = 1 << PHASE_W

    # Random vectors, half of them at reduced magnitude
    x = rng.integers(-full, full, NUM_RANDOM)
    y = rng.integers(-full, full, NUM_RANDOM)
    shrink = rng.integers(0, 12, NUM_RANDOM)
    small = rng.random(NUM_RANDOM) < 0.5
    x = np.where(small, x >> shrink, x)
    y = np.where(small, y >> shrink, y)
    phase = rng.integers(0, turn, NUM_RANDOM)
    mode = rng.integers(0, 2, NUM_RANDOM)

    # Corners: axes, diagonals, extremes and quadrant edges of the angle
    edges = [-full, -full + 1, -1, 0, 1, full - 1]
    cx, cy = np.meshgrid(edges, edges)
    cx, cy = cx.ravel(), cy.ravel()
    angles = np.array([0, turn // 4 - 1, turn // 4, turn // 4 + 1, turn // 2 - 1, turn // 2,
                       turn // 2 + 1, 3 * turn // 4, turn - 1])
    corner_x = np.concatenate([np.repeat(cx, len(angles)), cx])
    corner_y = np.concatenate([np.repeat(cy, len(angles)), cy])
    corner_phase = np.concatenate([np.tile(angles, len(cx)), np.zeros(len(cx), dtype=np.int64)])
    corner_mode = np.concatenate([np.zeros(len(cx) * len(angles), dtype=np.int64),
                                  np.ones(len(cx), dtype=np.int64)])

    x = np.concatenate([corner_x, x]).astype(np.int64)
    y = np.concatenate([corner_y, y]).astype(np.int64)
    phase = np.concatenate([corner_phase, phase]).astype(np.int64)
    mode = np.concatenate([corner_mode, mode]).astype(np.int64)

    # Vectoring: magnitude, zero y and the angle
    mag = np.hypot(x, y)
    angle = np.mod(np.arctan2(y, x) / (2 * np.pi) * turn, turn)
    with np.errstate(divide="ignore"):
        angle_tol = np.where(mag > 0, PHASE_TOL + PHASE_TOL_SCALE / np.maximum(mag, 1e-9), turn)

    # Rotation: rotated vector and zero residual angle
    theta = phase * 2 * np.pi / turn
    rot_x = x * np.cos(theta) - y * np.sin(theta)
    rot_y = x * np.sin(theta) + y * np.cos(theta)

    vec = mode == 1
    exp_x = np.where(vec, mag, rot_x)
    exp_y = np.where(vec, 0.0, rot_y)
    exp_phase = np.where(vec, angle, 0.0)
    tol_phase = np.where(vec, angle_tol, PHASE_TOL)

    # The integer model must itself meet the bounds before it is trusted
    int_x, int_y, int_phase = cordic_model(mode, x, y, phase)
    model_phase_error = np.abs((int_phase - exp_phase + turn / 2) % turn - turn / 2)
    if (np.abs(int_x - exp_x).max() > XY_TOL or np.abs(int_y - exp_y).max() > XY_TOL or
            np.any(model_phase_error > tol_phase)):
        sys.exit("integer model outside the documented bounds")

    with open(outdir / "cordic.txt", "w") as f:
        for row in zip(mode, x, y, phase, exp_x, exp_y, exp_phase, tol_phase, int_x, int_y, int_phase):
            f.write("%d %d %d %d %.6f %.6f %.6f %.6f %d %d %d\n" % row)
    with open(outdir / "cordic_tol.txt", "w") as f:
        f.write("%.6f\n" % XY_TOL)


if __name__ == "__main__":
    main()
