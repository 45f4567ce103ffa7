import numpy as np
import pytest

from dvr_model import chest, phy

FS = 20e6


def training_pair(rng, chains, snr_db, cfo_hz):
    """T1 and T2 spectra of one flat-power channel, T2 turned by the CFO over one symbol."""
    ltf = phy.ltf_bins()
    h = (rng.normal(size=(chains, 64)) + 1j * rng.normal(size=(chains, 64))) / np.sqrt(2)
    var = 10 ** (-snr_db / 10)

    def noise():
        return np.sqrt(var / 2) * (rng.normal(size=(chains, 64)) + 1j * rng.normal(size=(chains, 64)))

    turn = np.exp(2j * np.pi * cfo_hz * phy.FFT_SIZE / FS)
    return h * ltf + noise(), turn * h * ltf + noise(), var


@pytest.mark.parametrize("cfo_hz", [0.0, 2000.0, -4000.0, 12000.0])
def test_noise_variance_with_residual_cfo(cfo_hz):
    rng = np.random.default_rng(7 + abs(int(cfo_hz)))
    t1, t2, var = training_pair(rng, 64, 30.0, cfo_hz)
    legacy = chest.legacy_estimate(t1, t2)
    assert legacy.noise_var == pytest.approx(var, rel=0.06)
    assert legacy.snr_db == pytest.approx(30.0, abs=0.3)


def test_noise_variance_ignores_common_phase():
    rng = np.random.default_rng(11)
    t1, t2, _ = training_pair(rng, 4, 20.0, 0.0)
    base = chest.legacy_estimate(t1, t2)
    for angle in (0.05, 0.5, 2.0, -3.0):
        turned = chest.legacy_estimate(t1, t2 * np.exp(1j * angle))
        assert turned.noise_var == pytest.approx(base.noise_var, rel=1e-9)
        assert turned.snr_db == pytest.approx(base.snr_db, abs=1e-9)


def test_noise_variance_matches_difference_rule_without_phase():
    rng = np.random.default_rng(12)
    t1, t2, _ = training_pair(rng, 4, 10.0, 0.0)
    used = phy.USED_BINS
    difference = np.mean(np.abs(t1[:, used] - t2[:, used]) ** 2) / 2
    assert chest.legacy_estimate(t1, t2).noise_var == pytest.approx(difference, rel=0.02)
