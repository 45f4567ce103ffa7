"""MIMO detector: per-subcarrier preparation and ordered successive cancellation."""

from dataclasses import dataclass

import numpy as np

MODULATION_BITS = {"BPSK": 1, "QPSK": 2, "16-QAM": 4, "64-QAM": 6}
SCALE = {1: 1.0, 2: 1 / np.sqrt(2), 4: 1 / np.sqrt(10), 6: 1 / np.sqrt(42)}

# Floor on the unbiasing factor SINR / (1 + SINR). A stream that the
# regularization has all but removed would otherwise get an unbounded gain.
MIN_UNBIAS = 1 / 64


@dataclass
class Coef:
    """Detector rows per subcarrier, indexed by detection step.

    order[k, i] is the stream detected at step i, filter[k, i] its filter row
    (length N_rx), cancel[k, i, s] the weight of the decision of stream s
    subtracted at step i (zero for streams not yet detected) and sinr[k, i]
    its post-detection SINR (linear).
    """

    order: np.ndarray
    filter: np.ndarray
    cancel: np.ndarray
    sinr: np.ndarray

    @property
    def n_streams(self):
        return self.order.shape[1]

    def sinr_by_stream(self):
        out = np.empty_like(self.sinr)
        np.put_along_axis(out, self.order, self.sinr, axis=1)
        return out


def _noise_per_subcarrier(noise_var, n_sc):
    return np.broadcast_to(np.asarray(noise_var, dtype=float), (n_sc,)).copy()


def prep_basic(H, noise_var):
    """Sorted QR of [H; sigma I] with the weakest column first (V-BLAST order).

    The last QR column is detected first. Row i of F is the conjugate of the
    top N_rx rows of Q column i, and it and the cancellation weights R[i, l]
    are scaled by 1 / (r_ii - sigma^2 / r_ii) so the estimate is unbiased.
    The SINR of that step is r_ii^2 / sigma^2 - 1.
    """
    H = np.asarray(H, dtype=complex)
    n_sc, n_rx, n_ss = H.shape
    var = _noise_per_subcarrier(noise_var, n_sc)
    sigma = np.sqrt(var)
    sc = np.arange(n_sc)

    # augmented channel
    A = np.zeros((n_sc, n_rx + n_ss, n_ss), dtype=complex)
    A[:, :n_rx, :] = H
    A[:, n_rx:, :] = sigma[:, None, None] * np.eye(n_ss)
    R = np.zeros((n_sc, n_ss, n_ss), dtype=complex)
    perm = np.tile(np.arange(n_ss), (n_sc, 1))

    # modified Gram-Schmidt, smallest remaining norm first
    for i in range(n_ss):
        norms = np.sum(np.abs(A[:, :, i:]) ** 2, axis=1)
        pick = i + np.argmin(norms, axis=1)
        for arr in (A, R):
            col_i = arr[sc, :, i].copy()
            arr[sc, :, i] = arr[sc, :, pick]
            arr[sc, :, pick] = col_i
        p_i = perm[sc, i].copy()
        perm[sc, i] = perm[sc, pick]
        perm[sc, pick] = p_i

        r_ii = np.sqrt(np.sum(np.abs(A[:, :, i]) ** 2, axis=1))
        R[:, i, i] = r_ii
        A[:, :, i] /= r_ii[:, None]
        for l in range(i + 1, n_ss):
            r_il = np.sum(np.conj(A[:, :, i]) * A[:, :, l], axis=1)
            R[:, i, l] = r_il
            A[:, :, l] -= r_il[:, None] * A[:, :, i]

    # rows in detection order, last QR column first
    order = perm[:, ::-1].copy()
    filt = np.zeros((n_sc, n_ss, n_rx), dtype=complex)
    cancel = np.zeros((n_sc, n_ss, n_ss), dtype=complex)
    sinr = np.zeros((n_sc, n_ss))
    for step in range(n_ss):
        i = n_ss - 1 - step
        r_ii = R[:, i, i].real
        mse = np.minimum(var / r_ii**2, 1.0)
        unbias = np.maximum(1.0 - mse, MIN_UNBIAS)
        gain = 1.0 / (r_ii * unbias)
        filt[:, step, :] = np.conj(A[:, :n_rx, i]) * gain[:, None]
        for l in range(i + 1, n_ss):
            cancel[sc, step, perm[:, l]] = R[:, i, l] * gain
        sinr[:, step] = np.maximum(1.0 / mse - 1.0, 0.0)
    return Coef(order, filt, cancel, sinr)


def prep_beamformed(H, noise_var):
    """D^-2 M^H on the effective channel, strongest stream detected first.

    D^2 is the diagonal of G = M^H M. Step i cancels G[s, j] / G[s, s] for the
    streams j already detected, and the streams still to come count as
    interference in the SINR, G_ss^2 / (sigma^2 G_ss + sum |G_sj|^2).
    """
    M = np.asarray(H, dtype=complex)
    n_sc, n_rx, n_ss = M.shape
    var = _noise_per_subcarrier(noise_var, n_sc)
    sc = np.arange(n_sc)

    gram = np.einsum("kri,krj->kij", np.conj(M), M)
    power = np.maximum(np.einsum("kii->ki", gram).real, 1e-30)
    order = np.argsort(-power, axis=1, kind="stable")

    filt = np.zeros((n_sc, n_ss, n_rx), dtype=complex)
    cancel = np.zeros((n_sc, n_ss, n_ss), dtype=complex)
    sinr = np.zeros((n_sc, n_ss))
    for step in range(n_ss):
        s = order[:, step]
        g_ss = power[sc, s]
        filt[:, step, :] = np.conj(M[sc, :, s]) / g_ss[:, None]

        # earlier decisions are cancelled, later streams remain as interference
        residual = np.zeros(n_sc)
        for other in range(n_ss):
            j = order[:, other]
            term = gram[sc, s, j] / g_ss
            if other < step:
                cancel[sc, step, j] = term
            elif other > step:
                residual += np.abs(term) ** 2
        sinr[:, step] = 1.0 / (var / g_ss + residual)
    return Coef(order, filt, cancel, sinr)


def slice_symbols(z, nbpsc):
    """Nearest constellation point of unit-power soft symbols."""
    scale = SCALE[nbpsc]
    top = 1 if nbpsc <= 2 else (3 if nbpsc == 4 else 7)

    def axis(v):
        return np.clip(2 * np.floor(v / 2) + 1, -top, top)

    y = np.asarray(z) / scale
    if nbpsc == 1:
        return axis(y.real).astype(complex)
    return scale * (axis(y.real) + 1j * axis(y.imag))


def detect(y, coef, modulation):
    """Soft symbols and SINR per stream, shape (n_sc, n_ss), from y of shape (n_sc, n_rx)."""
    nbpsc = MODULATION_BITS.get(modulation, modulation)
    y = np.asarray(y, dtype=complex)
    n_sc, n_ss = coef.order.shape
    sc = np.arange(n_sc)
    soft = np.zeros((n_sc, n_ss), dtype=complex)
    decided = np.zeros((n_sc, n_ss), dtype=complex)
    sinr = np.zeros((n_sc, n_ss))

    for step in range(n_ss):
        s = coef.order[:, step]
        z = np.sum(coef.filter[:, step, :] * y, axis=1)
        z -= np.sum(coef.cancel[:, step, :] * decided, axis=1)
        soft[sc, s] = z
        decided[sc, s] = slice_symbols(z, nbpsc)
        sinr[sc, s] = coef.sinr[:, step]
    return soft, sinr
