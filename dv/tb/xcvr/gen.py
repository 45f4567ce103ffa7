#!/usr/bin/env python3
"""Stimulus and expected ADC codes for the transceiver model bench."""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))
from dvr_model import cases, channel, phy  # noqa: E402

CHAINS = 4
SAMPLES = 480
SETTLE = 16
FULL_SCALE = 2048.0
CODE_MIN, CODE_MAX = -2048, 2047

# name, settled gain before the wave, then (wave sample, new gain) steps
CASES = [
    ("gain40", 40, []),
    ("gain58", 58, []),
    ("gain64", 64, []),
    ("gain70", 70, []),
    ("gain76", 76, []),
    ("gain127", 127, []),
    ("gain0", 0, []),
    ("step_down", 64, [(100, 52)]),
    ("step_up_twice", 50, [(60, 70), (200, 71)]),
    ("step_mid_ramp", 64, [(100, 40), (108, 72), (300, 64)]),
]

# A wave written by the model's case writer, played at two gains. The first
# run steps up mid-wave, so the ramp crosses the short training and the last
# stretch clips harder at the new gain.
MODEL_SAMPLES = 400
MODEL_CASES = [
    ("model58", 58, [(150, 76)]),
    ("model70", 70, []),
]


def model_waveform(rng):
    """Short training, a stretch through full scale, then noise, at a level per chain."""
    wave = np.zeros((CHAINS, MODEL_SAMPLES), dtype=complex)
    stf = phy.stf_field()
    levels_db = np.array([-12.0, -18.0, -6.0, -30.0])
    for chain in range(CHAINS):
        gain = np.sqrt(channel.db_to_power(levels_db[chain]))
        wave[chain, :phy.STF_LEN] = gain * np.roll(stf, 3 * chain) / np.sqrt(np.mean(np.abs(stf) ** 2))
    swing = np.linspace(0.2, 1.5, 80)
    wave[:, phy.STF_LEN:phy.STF_LEN + 80] = swing * np.exp(1j * np.linspace(0, 6 * np.pi, 80))
    wave[:, phy.STF_LEN + 80:] = channel.awgn(rng, CHAINS, MODEL_SAMPLES - phy.STF_LEN - 80,
                                               channel.db_to_power(-20.0))
    return wave


def waveform(rng):
    """Ramps through and past full scale on chain 0, random levels elsewhere."""
    wave = np.zeros((SAMPLES, CHAINS), dtype=complex)
    n = np.arange(SAMPLES)
    wave[:, 0] = np.linspace(-1.6, 1.6, SAMPLES) + 1j * np.linspace(1.6, -1.6, SAMPLES)
    for chain in range(1, CHAINS):
        level = 10.0 ** rng.uniform(-2.0, 0.2, SAMPLES)
        phase = rng.uniform(0, 2 * np.pi, SAMPLES)
        wave[:, chain] = level * np.exp(1j * phase) + 0.01 * np.sin(0.1 * n * chain)
    return wave


def gain_per_sample(start_gain, steps, samples=SAMPLES):
    """Applied gain of every sample: a change moves linearly in dB over 16 samples."""
    gains = np.empty(samples)
    target = float(start_gain)
    applied = float(start_gain)
    ramp_from = applied
    step = SETTLE
    changes = dict(steps)
    for sample in range(samples):
        if sample in changes and changes[sample] != target:
            ramp_from = applied
            target = float(changes[sample])
            step = 0
        if step < SETTLE:
            step += 1
            applied = ramp_from + (target - ramp_from) * step / SETTLE
        else:
            applied = target
        gains[sample] = applied
    return gains


def quantize(values, gains):
    # Scalar pow per sample, as the bench computes it, so no vectorized pow
    # can move a value across a rounding boundary
    scale = np.array([FULL_SCALE * math.pow(10.0, (g - 64.0) / 20.0) for g in gains])
    scaled = values * scale[:, None]
    rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    clipped = (rounded > CODE_MAX) | (rounded < CODE_MIN)
    return np.clip(rounded, CODE_MIN, CODE_MAX).astype(int), clipped


def write_codes(path, wave, gains):
    codes_i, clip_i = quantize(wave.real, gains)
    codes_q, clip_q = quantize(wave.imag, gains)
    clipped = (clip_i | clip_q).sum(axis=0)
    railed = ((codes_i == CODE_MIN) | (codes_i == CODE_MAX) |
              (codes_q == CODE_MIN) | (codes_q == CODE_MAX)).sum(axis=0)
    with open(path, "w") as codes:
        codes.write("clipped " + " ".join(str(c) for c in clipped) + "\n")
        codes.write("railed " + " ".join(str(c) for c in railed) + "\n")
        for sample in range(wave.shape[0]):
            codes.write(" ".join(f"{codes_i[sample, c]} {codes_q[sample, c]}"
                                 for c in range(CHAINS)) + "\n")
    return int(clipped.sum())


def write_case_list(path, case_list):
    with open(path, "w") as f:
        f.write(f"cases {len(case_list)}\n")
        for name, start_gain, steps in case_list:
            words = [f"case {name} gain {start_gain} steps {len(steps)}"]
            words += [f"{s} {g}" for s, g in steps]
            f.write(" ".join(words) + "\n")


def model_files(out, rng):
    """The model writes the wave, and the codes come from the values read back from its file."""
    cases.write_wave(out / "model_wave.txt", model_waveform(rng))
    table = np.loadtxt(out / "model_wave.txt", skiprows=1, ndmin=2)
    wave = table[:, 0::2] + 1j * table[:, 1::2]
    write_case_list(out / "model_cases.txt", MODEL_CASES)
    for name, start_gain, steps in MODEL_CASES:
        gains = gain_per_sample(start_gain, steps, wave.shape[0])
        clipped = write_codes(out / f"codes_{name}.txt", wave, gains)
        if clipped == 0:
            raise SystemExit(f"{name}: the wave must clip")


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(20)
    wave = waveform(rng)

    with open(out / "wave.txt", "w") as f:
        f.write(f"chains {CHAINS} samples {SAMPLES}\n")
        for row in wave:
            f.write(" ".join(f"{float(v.real)!r} {float(v.imag)!r}" for v in row) + "\n")

    write_case_list(out / "cases.txt", CASES)
    for name, start_gain, steps in CASES:
        write_codes(out / f"codes_{name}.txt", wave, gain_per_sample(start_gain, steps))

    model_files(out, np.random.default_rng(21))


if __name__ == "__main__":
    main()
