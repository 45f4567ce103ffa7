import itertools

import numpy as np
import pytest

from dvr_model import channel, phy, rx
from dvr_model.track import Tracker
from dvr_model.tx import TxParams, transmit


def loop_steps(monkeypatch, nss, sgi, narrow):
    """Step T of every tracker update while one clean packet is received."""
    steps = []
    update = Tracker.update

    def record(self, pilot_bins, expected):
        steps.append(self._step)
        update(self, pilot_bins, expected)

    monkeypatch.setattr(Tracker, "update", record)
    rng = np.random.default_rng(11 + 4 * nss + 2 * sgi + narrow)
    params = TxParams(length=40, mcs=0, nss=nss, short_gi=sgi, narrow=narrow)
    wave, info = transmit(params, rng=rng)
    capture, _, _ = channel.simulate(wave, rng, n_rx=4, snr_db=40.0, channel=channel.flat(rng, 4, nss),
                                     narrow=narrow)
    results = rx.receive(capture, rx.RxConfig(narrow=narrow))
    assert len(results) == 1 and results[0].pay_crc_ok
    return steps, info.n_sym


# Window starts from the start of T1, in samples at 20 MS/s
LEGACY_EPOCH = 32


def header_window(i):
    return 144 + 80 * i


def data_window(i, n_ltf, gi):
    return 288 + 80 * n_ltf + gi + i * (64 + gi)


def mimo_epoch(n_ltf):
    return 264 + 40 * n_ltf


@pytest.mark.parametrize("nss,sgi,narrow", list(itertools.product((1, 2, 3, 4), (False, True), (False, True))))
def test_first_data_step_from_mimo_epoch(monkeypatch, nss, sgi, narrow):
    steps, n_sym = loop_steps(monkeypatch, nss, sgi, narrow)
    n_ltf = phy.n_ltf(nss)
    gi = phy.GI_SHORT if sgi else phy.GI_LONG

    # training symbols give no update
    expected = [header_window(0) - LEGACY_EPOCH, header_window(1) - header_window(0)]
    expected.append(data_window(0, n_ltf, gi) - mimo_epoch(n_ltf))
    expected += [data_window(i, n_ltf, gi) - data_window(i - 1, n_ltf, gi) for i in range(1, n_sym)]
    assert steps == pytest.approx(expected)


def test_first_data_step_examples():
    # two training symbols put the MIMO estimate 120 samples before the first data window
    assert data_window(0, 1, phy.GI_LONG) - mimo_epoch(1) == 80
    assert data_window(0, 2, phy.GI_LONG) - mimo_epoch(2) == 120
    assert data_window(0, 4, phy.GI_SHORT) - mimo_epoch(4) == 192
