#!/usr/bin/env python3
"""Spread of the path tests between the model's sets and the sets the design searches."""

import argparse
import dataclasses
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from dvr_model import cases, phy, rx, sync  # noqa: E402

FULL_SCALE = 2048
CODE_MIN, CODE_MAX = -2048, 2047


def codes(samples, gain):
    """12-bit codes of the transceiver at gain index gain, halves rounded away from zero."""
    scaled = FULL_SCALE * samples * 10 ** ((gain - 64) / 20)

    def rounded(values):
        return np.clip(np.sign(values) * np.floor(np.abs(values) + 0.5), CODE_MIN, CODE_MAX)

    return rounded(scaled.real) + 1j * rounded(scaled.imag)


def halfband(values, phase):
    """The front end's integer half-band filter, every second output from input phase on."""
    taps = np.zeros(4 * len(sync.HALFBAND_ODD) - 1, dtype=np.int64)
    centre = taps.size // 2
    taps[centre] = 2 ** 15
    for j, value in enumerate(sync.HALFBAND_ODD):
        taps[centre - 2 * j - 1] = taps[centre + 2 * j + 1] = value
    out = []
    for chain in values:
        parts = [np.convolve(part.astype(np.int64), taps, mode="same") for part in (chain.real, chain.imag)]
        parts = [np.clip((part + 2 ** 15) // 2 ** 16, CODE_MIN, CODE_MAX) for part in parts]
        out.append(parts[0] + 1j * parts[1])
    return np.array(out)[:, phase::2]


def derotate(values, phase_turns, reset):
    """The front end's NCO on integer sets, with the model's frequencies as the CORDIC gives them.

    Each step is rounded to 16 a in units of 2^-24 of a turn, a being the
    angle of the delay-16 sum in 2^-16 of a turn, and the phase to the table
    of 1/1024 of a turn.
    """
    freq = np.diff(phase_turns, append=phase_turns[-1])
    step = 16 * np.round(freq * 2 ** 20).astype(np.int64)
    phase = np.zeros(values.shape[1], dtype=np.int64)
    if reset < values.shape[1] - 1:
        phase[reset + 1:] = np.cumsum(step[reset:-1]) % 2 ** 24
    index = ((phase + 2 ** 13) // 2 ** 14) % 1024
    cos = np.round(32767 * np.cos(2 * np.pi * index / 1024))
    sin = np.round(32767 * np.sin(2 * np.pi * index / 1024))
    re = np.clip(np.floor((values.real * cos + values.imag * sin + 2 ** 14) / 2 ** 15), CODE_MIN, CODE_MAX)
    im = np.clip(np.floor((values.imag * cos - values.real * sin + 2 ** 14) / 2 ** 15), CODE_MIN, CODE_MAX)
    return re + 1j * im


def both_views(case):
    """(model's sets, design's sets, acquisition, sync config) of a capture's first packet, or None."""
    cfg = cases._receiver_config(case)
    scfg = cfg.acquisition
    chains = rx._enabled_chains(case.samples, cfg)
    capture = case.samples[chains]
    raw = sync.decimate(capture, cfg.phase) if cfg.narrow else capture
    metric, products = sync.delay_correlation(raw, scfg.corr_length)
    power = sync.moving_power(raw, scfg.corr_length)
    detection = sync.next_detection(sync.plateaus(metric, power, scfg), 0, scfg)
    if detection is None:
        return None
    sums = sync.coarse_sums(raw, metric, products, detection, scfg, cfg.narrow)
    coarse = sync.coarse_estimate(raw, metric, products, detection, scfg, cfg.narrow)
    if sums is None or coarse is None:
        return None
    acq = sync.acquire(raw, detection, metric, products, scfg, coarse[1], sums, cfg.narrow)
    if acq is None:
        return None

    # DC removal subtracts the held estimate rounded to an integer, which is 0 on these captures
    values = codes(capture, sync.detection_gain(raw, detection, scfg))
    if cfg.narrow:
        values = halfband(values, cfg.phase)
    design = derotate(values, acq.nco, detection.index + sync.NCO_RESET[int(cfg.narrow)])
    model = raw * np.exp(-2j * np.pi * acq.nco)
    return model, design, acq, scfg


def draw(index):
    """Path tests of one random packet, on the model's window, in both views."""
    rng = np.random.default_rng(5000 + index)
    chains = 2 if index % 2 else 4
    settings = [f"mcs={rng.integers(0, 8)}", "length=100", f"nss={rng.integers(1, chains + 1)}",
                f"narrow={rng.integers(0, 2)}", f"phase={rng.integers(0, 2)}",
                f"snr={rng.integers(30, 41)}", f"n_rx={chains}", f"streams={chains}"]
    views = both_views(cases.build("single", 9000 + index, settings))
    if views is None:
        return None
    model, design, acq, scfg = views
    lo = max(acq.stf_end - phy.STF_LEN, 0)
    start, window = sync.search_window(model[:, lo:], acq.stf_end - lo, scfg)
    seen = sync.matched_filter(design[:, lo:], start, scfg.energy_window)
    return dict(chains=chains, window=window, seen=seen)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--draws", type=int, default=800)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    with ProcessPoolExecutor(args.jobs) as pool:
        found = [item for item in pool.map(draw, range(args.draws)) if item is not None]
    cfg = sync.SyncConfig()

    # Change of each test's value from the model's sets to the design's, in output counts
    changes = {"first": [], "pair": [], "peak": []}
    for item in found:
        model, design = sync.path_tests(item["window"], cfg), sync.path_tests(item["seen"], cfg)
        peak_at = int(np.argmax(item["window"]))
        design["peak"] = 16.0 * (item["seen"] - item["seen"][peak_at])
        for kind in changes:
            change = (design[kind] - model[kind]) / 16
            changes[kind].append(np.delete(change, peak_at) if kind == "peak" else change)
    print(f"{len(found)} draws, changes of the test values in output counts")
    print(f"{'test':6} {'chains':>6} {'count':>6} {'sd':>6} {'p99':>6} {'p99.9':>6} {'max':>6}")
    for kind, rows in changes.items():
        for chains in (2, 4, None):
            values = np.concatenate([row for row, item in zip(rows, found)
                                     if chains is None or item["chains"] == chains])
            size = np.abs(values)
            print(f"{kind:6} {chains or 'all':>6} {values.size:>6} {values.std():>6.1f} "
                  f"{np.percentile(size, 99):>6.1f} {np.percentile(size, 99.9):>6.1f} {size.max():>6.1f}")

    # Boundaries that the design's sets move, against the candidates of the tie rule
    print(f"{'margin':>6} {'pair':>6} {'peak':>6} {'ties':>6} {'moved':>6} {'caught':>6}")
    settings = [(20, 30, 25), (30, 40, 35), (cfg.tie_margin, cfg.tie_margin_pair, cfg.tie_margin_peak)]
    for first, pair, peak in settings:
        margins = dataclasses.replace(cfg, tie_margin=first, tie_margin_pair=pair, tie_margin_peak=peak)
        ties = moved = caught = 0
        for item in found:
            anchor = sync.place_paths(item["window"], sync.path_tests(item["window"], cfg), cfg)[0]
            seen = sync.place_paths(item["seen"], sync.path_tests(item["seen"], cfg), cfg)[0]
            shifts = sync.tie_shifts(item["window"], margins)
            ties += bool(shifts)
            moved += seen != anchor
            caught += seen != anchor and seen - anchor in shifts
        print(f"{first:>6.0f} {pair:>6.0f} {peak:>6.0f} {ties:>6} {moved:>6} {caught:>6}")


if __name__ == "__main__":
    main()
