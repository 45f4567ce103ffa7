#!/usr/bin/env python3
"""FD buffer stimulus: packets of symbols with random bins, flush and overrun marks."""

import sys
from pathlib import Path

import numpy as np

KINDS = {"T1": 0, "T2": 1, "HDR": 2, "TRAIN": 3, "DATA": 4}
FFT_SIZE = 64


def options(args):
    opts = {}
    for arg in args:
        key, _, value = arg.partition("=")
        opts[key] = value
    return opts


def packet_symbols(rng, tag, packet, nss):
    n_ltf = {1: 1, 2: 2, 3: 4, 4: 4}[nss]
    symbols = [("T1", 0), ("T2", 0), ("HDR", 0), ("HDR", 1)]
    symbols += [("TRAIN", n) for n in range(n_ltf)]
    symbols += [("DATA", n) for n in range(int(rng.integers(1, 12)))]
    return [(tag, KINDS[kind], index, packet) for kind, index in symbols]


def main():
    outdir = Path(sys.argv[1])
    opts = options(sys.argv[2:])
    case = opts.get("case", "traffic")
    chains = int(opts.get("chains", "4"))
    mask = int(opts.get("mask", str((1 << chains) - 1)), 0)
    seed = int(opts.get("seed", "1"))
    rng = np.random.default_rng(seed + 17 * chains + mask)

    symbols = []
    marks = []
    if case == "overrun":
        # eight symbols fill the buffer while readers hold, the ninth overruns
        for n in range(8):
            symbols.append((n % 2, KINDS["DATA"] if n % 3 else KINDS["TRAIN"], n, n % 2))
            marks.append(0)
        symbols.append((2, KINDS["DATA"], 0, 2))
        marks.append(2)
        packet = 3
        for n in range(12):
            symbols.append((3, KINDS["DATA"], n, packet))
            marks.append(0)
    else:
        count = 40 if case == "traffic" else 24
        for packet in range(count):
            tag = packet % 4
            group = packet_symbols(rng, tag, packet, int(rng.integers(1, 5)))
            flush_at = -1
            if case == "flush" and packet % 3 == 1:
                flush_at = int(rng.integers(0, len(group)))
            for position, entry in enumerate(group):
                symbols.append(entry)
                marks.append(1 if position == flush_at else 0)

    with open(outdir / "stim.txt", "w") as out:
        out.write(f"{len(symbols)} {mask}\n")
        for (tag, kind, index, packet), mark in zip(symbols, marks):
            slips = int(rng.integers(-4, 5))
            exponent = int(rng.integers(0, 8))
            out.write(f"{tag} {kind} {index} {slips} {exponent} {packet} {mark}\n")
            bins = rng.integers(-32768, 32768, size=(chains, FFT_SIZE, 2))
            for chain in range(chains):
                for k in range(FFT_SIZE):
                    out.write(f"{bins[chain, k, 0]} {bins[chain, k, 1]}\n")


if __name__ == "__main__":
    main()
