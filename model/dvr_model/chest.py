"""Channel estimation: legacy estimate, noise variance, cover removal and smoothing."""

from dataclasses import dataclass

import numpy as np

from . import phy

# smoothing kernels by SNR, highest threshold first (dB, kernel)
SMOOTHING = (
    (20.0, None),
    (10.0, np.array([1.0, 2.0, 1.0])),
    (-np.inf, np.array([1.0, 2.0, 2.0, 2.0, 1.0])),
)


@dataclass
class Legacy:
    """One-stream channel per chain and FFT bin, noise variance per bin and SNR."""

    H: np.ndarray
    noise_var: float
    snr_db: float


def legacy_estimate(t1_bins, t2_bins):
    """Estimate from the T1 and T2 spectra, shape (n_rx, 64) each."""
    ltf = phy.ltf_bins()
    used = phy.USED_BINS
    H = np.zeros_like(t1_bins)
    H[:, used] = 0.5 * (t1_bins[:, used] + t2_bins[:, used]) / ltf[used]

    # T1 and T2 carry the same symbol, so half their difference power is the
    # noise. The receiver only has the coarse CFO on T1 and T2, so T2 is turned
    # back by the common phase between them before the difference is taken.
    t1, t2 = t1_bins[:, used], t2_bins[:, used]
    count = t1.size
    total = float(np.sum(np.abs(t1) ** 2 + np.abs(t2) ** 2))
    cross = abs(np.sum(t2 * np.conj(t1)))
    noise_var = max((total - 2 * cross) / (2 * count), 1e-12)
    signal = (total + 2 * cross) / (4 * count)
    snr_db = 10 * np.log10(max(signal, 1e-30) / noise_var)
    return Legacy(H, noise_var, snr_db)


def remove_cover(training_bins, nss):
    """Per-stream channel (64, n_rx, nss) from the stream-training spectra (n_ltf, n_rx, 64)."""
    n_ltf = phy.n_ltf(nss)
    ltf = phy.ltf_bins()
    used = phy.USED_BINS
    H = np.zeros((phy.FFT_SIZE, training_bins.shape[1], nss), complex)
    for s in range(nss):
        acc = np.zeros((training_bins.shape[1], phy.FFT_SIZE), complex)
        for n in range(n_ltf):
            acc += phy.P_MATRIX[s][n] * training_bins[n]
        H[used, :, s] = (acc[:, used] / ltf[used]).T / n_ltf
    return H


def smoothing_kernel(snr_db):
    for threshold, kernel in SMOOTHING:
        if snr_db >= threshold:
            return kernel
    return None


def smooth(H, snr_db, shifts=None):
    """Smooth across the used subcarriers with the kernel the SNR calls for.

    The known cyclic shift of each stream is taken out first, because a shift
    of 12 samples turns the phase by more than a radian per subcarrier.
    """
    kernel = smoothing_kernel(snr_db)
    if kernel is None:
        return H
    nss = H.shape[2]
    k = phy.USED_K
    used = phy.USED_BINS
    out = H.copy()
    for s in range(nss):
        shift = 0 if shifts is None else shifts[s]
        ramp = np.exp(-2j * np.pi * k * shift / phy.FFT_SIZE)
        values = H[used, :, s] / ramp[:, None]
        weight = np.convolve(np.ones(k.size), kernel, mode="same")
        smoothed = np.array([np.convolve(values[:, r], kernel, mode="same") for r in range(H.shape[1])]).T
        out[used, :, s] = smoothed / weight[:, None] * ramp[:, None]
    return out
