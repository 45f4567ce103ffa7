"""Dover-RX air interface: constants, sequences and bit-level processing."""

from dataclasses import dataclass

import numpy as np

# Numerology
FFT_SIZE = 64
GI_LONG = 16
GI_SHORT = 8
SYM_LONG = FFT_SIZE + GI_LONG
SYM_SHORT = FFT_SIZE + GI_SHORT
FS = 20e6
FS_NARROW = 10e6
STF_LEN = 160
STF_PERIOD = 16
LTF_GI = 32
LTF_LEN = LTF_GI + 2 * FFT_SIZE
HDR_SYMS = 2
HDR_LEN = HDR_SYMS * SYM_LONG
PREAMBLE_LEN = STF_LEN + LTF_LEN + HDR_LEN
NUM_USED = 52
NUM_DATA = 48
NUM_PILOTS = 4
LENGTH_MIN = 5
LENGTH_MAX = 4095
MAX_STREAMS = 4
TAIL_BITS = 6

# Subcarrier maps
USED_K = np.array([k for k in range(-26, 27) if k != 0])
PILOT_K = np.array([-21, -7, 7, 21])
DATA_K = np.array([k for k in USED_K if k not in PILOT_K])
USED_BINS = USED_K % FFT_SIZE
PILOT_BINS = PILOT_K % FFT_SIZE
DATA_BINS = DATA_K % FFT_SIZE


def k_to_bin(k):
    """FFT bin of subcarrier k."""
    return np.asarray(k) % FFT_SIZE


def bin_to_k(b):
    """Subcarrier index of FFT bin b (-32..31)."""
    b = np.asarray(b) % FFT_SIZE
    return np.where(b >= FFT_SIZE // 2, b - FFT_SIZE, b)


# Short training, k = -24..24 in steps of 4 without 0
STF_K = np.array([-24, -20, -16, -12, -8, -4, 4, 8, 12, 16, 20, 24])
STF_VALUES = np.sqrt(13 / 6) * np.array(
    [-1 + 1j, 1 + 1j, 1 - 1j, -1 - 1j, 1 - 1j, 1 + 1j,
     1 + 1j, 1 - 1j, 1 + 1j, 1 - 1j, 1 + 1j, -1 + 1j])

# Long training, k = -26..-1, 1..26, bit 1 -> -1
LTF_BITS = "1101001011001000110101110010000001111111100111110111"
LTF_VALUES = np.array([1.0 - 2.0 * int(c) for c in LTF_BITS])

# Stream training cover, row = stream, column = training symbol
P_MATRIX = np.array([[1, 1, 1, 1],
                     [1, -1, 1, -1],
                     [1, 1, -1, -1],
                     [1, -1, -1, 1]])

LEGACY_SHIFTS = (0, -4, -2, -6)
STREAM_SHIFTS = (0, -8, -4, -12)
N_LTF = {1: 1, 2: 2, 3: 4, 4: 4}


def stf_bins():
    """STF spectrum over the 64 FFT bins."""
    bins = np.zeros(FFT_SIZE, complex)
    bins[STF_K % FFT_SIZE] = STF_VALUES
    return bins


def ltf_bins():
    """LTF spectrum L[k] over the 64 FFT bins."""
    bins = np.zeros(FFT_SIZE, complex)
    bins[USED_BINS] = LTF_VALUES
    return bins


def n_ltf(nss):
    """Number of stream training symbols for nss streams."""
    return N_LTF[nss]


# Time and frequency domain

def cyclic_shift(bins, shift):
    """Apply a cyclic shift of `shift` samples to a 64-bin spectrum.

    A shift of -4 gives x_a[n] = x[(n + 4) mod 64]. Works on the last axis.
    """
    phase = np.exp(-2j * np.pi * np.arange(FFT_SIZE) * shift / FFT_SIZE)
    return np.asarray(bins) * phase


def ofdm_body(bins):
    """64-sample body of a 64-bin spectrum, 1/sqrt(52) scaling."""
    return np.fft.ifft(bins, axis=-1) * (FFT_SIZE / np.sqrt(NUM_USED))


def ofdm_demod(body):
    """64-bin spectrum of a 64-sample body, the inverse of ofdm_body."""
    return np.fft.fft(body, axis=-1) * (np.sqrt(NUM_USED) / FFT_SIZE)


def add_guard(body, gi):
    """Prefix the last gi samples of the body (last axis)."""
    body = np.asarray(body)
    return np.concatenate([body[..., FFT_SIZE - gi:], body], axis=-1)


def ofdm_symbol(bins, gi=GI_LONG, shift=0):
    """Time-domain symbol (guard plus body) of a 64-bin spectrum."""
    return add_guard(ofdm_body(cyclic_shift(bins, shift)), gi)


def stf_field(shift=0):
    """160-sample short training field for one antenna."""
    body = ofdm_body(cyclic_shift(stf_bins(), shift))
    return np.tile(body, 3)[:STF_LEN]


def ltf_field(shift=0):
    """160-sample long training field: 32-sample guard, T1, T2."""
    body = ofdm_body(cyclic_shift(ltf_bins(), shift))
    return np.concatenate([body[FFT_SIZE - LTF_GI:], body, body])


def symbol_bins(data, pilots):
    """Place 48 data values and 4 pilot values on the 64 FFT bins."""
    bins = np.zeros(FFT_SIZE, complex)
    bins[DATA_BINS] = data
    bins[PILOT_BINS] = pilots
    return bins


# Scrambler and pilots

def scrambler(seed, nbits):
    """Scrambler output bits for initial state seed (x7..x1 = seed[6:0])."""
    state = seed & 0x7F
    out = np.empty(nbits, np.uint8)
    for i in range(nbits):
        f = ((state >> 6) ^ (state >> 3)) & 1
        state = ((state << 1) | f) & 0x7F
        out[i] = f
    return out


def scramble(bits, seed):
    """XOR bits with the scrambler sequence; descrambling is the same call."""
    bits = np.asarray(bits, np.uint8)
    return bits ^ scrambler(seed, len(bits))


_POLARITY_BITS = scrambler(0x7F, 127)


def pilot_polarity(n):
    """Pilot polarity c_n (+1 or -1) of OFDM symbol n (header symbols are 0, 1)."""
    return 1 - 2 * int(_POLARITY_BITS[n % 127])


def pilot(s, p, n):
    """Pilot value of stream s, pilot index p, OFDM symbol n."""
    return pilot_polarity(n) * int(P_MATRIX[s][(p + n) % 4])


def pilots(s, n):
    """The four pilot values of stream s on symbol n."""
    return np.array([pilot(s, p, n) for p in range(NUM_PILOTS)], float)


# CRCs

def crc8_header(bits):
    """Header CRC-8 over bits 0..33, returned as the sent value (after final XOR)."""
    c = 0xFF
    for bit in bits[:34]:
        fb = ((c >> 7) & 1) ^ int(bit)
        c = (c << 1) & 0xFF
        if fb:
            c ^= 0x07
    return c ^ 0xFF


def _crc32_table():
    table = []
    for byte in range(256):
        c = byte
        for _ in range(8):
            c = (c >> 1) ^ 0xEDB88320 if c & 1 else c >> 1
        table.append(c)
    return table


_CRC32_TABLE = _crc32_table()


def crc32(data):
    """IEEE 802.3 CRC-32 of a byte string."""
    c = 0xFFFFFFFF
    for byte in bytes(data):
        c = (c >> 8) ^ _CRC32_TABLE[(c ^ byte) & 0xFF]
    return c ^ 0xFFFFFFFF


def append_crc32(data):
    """Data followed by its CRC-32, least significant byte first."""
    data = bytes(data)
    return data + crc32(data).to_bytes(4, "little")


def check_crc32(payload):
    """True when the last 4 bytes are the CRC-32 of the rest."""
    payload = bytes(payload)
    if len(payload) < 5:
        return False
    return crc32(payload[:-4]) == int.from_bytes(payload[-4:], "little")


# Bits and bytes

def bytes_to_bits(data):
    """Bits of a byte string, byte 0 first, LSB first."""
    arr = np.frombuffer(bytes(data), np.uint8)
    return np.unpackbits(arr, bitorder="little")


def bits_to_bytes(bits):
    """Inverse of bytes_to_bits; the bit count must be a multiple of 8."""
    return np.packbits(np.asarray(bits, np.uint8), bitorder="little").tobytes()


def int_to_bits(value, width):
    """LSB-first bits of an integer."""
    return np.array([(value >> i) & 1 for i in range(width)], np.uint8)


def bits_to_int(bits):
    """Integer of LSB-first bits."""
    return sum(int(b) << i for i, b in enumerate(bits))


# Header

HDR_BITS = 48
HDR_CRC_LSB = 34
HDR_FIELDS = ("length", "mcs", "nss", "sgi", "bf", "ldpc", "stbc", "bw40", "seed")


def header_bits(fields):
    """48 header bits from a dict of fields, CRC-8 and tail included.

    Keys: length, mcs, nss (1..4), sgi, bf, seed, and optionally ldpc, stbc,
    bw40 and reserved (default 0).
    """
    bits = np.zeros(HDR_BITS, np.uint8)
    bits[0:12] = int_to_bits(fields["length"], 12)
    bits[12:16] = int_to_bits(fields["mcs"], 4)
    bits[16:18] = int_to_bits(fields["nss"] - 1, 2)
    bits[18] = fields["sgi"]
    bits[19] = fields["bf"]
    bits[20] = fields.get("ldpc", 0)
    bits[21] = fields.get("stbc", 0)
    bits[22] = fields.get("bw40", 0)
    bits[23:30] = int_to_bits(fields["seed"], 7)
    bits[30:34] = int_to_bits(fields.get("reserved", 0), 4)
    crc = crc8_header(bits)
    bits[34:42] = [(crc >> (7 - i)) & 1 for i in range(8)]
    return bits


def parse_header(bits):
    """(fields, crc_ok) from 48 (or at least 42) received header bits."""
    bits = np.asarray(bits, np.uint8)
    fields = {
        "length": bits_to_int(bits[0:12]),
        "mcs": bits_to_int(bits[12:16]),
        "nss": bits_to_int(bits[16:18]) + 1,
        "sgi": int(bits[18]),
        "bf": int(bits[19]),
        "ldpc": int(bits[20]),
        "stbc": int(bits[21]),
        "bw40": int(bits[22]),
        "seed": bits_to_int(bits[23:30]),
    }
    sent = sum(int(bits[34 + i]) << (7 - i) for i in range(8))
    return fields, sent == crc8_header(bits)


def header_word(fields):
    """Header bits 0..29 as the record word W2 holds them."""
    return bits_to_int(header_bits(fields)[:30])


def header_supported(fields, n_streams=MAX_STREAMS, n_chains=4):
    """True when a receiver with n_streams and n_chains can take this header."""
    return (fields["mcs"] < len(MCS_TABLE)
            and not fields["ldpc"] and not fields["stbc"] and not fields["bw40"]
            and fields["nss"] <= n_streams and fields["nss"] <= n_chains
            and fields["length"] >= LENGTH_MIN and fields["seed"] != 0)


# MCS

@dataclass(frozen=True)
class Mcs:
    """One row of the MCS table (per stream)."""
    modulation: str
    rate: tuple
    nbpsc: int
    ncbps: int
    ndbps: int


MCS_TABLE = (
    Mcs("BPSK", (1, 2), 1, 48, 24),
    Mcs("BPSK", (3, 4), 1, 48, 36),
    Mcs("QPSK", (1, 2), 2, 96, 48),
    Mcs("QPSK", (3, 4), 2, 96, 72),
    Mcs("16-QAM", (1, 2), 4, 192, 96),
    Mcs("16-QAM", (3, 4), 4, 192, 144),
    Mcs("64-QAM", (2, 3), 6, 288, 192),
    Mcs("64-QAM", (3, 4), 6, 288, 216),
)


def n_sym(length, mcs, nss):
    """Number of data symbols for LENGTH bytes."""
    ndbps = MCS_TABLE[mcs].ndbps
    return -(-(8 * length + TAIL_BITS * nss) // (nss * ndbps))


def n_pad(length, mcs, nss):
    """Number of pad bits appended to the payload before scrambling."""
    ndbps = MCS_TABLE[mcs].ndbps
    return nss * (n_sym(length, mcs, nss) * ndbps - TAIL_BITS) - 8 * length


# Stream parser

def stream_parse(bits, nss):
    """Deal bits to nss streams in turn; bit i goes to stream i mod nss."""
    bits = np.asarray(bits)
    return [bits[s::nss] for s in range(nss)]


def stream_merge(streams):
    """Inverse of stream_parse for streams of equal length."""
    return np.stack([np.asarray(s) for s in streams], axis=1).reshape(-1)


# Convolutional code

G0 = 0o133
G1 = 0o171
CODE_K = 7


def _parity(x):
    return bin(x).count("1") & 1


_ENC_A = np.array([_parity(r & G0) for r in range(128)], np.uint8)
_ENC_B = np.array([_parity(r & G1) for r in range(128)], np.uint8)


def encoder_output(state, bit):
    """(A, B) for input bit from state (last 6 input bits, newest in the MSB)."""
    reg = (bit << 6) | state
    return int(_ENC_A[reg]), int(_ENC_B[reg])


def next_state(state, bit):
    """Trellis state after input bit."""
    return (bit << 5) | (state >> 1)


def conv_encode(bits):
    """Rate 1/2 K=7 encoding from state 0; output A0 B0 A1 B1 ..."""
    bits = np.asarray(bits, np.uint8)
    out = np.empty(2 * len(bits), np.uint8)
    state = 0
    for i, bit in enumerate(bits):
        reg = (int(bit) << 6) | state
        out[2 * i] = _ENC_A[reg]
        out[2 * i + 1] = _ENC_B[reg]
        state = reg >> 1
    return out


PUNCTURE_MASKS = {
    (1, 2): np.array([1, 1], bool),
    (2, 3): np.array([1, 1, 1, 0], bool),
    (3, 4): np.array([1, 1, 1, 0, 0, 1], bool),
}


def puncture(coded, rate):
    """Drop punctured positions from A0 B0 A1 B1 ... for rate (1,2), (2,3) or (3,4)."""
    coded = np.asarray(coded)
    mask = PUNCTURE_MASKS[tuple(rate)]
    keep = np.resize(mask, len(coded))
    return coded[keep]


def depuncture(values, rate, n_coded=None):
    """Re-insert zeros at punctured positions (LLRs or bits).

    n_coded is the mother-code length; by default the shortest one that
    holds all the values at this rate.
    """
    values = np.asarray(values)
    mask = PUNCTURE_MASKS[tuple(rate)]
    if n_coded is None:
        periods = -(-len(values) // int(mask.sum()))
        n_coded = periods * len(mask)
    keep = np.resize(mask, n_coded)
    if keep.sum() != len(values):
        raise ValueError("value count does not match the punctured length")
    out = np.zeros(n_coded, dtype=values.dtype)
    out[keep] = values
    return out


# Interleaver

N_COL = 16
N_ROT = 11
_STREAM_ROTATION = (0, 2, 1, 3)


def interleave_map(nbpsc, ncbps, stream):
    """Output position r of each input coded bit k in one symbol."""
    n_row = 3 * nbpsc
    s_ = max(nbpsc // 2, 1)
    k = np.arange(ncbps)
    i = n_row * (k % N_COL) + k // N_COL
    j = s_ * (i // s_) + (i + ncbps - (N_COL * i) // ncbps) % s_
    return (j - _STREAM_ROTATION[stream] * N_ROT * nbpsc) % ncbps


def interleave(bits, nbpsc, ncbps, stream):
    """Interleave one or more whole symbols of coded bits of one stream."""
    bits = np.asarray(bits)
    r = interleave_map(nbpsc, ncbps, stream)
    blocks = bits.reshape(-1, ncbps)
    out = np.empty_like(blocks)
    out[:, r] = blocks
    return out.reshape(bits.shape)


def deinterleave(values, nbpsc, ncbps, stream):
    """Inverse of interleave; takes bits or LLRs."""
    values = np.asarray(values)
    r = interleave_map(nbpsc, ncbps, stream)
    blocks = values.reshape(-1, ncbps)
    return blocks[:, r].reshape(values.shape)


# Constellations

# Axis level per bit group, indexed with the first bit as the MSB
PAM_LEVELS = {
    1: np.array([-1, 1]),
    2: np.array([-3, -1, 3, 1]),
    3: np.array([-7, -5, -1, -3, 7, 5, 1, 3]),
}
QAM_SCALE = {1: 1.0, 2: 1 / np.sqrt(2), 4: 1 / np.sqrt(10), 6: 1 / np.sqrt(42)}


def constellation(nbpsc):
    """All 2^nbpsc points, indexed by the subcarrier's bits with b0 as the MSB."""
    index = np.arange(2 ** nbpsc)
    if nbpsc == 1:
        return PAM_LEVELS[1][index].astype(complex)
    half = nbpsc // 2
    i_part = PAM_LEVELS[half][index >> half]
    q_part = PAM_LEVELS[half][index & ((1 << half) - 1)]
    return QAM_SCALE[nbpsc] * (i_part + 1j * q_part)


def map_bits(bits, nbpsc):
    """Map bits to points, nbpsc bits per point, first bit first."""
    groups = np.asarray(bits, np.int64).reshape(-1, nbpsc)
    weights = 1 << np.arange(nbpsc - 1, -1, -1)
    return constellation(nbpsc)[groups @ weights]


# Composite encoders

def header_data_symbols(fields=None, bits=None):
    """BPSK data values (2 x 48) of the header, from fields or from 48 raw bits."""
    if bits is None:
        bits = header_bits(fields)
    coded = conv_encode(bits)
    symbols = []
    for n in range(HDR_SYMS):
        block = interleave(coded[n * NUM_DATA:(n + 1) * NUM_DATA], 1, NUM_DATA, 0)
        symbols.append(map_bits(block, 1))
    return np.array(symbols)


def payload_stream_bits(payload, mcs, nss, seed):
    """Per-stream encoder input bits: scrambled payload and pad, then 6 zero tail bits."""
    length = len(payload)
    nsym = n_sym(length, mcs, nss)
    bits = np.concatenate([bytes_to_bits(payload),
                           np.zeros(n_pad(length, mcs, nss), np.uint8)])
    streams = stream_parse(scramble(bits, seed), nss)
    tail = np.zeros(TAIL_BITS, np.uint8)
    out = [np.concatenate([s, tail]) for s in streams]
    assert all(len(s) == nsym * MCS_TABLE[mcs].ndbps for s in out)
    return out


def payload_coded_bits(payload, mcs, nss, seed):
    """Per-stream interleaved coded bits, n_sym x N_CBPS each."""
    entry = MCS_TABLE[mcs]
    out = []
    for s, bits in enumerate(payload_stream_bits(payload, mcs, nss, seed)):
        coded = puncture(conv_encode(bits), entry.rate)
        out.append(interleave(coded, entry.nbpsc, entry.ncbps, s))
    return out


def payload_data_symbols(payload, mcs, nss, seed):
    """Data values per symbol and stream, shape (n_sym, nss, 48)."""
    entry = MCS_TABLE[mcs]
    coded = payload_coded_bits(payload, mcs, nss, seed)
    points = [map_bits(c, entry.nbpsc).reshape(-1, NUM_DATA) for c in coded]
    return np.stack(points, axis=1)
