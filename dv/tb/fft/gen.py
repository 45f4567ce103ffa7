#!/usr/bin/env python3
"""Stimulus and double-precision expected bins for the FFT testbench."""

import sys
from pathlib import Path

import numpy as np

POINTS = 64
SAMPLE_MAX = 2047
SAMPLE_MIN = -2048
BIN_MAX = 32767
EXP_MAX = 7
USED = [k for k in range(-26, 27) if k != 0]


def quantize(x):
    re = np.clip(np.round(x.real), SAMPLE_MIN, SAMPLE_MAX)
    im = np.clip(np.round(x.imag), SAMPLE_MIN, SAMPLE_MAX)
    return re.astype(int) + 1j * im.astype(int)


def fitting_exponent(x, extra=0):
    """Smallest exponent that keeps every bin inside 16 bits, plus extra."""
    spectrum = np.fft.fft(x)
    peak = max(np.abs(spectrum.real).max(), np.abs(spectrum.imag).max())
    exponent = 0
    while exponent < EXP_MAX and peak / 2**exponent > BIN_MAX - 8:
        exponent += 1
    return min(exponent + extra, EXP_MAX)


def random_full_scale(rng):
    re = rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, POINTS)
    im = rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, POINTS)
    return re + 1j * im


def tone(rng, amplitude, frequency):
    n = np.arange(POINTS)
    phase = rng.uniform(0, 2 * np.pi)
    return quantize(amplitude * np.exp(1j * (2 * np.pi * frequency * n / POINTS + phase)))


def ofdm(rng, rms):
    # Random QPSK on the 52 used subcarriers, subcarrier k in bin k mod 64
    spectrum = np.zeros(POINTS, complex)
    for k in USED:
        spectrum[k % POINTS] = (rng.choice([-1, 1]) + 1j * rng.choice([-1, 1])) / np.sqrt(2)
    time = np.fft.ifft(spectrum)
    time *= rms / np.sqrt(np.mean(np.abs(time) ** 2))
    return quantize(time)


class Plan:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.bursts = []

    def add(self, x, exponent, gap=0, holes=0.0, pipe=0):
        waits = [0] * POINTS
        if holes > 0:
            waits = [int(self.rng.integers(1, 4)) if self.rng.random() < holes else 0
                     for _ in range(POINTS)]
        waits[0] = gap
        self.bursts.append((pipe, int(exponent), quantize(np.asarray(x, complex)), waits))

    def write(self, outdir):
        outdir.mkdir(parents=True, exist_ok=True)
        with open(outdir / "stim.txt", "w") as stim, open(outdir / "expect.txt", "w") as expect:
            stim.write(f"{len(self.bursts)}\n")
            for number, (pipe, exponent, x, waits) in enumerate(self.bursts):
                tag = int(self.rng.integers(0, 1 << 26))
                stim.write(f"{pipe} {exponent} {tag}\n")
                for value, wait in zip(x, waits):
                    stim.write(f"{int(value.real)} {int(value.imag)} {wait}\n")
                spectrum = np.fft.fft(x.astype(complex)) / 2.0**exponent
                for value in spectrum:
                    expect.write(f"{value.real:.6f} {value.imag:.6f}\n")


def case_random(plan):
    for _ in range(48):
        exponent = 0 if plan.rng.random() < 0.5 else plan.rng.integers(0, EXP_MAX + 1)
        plan.add(random_full_scale(plan.rng), exponent)


def case_tone(plan):
    for amplitude in (2047, 1448, 512, 64, 8, 1):
        for frequency in (1, 7, 26, 32, -26, 13.37, -0.5, 3.25):
            x = tone(plan.rng, amplitude, frequency)
            plan.add(x, fitting_exponent(x))
    for _ in range(8):
        x = tone(plan.rng, 2047, plan.rng.integers(0, POINTS))
        plan.add(x, plan.rng.integers(2, EXP_MAX + 1))


def case_ofdm(plan):
    for level_db in (-6, -9, -12, -15, -18, -24, -30, -40):
        rms = 2048 * 10 ** (level_db / 20)
        for extra in (0, 1):
            for _ in range(3):
                x = ofdm(plan.rng, rms)
                plan.add(x, fitting_exponent(x, extra))


def case_special(plan):
    zero = np.zeros(POINTS, complex)
    for exponent in range(EXP_MAX + 1):
        plan.add(zero, exponent)
    n = np.arange(POINTS)
    for value in (2047 + 0j, -2048 - 2048j, 1000 - 300j, 1 + 1j, -1 + 0j):
        dc = np.full(POINTS, value)
        plan.add(dc, fitting_exponent(dc))
        nyquist = value * (-1.0) ** n
        plan.add(nyquist, fitting_exponent(nyquist))
    plan.add(np.full(POINTS, 1 + 1j), 0)
    plan.add(np.full(POINTS, 3 - 2j) * (-1.0) ** n, 0)


def case_saturate(plan):
    n = np.arange(POINTS)
    for exponent in (0, 1, 2):
        plan.add(np.full(POINTS, 2047 - 2048j), exponent)
        plan.add(np.full(POINTS, -2048 + 0j) * (-1.0) ** n, exponent)
        plan.add(tone(plan.rng, 2047, 5), exponent)
        plan.add(tone(plan.rng, 2047, 40.5), exponent)
    for _ in range(8):
        plan.add(ofdm(plan.rng, 2048 * 10 ** (-3 / 20)), 0)
        plan.add(random_full_scale(plan.rng), 0)
    for exponent in (0, 0, 0, 1, 1):
        re = np.where(plan.rng.random(POINTS) < 0.5, SAMPLE_MAX, SAMPLE_MIN)
        im = np.where(plan.rng.random(POINTS) < 0.5, SAMPLE_MAX, SAMPLE_MIN)
        plan.add(re + 1j * im, exponent)
    plan.add(np.full(POINTS, -2048 - 2048j), 0)


def case_gaps(plan):
    for number in range(30):
        gap = int(plan.rng.integers(1, 120)) if number % 3 else 0
        holes = 0.2 if number % 2 else 0.0
        exponent = plan.rng.integers(0, EXP_MAX + 1)
        plan.add(random_full_scale(plan.rng), exponent, gap=gap, holes=holes)
    plan.add(ofdm(plan.rng, 400), 3, gap=300)


def case_nogap(plan):
    for number in range(40):
        if number % 2:
            x = ofdm(plan.rng, 2048 * 10 ** (-12 / 20))
            plan.add(x, fitting_exponent(x))
        else:
            plan.add(random_full_scale(plan.rng), plan.rng.integers(2, EXP_MAX + 1))


def case_exponent(plan):
    x = ofdm(plan.rng, 2048 * 10 ** (-9 / 20))
    base = fitting_exponent(x)
    for exponent in list(range(base, EXP_MAX + 1)) + list(range(EXP_MAX, base - 1, -1)):
        plan.add(x, exponent)
    y = random_full_scale(plan.rng)
    for exponent in (7, 0, 6, 1, 5, 2, 4, 3):
        plan.add(y, exponent)


def case_dual(plan):
    for number in range(64):
        pipe = number % 2
        kind = (number // 2) % 3
        if kind == 0:
            x = random_full_scale(plan.rng)
            exponent = plan.rng.integers(0, EXP_MAX + 1)
        elif kind == 1:
            x = ofdm(plan.rng, 2048 * 10 ** (-12 / 20))
            exponent = fitting_exponent(x)
        else:
            x = tone(plan.rng, 2047, plan.rng.uniform(-32, 32))
            exponent = plan.rng.integers(0, EXP_MAX + 1)
        plan.add(x, exponent, pipe=pipe)


CASES = {
    "random": case_random,
    "tone": case_tone,
    "ofdm": case_ofdm,
    "special": case_special,
    "saturate": case_saturate,
    "gaps": case_gaps,
    "nogap": case_nogap,
    "exponent": case_exponent,
    "dual": case_dual,
}


def main():
    outdir = Path(sys.argv[1])
    options = dict(arg.split("=", 1) for arg in sys.argv[2:] if "=" in arg)
    name = options.get("case", "random")
    seed = int(options.get("seed", "1")) + 1000 * sorted(CASES).index(name)
    plan = Plan(seed)
    CASES[name](plan)
    plan.write(outdir)


if __name__ == "__main__":
    main()
