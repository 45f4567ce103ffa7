#!/usr/bin/env python3
"""Stimulus, NumPy expected values and error bounds for the CORDIC bench."""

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

    with open(outdir / "cordic.txt", "w") as f:
        for row in zip(mode, x, y, phase, exp_x, exp_y, exp_phase, tol_phase):
            f.write("%d %d %d %d %.6f %.6f %.6f %.6f\n" % row)
    with open(outdir / "cordic_tol.txt", "w") as f:
        f.write("%.6f\n" % XY_TOL)


if __name__ == "__main__":
    main()
