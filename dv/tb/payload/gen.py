#!/usr/bin/env python3
"""Payload unit stimulus: per-stream decoded bits and expected bytes from the reference model."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))
from dvr_model import phy  # noqa: E402

NO_FLUSH = -1


def options(args):
    values = dict(a.split("=", 1) for a in args if "=" in a)
    return int(values.get("streams", phy.MAX_STREAMS))


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    streams = options(sys.argv[2:])
    rng = np.random.default_rng(23)
    packets = []

    def add(length, mcs, nss, corrupt=False, flush_at=NO_FLUSH, stale=None, reset=False):
        data = rng.integers(0, 256, length - 4, dtype=np.uint8).tobytes()
        payload = bytearray(phy.append_crc32(data))
        if corrupt:
            payload[int(rng.integers(0, length))] ^= 1 << int(rng.integers(0, 8))
        if stale is None:
            stale = flush_at != NO_FLUSH or rng.random() < 0.25
        packets.append((bytes(payload), mcs, nss, int(rng.integers(1, 128)), flush_at, int(stale),
                        int(reset)))

    # Every stream count against several rates and lengths
    for nss in range(1, streams + 1):
        for mcs in (0, 1, 3, 5, 6, 7):
            add(5, mcs, nss)
            add(int(rng.integers(6, 40)), mcs, nss)
        for length in (7, 8, 9, 63, 64, 65, 200):
            add(length, int(rng.integers(0, 8)), nss)

    # Full-length packets
    add(4095, 7, streams)
    add(4095, 0, 1)
    add(4095, 6, min(3, streams))

    # Corrupted byte, then flushes in mid-packet each followed by a clean packet
    add(300, 5, streams, corrupt=True)
    add(40, 2, 1, corrupt=True)
    add(500, 4, streams, flush_at=60)
    add(500, 4, streams)
    add(1000, 7, 1, flush_at=100)
    add(64, 3, 1)

    # Reset in mid-packet, then a clean packet offered right after it
    add(800, 5, streams, flush_at=90, reset=True)
    add(100, 1, streams)

    with open(outdir / "payload.txt", "w") as out:
        for count, (payload, mcs, nss, seed, flush_at, stale, reset) in enumerate(packets):
            length = len(payload)
            nsym = phy.n_sym(length, mcs, nss)
            bits = phy.payload_stream_bits(payload, mcs, nss, seed)
            crc_ok = int(phy.check_crc32(payload))
            out.write(f"packet {count % 4} {nss} {mcs} {length} {seed} {nsym} {crc_ok} {flush_at} {stale} {reset}\n")
            out.write(f"bytes {payload.hex()}\n")
            for stream in bits:
                out.write("stream " + "".join(str(int(b)) for b in stream) + "\n")
    print(f"{len(packets)} packets")


if __name__ == "__main__":
    main()
