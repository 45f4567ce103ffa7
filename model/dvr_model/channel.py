"""Channel and impairment models at 20 MS/s."""

from dataclasses import dataclass

import numpy as np
from scipy.signal import fftconvolve
from scipy.signal.windows import kaiser

from . import phy

FS = phy.FS
TAP_SPACING = 1 / FS


@dataclass
class Channel:
    """Tapped delay line per antenna pair, taps (n_rx, n_tx, L) at 20 MS/s.

    nominal_gain is the mean power gain that SNR and level settings refer to:
    1 for the random channels, which are normalized to unit mean power.
    """
    taps: np.ndarray
    nominal_gain: float = 1.0

    @property
    def n_rx(self):
        return self.taps.shape[0]

    @property
    def n_tx(self):
        return self.taps.shape[1]

    def freq_response(self, narrow=False):
        """H per FFT bin, shape (64, n_rx, n_tx), as the receiver sees it after its FFT."""
        k = phy.bin_to_k(np.arange(phy.FFT_SIZE))
        period = 2 * phy.FFT_SIZE if narrow else phy.FFT_SIZE
        delay = np.arange(self.taps.shape[2])
        phase = np.exp(-2j * np.pi * np.outer(k, delay) / period)
        return np.einsum("rtl,bl->brt", self.taps, phase)

    def apply(self, wave):
        """Convolve an n_tx x n waveform; returns n_rx x (n + L - 1)."""
        wave = np.atleast_2d(wave)
        if wave.shape[0] != self.n_tx:
            raise ValueError("waveform antenna count does not match the channel")
        length = wave.shape[1] + self.taps.shape[2] - 1
        out = np.zeros((self.n_rx, length), complex)
        for r in range(self.n_rx):
            for t in range(self.n_tx):
                if self.taps.shape[2] == 1:
                    out[r] += self.taps[r, t, 0] * wave[t]
                else:
                    out[r] += fftconvolve(wave[t], self.taps[r, t])
        return out


def exponential_profile(delay_spread):
    """Tap powers at 50 ns spacing with the given rms delay spread, summing to 1."""
    if delay_spread <= 0:
        return np.ones(1)
    count = int(np.ceil(10 * delay_spread / TAP_SPACING)) + 1
    power = np.exp(-np.arange(count) * TAP_SPACING / delay_spread)
    return power / power.sum()


def rms_delay(profile):
    """rms delay spread in seconds of a tap power profile."""
    profile = np.asarray(profile, float) / np.sum(profile)
    t = np.arange(len(profile)) * TAP_SPACING
    mean = np.sum(profile * t)
    return np.sqrt(np.sum(profile * t ** 2) - mean ** 2)


def multipath(rng, n_rx, n_tx, delay_spread=50e-9):
    """Independent Rayleigh taps per antenna pair on an exponential profile.

    delay_spread = 0 gives flat Rayleigh fading.
    """
    profile = exponential_profile(delay_spread)
    shape = (n_rx, n_tx, len(profile))
    taps = (rng.normal(size=shape) + 1j * rng.normal(size=shape)) * np.sqrt(profile / 2)
    return Channel(taps)


def multipath_per_chain(rng, n_rx, n_tx, delay_spread=50e-9):
    """Multipath draw with each chain scaled to the nominal power gain.

    The taps keep their Rayleigh shape, but every chain receives exactly the
    nominal power, so an SNR setting holds per chain for this draw and not
    only on average over the fading.
    """
    link = multipath(rng, n_rx, n_tx, delay_spread)
    gain = np.sum(np.abs(link.taps) ** 2, axis=(1, 2)) / n_tx
    return Channel(link.taps / np.sqrt(gain)[:, None, None])


def flat(rng, n_rx, n_tx):
    """Flat Rayleigh channel."""
    return multipath(rng, n_rx, n_tx, 0.0)


def fixed(matrix):
    """Fixed flat channel from an n_rx x n_tx matrix (line of sight, identity)."""
    matrix = np.atleast_2d(np.asarray(matrix, complex))
    gain = np.mean(np.sum(np.abs(matrix) ** 2, axis=1)) / matrix.shape[1]
    return Channel(matrix[:, :, None], nominal_gain=gain)


def line_of_sight(rng, n_rx, n_tx):
    """Unit-magnitude flat channel with random phases, rank one."""
    rx_phase = np.exp(2j * np.pi * rng.random(n_rx))
    tx_phase = np.exp(2j * np.pi * rng.random(n_tx))
    return fixed(np.outer(rx_phase, tx_phase))


def cover_cancel(n_rx, n_tx):
    """One path per antenna pair, with signs from the training cover and delays that undo the stream shifts.

    Antenna s arrives -STREAM_SHIFTS[s] samples late with the sign of cover row r, column s on
    chain r. The first stream-training symbol then cancels on every chain whose cover row
    differs in sign from the first one, while later training symbols and the data add up
    there. The columns stay orthogonal on every subcarrier.
    """
    delays = [-phy.STREAM_SHIFTS[s] for s in range(n_tx)]
    taps = np.zeros((n_rx, n_tx, max(delays) + 1), complex)
    for r in range(n_rx):
        for s in range(n_tx):
            taps[r, s, delays[s]] = phy.P_MATRIX[r % phy.MAX_STREAMS, s]
    return Channel(taps)


# Offsets

def apply_cfo(wave, cfo_hz, fs=FS, phase=0.0):
    """Rotate by a carrier offset of cfo_hz from sample 0 on."""
    wave = np.atleast_2d(wave)
    n = np.arange(wave.shape[1])
    return wave * np.exp(1j * (2 * np.pi * cfo_hz / fs * n + phase))


def sco_length(n, sco_ppm):
    """Output length of apply_sco for n input samples."""
    ratio = 1 + sco_ppm * 1e-6
    return int(np.floor((n - 1) / ratio)) + 1


def apply_sco(wave, sco_ppm, half_taps=32, beta=8.0):
    """Resample for a transmitter clock offset of sco_ppm relative to the receiver.

    Output sample m is the input at time m (1 + sco_ppm 1e-6), interpolated by
    a Kaiser-windowed sinc of 2 half_taps taps. Positive sco_ppm (transmitter
    clock fast) gives fewer output samples; a carrier offset from the same
    crystal is +sco_ppm of the carrier frequency.
    """
    wave = np.atleast_2d(wave)
    if sco_ppm == 0:
        return wave.copy()
    ratio = 1 + sco_ppm * 1e-6
    n_in = wave.shape[1]
    n_out = sco_length(n_in, sco_ppm)
    window = kaiser(2 * half_taps + 1, beta)
    window_time = np.arange(-half_taps, half_taps + 1)
    padded = np.pad(wave, ((0, 0), (half_taps, half_taps + 1)))
    out = np.empty((wave.shape[0], n_out), complex)
    offsets = np.arange(-half_taps + 1, half_taps + 1)

    # Chunks keep the gather matrix small for long packets
    for first in range(0, n_out, 8192):
        m = np.arange(first, min(first + 8192, n_out))
        t = m * ratio
        base = np.floor(t).astype(np.int64)
        index = base[:, None] + offsets[None, :]
        distance = index - t[:, None]
        weights = np.sinc(distance) * np.interp(distance, window_time, window)
        taps = padded[:, index + half_taps]
        out[:, first:first + len(m)] = np.einsum("rmk,mk->rm", taps, weights)
    return out


def sco_position(sample, sco_ppm):
    """Output sample of apply_sco at which input sample `sample` lands."""
    return sample / (1 + sco_ppm * 1e-6)


# Noise and interferers

def db_to_power(db):
    return 10.0 ** (db / 10)


def awgn(rng, n_rx, n_samples, power):
    """Complex white Gaussian noise of the given power per chain."""
    shape = (n_rx, n_samples)
    return (rng.normal(size=shape) + 1j * rng.normal(size=shape)) * np.sqrt(power / 2)


def tone(rng, n_rx, n_samples, freq_hz, power, fs=FS):
    """Continuous tone on every chain with a random phase per chain."""
    phase = 2 * np.pi * rng.random((n_rx, 1))
    n = np.arange(n_samples)
    return np.sqrt(power) * np.exp(1j * (2 * np.pi * freq_hz / fs * n + phase))


def ofdm_interferer(rng, n_rx, n_samples, power, freq_hz=0.0, fs=FS):
    """Random QPSK OFDM symbols with the long guard through flat Rayleigh gains."""
    count = -(-n_samples // phy.SYM_LONG)
    symbols = []
    for _ in range(count):
        bins = np.zeros(phy.FFT_SIZE, complex)
        bins[phy.USED_BINS] = phy.map_bits(rng.integers(0, 2, 2 * phy.NUM_USED), 2)
        symbols.append(phy.ofdm_symbol(bins, phy.GI_LONG))
    base = np.concatenate(symbols)[:n_samples]
    gains = (rng.normal(size=(n_rx, 1)) + 1j * rng.normal(size=(n_rx, 1))) / np.sqrt(2)
    return np.sqrt(power) * apply_cfo(gains * base, freq_hz, fs)


# Capture assembly

def mean_power(wave):
    """Mean power over samples, summed over rows."""
    wave = np.atleast_2d(wave)
    return float(np.mean(np.sum(np.abs(wave) ** 2, axis=0)))


def chain_power_db(wave):
    """Mean power per chain in dB relative to full scale."""
    power = np.mean(np.abs(np.atleast_2d(wave)) ** 2, axis=1)
    return 10 * np.log10(np.maximum(power, 1e-30))


def place(capture, wave, start):
    """Add wave into capture from sample start on, cut at the capture end."""
    wave = np.atleast_2d(wave)
    if start >= capture.shape[1]:
        return capture
    stop = min(capture.shape[1], start + wave.shape[1])
    capture[:, start:stop] += wave[:, :stop - start]
    return capture


def overlap(first, second, delay, ratio_db):
    """Sum of two received packets, the second delayed and ratio_db above the first.

    The ratio is taken between the mean powers of the two inputs.
    """
    first = np.atleast_2d(first)
    second = np.atleast_2d(second)
    gain = np.sqrt(mean_power(first) / mean_power(second) * db_to_power(ratio_db))
    out = np.zeros((first.shape[0], max(first.shape[1], delay + second.shape[1])), complex)
    place(out, first, 0)
    return place(out, gain * second, delay)


def signal_loss(wave, sample):
    """Copy of wave with everything from sample on removed."""
    out = np.array(wave, complex)
    out[:, max(sample, 0):] = 0
    return out


def saturate(wave, full_scale=1.0):
    """Clip I and Q separately at full scale."""
    return (np.clip(wave.real, -full_scale, full_scale)
            + 1j * np.clip(wave.imag, -full_scale, full_scale))


def propagate(wave, channel, level_dbfs=None, cfo_hz=0.0, sco_ppm=0.0, rng=None, fs=FS):
    """Noise-free received packet: level, channel, clock offset, carrier offset.

    level_dbfs sets the nominal mean received power per chain (dB relative to
    full scale, 1.0 being a full-scale complex tone). The carrier phase is
    random when rng is given.
    """
    wave = np.atleast_2d(wave)
    if level_dbfs is not None:
        wave = wave * np.sqrt(db_to_power(level_dbfs) / (mean_power(wave) * channel.nominal_gain))
    out = channel.apply(wave)
    out = apply_sco(out, sco_ppm)
    phase = 0.0 if rng is None else 2 * np.pi * rng.random()
    return apply_cfo(out, cfo_hz, fs, phase)


def simulate(wave, rng, n_rx=4, snr_db=None, level_dbfs=-30.0, delay_spread=50e-9,
             channel=None, cfo_hz=0.0, sco_ppm=0.0, lead=400, tail=400,
             loss_at=None, clip=False, narrow=False):
    """One packet with leading and trailing idle time, through channel and noise.

    Returns (capture, channel_response, start): the n_rx x M capture, H per
    FFT bin (64, n_rx, n_tx) and the sample where the packet's STF begins.
    Noise power is the nominal signal power over 10^(snr/10); loss_at removes
    the signal (not the noise) from that capture sample on.
    """
    wave = np.atleast_2d(wave)
    if channel is None:
        channel = multipath(rng, n_rx, wave.shape[0], delay_spread)
    received = propagate(wave, channel, level_dbfs, cfo_hz, sco_ppm, rng)
    capture = np.zeros((channel.n_rx, lead + received.shape[1] + tail), complex)
    place(capture, received, lead)
    if loss_at is not None:
        capture = signal_loss(capture, loss_at)
    if snr_db is not None:
        noise = db_to_power(level_dbfs) / db_to_power(snr_db)
        capture += awgn(rng, channel.n_rx, capture.shape[1], noise)
    if clip:
        capture = saturate(capture)
    return capture, channel.freq_response(narrow), lead
