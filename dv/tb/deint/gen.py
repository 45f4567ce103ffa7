#!/usr/bin/env python3
"""Subcarrier LLRs and expected trellis steps for the deinterleaver testbench, from the model."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

from dvr_model import phy, viterbi  # noqa: E402

LLR_MAX = 15
MAX_BPSC = 6
TAGS = 4
HDR_SYMS = 2
RATE_NAMES = {(1, 2): "1/2", (2, 3): "2/3", (3, 4): "3/4"}


def symbol_llrs(rng, nbpsc):
    """One symbol in subcarrier order, including the odd zero."""
    values = rng.integers(-LLR_MAX, LLR_MAX + 1, phy.NUM_DATA * nbpsc)
    values[rng.random(values.size) < 0.05] = 0
    return values


def block(rng, items, expect, tag, stream, nbpsc, rate, n_symbols, flushed=False, kind="S"):
    ncbps = phy.NUM_DATA * nbpsc
    coded = []
    for symbol in range(n_symbols):
        values = symbol_llrs(rng, nbpsc)
        for d in range(phy.NUM_DATA):
            llrs = list(values[d * nbpsc:(d + 1) * nbpsc]) + [0] * (MAX_BPSC - nbpsc)
            last = int(d == phy.NUM_DATA - 1)
            opens = int(symbol == 0 and last == 1 and not flushed)
            items.append("%s %d %d %d %d %d %s" % (kind, tag, stream, nbpsc, last, opens,
                                                  " ".join(str(v) for v in llrs)))
        coded.append(phy.deinterleave(values, nbpsc, ncbps, stream))
    pairs = viterbi.depuncture(np.concatenate(coded), RATE_NAMES[rate])
    n = pairs.shape[0]
    for t in range(n):
        expect.append("%d %d %d %d %d %d %d" % (pairs[t, 0], pairs[t, 1], t == 0, t == n - 1, tag, nbpsc,
                                              flushed))


def late_flushes(rng, items, expect, packet):
    """Flushes that find nothing of their tag in the buffer while the first
    subcarrier of a new symbol of that tag waits on the input, as the
    demapper's output can hold it in the cycle of the flush. It must be taken
    and dropped. The demapper drops whatever else it holds of the tag, so
    nothing more of it comes."""
    for stream, mcs in ((0, None), (0, None), (1, 5), (0, 2)):
        tag = packet % TAGS
        dropped = []
        items.append("B %d" % len(expect))
        if mcs is None:
            block(rng, dropped, expect, tag, 0, 1, (1, 2), HDR_SYMS, True, "L")
        else:
            entry = phy.MCS_TABLE[mcs]
            items.append("P %d %d %d" % (tag, mcs, 2))
            block(rng, dropped, expect, tag, stream, entry.nbpsc, entry.rate, 2, True, "L")
        items.append("F %d" % tag)
        items.append(dropped[0])
        packet += 1

        tag = packet % TAGS
        items.append("B %d" % len(expect))
        block(rng, items, expect, tag, 0, 1, (1, 2), HDR_SYMS)
        items.append("P %d %d %d" % (tag, 3, 2))
        block(rng, items, expect, tag, 0, 2, (3, 4), 2)
        packet += 1

    # A symbol cut by a flush whose rest never comes, as the detector sends it,
    # and the tag in use again on this stream with nothing of another tag in
    # between. The cut symbol never completes, so none of its steps may leave.
    tag = packet % TAGS
    entry = phy.MCS_TABLE[4]
    dropped = []
    items.append("B %d" % len(expect))
    items.append("P %d %d %d" % (tag, 4, 2))
    block(rng, dropped, [], tag, 1, entry.nbpsc, entry.rate, 2)
    items.extend(dropped[:20])
    items.append("F %d" % tag)
    entry = phy.MCS_TABLE[6]
    items.append("B %d" % len(expect))
    items.append("P %d %d %d" % (tag, 6, 2))
    block(rng, items, expect, tag, 1, entry.nbpsc, entry.rate, 2)
    return packet + 2


def main():
    outdir = Path(sys.argv[1])
    options = dict(arg.split("=", 1) for arg in sys.argv[2:] if "=" in arg)
    outdir.mkdir(parents=True, exist_ok=True)
    if options.get("cone") == "1":
        sys.path.insert(0, str(Path(__file__).resolve().parent))
        import ready_cone
        if ready_cone.check(outdir / "cone") != 0:
            sys.exit(1)
    rng = np.random.default_rng(2024)
    items = []
    expect = []
    packet = 0
    for mcs, entry in enumerate(phy.MCS_TABLE):
        for stream in range(4):
            tag = packet % TAGS
            n_symbols = int(rng.integers(1, 4))
            items.append("B %d" % len(expect))
            # Stream 0 carries the header ahead of its data, as a block of its own
            if stream == 0:
                block(rng, items, expect, tag, 0, 1, (1, 2), HDR_SYMS)
            items.append("P %d %d %d" % (tag, mcs, n_symbols))
            block(rng, items, expect, tag, stream, entry.nbpsc, entry.rate, n_symbols)
            packet += 1

    # Flushes. A flushed block may deliver any prefix of its steps, so its
    # expected steps are marked as such. The rest of a symbol cut by a flush
    # still arrives and must be dropped, and the packets after it decode normally.
    for stream, mcs, n_symbols, cut in ((1, 5, 2, 20), (0, None, 2, 10), (2, 7, 2, 47),
                                        (3, 6, 3, None), (0, 4, 2, None)):
        tag = packet % TAGS
        dropped = []
        items.append("B %d" % len(expect))
        if mcs is None:
            block(rng, dropped, expect, tag, 0, 1, (1, 2), HDR_SYMS, True)
        else:
            entry = phy.MCS_TABLE[mcs]
            items.append("P %d %d %d" % (tag, mcs, n_symbols))
            block(rng, dropped, expect, tag, stream, entry.nbpsc, entry.rate, n_symbols, True)
        if cut is None:
            items.extend(dropped)
            items.append("F %d" % tag)
        else:
            items.extend(dropped[:cut])
            items.append("F %d" % tag)
            items.extend(dropped[cut:phy.NUM_DATA])
        packet += 1

        tag = packet % TAGS
        items.append("B %d" % len(expect))
        block(rng, items, expect, tag, 0, 1, (1, 2), HDR_SYMS)
        items.append("P %d %d %d" % (tag, 3, 2))
        block(rng, items, expect, tag, 0, 2, (3, 4), 2)
        packet += 1

    if options.get("late") == "1":
        packet = late_flushes(rng, items, expect, packet)

    (outdir / "items.txt").write_text("\n".join(items) + "\n")
    (outdir / "expect.txt").write_text("\n".join(expect) + "\n")
    print("%d packets, %d subcarriers, %d trellis steps"
          % (packet, sum(i[0] in "SL" for i in items), len(expect)))


if __name__ == "__main__":
    main()
