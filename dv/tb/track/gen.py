#!/usr/bin/env python3
"""Pilots, pilot channels and expected tracker outputs for the tracker bench."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

from dvr_model import phy  # noqa: E402
from dvr_model.track import Tracker  # noqa: E402

LEGACY_EPOCH = 32
HDR_FIRST = 144
TRAIN_START = 288
FS = 20e6
# An NCO setting made after tracked symbol m acts from the interval that ends at symbol m + 2,
# and a slip requested after symbol m moves symbol m + 2 and every later one.
LAG = 2


def args():
    opts = {"chains": 4, "streams": 4, "seed": 1, "symbols": 60, "cfo": 0.0, "sco": 0.0,
            "snr": 100.0, "sgi": 0, "phase": 0.0, "level": 3000.0, "fine": 0}
    for word in sys.argv[2:]:
        if "=" in word:
            key, value = word.split("=", 1)
            opts[key] = value
    for key in ("chains", "streams", "seed", "symbols", "sgi", "fine"):
        opts[key] = int(opts[key])
    for key in ("cfo", "sco", "snr", "phase", "level"):
        opts[key] = float(opts[key])
    return opts


def quantize(values, limit=2**15 - 1):
    return np.clip(np.round(values.real), -limit - 1, limit) + 1j * np.clip(
        np.round(values.imag), -limit - 1, limit)


def main():
    opts = args()
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(opts["seed"])
    n_rx, nss = opts["chains"], opts["streams"]
    level = opts["level"]
    n_ltf = phy.n_ltf(nss)
    gi = phy.GI_SHORT if opts["sgi"] else phy.GI_LONG
    k = phy.PILOT_K.astype(float)

    # symbols the tracker sees: two header symbols, then data
    symbols = [("hdr", 0, HDR_FIRST), ("hdr", 1, HDR_FIRST + 80)]
    for i in range(opts["symbols"]):
        symbols.append(("data", i, TRAIN_START + 80 * n_ltf + gi + i * (64 + gi)))
    epoch = TRAIN_START + 16 + 80 * (n_ltf - 1) / 2

    cfo = opts["cfo"] / FS          # turns per sample
    # Header symbol 0 still runs at the coarse frequency, so it carries the fine
    # correction (fs / 2^24) times its distance from the legacy estimate
    header_turn = 2 * np.pi * opts["fine"] / 2**24 * (HDR_FIRST - LEGACY_EPOCH)
    sco = opts["sco"] * 1e-6        # samples per sample, positive when the window runs late
    theta0 = opts["phase"]

    def draw(shape):
        return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)

    h_legacy = quantize(draw((n_rx, 4)) * level)
    h_true = draw((n_rx, nss, 4)) * level / np.sqrt(nss)
    noise_sigma = level * 10 ** (-opts["snr"] / 20)

    # reference loop state
    phase = freq = drift = rate = tau = 0.0
    requested = last_request = 0
    drift_origin = phase_origin = LEGACY_EPOCH
    mimo = False
    nco_phase = 0.0                   # turns removed by the NCO up to the last symbol
    nco_out = []                      # tracker frequency after each symbol, turns per sample
    slips_at = []                     # slip count carried by each symbol
    requests = []
    h_mimo = None
    rows, expected = [], []
    last_position = LEGACY_EPOCH

    for m, (kind, index, x) in enumerate(symbols):
        # NCO phase: frequency set after symbol m - LAG over the interval ending here
        applied = nco_out[m - LAG] if m >= LAG else 0.0
        if kind == "data" and not mimo:
            # epoch of the MIMO estimate lies inside this interval
            nco_epoch = nco_phase + applied * (epoch - last_position)
        nco_phase += applied * (x - last_position)
        last_position = x

        slips = 0
        for r_sym, step in requests:
            if m >= r_sym + LAG:
                slips += step
        slips_at.append(slips)

        theta = 2 * np.pi * (cfo * (x - LEGACY_EPOCH) - nco_phase) + theta0
        first = kind == "hdr" and index == 0
        if first:
            theta += header_turn
        tau_true = sco * (x - LEGACY_EPOCH)
        n = index if kind == "hdr" else index + phy.HDR_SYMS

        if kind == "hdr":
            clean = h_legacy * phy.pilots(0, n)[None, :]
        else:
            if h_mimo is None:
                assert slips == 0, "slip before the training ends"
                theta_e = 2 * np.pi * (cfo * (epoch - LEGACY_EPOCH) - nco_epoch) + theta0
                tau_e = sco * (epoch - LEGACY_EPOCH)
                h_mimo = quantize(h_true * np.exp(1j * (theta_e + 2 * np.pi * k * tau_e / 64))[None, None, :])
            values = np.array([phy.pilots(s, n) for s in range(nss)])
            clean = np.einsum("rsp,sp->rp", h_true, values)
        pilots = clean * np.exp(1j * (theta + 2 * np.pi * k * tau_true / 64))[None, :]
        pilots = pilots + noise_sigma * draw(pilots.shape)
        rows.append((kind, index, pilots))

        # what the design reads, with this symbol's slips
        received = quantize(pilots * np.exp(2j * np.pi * k * slips / 64)[None, :])
        if kind == "hdr":
            expect = h_legacy * phy.pilots(0, n)[None, :]
        else:
            values = np.array([phy.pilots(s, n) for s in range(nss)])
            expect = np.einsum("rsp,sp->rp", h_mimo, values)

        # reference loop, the model's update on the documented prediction
        if kind == "hdr" and index == 0:
            phase = freq = drift = rate = tau = 0.0
            requested = last_request = 0
            drift_origin = phase_origin = LEGACY_EPOCH
            mimo = False
        switching = kind == "data" and not mimo
        step_drift = x - drift_origin
        step_phase = x - (epoch if switching else phase_origin)
        drift_pred = drift + rate * step_drift
        tau_use = drift + rate * (epoch - drift_origin) if switching else tau
        phase_pred = 0.0 if switching else phase + (header_turn if first else 0.0)
        residual = drift_pred + slips - tau_use

        tracker = Tracker()
        tracker.phase, tracker.freq, tracker.drift, tracker.rate = phase_pred, freq, residual, 0.0
        tracker.offset, tracker._step = 0, step_phase
        tracker.update(received, expect)
        drift_error = tracker.drift - residual
        phase = tracker.phase
        output_phase = phase
        if first:
            phase -= header_turn
        freq = tracker.freq
        drift = drift_pred + drift_error
        rate += tracker.drift_gain * drift_error / step_phase
        tau = tau_use
        drift_origin = phase_origin = x
        mimo = mimo or kind == "data"
        nco_out.append(freq / (2 * np.pi))

        # a slip against the last one's direction needs 3/4 of a sample
        request = 0
        if requested == slips:
            if drift + requested > (0.75 if last_request < 0 else 0.5):
                requested -= 1
                request = 1
            elif drift + requested < -(0.75 if last_request > 0 else 0.5):
                requested += 1
                request = -1
        if request:
            last_request = request
        if request:
            requests.append((m, -request))

        expected.append((int(np.round(output_phase / (2 * np.pi) * 65536)) % 65536,
                         (drift + slips - tau) * 1024, freq / (2 * np.pi) * 2**24,
                         rate * 2**24, slips, request))

    with open(out / "config.txt", "w") as f:
        f.write(f"{n_rx} {nss} {n_ltf} {opts['sgi']} {len(symbols)} "
                f"{cfo * 2**24:.6f} {sco * 2**24:.6f}\n")
    with open(out / "legacy.txt", "w") as f:
        for p in range(4):
            for c in range(n_rx):
                f.write(f"{int(h_legacy[c, p].real)} {int(h_legacy[c, p].imag)}\n")
    with open(out / "mimo.txt", "w") as f:
        for p in range(4):
            for s in range(4):
                for c in range(n_rx):
                    v = h_mimo[c, s, p] if s < nss else 0
                    f.write(f"{int(np.real(v))} {int(np.imag(v))}\n")
    with open(out / "symbols.txt", "w") as f:
        for kind, index, pilots in rows:
            f.write(f"{4 if kind == 'data' else 2} {index}\n")
            for c in range(n_rx):
                for p in range(4):
                    f.write(f"{pilots[c, p].real:.17g} {pilots[c, p].imag:.17g}\n")
    with open(out / "expected.txt", "w") as f:
        for phase_int, ramp, nco, sco_rec, slips, request in expected:
            f.write(f"{phase_int} {ramp:.6f} {nco:.6f} {sco_rec:.6f} {slips} {request}\n")
    print(f"{len(symbols)} symbols, {len(requests)} slip requests at "
          f"{[(r, 'insert' if s < 0 else 'drop') for r, s in requests]}")


if __name__ == "__main__":
    main()
