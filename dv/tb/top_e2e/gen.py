#!/usr/bin/env python3
"""Case folders and plan.txt of one top-level scenario, from the reference model."""

import itertools
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "model"))
from dvr_model import cases, phy  # noqa: E402

# Output buffer words, and the words a record takes and reserves
BUFFER_WORDS = 2048
RECORD_WORDS = 8
CYCLES_PER_SAMPLE = 3
LENGTH_MAX = 4095


def single(seed, mcs, length, sgi=0, narrow=0, nss=1, extra=()):
    settings = [f"mcs={mcs}", f"length={length}", f"sgi={sgi}", f"narrow={narrow}", f"nss={nss}"]
    return dict(name="single", seed=seed, settings=settings + list(extra))


def one_symbol_length(nss, mcs=7):
    """Longest payload that fits one data symbol."""
    ndbps = phy.MCS_TABLE[mcs].ndbps
    return (nss * ndbps - phy.TAIL_BITS * nss) // 8


def smoke(chains, streams):
    return [single(101, 0, 100), single(108, 7, 100)]


def mcs(chains, streams):
    # One packet per MCS, with both guards, both modes and lengths from 5 to 4,095
    rows = [(0, 0, 0, 5), (1, 1, 1, 37), (2, 0, 1, 200), (3, 1, 0, 513), (4, 0, 0, 1000),
            (5, 1, 1, 64), (6, 1, 0, 301), (7, 0, 1, 100), (7, 1, 0, LENGTH_MAX)]
    return [single(200 + i, m, length, sgi, narrow) for i, (m, sgi, narrow, length) in enumerate(rows)]


def mcs_full(chains, streams):
    # With two chains a few 64-QAM draws at 30 dB fade too deep for the model
    # itself, and those are redrawn, because the payload is compared with it
    product = itertools.product(range(8), (0, 1), (0, 1), (5, 100, 1500, LENGTH_MAX))
    entries = [single(300 + i, m, length, sgi, narrow)
               for i, (m, sgi, narrow, length) in enumerate(product)]
    for entry in entries:
        entry["redraw"] = 3
    return entries


def header_errors(chains, streams):
    return [dict(name="hdr_crc_fail", seed=401, causes=[2, 0]),
            dict(name="unsupported", seed=402, settings=["kind=mcs"], causes=[3, 0]),
            dict(name="unsupported", seed=403, settings=["kind=ldpc"], causes=[3, 0]),
            dict(name="unsupported", seed=404, settings=["kind=seed"], causes=[3, 0]),
            dict(name="unsupported", seed=405, settings=["kind=streams"], causes=[3, 0])]


def back_to_back(chains, streams):
    # Packets 2 us apart, the re-arm time, under random backpressure and without
    gap = 40
    return [dict(name="burst", seed=501, ready=350,
                 settings=["count=6", f"gap={gap}", "length=300", "mcs=5"]),
            dict(name="burst", seed=502,
                 settings=["count=4", f"gap={gap}", "length=1000", "mcs=2", "sgi=1"]),
            dict(name="burst", seed=503, ready=500,
                 settings=["count=4", f"gap={gap}", "length=120", "mcs=6", "narrow=1"])]


def stall_8k(chains, streams):
    # The host holds off until the second of three 4,095-byte packets has been
    # decoded. The first packet and its record fill 1,032 words, the second
    # reserves its record, and a payload word goes in only while 8 unreserved
    # words remain after it, which leaves 1,000 words for the second packet.
    words = -(-LENGTH_MAX // 4)
    kept = BUFFER_WORDS - (words + RECORD_WORDS) - RECORD_WORDS - RECORD_WORDS
    kept_bytes = 4 * kept

    def adjust(case, expected):
        expected[1].truncated = (kept_bytes, kept_bytes)
        return dict(stall=CYCLES_PER_SAMPLE * (expected[1].air[1] + 600))

    return [dict(name="burst", seed=601, adjust=adjust, drain=60000,
                 settings=["count=3", "gap=2000", f"length={LENGTH_MAX}", "mcs=7"])]


def stall_2ms(chains, streams):
    # 64-byte packets back to back while the host holds off for 2 ms
    return [dict(name="burst", seed=611, stall=120000, drain=60000,
                 settings=["count=40", "gap=40", "length=64", "mcs=4"])]


def order(chains, streams):
    # With two chains the model finds a fine boundary in the noise after a lone
    # short training on most draws, so the small build uses draws where it times out
    causes = [0, 1, 0, 1, 0]
    seeds = (2, 2) if chains > 2 else (9, 15)
    return [dict(name="order", seed=seeds[0], causes=causes),
            dict(name="order", seed=seeds[1], causes=causes, settings=["narrow=1"])]


def short_guard(chains, streams):
    # With one stream the first data windows lie ahead of the header result
    rows = [(7, 0, one_symbol_length(1)), (3, 1, one_symbol_length(1, 3)), (0, 0, 5),
            (5, 0, 100), (7, 1, 200), (1, 0, 700)]
    return [single(700 + i, m, length, 1, narrow) for i, (m, narrow, length) in enumerate(rows)]


def latency_rows(streams, full):
    counts = range(1, streams + 1) if full else sorted({1, streams})
    guards = (0, 1) if full else (1,)
    widths = (0, 1) if full else (0,)
    for nss, sgi, narrow in itertools.product(counts, guards, widths):
        for length in (one_symbol_length(nss), LENGTH_MAX):
            yield nss, sgi, narrow, length


def latency(chains, streams, full=False):
    # Full-rank 64-QAM needs 40 dB to decode in the model on most draws, and the
    # figure is timing, so the draws it cannot decode are redrawn
    entries = [single(800 + i, 7, length, sgi, narrow, nss, ["snr=40"])
               for i, (nss, sgi, narrow, length) in enumerate(latency_rows(streams, full))]
    for entry in entries:
        entry["redraw"] = 5
    return entries


def latency_full(chains, streams):
    return latency(chains, streams, full=True)


def high_snr(chains, streams):
    # Packets 40 dB above the noise, with quiet air between them
    return [dict(name="burst", seed=851, settings=["count=3", "gap=1000", "snr=40", "mcs=5"]),
            single(852, 7, 300, 1, 1, extra=["snr=40"])]


def reset(chains, streams):
    return [single(901, 2, 100)]


SCENARIOS = {
    "smoke": smoke,
    "mcs": mcs,
    "mcs_full": mcs_full,
    "header_errors": header_errors,
    "back_to_back": back_to_back,
    "stall_8k": stall_8k,
    "stall_2ms": stall_2ms,
    "order": order,
    "short_guard": short_guard,
    "latency": latency,
    "latency_full": latency_full,
    "high_snr": high_snr,
    "reset": reset,
}


def main():
    out = Path(sys.argv[1])
    opts = cases.bench_options(sys.argv[2:])
    chains, streams = int(opts["chains"]), int(opts["streams"])
    name = opts.get("scenario")
    if name not in SCENARIOS:
        raise SystemExit(f"unknown scenario {name}; scenarios: {', '.join(SCENARIOS)}")
    cases.write_sequence(out, SCENARIOS[name](chains, streams), chains, streams)
    if name == "reset":
        traffic = [dict(name="burst", seed=902, settings=["count=3", "gap=200", "length=600",
                                                          "mcs=3"])]
        cases.write_sequence(out / "traffic", traffic, chains, streams)


if __name__ == "__main__":
    main()
