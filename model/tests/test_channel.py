import numpy as np
import pytest

from dvr_model import channel, phy
from dvr_model.tx import TxParams, transmit


@pytest.mark.parametrize("spread", [50e-9, 100e-9])
def test_delay_spread_statistics(spread):
    rng = np.random.default_rng(1)
    draws = np.array([channel.multipath(rng, 2, 2, spread).taps for _ in range(1500)])
    power = np.abs(draws) ** 2
    profile = power.mean(axis=(0, 1, 2))
    assert abs(channel.rms_delay(profile) - spread) < 0.1 * spread
    assert abs(profile.sum() - 1) < 0.05
    # Rayleigh taps: E|h|^4 = 2 (E|h|^2)^2
    first = power[:, :, :, 0].reshape(-1)
    assert abs(np.mean(first ** 2) / np.mean(first) ** 2 - 2) < 0.2
    # antenna pairs are independent
    pair = draws[:, 0, 0, 0] * draws[:, 1, 1, 0].conj()
    assert abs(np.mean(pair)) < 0.1 * np.mean(first)


def test_per_chain_draw_holds_the_nominal_power_on_every_chain():
    rng = np.random.default_rng(4)
    for n_tx in (1, 2, 4):
        link = channel.multipath_per_chain(rng, 4, n_tx, 50e-9)
        wave = (rng.normal(size=(n_tx, 20000)) + 1j * rng.normal(size=(n_tx, 20000))) / np.sqrt(2 * n_tx)
        received = channel.propagate(wave, link, -30.0)
        np.testing.assert_allclose(channel.chain_power_db(received), -30.0, atol=0.15)
        assert link.taps.shape[2] > 1


def test_flat_and_fixed():
    rng = np.random.default_rng(2)
    assert channel.flat(rng, 4, 2).taps.shape == (4, 2, 1)
    los = channel.line_of_sight(rng, 4, 2)
    assert np.allclose(np.abs(los.taps), 1) and los.nominal_gain == 1
    assert np.linalg.matrix_rank(los.taps[:, :, 0]) == 1


def test_frequency_response_matches_convolution():
    rng = np.random.default_rng(3)
    chan = channel.multipath(rng, 3, 2, 50e-9)
    bins = np.zeros((2, 64), complex)
    bins[:, phy.USED_BINS] = rng.choice([-1, 1], (2, 52))
    symbol = phy.ofdm_symbol(bins, phy.GI_LONG)
    received = chan.apply(symbol)
    demod = phy.ofdm_demod(received[:, 16:80])
    response = chan.freq_response()
    expected = np.einsum("brt,tb->rb", response, bins)
    assert np.allclose(demod[:, phy.USED_BINS], expected[:, phy.USED_BINS])


def test_narrow_frequency_response():
    rng = np.random.default_rng(4)
    chan = channel.multipath(rng, 1, 1, 100e-9)
    k = 13
    n = np.arange(2000)
    tone = np.exp(2j * np.pi * k * n / 128)
    out = chan.apply(tone[None, :])[0, 100:1900]
    gain = chan.freq_response(narrow=True)[phy.k_to_bin(k), 0, 0]
    assert np.allclose(out, gain * tone[100:1900])


def test_snr_and_level():
    wave, _ = transmit(TxParams(length=800, mcs=4, nss=2), rng=np.random.default_rng(5))
    matrix = channel.fixed(np.eye(2))
    noisy, _, start = channel.simulate(wave, np.random.default_rng(6), channel=matrix,
                                       snr_db=12.0, level_dbfs=-20.0, lead=20000, tail=20000)
    clean, _, _ = channel.simulate(wave, np.random.default_rng(6), channel=matrix,
                                   snr_db=None, level_dbfs=-20.0, lead=20000, tail=20000)
    packet = slice(start, start + wave.shape[1])
    signal = np.mean(np.abs(clean[:, packet]) ** 2, axis=1)
    noise = np.mean(np.abs(noisy - clean) ** 2, axis=1)
    assert np.allclose(10 * np.log10(signal), -20.0, atol=0.15)
    assert np.allclose(10 * np.log10(signal / noise), 12.0, atol=0.1)
    assert not clean[:, :start].any()


def test_cfo_phase_slope():
    wave = np.ones((2, 1000), complex)
    out = channel.apply_cfo(wave, 150e3, phase=0.3)
    step = np.angle(out[:, 1:] * out[:, :-1].conj())
    assert np.allclose(step, 2 * np.pi * 150e3 / 20e6)
    assert np.allclose(np.angle(out[:, 0]), 0.3)


@pytest.mark.parametrize("ppm", [-40.0, -13.7, 25.0])
def test_sco_resampling(ppm):
    n = 30000
    assert channel.sco_length(n, ppm) == int(np.floor((n - 1) / (1 + ppm * 1e-6))) + 1
    for freq in (1e6, 8.1e6):
        m = np.arange(n)
        tone = np.exp(2j * np.pi * freq / 20e6 * m)
        out = channel.apply_sco(tone[None, :], ppm)[0]
        assert len(out) == channel.sco_length(n, ppm)
        ideal = np.exp(2j * np.pi * freq / 20e6 * np.arange(len(out)) * (1 + ppm * 1e-6))
        inner = slice(100, len(out) - 100)
        assert np.max(np.abs(out[inner] - ideal[inner])) < 2e-3
    # about n * ppm samples are gained or lost over the capture
    assert abs((n - channel.sco_length(n, ppm)) - n * ppm * 1e-6) <= 1


def test_interferers_and_capture_helpers():
    rng = np.random.default_rng(7)
    tone = channel.tone(rng, 3, 5000, 2e6, 0.01)
    assert np.allclose(np.abs(tone) ** 2, 0.01)
    ofdm = channel.ofdm_interferer(rng, 2, 40000, 0.1, freq_hz=1e6)
    assert ofdm.shape == (2, 40000)
    noise = channel.awgn(rng, 2, 200000, 0.05)
    assert np.allclose(np.mean(np.abs(noise) ** 2, axis=1), 0.05, rtol=0.02)
    capture = np.zeros((2, 100), complex)
    channel.place(capture, np.ones((2, 50)), 80)
    assert capture[:, 80:].all() and not capture[:, :80].any()
    assert not channel.signal_loss(capture, 90)[:, 90:].any()
    clipped = channel.saturate(np.array([[2 - 3j, 0.5 + 0.2j]]))
    assert np.allclose(clipped, [[1 - 1j, 0.5 + 0.2j]])


def test_ofdm_interferer_power():
    rng = np.random.default_rng(8)
    draws = [np.mean(np.abs(channel.ofdm_interferer(rng, 1, 800, 0.1)) ** 2) for _ in range(400)]
    assert abs(np.mean(draws) - 0.1) < 0.015


def test_signal_loss_and_clip_in_simulate():
    wave, _ = transmit(TxParams(length=300, mcs=0), rng=np.random.default_rng(9))
    capture, _, start = channel.simulate(wave, np.random.default_rng(10), n_rx=2,
                                         level_dbfs=0.0, loss_at=2000, clip=True)
    assert not capture[:, 2000:].any()
    assert np.max(np.abs(capture.real)) <= 1 and np.max(np.abs(capture.imag)) <= 1
    assert np.max(np.abs(capture.real)) == 1


def test_overlap():
    rng = np.random.default_rng(11)
    first = channel.awgn(rng, 2, 3000, 1e-3)
    second = channel.awgn(rng, 2, 2000, 5.0)
    both = channel.overlap(first, second, 1500, 10.0)
    assert both.shape == (2, 3500)
    assert np.allclose(both[:, :1500], first[:, :1500])
    added = both[:, 3000:] / second[:, 1500:]
    assert np.allclose(added, added[0, 0])
    assert np.isclose(np.abs(added[0, 0]) ** 2 * channel.mean_power(second),
                      10 * channel.mean_power(first))
