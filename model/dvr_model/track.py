"""Pilot tracking: common phase, residual CFO, timing drift and sample slips."""

import numpy as np

from . import phy

PILOT_K = phy.PILOT_K.astype(float)
BIN_K = phy.bin_to_k(np.arange(phy.FFT_SIZE)).astype(float)


class Tracker:
    """Second-order loops on the common phase and on the timing drift.

    The phase is in radians relative to the channel estimate in use, the
    frequency in radians per sample, the drift in samples by which the window
    sits late against the symbol, and the rate in samples per sample (the
    clock offset). offset is the whole-sample shift applied to later windows.
    """

    def __init__(self, phase_gain=1 / 8, drift_gain=1 / 32):
        self.phase_gain = phase_gain
        self.drift_gain = drift_gain
        self.phase = 0.0
        self.freq = 0.0
        self.drift = 0.0
        self.rate = 0.0
        self.offset = 0
        self.slips = 0
        self._step = phy.SYM_LONG

    def advance(self, samples):
        """Move the prediction forward by the given number of samples."""
        self.phase += self.freq * samples
        self.drift += self.rate * samples
        self._step = samples

        # slip once the window is more than half a sample off
        residual = self.drift + self.offset
        if residual > 0.5:
            self.offset -= 1
            self.slips -= 1
        elif residual < -0.5:
            self.offset += 1
            self.slips += 1

    def measure_from(self, samples):
        """Take the next update's step as the given distance instead of the last advance."""
        self._step = samples

    @property
    def residual_drift(self):
        return self.drift + self.offset

    def correction(self, k=BIN_K):
        """Phasor that removes the predicted phase and ramp from bins at subcarriers k."""
        return np.exp(-1j * (self.phase + 2 * np.pi * k * self.residual_drift / phy.FFT_SIZE))

    def update(self, pilot_bins, expected):
        """Correct the prediction from this symbol's pilots, shapes (n_rx, 4)."""
        received = pilot_bins * self.correction(PILOT_K)[None, :]
        # each pilot weighted by its own magnitude through the product
        u = np.sum(np.conj(expected) * received, axis=0)
        if not np.any(np.abs(u) > 0):
            return
        phase_error = float(np.angle(np.sum(u)))
        angles = np.angle(u * np.exp(-1j * phase_error))
        weight = np.abs(u)
        slope = np.sum(weight * PILOT_K * angles) / np.sum(weight * PILOT_K**2)
        drift_error = float(slope * phy.FFT_SIZE / (2 * np.pi))

        self.phase += phase_error
        self.freq += self.phase_gain * phase_error / self._step
        self.drift += drift_error
        self.rate += self.drift_gain * drift_error / self._step
