import numpy as np
import pytest

from dvr_model import phy
from dvr_model.demap import LLR_LIMIT, demap


def max_log(soft, sinr, nbpsc):
    points = phy.constellation(nbpsc)
    labels = (np.arange(points.size)[:, None] >> np.arange(nbpsc - 1, -1, -1)) & 1
    dist = np.abs(soft[:, None] - points[None, :]) ** 2
    out = np.empty((soft.size, nbpsc))
    for b in range(nbpsc):
        d0 = dist[:, labels[:, b] == 0].min(axis=1)
        d1 = dist[:, labels[:, b] == 1].min(axis=1)
        out[:, b] = sinr * (d0 - d1)
    return out


def noisy_symbols(rng, nbpsc, n, snr_db):
    bits = rng.integers(0, 2, n * nbpsc)
    tx = phy.map_bits(bits, nbpsc)
    noise = (rng.normal(size=n) + 1j * rng.normal(size=n)) * np.sqrt(0.5 * 10 ** (-snr_db / 10))
    return bits.reshape(n, nbpsc), tx + noise


@pytest.mark.parametrize("nbpsc", [1, 2, 4, 6])
def test_signs_and_scale_against_max_log(nbpsc):
    rng = np.random.default_rng(nbpsc)
    bits, rx = noisy_symbols(rng, nbpsc, 4000, 30)
    sinr = 10 ** rng.uniform(2.5, 3.5, rx.size)
    pw = demap(rx, sinr, nbpsc, limit=None)
    exact = max_log(rx, sinr, nbpsc)

    # hard decisions follow the transmitted bits at this SNR
    np.testing.assert_array_equal(pw > 0, bits == 1)
    np.testing.assert_array_equal(np.sign(pw), np.sign(exact))

    # the linear pieces never claim more than max-log, and lose at most the outer slopes
    ratio = pw / exact
    assert ratio.max() <= 1 + 1e-9
    assert ratio.min() >= {1: 1.0, 2: 1.0, 4: 0.5, 6: 0.25}[nbpsc] - 1e-9


@pytest.mark.parametrize("nbpsc", [1, 2, 4, 6])
def test_exact_inside_inner_regions(nbpsc):
    rng = np.random.default_rng(10 + nbpsc)
    scale = {1: 1, 2: 1 / np.sqrt(2), 4: 1 / np.sqrt(10), 6: 1 / np.sqrt(42)}[nbpsc]
    levels = {1: 1, 2: 1, 4: 3, 6: 7}[nbpsc]
    y = rng.uniform(-levels - 1, levels + 1, (3000, 2))
    soft = scale * (y[:, 0] + (1j * y[:, 1] if nbpsc > 1 else 0))
    pw = demap(soft, np.full(soft.size, 7.0), nbpsc, limit=None)
    exact = max_log(soft, 7.0, nbpsc)

    per_axis = max(nbpsc // 2, 1)
    axes = [0] if nbpsc == 1 else [0] * per_axis + [1] * per_axis
    for b in range(nbpsc):
        axis_value = np.abs(y[:, axes[b]])
        position = b % per_axis
        # b0 is exact within the innermost decision pair, deeper bits in their own regions
        if position == 0:
            inside = axis_value <= 2
        elif position == 1 and nbpsc == 6:
            inside = (axis_value >= 3) & (axis_value <= 6)
        else:
            inside = np.ones(axis_value.size, dtype=bool)
        assert inside.sum() > 100
        np.testing.assert_allclose(pw[inside, b], exact[inside, b], rtol=1e-9, atol=1e-9)


def test_sinr_weighting_is_linear():
    soft = np.array([0.3 + 0.7j, -0.9 - 0.1j])
    one = demap(soft, np.ones(2), 4, limit=None)
    np.testing.assert_allclose(demap(soft, np.array([5.0, 0.5]), 4, limit=None), one * [[5.0], [0.5]])


@pytest.mark.parametrize("nbpsc", [1, 2, 4, 6])
def test_saturates_at_the_llr_limit(nbpsc):
    rng = np.random.default_rng(20 + nbpsc)
    bits, rx = noisy_symbols(rng, nbpsc, 2000, 30)
    sinr = 10 ** rng.uniform(0.0, 4.0, rx.size)
    raw = demap(rx, sinr, nbpsc, limit=None)
    llrs = demap(rx, sinr, nbpsc)
    assert np.abs(llrs).max() == LLR_LIMIT
    np.testing.assert_array_equal(llrs, np.clip(raw, -LLR_LIMIT, LLR_LIMIT))
    assert np.any(np.abs(raw) > 10 * LLR_LIMIT)
