#!/usr/bin/env python3
"""Stimulus and expected bits for the Viterbi testbench, from the reference model."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

from dvr_model import phy, viterbi  # noqa: E402
from dvr_model.demap import demap  # noqa: E402

RATES = {"12": ((1, 2), "1/2"), "23": ((2, 3), "2/3"), "34": ((3, 4), "3/4")}

# Noise per rate, chosen so that the decoder makes some errors at every rate
SIGMA = {"12": 0.9, "23": 0.7, "34": 0.6}
LLR_MAX = 15
TAGS = 4

# 64-QAM blocks: whole rate-3/4 symbols of one stream, SNR per subcarrier in dB
QAM_SYMBOLS = 20
QAM_BLOCKS = 10
QAM_SNR_DB = 23.0


def options(argv):
    opts = {"rate": "12", "depth": "96", "steps": "10000", "blocks": "long", "source": "bpsk",
            "reference": "window"}
    for arg in argv:
        key, _, value = arg.partition("=")
        opts[key] = value
    return opts


def block_lengths(rng, kind, depth, steps):
    # Lengths are whole puncture periods (multiples of 6 fit all rates)
    lengths = []
    if kind == "short":
        # Blocks around and below the traceback depth exercise the flush
        for n in (6, 12, 18, depth - 6, depth, depth + 6, 48, 120, 24, 30):
            lengths.append(max(6, n - n % 6))
    total = sum(lengths)
    while total < steps:
        n = 6 * int(rng.integers((depth + 12) // 6, 3000 // 6))
        lengths.append(n)
        total += n
    return lengths


def qam64_block(rng, symbols, snr_db):
    """Data bits and depunctured LLR pairs of rate-3/4 64-QAM symbols.

    Every subcarrier gets its own Rayleigh-faded SINR, so that the LLRs range
    from saturated to weak as behind the detector.
    """
    entry = phy.MCS_TABLE[7]
    count = symbols * entry.ndbps
    data = rng.integers(0, 2, count - phy.TAIL_BITS).astype(np.uint8)
    bits = np.concatenate([data, np.zeros(phy.TAIL_BITS, np.uint8)])
    coded = phy.puncture(phy.conv_encode(bits), entry.rate)
    points = phy.map_bits(phy.interleave(coded, entry.nbpsc, entry.ncbps, 0), entry.nbpsc)
    sinr = 10.0 ** (snr_db / 10.0) * rng.exponential(1.0, phy.NUM_DATA)
    sinr = np.tile(sinr, symbols)
    noise = rng.standard_normal(points.size) + 1j * rng.standard_normal(points.size)
    llrs = demap(points + noise / np.sqrt(2.0 * sinr), sinr, entry.nbpsc).reshape(symbols, -1)
    llrs = np.concatenate([phy.deinterleave(row, entry.nbpsc, entry.ncbps, 0) for row in llrs])
    return bits, viterbi.depuncture(np.round(llrs).astype(np.int64), "3/4")


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    opts = options(sys.argv[2:])
    rate_tuple, rate_name = RATES[opts["rate"]]
    depth = int(opts["depth"])
    sigma = float(opts.get("sigma", SIGMA[opts["rate"]]))
    seed = int(opts["rate"]) * 1000 + depth + (7 if opts["blocks"] == "short" else 0)
    rng = np.random.default_rng(seed)

    stim = []
    expect = []
    errors = 0
    if opts["source"] == "qam64":
        lengths = [QAM_SYMBOLS * phy.MCS_TABLE[7].ndbps] * QAM_BLOCKS
    else:
        lengths = block_lengths(rng, opts["blocks"], depth, int(opts["steps"]))

    # The full traceback gives what a decoder without a window would decode
    window = None if opts["reference"] == "full" else depth
    for number, n in enumerate(lengths):
        tag = number % TAGS
        if opts["source"] == "qam64":
            bits, pairs = qam64_block(rng, QAM_SYMBOLS, float(opts.get("snr", QAM_SNR_DB)))
        else:
            data = rng.integers(0, 2, n - phy.TAIL_BITS).astype(np.uint8)
            bits = np.concatenate([data, np.zeros(phy.TAIL_BITS, np.uint8)])
            sent = phy.puncture(phy.conv_encode(bits), rate_tuple).astype(float)

            # BPSK with noise, scaled so that 1.0 sits at LLR 8
            received = (2.0 * sent - 1.0) + sigma * rng.standard_normal(sent.size)
            llrs = np.clip(np.round(8.0 * received), -LLR_MAX, LLR_MAX).astype(np.int64)
            pairs = viterbi.depuncture(llrs, rate_name)

        decoded = viterbi.decode(pairs, terminated=True, traceback_depth=window)
        errors += int(np.count_nonzero(decoded != bits))
        assert pairs.shape[0] == n and decoded.size == n

        for t in range(n):
            stim.append("%d %d %d %d %d" % (pairs[t, 0], pairs[t, 1], t == 0, t == n - 1, tag))
            expect.append("%d %d %d" % (decoded[t], t == n - 1, tag))

    (outdir / "stim.txt").write_text("\n".join(stim) + "\n")
    (outdir / "expect.txt").write_text("\n".join(expect) + "\n")
    (outdir / "info.txt").write_text("%d %d %d\n" % (len(stim), len(lengths), depth))
    print("rate %s, %s reference: %d steps in %d blocks, %d decoded bits differ from the data"
          % (rate_name, "full" if window is None else "depth %d" % depth, len(stim), len(lengths),
             errors))


if __name__ == "__main__":
    main()
