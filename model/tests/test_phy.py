import itertools
import zlib

import numpy as np
import pytest

from dvr_model import phy

# Scrambler output from the all-ones state, first bit on the left
SCRAMBLER_ONES = (
    "00001110" "11110010" "11001001" "00000010" "00100110" "00101110"
    "10110110" "00001100" "11010100" "11100111" "10110100" "00101010"
    "11111010" "01010001" "10111000" "1111111")


def crc8_by_division(bits):
    # Remainder of (M(x) x^8 + 0xFF x^34) mod x^8 + x^2 + x + 1, then inverted
    message = 0
    for bit in bits[:34]:
        message = (message << 1) | int(bit)
    value = (message << 8) ^ (0xFF << 34)
    poly = 0x107
    for shift in range(41, 7, -1):
        if value >> shift & 1:
            value ^= poly << (shift - 8)
    return value ^ 0xFF


def test_subcarrier_maps():
    assert len(phy.DATA_K) == 48 and len(phy.PILOT_K) == 4
    assert phy.DATA_K[0] == -26 and phy.DATA_K[-1] == 26
    assert not set(phy.DATA_K) & {-21, -7, 0, 7, 21}
    assert list(phy.DATA_K) == sorted(phy.DATA_K)
    assert phy.k_to_bin(-1) == 63 and phy.k_to_bin(26) == 26
    assert list(phy.bin_to_k([63, 38, 26])) == [-1, -26, 26]


def test_crc32_matches_zlib():
    rng = np.random.default_rng(1)
    for n in (0, 1, 5, 100, 4091):
        data = rng.integers(0, 256, n, dtype=np.uint8).tobytes()
        assert phy.crc32(data) == zlib.crc32(data)
    framed = phy.append_crc32(b"dover")
    assert framed[-4:] == zlib.crc32(b"dover").to_bytes(4, "little")
    assert phy.check_crc32(framed)
    assert not phy.check_crc32(framed[:-1] + bytes([framed[-1] ^ 1]))


def test_crc8_known_values():
    zero = np.zeros(34, np.uint8)
    # 0xFF x^34 mod x^8 + x^2 + x + 1 is 0x4D, sent inverted
    assert crc8_by_division(zero) == 0xB2
    assert phy.crc8_header(zero) == 0xB2
    rng = np.random.default_rng(2)
    for _ in range(200):
        bits = rng.integers(0, 2, 34)
        assert phy.crc8_header(bits) == crc8_by_division(bits)


def test_scrambler_sequence():
    seq = phy.scrambler(0x7F, 254)
    assert "".join(map(str, seq[:127])) == SCRAMBLER_ONES
    assert np.array_equal(seq[:127], seq[127:])
    for seed in (1, 0x35, 0x7F):
        seq = phy.scrambler(seed, 127 * 2)
        assert np.array_equal(seq[:127], seq[127:])
        assert all(not np.array_equal(seq[:127], np.roll(seq[:127], d)) for d in range(1, 127))
    bits = np.random.default_rng(3).integers(0, 2, 500).astype(np.uint8)
    assert np.array_equal(phy.scramble(phy.scramble(bits, 0x5A), 0x5A), bits)


def test_pilot_polarity_and_values():
    expected = [1 - 2 * int(c) for c in SCRAMBLER_ONES]
    assert [phy.pilot_polarity(n) for n in range(127)] == expected
    assert phy.pilot_polarity(127) == phy.pilot_polarity(0)
    # stream 1 on symbol 1: c_1 * P[1][(p + 1) mod 4]
    assert list(phy.pilots(1, 1)) == [1 * v for v in (-1, 1, -1, 1)]
    assert list(phy.pilots(0, 4)) == [-1, -1, -1, -1]


def test_encoder_impulse_response():
    coded = phy.conv_encode([1, 0, 0, 0, 0, 0, 0, 0])
    a = coded[0::2]
    b = coded[1::2]
    taps0 = [int(c) for c in format(0o133, "07b")]
    taps1 = [int(c) for c in format(0o171, "07b")]
    assert list(a[:7]) == taps0 and list(b[:7]) == taps1
    assert not a[7:].any() and not b[7:].any()


def test_encoder_linearity():
    rng = np.random.default_rng(4)
    x = rng.integers(0, 2, 60)
    y = rng.integers(0, 2, 60)
    assert np.array_equal(phy.conv_encode(x ^ y), phy.conv_encode(x) ^ phy.conv_encode(y))


def test_puncture_lengths_and_pattern():
    coded = np.arange(2 * 216)
    assert len(phy.puncture(coded, (1, 2))) == 432
    assert len(phy.puncture(coded, (2, 3))) == 324
    assert len(phy.puncture(coded, (3, 4))) == 288
    # A0 B0 A1 B2 kept at 3/4
    assert list(phy.puncture(np.arange(12), (3, 4))) == [0, 1, 2, 5, 6, 7, 8, 11]
    assert list(phy.puncture(np.arange(8), (2, 3))) == [0, 1, 2, 4, 5, 6]
    for rate in ((1, 2), (2, 3), (3, 4)):
        kept = phy.puncture(np.arange(1, 433), rate)
        restored = phy.depuncture(kept, rate, 432)
        positions = np.flatnonzero(restored)
        assert np.array_equal(restored[positions], positions + 1)


def test_interleaver_inverse_all_modes():
    rng = np.random.default_rng(5)
    for entry, stream in itertools.product(phy.MCS_TABLE, range(4)):
        r = phy.interleave_map(entry.nbpsc, entry.ncbps, stream)
        assert sorted(r) == list(range(entry.ncbps))
        bits = rng.integers(0, 2, 3 * entry.ncbps)
        inter = phy.interleave(bits, entry.nbpsc, entry.ncbps, stream)
        assert np.array_equal(phy.deinterleave(inter, entry.nbpsc, entry.ncbps, stream), bits)
        llr = rng.normal(size=entry.ncbps)
        back = phy.interleave(phy.deinterleave(llr, entry.nbpsc, entry.ncbps, stream),
                              entry.nbpsc, entry.ncbps, stream)
        assert np.array_equal(back, llr)


def test_interleaver_first_permutation():
    # BPSK stream 0 is the plain 16-column block interleaver
    r = phy.interleave_map(1, 48, 0)
    assert list(r[:4]) == [0, 3, 6, 9] and r[16] == 1 and r[47] == 47
    # stream 2 rotates by 11 bits further than stream 0 (J = 1)
    r2 = phy.interleave_map(2, 96, 2)
    assert np.array_equal(r2, (phy.interleave_map(2, 96, 0) - 22) % 96)


def test_constellations():
    expected_axis = {1: {(0,): -1, (1,): 1},
                     2: {(0, 0): -3, (0, 1): -1, (1, 1): 1, (1, 0): 3},
                     3: {(0, 0, 0): -7, (0, 0, 1): -5, (0, 1, 1): -3, (0, 1, 0): -1,
                         (1, 1, 0): 1, (1, 1, 1): 3, (1, 0, 1): 5, (1, 0, 0): 7}}
    scales = {1: 1, 2: np.sqrt(2), 4: np.sqrt(10), 6: np.sqrt(42)}
    for nbpsc in (1, 2, 4, 6):
        points = phy.constellation(nbpsc)
        assert np.isclose(np.mean(np.abs(points) ** 2), 1.0)
        half = max(nbpsc // 2, 1)
        for bits in itertools.product((0, 1), repeat=nbpsc):
            point = phy.map_bits(bits, nbpsc)[0] * scales[nbpsc]
            if nbpsc == 1:
                assert point == expected_axis[1][bits]
            else:
                assert np.isclose(point.real, expected_axis[half][bits[:half]])
                assert np.isclose(point.imag, expected_axis[half][bits[half:]])
        # nearest neighbours differ in one bit
        step = 2 / scales[nbpsc]
        for a, b in itertools.combinations(range(2 ** nbpsc), 2):
            if np.isclose(abs(points[a] - points[b]), step):
                assert bin(a ^ b).count("1") == 1


@pytest.mark.parametrize("length, mcs, nss, nsym, npad", [
    (4095, 0, 1, 1366, 18),
    (5, 0, 1, 2, 2),
    (200, 7, 4, 2, 104),
    (4095, 7, 4, 38, 48),
    (100, 3, 2, 6, 52),
    (9, 0, 3, 2, 54),
    (24, 1, 1, 6, 18),
    (105, 0, 4, 9, 0),
])
def test_n_sym_n_pad(length, mcs, nss, nsym, npad):
    assert phy.n_sym(length, mcs, nss) == nsym
    assert phy.n_pad(length, mcs, nss) == npad


def test_stream_parse_merge():
    bits = np.arange(24)
    streams = phy.stream_parse(bits, 3)
    assert list(streams[1][:3]) == [1, 4, 7]
    assert np.array_equal(phy.stream_merge(streams), bits)


def test_header_round_trip():
    fields = dict(length=1234, mcs=5, nss=3, sgi=1, bf=1, seed=0x5B)
    bits = phy.header_bits(fields)
    assert len(bits) == 48 and not bits[42:].any()
    assert phy.bits_to_int(bits[0:12]) == 1234 and bits[18] == 1
    parsed, ok = phy.parse_header(bits)
    assert ok
    assert parsed == dict(fields, ldpc=0, stbc=0, bw40=0)
    for position in (0, 17, 33, 36):
        bad = bits.copy()
        bad[position] ^= 1
        assert not phy.parse_header(bad)[1]
    assert phy.header_supported(parsed)
    assert not phy.header_supported(dict(parsed, mcs=9))
    assert not phy.header_supported(parsed, n_streams=2)
    assert not phy.header_supported(dict(parsed, seed=0))
    assert not phy.header_supported(dict(parsed, length=4))


def test_training_sequences():
    stf = phy.stf_bins()
    assert np.isclose(np.sum(np.abs(stf) ** 2), 52)
    assert np.count_nonzero(phy.ltf_bins()) == 52
    assert phy.ltf_bins()[phy.k_to_bin(-26)] == -1 and phy.ltf_bins()[phy.k_to_bin(26)] == -1
    p = phy.P_MATRIX
    assert np.array_equal(p @ p.T, 4 * np.eye(4))
    assert np.array_equal(p[:2, :2] @ p[:2, :2].T, 2 * np.eye(2))


def test_ofdm_symbol_and_shift():
    rng = np.random.default_rng(6)
    bins = np.zeros(64, complex)
    bins[phy.USED_BINS] = rng.choice([-1, 1], 52)
    body = phy.ofdm_body(bins)
    assert np.isclose(np.mean(np.abs(body) ** 2), 1.0)
    k = phy.bin_to_k(np.arange(64))
    direct = np.array([np.sum(bins * np.exp(2j * np.pi * k * n / 64)) for n in range(64)])
    assert np.allclose(body, direct / np.sqrt(52))
    assert np.allclose(phy.ofdm_demod(body), bins)
    sym = phy.ofdm_symbol(bins, 16, shift=-4)
    assert np.allclose(sym[16:], np.roll(body, -4))
    assert np.allclose(sym[:16], sym[-16:])
    assert len(phy.ofdm_symbol(bins, 8)) == 72


def test_payload_chain_lengths():
    payload = bytes(range(50))
    for mcs, nss in ((0, 1), (7, 4), (6, 3)):
        entry = phy.MCS_TABLE[mcs]
        nsym = phy.n_sym(50, mcs, nss)
        streams = phy.payload_stream_bits(payload, mcs, nss, 0x11)
        assert all(len(s) == nsym * entry.ndbps and not s[-6:].any() for s in streams)
        merged = phy.stream_merge([s[:-6] for s in streams])
        clear = phy.scramble(merged, 0x11)
        assert phy.bits_to_bytes(clear[:400]) == payload
        assert not clear[400:].any()
        symbols = phy.payload_data_symbols(payload, mcs, nss, 0x11)
        assert symbols.shape == (nsym, nss, 48)
