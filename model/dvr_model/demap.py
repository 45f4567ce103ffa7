"""Soft demapper: piecewise-linear LLRs weighted by post-detection SINR."""

import numpy as np

# unit-power scale of each modulation by bits per subcarrier
SCALE = {1: 1.0, 2: 1 / np.sqrt(2), 4: 1 / np.sqrt(10), 6: 1 / np.sqrt(42)}

# Saturation of the 5-bit LLRs. The SINR weight assumes that every earlier
# stream was cancelled correctly, so after a wrong decision the next stream's
# LLRs claim far more than they carry, and without the limit a few of them
# outvote the rest of the code word.
LLR_LIMIT = 15.0


def _axis_metrics(y, bits):
    if bits == 1:
        return [y]
    if bits == 2:
        return [y, 2 - np.abs(y)]
    return [y, 4 - np.abs(y), 2 - np.abs(np.abs(y) - 4)]


def demap(soft, sinr, nbpsc, limit=LLR_LIMIT):
    """LLRs (positive means 1) of unit-power soft symbols, shape (..., nbpsc).

    limit None leaves the LLRs unsaturated.
    """
    soft = np.asarray(soft)
    scale = SCALE[nbpsc]

    # constellation units, points at odd integers
    y = soft / scale

    # one slope of max-log per unit step, so every modulation is on one scale
    weight = 4 * scale**2 * np.asarray(sinr, dtype=float)

    if nbpsc == 1:
        metrics = [y.real]
    else:
        per_axis = nbpsc // 2
        metrics = _axis_metrics(y.real, per_axis) + _axis_metrics(y.imag, per_axis)
    llrs = np.stack(metrics, axis=-1) * weight[..., None]
    return llrs if limit is None else np.clip(llrs, -limit, limit)
