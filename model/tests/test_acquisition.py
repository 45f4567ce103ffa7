import numpy as np
import pytest

from dvr_model import cases, phy, rx, sync


def records(name, seed, settings, chains=4):
    case = cases.build(name, seed, settings + [f"n_rx={chains}"])
    cfg = rx.RxConfig(n_chains=chains, n_streams=min(chains, 4), chain_mask=(1 << chains) - 1)
    return case, rx.receive(case.samples, cfg)


@pytest.mark.parametrize("seed", range(1, 11))
def test_no_detection_on_packet_tail(seed):
    # Seed 2 used to give a second record from the correlation transient at the
    # packet's end, before the detector's sums restarted on the gain return
    case, results = records("single", seed, ["mcs=7", "length=1000", "nss=1"])
    assert [r.cause for r in results] == [rx.CAUSE_NONE]
    assert results[0].pay_crc_ok


def test_restart_clears_tail_transient():
    case = cases.build("single", 2, ["mcs=7", "length=1000", "nss=1", "n_rx=4"])
    cfg = sync.SyncConfig()
    metric, _ = sync.delay_correlation(case.samples, cfg.corr_length)
    end = case.sent[0].start + case.sent[0].info.n_samples
    tail = slice(end, end + 60)
    assert metric[tail].max() > 1.0
    restarted = sync.restart_metric(case.samples, metric, end, cfg)
    assert restarted[tail].max() < cfg.threshold
    assert (restarted[:end] == metric[:end]).all()


@pytest.mark.parametrize("snr", [10, 30])
@pytest.mark.parametrize("settings", [["nss=2"], ["nss=4"], ["nss=1", "bf=1"]])
def test_several_transmit_antennas_acquire(settings, snr):
    for seed in range(1, 4):
        case, results = records("single", seed, settings + [f"snr={snr}", "mcs=2", "length=100"])
        t1 = case.sent[0].start + phy.STF_LEN + phy.LTF_GI
        assert [r.cause for r in results] == [rx.CAUSE_NONE]
        assert results[0].hdr_crc_ok
        assert -6 <= results[0].start + phy.STF_LEN + phy.LTF_GI - t1 <= 0


def legacy_training(shifts, chains, snr, rng):
    """Short and long training from one antenna per shift, a flat unit channel, and noise."""
    wave = sum(np.concatenate([phy.stf_field(s), phy.ltf_field(s), phy.ltf_field(s)[:64]])
               for s in shifts) / np.sqrt(len(shifts))
    lead = 40
    samples = np.zeros((chains, lead + wave.size + 40), complex)
    samples[:, lead:lead + wave.size] = wave
    sigma = np.sqrt(np.mean(np.abs(wave) ** 2) / 10 ** (snr / 10) / 2)
    samples += sigma * (rng.normal(size=samples.shape) + 1j * rng.normal(size=samples.shape))
    return samples, lead + phy.STF_LEN


@pytest.mark.parametrize("shifts, offset", [((0,), -2), ((0, -4), -4)])
def test_window_backs_off_from_the_last_pair(shifts, offset):
    # The T1 window lies 4 samples before the last significant pair of outputs
    rng = np.random.default_rng(5)
    samples, stf_end = legacy_training(shifts, 4, 30, rng)
    window, _, _ = sync.fine_timing(samples, stf_end, sync.SyncConfig())
    assert window - (stf_end + phy.LTF_GI) == offset


def test_four_antennas_back_off_from_the_last_pair():
    # Four copies spread over 6 samples, and the window still lies 4 before the last pair
    rng = np.random.default_rng(5)
    samples, stf_end = legacy_training((0, -4, -2, -6), 4, 30, rng)
    window, first, last = sync.fine_timing(samples, stf_end, sync.SyncConfig())
    assert last - first == 6
    assert window == last - 4


@pytest.mark.parametrize("error", [-31, -12, 12, 25])
def test_search_reaches_early_and_late_coarse_boundaries(error):
    # A late detection puts the coarse boundary up to about 25 samples late, and
    # a hidden falling edge up to 31 early, and T2 must still lie in the search
    rng = np.random.default_rng(7)
    samples, stf_end = legacy_training((0,), 1, 10, rng)
    window, _, _ = sync.fine_timing(samples, stf_end + error, sync.SyncConfig())
    assert window - (stf_end + phy.LTF_GI) == -2


@pytest.mark.parametrize("chains", [2, 4])
def test_noise_alone_gives_no_boundary(chains):
    # The 8-position energy bound keeps a boundary out of noise after a lone short training
    rng = np.random.default_rng(chains)
    found = 0
    for _ in range(50):
        samples = rng.normal(size=(chains, 400)) + 1j * rng.normal(size=(chains, 400))
        found += sync.fine_timing(samples, 60, sync.SyncConfig()) is not None
    assert found <= 1


def test_coarse_cfo_sums_from_the_settled_gain():
    # Products before the detection's gain has settled carry another angle and
    # must not count, unless none follows the settled gain
    detection = sync.Detection(index=300, plateau_start=270, level=0.9)
    products = np.full(600, np.exp(2j * np.pi * 16 * 0.01))
    settled = detection.index + sync.SETTLE + sync.DELAY
    products[:settled] = 3 * np.exp(-2j * np.pi * 16 * 0.02)
    assert sync.coarse_cfo(products, 400, detection) == pytest.approx(0.01)
    assert sync.coarse_cfo(products, settled, detection) == pytest.approx(-0.02)


@pytest.mark.parametrize("narrow, lo, hi", [(False, -124, 3), (True, -126, 1)])
def test_held_sum_spans_the_sets_before_the_restart(monkeypatch, narrow, lo, hi):
    # The restart drops two sets in flight at 20 MS/s but only one in narrow
    # mode, so the held sum of a narrow detection ends a set later. Only the
    # held sum has products here, and those just outside it turn the other way.
    detection = sync.Detection(index=300, plateau_start=270, level=0.9)
    monkeypatch.setattr(sync, "detection_gain", lambda *args: sync.SEARCH_GAIN + 10)
    monkeypatch.setattr(sync, "restart_metric", lambda samples, metric, start, cfg: metric)
    metric = np.full(700, 0.9)
    metric[420:] = 0.1
    products = np.zeros(700, complex)
    inside = detection.index + np.arange(lo, hi + 1)
    products[inside] = np.exp(2j * np.pi * 16 * 0.01)
    products[[inside[0] - 1, inside[-1] + 1]] = 100 * np.exp(-2j * np.pi * 16 * 0.02)
    samples = np.zeros((1, 700), complex)
    fall, cfo = sync.coarse_estimate(samples, metric, products, detection, sync.SyncConfig(),
                                     narrow)
    assert fall == 420
    assert cfo == pytest.approx(0.01)


def test_falling_edge_from_the_detection_level():
    # The detector keeps the level of the qualifying sample, so the edge is
    # found at half of it and not at half the plateau's mean
    cfg = sync.SyncConfig()
    metric = np.zeros(400)
    metric[100:200] = 0.7
    metric[131] = 1.0
    metric[200:210] = np.linspace(0.65, 0.05, 10)
    detection = sync.Detection(131, 100, float(np.mean(metric[100:132])))
    fall = 200 + int(np.flatnonzero(metric[200:210] < 0.5)[0])
    assert sync.falling_edge(metric, detection, cfg) == fall - cfg.corr_length // 2 + 1


@pytest.mark.parametrize("narrow", [0, 1])
def test_long_training_sees_the_coarse_estimate_only(narrow, monkeypatch):
    # T1 and T2 are in the window buffer before the fine estimate joins the NCO
    # during the header, and the NCO's phase runs on through the change
    seen = {}

    def legacy(t1_bins, t2_bins):
        seen["bins"] = (t1_bins, t2_bins)
        return legacy_estimate(t1_bins, t2_bins)

    def acquire(*args):
        seen["acq"] = found = sync_acquire(*args)
        return found

    legacy_estimate, sync_acquire = rx.chest.legacy_estimate, rx.sync.acquire
    monkeypatch.setattr(rx.chest, "legacy_estimate", legacy)
    monkeypatch.setattr(rx.sync, "acquire", acquire)
    case = cases.build("single", 3, ["mcs=2", "length=100", "nss=1", "cfo=-150e3",
                                     f"narrow={narrow}", "n_rx=2"])
    cfg = rx.RxConfig(n_chains=2, n_streams=2, chain_mask=3, narrow=bool(narrow))
    result = rx.receive(case.samples, cfg)[0]
    assert result.cause == rx.CAUSE_NONE

    acq = seen["acq"]
    raw = sync.decimate(case.samples) if narrow else case.samples
    coarse = raw * np.exp(-2j * np.pi * acq.nco)
    t1 = phy.ofdm_demod(coarse[:, acq.t1_start:acq.t1_start + phy.FFT_SIZE])
    t2 = phy.ofdm_demod(coarse[:, acq.t1_start + phy.FFT_SIZE:acq.t1_start + 2 * phy.FFT_SIZE])
    both = coarse * np.exp(-2j * np.pi * acq.fine_cfo * np.arange(raw.shape[1]))

    # The coarse estimate leaves little for the fine one at 30 dB, but the two
    # derotations must still differ far beyond the tolerance of the checks below
    assert np.abs(phy.ofdm_demod(both[:, acq.t1_start:acq.t1_start + phy.FFT_SIZE]) - t1).max() > 1e-6
    np.testing.assert_allclose(seen["bins"][0], t1, atol=1e-9)
    np.testing.assert_allclose(seen["bins"][1], t2, atol=1e-9)
    assert sync.fine_join(acq) == acq.t1_start + 213

    # the header after T2 carries both estimates, the fine one's phase taken from
    # the middle of T1 and T2
    packet = rx._Packet(raw, acq, cfg.acquisition)
    start = acq.t1_start + 2 * phy.FFT_SIZE
    n = np.arange(start, start + 200)
    turn = acq.nco[n] + acq.fine_cfo * (n - acq.t1_start - phy.FFT_SIZE)
    np.testing.assert_allclose(packet.samples[:, n - packet.origin],
                               raw[:, n] * np.exp(-2j * np.pi * turn), atol=1e-9)


@pytest.mark.parametrize("narrow", [0, 1])
def test_nco_runs_from_the_detection_through_the_early_estimates(narrow, monkeypatch):
    # The phase is 0 at a fixed set after the detection, each early estimate is
    # the angle of the coarse sum as it stood a fixed number of sets before, and
    # the coarse estimate takes over a fixed number of sets after the edge
    seen = {}

    def acquire(*args):
        seen["args"] = args
        seen["acq"] = found = sync_acquire(*args)
        return found

    sync_acquire = rx.sync.acquire
    monkeypatch.setattr(rx.sync, "acquire", acquire)
    case = cases.build("single", 5, ["mcs=2", "length=60", "cfo=90e3", f"narrow={narrow}",
                                     "n_rx=2"])
    cfg = rx.RxConfig(n_chains=2, n_streams=2, chain_mask=3, narrow=bool(narrow))
    assert rx.receive(case.samples, cfg)[0].cause == rx.CAUSE_NONE
    _, detection, _, products, scfg, coarse, sums, _ = seen["args"]
    acq = seen["acq"]
    fall, first, earlier = sums
    reset = detection.index + (3 if narrow else 5)
    update = fall + (7 if narrow else 13)
    steps = np.diff(acq.nco)

    assert acq.nco[reset] == 0.0
    assert np.all(steps[reset:reset + (5 if narrow else 9)] == 0.0)
    np.testing.assert_allclose(steps[update:update + 300], coarse, rtol=1e-12)
    for step in (update - 20, update - 1):
        end = step - (4 if narrow else 8) - (3 if narrow else 5) - 15
        want = np.angle(np.sum(products[max(first, end - 128):end]) + earlier) / (2 * np.pi * 16)
        assert steps[step] == pytest.approx(want, rel=1e-12)

    # every set the search takes was turned at the coarse estimate, within a
    # few hundred hertz of the early estimates before it
    fs = phy.FS_NARROW if narrow else phy.FS
    assert abs(steps[update - 1] - coarse) * fs < 2e3


def late_acquisitions(monkeypatch, chains, draws, left):
    """Acquisition and record of packets taken at a stray burst's timeout, 30 dB, no offsets."""
    seen = []

    def acquire(*args):
        found = sync_acquire(*args)
        if found is not None:
            seen.append(found)
        return found

    sync_acquire = rx.sync.acquire
    monkeypatch.setattr(rx.sync, "acquire", acquire)
    out = []
    for seed in draws:
        seen.clear()
        case, results = records("stray_trigger", seed, ["snr=30", "mcs=4", "length=300",
                                                         f"left={left}"], chains)
        assert [r.cause for r in results] == [rx.CAUSE_ACQ_TIMEOUT, rx.CAUSE_NONE]
        assert results[1].pay_crc_ok
        out.append((seen[-1], results[1]))
    return out


@pytest.mark.parametrize("chains", [2, 4])
def test_late_detection_keeps_the_coarse_span(monkeypatch, chains):
    # Taken 120 samples into its short training, the packet leaves about 10
    # products after its settled gain. Before the acquisition kept the detector's
    # span and earlier sum, 11 of these 16 draws were more than 2.5 kHz off, up to 22 kHz.
    for acq, _ in late_acquisitions(monkeypatch, chains, range(9100, 9108), 40):
        assert abs(acq.coarse_cfo * phy.FS) < 2.5e3


def test_late_detect_record_sco(monkeypatch):
    # The top-level late_detect packet of the large build. With the 11 kHz coarse
    # error on T1 and T2 its record SCO was 42 (2.5 ppm) against no clock offset.
    [(acq, record)] = late_acquisitions(monkeypatch, 4, [1071], 40)
    assert abs(acq.coarse_cfo * phy.FS) < 2.5e3
    assert abs(record.sco) <= cases.record_sco(2.0)


def test_decimator_is_the_front_end_half_band():
    # The 39 taps of the Front end page, with its ripple, DC gain and rejection
    taps = sync.halfband_taps()
    assert taps.size == 39 and taps[19] == 0.5
    assert np.all(taps[19 + np.arange(2, 20, 2)] == 0) and np.all(taps == taps[::-1])
    freqs = np.linspace(0, 10e6, 2001)
    response = np.abs(np.exp(-2j * np.pi * np.outer(freqs / phy.FS, np.arange(39))) @ taps)
    gain = 20 * np.log10(response)
    assert gain[0] == pytest.approx(-0.005, abs=0.001)
    passband = gain[freqs <= 4.0625e6]
    assert passband.max() - passband.min() <= 0.0095
    assert gain[freqs >= 5.9375e6].max() <= -65.2


@pytest.mark.parametrize("phase", [0, 1])
def test_decimator_keeps_the_named_phase(phase):
    # An impulse on input sample 2 m + phase leaves the centre tap at output m
    samples = np.zeros((1, 200), complex)
    samples[0, 100 + phase] = 1.0
    out = sync.decimate(samples, phase)
    assert out.shape == (1, 100)
    assert out[0, 50] == pytest.approx(0.5)
    np.testing.assert_allclose(np.delete(out[0], 50), 0.0, atol=1e-15)
