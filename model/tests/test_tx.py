import itertools

import numpy as np
import pytest

from dvr_model import phy
from dvr_model.tx import TxParams, packet_samples, precoder, transmit


def random_channel(rng, n_rx, n_tx, taps=3):
    shape = (n_rx, n_tx, taps)
    h = (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / np.sqrt(2 * taps)
    b = np.arange(64)[:, None]
    phase = np.exp(-2j * np.pi * b * np.arange(taps) / 64)
    return np.einsum("rtl,bl->brt", h, phase)


def hard_decode(coded):
    # Noise-free rate 1/2 decoding: the newest bit enters both outputs directly
    bits = []
    state = 0
    for a in coded[0::2]:
        bit = int(a) ^ (bin(state & 0o133).count("1") & 1)
        bits.append(bit)
        state = ((bit << 6) | state) >> 1
    return np.array(bits, np.uint8)


def slice_bits(values, nbpsc):
    points = phy.constellation(nbpsc)
    index = np.argmin(np.abs(values[:, None] - points[None, :]), axis=1)
    return ((index[:, None] >> np.arange(nbpsc - 1, -1, -1)) & 1).reshape(-1)


def expected_length(length, mcs, nss, sgi, narrow):
    n = 160 + 160 + 160 + {1: 1, 2: 2, 3: 4, 4: 4}[nss] * 80
    n += phy.n_sym(length, mcs, nss) * (72 if sgi else 80)
    return 2 * n if narrow else n


@pytest.mark.parametrize("nss, sgi, narrow, bf", list(itertools.product(
    (1, 2, 3, 4), (False, True), (False, True), (False, True))))
def test_waveform_length(nss, sgi, narrow, bf):
    rng = np.random.default_rng(nss)
    n_tx = 4 if bf else nss
    channel = random_channel(rng, 4, n_tx) if bf else None
    params = TxParams(length=60, mcs=3, nss=nss, short_gi=sgi, beamformed=bf, seed=0x21,
                      narrow=narrow, n_tx=n_tx, bf_channel=channel)
    wave, info = transmit(params, rng=rng)
    assert wave.shape == (n_tx, expected_length(60, 3, nss, sgi, narrow))
    assert wave.shape[1] == packet_samples(60, 3, nss, sgi, narrow) == info.n_samples
    scale = 2 if narrow else 1
    assert info.offsets["header"] == 320 * scale
    assert info.offsets["data"] == (480 + 80 * info.n_ltf) * scale
    assert info.offsets["end"] - info.offsets["data"] == info.n_sym * (72 if sgi else 80) * scale
    assert len(info.payload) == 60 and phy.check_crc32(info.payload)


def test_training_fields():
    wave, _ = transmit(TxParams(length=40, mcs=0, nss=4), rng=np.random.default_rng(1))
    for x in wave:
        assert np.allclose(x[0:144], x[16:160])
        t1 = x[192:256]
        assert np.allclose(t1, x[256:320])
        assert np.allclose(x[160:192], t1[32:])
        for n in range(2):
            symbol = x[320 + 80 * n:400 + 80 * n]
            assert np.allclose(symbol[:16], symbol[64:])
    # Legacy shift of antenna 1 is -4 samples
    assert np.allclose(wave[1, 192:256], np.roll(wave[0, 192:256], -4))
    assert np.allclose(wave[2, 0:160], np.roll(np.tile(wave[0, 0:16], 10), -2))


def test_short_guard_symbols():
    wave, info = transmit(TxParams(length=100, mcs=5, nss=1, short_gi=True),
                          rng=np.random.default_rng(2))
    start = info.offsets["data"]
    assert (wave.shape[1] - start) == 72 * info.n_sym
    for i in range(info.n_sym):
        symbol = wave[0, start + 72 * i:start + 72 * (i + 1)]
        assert np.allclose(symbol[:8], symbol[64:])
        assert np.allclose(phy.ofdm_demod(symbol[8:]), info.data_bins[i, 0])


@pytest.mark.parametrize("nss, bf, narrow, mcs", [
    (1, False, False, 0), (2, False, False, 7), (4, False, True, 4),
    (1, True, False, 6), (2, True, False, 2), (3, True, True, 7)])
def test_power_normalization(nss, bf, narrow, mcs):
    rng = np.random.default_rng(3)
    channel = random_channel(rng, 4, 4) if bf else None
    wave, info = transmit(TxParams(length=1500, mcs=mcs, nss=nss, beamformed=bf, seed=9,
                                   narrow=narrow, n_tx=4 if bf else None, bf_channel=channel),
                          rng=rng)
    total = np.sum(np.abs(wave) ** 2, axis=0)
    assert abs(np.mean(total) - 1) < 0.03
    if not narrow:
        assert np.isclose(np.mean(total[0:160]), 1.0)
        assert np.isclose(np.mean(total[192:256]), 1.0)


def test_precoder_columns_unitary():
    rng = np.random.default_rng(4)
    channel = random_channel(rng, 3, 4)
    for nss in (1, 2, 3):
        q = precoder(channel, nss)
        for b in phy.USED_BINS:
            assert np.allclose(q[b].conj().T @ q[b], np.eye(nss))
            effective = channel[b] @ q[b]
            gram = effective.conj().T @ effective
            assert np.allclose(gram, np.diag(np.diag(gram)))
            singular = np.linalg.svd(channel[b], compute_uv=False)[:nss]
            assert np.allclose(np.sqrt(np.diag(gram).real), singular)
        assert not q[0].any() and not q[32].any()


def test_beamformed_data_bins():
    rng = np.random.default_rng(5)
    channel = random_channel(rng, 4, 4)
    wave, info = transmit(TxParams(length=80, mcs=2, nss=2, beamformed=True, n_tx=4,
                                   bf_channel=channel), rng=rng)
    start = info.offsets["data"]
    bins = phy.ofdm_demod(wave[:, start + 16:start + 80])
    streams = np.einsum("bts,tb->sb", info.precoder.conj(), bins) * np.sqrt(2)
    assert np.allclose(streams[:, phy.USED_BINS], info.data_bins[0][:, phy.USED_BINS])


def test_header_and_pilots_decode():
    rng = np.random.default_rng(6)
    wave, info = transmit(TxParams(length=321, mcs=1, nss=1, short_gi=True, seed=0x4C), rng=rng)
    coded = []
    for n in range(2):
        bins = phy.ofdm_demod(wave[0, 336 + 80 * n:400 + 80 * n])
        assert np.allclose(bins[phy.PILOT_BINS], phy.pilots(0, n))
        hard = (bins[phy.DATA_BINS].real > 0).astype(np.uint8)
        coded.append(phy.deinterleave(hard, 1, 48, 0))
    fields_sent, ok = phy.parse_header(hard_decode(np.concatenate(coded)))
    assert ok
    assert fields_sent == dict(length=321, mcs=1, nss=1, sgi=1, bf=0, ldpc=0, stbc=0,
                               bw40=0, seed=0x4C)
    for i in range(info.n_sym):
        assert np.array_equal(info.data_bins[i, 0][phy.PILOT_BINS], phy.pilots(0, 2 + i))


def test_header_faults():
    rng = np.random.default_rng(7)
    _, info = transmit(TxParams(length=50, header_crc_error=True), rng=rng)
    assert not phy.parse_header(info.header_bits)[1]
    _, info = transmit(TxParams(length=50, header_override={"mcs": 9}), rng=rng)
    fields, ok = phy.parse_header(info.header_bits)
    assert ok and fields["mcs"] == 9 and info.fields["mcs"] == 9


def test_basic_mode_payload_decodes():
    rng = np.random.default_rng(8)
    user = rng.integers(0, 256, 196, dtype=np.uint8).tobytes()
    params = TxParams(length=200, mcs=4, nss=2, seed=0x33)
    wave, info = transmit(params, payload=user)
    start = info.offsets["data"]
    streams = []
    for s in range(2):
        bits = []
        for i in range(info.n_sym):
            body = wave[s, start + 80 * i + 16:start + 80 * (i + 1)]
            bins = phy.cyclic_shift(phy.ofdm_demod(body), -phy.STREAM_SHIFTS[s]) * np.sqrt(2)
            assert np.allclose(bins[phy.PILOT_BINS], phy.pilots(s, 2 + i))
            hard = slice_bits(bins[phy.DATA_BINS], 4)
            bits.append(phy.deinterleave(hard, 4, 192, s))
        decoded = hard_decode(np.concatenate(bits))
        assert not decoded[-6:].any()
        streams.append(decoded[:-6])
    clear = phy.scramble(phy.stream_merge(streams), 0x33)
    assert phy.bits_to_bytes(clear[:1600]) == user + phy.crc32(user).to_bytes(4, "little")
    assert not clear[1600:].any()


def test_narrow_keeps_samples():
    rng = np.random.default_rng(9)
    user = rng.integers(0, 256, 36, dtype=np.uint8).tobytes()
    normal, _ = transmit(TxParams(length=40, mcs=2, nss=2), payload=user)
    narrow, _ = transmit(TxParams(length=40, mcs=2, nss=2, narrow=True), payload=user)
    assert narrow.shape[1] == 2 * normal.shape[1]
    inner = slice(200, normal.shape[1] - 200)
    assert np.allclose(narrow[:, ::2][:, inner], normal[:, inner], atol=1e-3)


def test_bad_parameters():
    with pytest.raises(ValueError):
        transmit(TxParams(length=4), rng=np.random.default_rng(0))
    with pytest.raises(ValueError):
        transmit(TxParams(nss=2, n_tx=3), rng=np.random.default_rng(0))
    with pytest.raises(ValueError):
        transmit(TxParams(beamformed=True), rng=np.random.default_rng(0))
