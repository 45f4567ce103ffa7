import numpy as np
import pytest

from dvr_model import phy
from dvr_model.mimo import detect, prep_basic, prep_beamformed, slice_symbols

SHAPES = [(n_ss, n_rx) for n_ss in range(1, 5) for n_rx in range(n_ss, 5)]


def rayleigh(rng, *shape):
    return (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / np.sqrt(2)


def random_points(rng, nbpsc, *shape):
    bits = rng.integers(0, 2, int(np.prod(shape)) * nbpsc)
    return phy.map_bits(bits, nbpsc).reshape(shape)


def beamformed_channel(rng, n_sc, n_rx, n_tx, n_ss):
    H = rayleigh(rng, n_sc, n_rx, n_tx)
    _, _, vh = np.linalg.svd(H)
    Q = np.conj(np.swapaxes(vh, 1, 2))[:, :, :n_ss]
    return H @ Q


@pytest.mark.parametrize("n_ss,n_rx", SHAPES)
def test_noiseless_recovery_basic(n_ss, n_rx):
    rng = np.random.default_rng(100 * n_ss + n_rx)
    H = rayleigh(rng, 48, n_rx, n_ss)
    x = random_points(rng, 6, 48, n_ss)
    y = np.einsum("krs,ks->kr", H, x)
    soft, sinr = detect(y, prep_basic(H, 1e-9), 6)
    np.testing.assert_allclose(soft, x, atol=2e-3)
    np.testing.assert_array_equal(slice_symbols(soft, 6), x)
    assert (sinr > 1e3).all()


@pytest.mark.parametrize("n_ss,n_rx", SHAPES)
def test_noiseless_recovery_beamformed(n_ss, n_rx):
    rng = np.random.default_rng(200 + 10 * n_ss + n_rx)
    M = beamformed_channel(rng, 48, n_rx, 4, n_ss)
    x = random_points(rng, 6, 48, n_ss)
    y = np.einsum("krs,ks->kr", M, x)
    soft, sinr = detect(y, prep_beamformed(M, 1e-9), 6)
    np.testing.assert_allclose(soft, x, atol=1e-9)
    assert (sinr > 1e3).all()


def analytic_sic_sinr(H, var, order):
    remaining = list(range(H.shape[1]))
    out = np.zeros(H.shape[1])
    for s in order:
        Hs = H[:, remaining]
        cov = np.linalg.inv(Hs.conj().T @ Hs + var * np.eye(len(remaining)))
        mse = var * cov[remaining.index(s), remaining.index(s)].real
        out[s] = 1 / mse - 1
        remaining.remove(s)
    return out


@pytest.mark.parametrize("n_ss,n_rx", [(2, 2), (2, 4), (3, 3), (3, 4), (4, 4)])
def test_basic_sinr_matches_mmse_sic(n_ss, n_rx):
    rng = np.random.default_rng(300 + n_ss * n_rx)
    H = rayleigh(rng, 48, n_rx, n_ss)
    var = 10 ** rng.uniform(-2.5, -0.5, 48)
    coef = prep_basic(H, var)
    sinr = coef.sinr_by_stream()
    for k in range(48):
        assert sorted(coef.order[k]) == list(range(n_ss))
        want = analytic_sic_sinr(H[k], var[k], coef.order[k])
        np.testing.assert_allclose(sinr[k], want, rtol=1e-9)


@pytest.mark.parametrize("mode", ["basic", "beamformed"])
def test_error_variance_follows_sinr(mode):
    # one subcarrier repeated over many noise draws; decisions are almost always right
    rng = np.random.default_rng(7)
    n_rx, n_ss, trials = 4, 3, 20000
    if mode == "basic":
        H = np.repeat(rayleigh(rng, 1, n_rx, n_ss), trials, axis=0)
    else:
        H = np.repeat(beamformed_channel(rng, 1, n_rx, 4, n_ss), trials, axis=0)
    var = 10 ** -2.8
    x = random_points(rng, 2, trials, n_ss)
    y = np.einsum("krs,ks->kr", H, x) + np.sqrt(var) * rayleigh(rng, trials, n_rx)
    prep = prep_basic if mode == "basic" else prep_beamformed
    soft, sinr = detect(y, prep(H, var), 2)
    measured = np.mean(np.abs(soft - x) ** 2, axis=0)
    np.testing.assert_allclose(measured, 1 / sinr[0], rtol=0.05)
    # unbiased: the mean of soft times the conjugate point is the point power
    gain = np.mean(soft * np.conj(x), axis=0).real
    np.testing.assert_allclose(gain, 1.0, atol=0.02)


def test_beamformed_sinr_is_gain_over_noise():
    rng = np.random.default_rng(9)
    M = beamformed_channel(rng, 48, 4, 4, 2)
    coef = prep_beamformed(M, 0.01)
    power = np.sum(np.abs(M) ** 2, axis=1)
    np.testing.assert_allclose(coef.sinr_by_stream(), power / 0.01, rtol=1e-6)
    # strongest stream first
    assert (np.take_along_axis(power, coef.order, axis=1)[:, 0] >= power.max(axis=1) - 1e-12).all()


@pytest.mark.parametrize("mode", ["basic", "beamformed"])
def test_near_singular_channel(mode):
    rng = np.random.default_rng(11)
    column = rayleigh(rng, 48, 4, 1)
    twin = column + 1e-6 * rayleigh(rng, 48, 4, 1)
    H = np.concatenate([column, twin, rayleigh(rng, 48, 4, 1)], axis=2)
    var = 1e-3
    x = random_points(rng, 4, 48, 3)
    y = np.einsum("krs,ks->kr", H, x) + np.sqrt(var) * rayleigh(rng, 48, 4)
    prep = prep_basic if mode == "basic" else prep_beamformed
    soft, sinr = detect(y, prep(H, var), 4)
    assert np.isfinite(soft).all() and np.isfinite(sinr).all()
    assert np.abs(soft).max() < 100
    # the collapsed pair cannot both be good
    assert (np.min(sinr[:, :2], axis=1) < 1.0).all()
    if mode == "basic":
        # the third stream is still separated
        assert np.median(sinr[:, 2]) > 10
