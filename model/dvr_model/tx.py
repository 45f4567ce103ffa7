"""Dover-RX packet transmitter."""

from dataclasses import dataclass

import numpy as np
from scipy.signal import resample_poly

from . import phy


@dataclass
class TxParams:
    """Packet parameters.

    length counts payload bytes including the CRC-32. bf_channel is the
    channel known to a beamforming transmitter, shape (64, n_rx, n_tx) per
    FFT bin. header_override replaces header fields after the payload is
    encoded (for example mcs=9 to send an unsupported header over an MCS 0
    body), and header_crc_error inverts one CRC-8 bit.
    """
    length: int = 100
    mcs: int = 0
    nss: int = 1
    short_gi: bool = False
    beamformed: bool = False
    seed: int = 0x5D
    narrow: bool = False
    n_tx: int = None
    bf_channel: np.ndarray = None
    header_override: dict = None
    header_crc_error: bool = False


@dataclass
class TxInfo:
    """What the transmitter sent, for the receiver's expected results."""
    fields: dict
    payload: bytes
    n_sym: int
    n_ltf: int
    n_tx: int
    offsets: dict
    n_samples: int
    header_bits: np.ndarray
    header_bins: np.ndarray
    training_bins: np.ndarray
    data_bins: np.ndarray
    precoder: np.ndarray = None


def transmit_antennas(params):
    """Number of transmit antennas the parameters imply."""
    if params.n_tx is not None:
        return params.n_tx
    if params.beamformed and params.bf_channel is not None:
        return params.bf_channel.shape[2]
    return params.nss


def precoder(bf_channel, nss):
    """Q_k per FFT bin, shape (64, n_tx, nss): first nss right singular vectors.

    Bins outside the 52 used subcarriers are left at zero.
    """
    bf_channel = np.asarray(bf_channel)
    n_tx = bf_channel.shape[2]
    q = np.zeros((phy.FFT_SIZE, n_tx, nss), complex)
    for b in phy.USED_BINS:
        _, _, vh = np.linalg.svd(bf_channel[b])
        q[b] = vh.conj().T[:, :nss]
    return q


def _spatial_map(stream_bins, params, n_tx, q):
    # stream_bins (nss, 64) -> antenna bins (n_tx, 64)
    nss = stream_bins.shape[0]
    if params.beamformed:
        return np.einsum("bts,sb->tb", q, stream_bins) / np.sqrt(nss)
    out = np.empty((n_tx, phy.FFT_SIZE), complex)
    for s in range(nss):
        out[s] = phy.cyclic_shift(stream_bins[s], phy.STREAM_SHIFTS[s])
    return out / np.sqrt(n_tx)


def _check(params, n_tx):
    if not phy.LENGTH_MIN <= params.length <= phy.LENGTH_MAX:
        raise ValueError(f"length {params.length} out of range")
    if not 0 <= params.mcs < len(phy.MCS_TABLE):
        raise ValueError(f"MCS {params.mcs} cannot be encoded, use header_override")
    if not 1 <= params.nss <= phy.MAX_STREAMS or not 1 <= n_tx <= 4:
        raise ValueError("stream or antenna count out of range")
    if params.beamformed:
        if params.bf_channel is None:
            raise ValueError("beamformed mode needs bf_channel")
        if n_tx < params.nss or params.bf_channel.shape[2] != n_tx:
            raise ValueError("beamformed mode needs n_tx >= nss matching bf_channel")
    elif n_tx != params.nss:
        raise ValueError("basic mode sends stream s on antenna s, so n_tx must equal nss")


def transmit(params, payload=None, rng=None):
    """Build one packet.

    payload holds length - 4 bytes of user data (random from rng when None);
    the CRC-32 is appended here. Returns (wave, info): wave is n_tx x n complex
    at 20 MS/s with unit average power summed over the antennas.
    """
    n_tx = transmit_antennas(params)
    _check(params, n_tx)
    if rng is None:
        rng = np.random.default_rng()
    if payload is None:
        payload = rng.integers(0, 256, params.length - 4, dtype=np.uint8).tobytes()
    if len(payload) != params.length - 4:
        raise ValueError("payload must hold length - 4 bytes")
    payload = phy.append_crc32(payload)

    nss = params.nss
    gi = phy.GI_SHORT if params.short_gi else phy.GI_LONG
    nsym = phy.n_sym(params.length, params.mcs, nss)
    nltf = phy.n_ltf(nss)
    q = precoder(params.bf_channel, nss) if params.beamformed else None

    # Header bits
    fields = dict(length=params.length, mcs=params.mcs, nss=nss, sgi=int(params.short_gi),
                  bf=int(params.beamformed), ldpc=0, stbc=0, bw40=0, seed=params.seed)
    if params.header_override:
        fields.update(params.header_override)
    hdr_bits = phy.header_bits(fields)
    if params.header_crc_error:
        hdr_bits[phy.HDR_CRC_LSB] ^= 1
    hdr_data = phy.header_data_symbols(bits=hdr_bits)
    hdr_bins = np.array([phy.symbol_bins(hdr_data[n], phy.pilots(0, n))
                         for n in range(phy.HDR_SYMS)])

    # Legacy part, all antennas with the legacy shifts
    legacy = []
    for a in range(n_tx):
        shift = phy.LEGACY_SHIFTS[a]
        parts = [phy.stf_field(shift), phy.ltf_field(shift)]
        parts += [phy.ofdm_symbol(b, phy.GI_LONG, shift) for b in hdr_bins]
        legacy.append(np.concatenate(parts))
    legacy = np.array(legacy) / np.sqrt(n_tx)

    # Stream training
    training_bins = np.array([[phy.P_MATRIX[s][n] * phy.ltf_bins() for s in range(nss)]
                              for n in range(nltf)])
    training = [phy.ofdm_symbol(_spatial_map(b, params, n_tx, q), phy.GI_LONG)
                for b in training_bins]

    # Data
    values = phy.payload_data_symbols(payload, params.mcs, nss, params.seed)
    data_bins = np.array([[phy.symbol_bins(values[i, s], phy.pilots(s, phy.HDR_SYMS + i))
                           for s in range(nss)] for i in range(nsym)])
    data = [phy.ofdm_symbol(_spatial_map(b, params, n_tx, q), gi) for b in data_bins]

    wave = np.concatenate([legacy] + training + data, axis=1)

    offsets = {"stf": 0, "ltf": phy.STF_LEN, "header": phy.STF_LEN + phy.LTF_LEN,
               "training": phy.PREAMBLE_LEN,
               "data": phy.PREAMBLE_LEN + nltf * phy.SYM_LONG,
               "end": wave.shape[1]}

    # Narrow mode runs the same waveform at 10 MS/s
    if params.narrow:
        wave = resample_poly(wave, 2, 1, axis=1)
        offsets = {key: 2 * value for key, value in offsets.items()}

    info = TxInfo(fields=fields, payload=payload, n_sym=nsym, n_ltf=nltf, n_tx=n_tx,
                  offsets=offsets, n_samples=wave.shape[1], header_bits=hdr_bits,
                  header_bins=hdr_bins, training_bins=training_bins, data_bins=data_bins,
                  precoder=q)
    return wave, info


def packet_samples(length, mcs, nss, short_gi=False, narrow=False):
    """Packet length in samples at 20 MS/s."""
    gi = phy.GI_SHORT if short_gi else phy.GI_LONG
    n = (phy.PREAMBLE_LEN + phy.n_ltf(nss) * phy.SYM_LONG
         + phy.n_sym(length, mcs, nss) * (phy.FFT_SIZE + gi))
    return 2 * n if narrow else n
