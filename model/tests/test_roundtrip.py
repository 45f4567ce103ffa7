import itertools

import numpy as np
import pytest

from dvr_model import channel, phy, rx
from dvr_model.tx import TxParams, transmit

SNR_DB = 30.0
N_RX = 4


def case_seed(*values):
    seed = 17
    for v in values:
        seed = seed * 131 + int(v)
    return seed


def send(rng, params, n_rx=N_RX, cfo_hz=0.0, sco_ppm=0.0, snr_db=SNR_DB):
    n_tx = params.n_tx or params.nss
    chan = channel.multipath(rng, n_rx, n_tx)
    if params.beamformed:
        params.bf_channel = chan.freq_response(params.narrow)
    wave, info = transmit(params, rng=rng)
    capture, _, start = channel.simulate(wave, rng, n_rx=n_rx, snr_db=snr_db, channel=chan,
                                         cfo_hz=cfo_hz, sco_ppm=sco_ppm, narrow=params.narrow)
    return capture, info, start


def check_decoded(results, info, start, narrow=False):
    assert len(results) == 1
    result = results[0]
    assert result.cause == rx.CAUSE_NONE
    assert result.hdr_crc_ok and result.pay_crc_ok
    assert result.payload == info.payload
    for key in ("length", "mcs", "nss", "sgi", "bf", "seed"):
        assert result.hdr[key] == info.fields[key]
    assert abs(result.start - start) <= (16 if narrow else 8)
    used = info.fields["nss"]
    assert all(0 < s <= 255 for s in result.sinr[:used])
    assert all(s == 0 for s in result.sinr[used:])
    assert result.n_sym == info.n_sym
    return result


# Four 64-QAM streams on four chains are limited by the fading draw at 30 dB
# rather than by acquisition or estimation on these two draws
FADING_LIMITED = {
    (6, 4, True, False),
    (7, 4, True, False),
}
FADING_REASON = "4 x 4 64-QAM MMSE-SIC on this Rayleigh draw has symbol errors at 30 dB"

BASIC = [
    pytest.param(*case, marks=pytest.mark.xfail(strict=True, reason=FADING_REASON))
    if case in FADING_LIMITED else case
    for case in itertools.product(range(8), (1, 2, 3, 4), (False, True), (False, True))
]


@pytest.mark.parametrize("mcs,nss,sgi,narrow", BASIC)
def test_basic_mode(mcs, nss, sgi, narrow):
    rng = np.random.default_rng(case_seed(mcs, nss, sgi, narrow))
    params = TxParams(length=60 + 10 * mcs, mcs=mcs, nss=nss, short_gi=sgi, narrow=narrow,
                      seed=1 + (mcs * 13 + nss) % 127)
    capture, info, start = send(rng, params)
    results = rx.receive(capture, rx.RxConfig(narrow=narrow))
    result = check_decoded(results, info, start, narrow)
    assert all(r > -128 for r in result.rssi)


BEAMFORMED = list(itertools.product(range(8), (1, 2), (False, True), (False, True)))


@pytest.mark.parametrize("mcs,nss,sgi,narrow", BEAMFORMED)
def test_beamformed_mode(mcs, nss, sgi, narrow):
    rng = np.random.default_rng(case_seed(100, mcs, nss, sgi, narrow))
    params = TxParams(length=80, mcs=mcs, nss=nss, short_gi=sgi, beamformed=True, narrow=narrow,
                      n_tx=4, seed=0x2B)
    capture, info, start = send(rng, params)
    check_decoded(rx.receive(capture, rx.RxConfig(narrow=narrow)), info, start, narrow)


OFFSETS = [
    (0, 1, False, False, 120e3, 20.0),
    (2, 2, True, False, -150e3, -25.0),
    (4, 1, False, True, 60e3, 13.7),
    (5, 2, True, False, -60e3, -13.7),
    (7, 1, True, False, 100e3, 20.0),
    (7, 2, False, True, -80e3, -20.0),
]


@pytest.mark.parametrize("mcs,nss,sgi,narrow,cfo_hz,sco_ppm", OFFSETS)
def test_carrier_and_clock_offset(mcs, nss, sgi, narrow, cfo_hz, sco_ppm):
    # long enough for the clock offset to show: about 80 symbols
    rng = np.random.default_rng(case_seed(200, mcs, nss, sgi, narrow))
    length = min(2000, 10 * nss * phy.MCS_TABLE[mcs].ndbps)
    params = TxParams(length=length, mcs=mcs, nss=nss, short_gi=sgi, narrow=narrow, seed=0x44)
    capture, info, start = send(rng, params, cfo_hz=cfo_hz, sco_ppm=sco_ppm)
    result = check_decoded(rx.receive(capture, rx.RxConfig(narrow=narrow)), info, start, narrow)

    # record units: fs / 2^24 for the carrier and 2^-24 for the clock
    fs = phy.FS_NARROW if narrow else phy.FS
    assert result.cfo == pytest.approx(cfo_hz / fs * 2**24, abs=2e3 / fs * 2**24)
    assert result.sco == pytest.approx(sco_ppm * 1e-6 * 2**24, abs=10e-6 * 2**24)


def test_long_payload_with_slips():
    rng = np.random.default_rng(case_seed(300))
    params = TxParams(length=4095, mcs=0, nss=1, seed=0x11)
    capture, info, start = send(rng, params, cfo_hz=200e3, sco_ppm=40.0)
    result = check_decoded(rx.receive(capture, rx.RxConfig()), info, start)

    # 40 ppm over about 110,000 samples moves the window by more than 4 samples,
    # and a faster transmitter clock counts as inserted samples
    assert result.slips >= 4
    assert result.cfo == pytest.approx(200e3 / phy.FS * 2**24, rel=0.01)
    assert result.sco == pytest.approx(40e-6 * 2**24, rel=0.15)


def test_small_build():
    rng = np.random.default_rng(case_seed(350))
    params = TxParams(length=200, mcs=5, nss=2, short_gi=True, seed=0x6E)
    capture, info, start = send(rng, params, n_rx=2)
    result = check_decoded(rx.receive(capture, rx.RxConfig(n_chains=2, n_streams=2)), info, start)
    assert result.rssi[2:] == [rx.RSSI_ABSENT, rx.RSSI_ABSENT]


@pytest.mark.parametrize("snr_db,mcs,nss", [(5.0, 0, 1), (12.0, 4, 2)])
def test_low_snr_with_smoothing(snr_db, mcs, nss):
    rng = np.random.default_rng(case_seed(360, mcs, nss))
    params = TxParams(length=100, mcs=mcs, nss=nss, seed=0x0F)
    capture, info, start = send(rng, params, snr_db=snr_db)
    check_decoded(rx.receive(capture, rx.RxConfig()), info, start)


def test_header_crc_failure():
    rng = np.random.default_rng(case_seed(400))
    params = TxParams(length=100, mcs=3, nss=2, seed=0x33, header_crc_error=True)
    capture, info, start = send(rng, params)
    results = rx.receive(capture, rx.RxConfig())
    assert len(results) == 1
    result = results[0]
    assert result.cause == rx.CAUSE_HDR_CRC
    assert not result.hdr_crc_ok and not result.pay_crc_ok
    assert result.payload == b""
    assert result.n_sym == 0


def test_payload_crc_failure_still_delivers():
    rng = np.random.default_rng(case_seed(450))
    params = TxParams(length=150, mcs=7, nss=1, seed=0x33)
    capture, info, start = send(rng, params)

    # bury the data symbols in noise 10 dB above the signal
    data = start + info.offsets["data"]
    capture[:, data:] += channel.awgn(rng, N_RX, capture.shape[1] - data, 1e-2)
    results = rx.receive(capture, rx.RxConfig())
    assert len(results) == 1
    result = results[0]
    assert result.cause == rx.CAUSE_NONE
    assert result.hdr_crc_ok and not result.pay_crc_ok
    assert len(result.payload) == 150 and result.payload != info.payload


@pytest.mark.parametrize("override,config", [
    ({"mcs": 9}, {}),
    ({"ldpc": 1}, {}),
    ({}, {"n_streams": 2}),
    ({}, {"chain_mask": 0x3}),
])
def test_unsupported_header(override, config):
    rng = np.random.default_rng(case_seed(500, len(override), len(config)))
    params = TxParams(length=100, mcs=2, nss=3, seed=0x33, header_override=override or None)
    capture, info, start = send(rng, params)
    results = rx.receive(capture, rx.RxConfig(**config))
    assert len(results) == 1
    result = results[0]
    assert result.cause == rx.CAUSE_UNSUPPORTED
    assert result.hdr_crc_ok and not result.pay_crc_ok
    assert result.payload == b""
    for key, value in override.items():
        assert result.hdr[key] == value
    if "chain_mask" in config:
        assert result.rssi[2:] == [rx.RSSI_ABSENT, rx.RSSI_ABSENT]


def test_packets_in_arrival_order():
    rng = np.random.default_rng(case_seed(600))
    first = TxParams(length=120, mcs=4, nss=2, seed=0x21)
    second = TxParams(length=70, mcs=1, nss=1, short_gi=True, seed=0x42)
    captures, infos = [], []
    for params in (first, second):
        capture, info, _ = send(rng, params)
        captures.append(capture)
        infos.append(info)
    combined = np.concatenate(captures, axis=1)
    results = rx.receive(combined, rx.RxConfig())
    assert [r.cause for r in results] == [rx.CAUSE_NONE, rx.CAUSE_NONE]
    assert [r.payload for r in results] == [i.payload for i in infos]
    assert results[0].start < captures[0].shape[1] <= results[1].start


def test_short_training_alone_times_out():
    rng = np.random.default_rng(case_seed(800))
    capture, info, start = send(rng, TxParams(length=100, mcs=0, nss=1, seed=0x10))
    capture = channel.signal_loss(capture, start + phy.STF_LEN)
    capture += channel.awgn(rng, N_RX, capture.shape[1], 1e-6)
    results = rx.receive(capture, rx.RxConfig())
    assert [r.cause for r in results] == [rx.CAUSE_ACQ_TIMEOUT]
    assert results[0].hdr is None and results[0].payload == b""


def test_tone_gives_one_record_then_packet_decodes():
    rng = np.random.default_rng(case_seed(750))
    capture, info, start = send(rng, TxParams(length=100, mcs=2, nss=1, seed=0x12))
    tone = channel.tone(rng, N_RX, 20000, 1.1e6, 1e-5) + channel.awgn(rng, N_RX, 20000, 1e-6)
    results = rx.receive(np.concatenate([tone, capture], axis=1), rx.RxConfig())
    assert [r.cause for r in results] == [rx.CAUSE_ACQ_TIMEOUT, rx.CAUSE_NONE]
    assert results[1].payload == info.payload


def test_noise_only_gives_no_packet():
    rng = np.random.default_rng(case_seed(700))
    noise = channel.awgn(rng, N_RX, 20000, 1e-6)
    assert rx.receive(noise, rx.RxConfig()) == []


def test_four_stream_mcs7_near_the_implementation_loss_knee():
    # 200-byte packets, 50 ns multipath, CFO and SCO at -13.7 ppm of 5,320 MHz, 35 dB
    cfo_hz = -13.7e-6 * 5320e6
    decoded = 0
    for index in range(24):
        rng = np.random.default_rng(case_seed(35, index))
        params = TxParams(length=200, mcs=7, nss=4, seed=1 + index)
        capture, info, _ = send(rng, params, cfo_hz=cfo_hz, sco_ppm=-13.7, snr_db=35.0)
        results = rx.receive(capture, rx.RxConfig())
        decoded += any(r.cause == rx.CAUSE_NONE and r.payload == info.payload for r in results)

    # 23 of these 24 decode with the LLRs saturated, 15 without
    assert decoded >= 20
