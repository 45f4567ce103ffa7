#!/usr/bin/env python3
"""Random expect.txt for the host model and scoreboard bench."""

import sys
from pathlib import Path

import numpy as np

PACKETS = 40
CHAINS = 4


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(7)
    lines = [f"packets {PACKETS}"]
    start = 200
    for index in range(PACKETS):
        cause = int(rng.choice([0, 0, 0, 1, 2, 3, 4, 5, 6, 7, 8]))
        nss = int(rng.integers(1, 5))
        length = int(rng.integers(5, 65))
        fields = [length, int(rng.integers(0, 8)), nss, int(rng.integers(0, 2)),
                  int(rng.integers(0, 2)), int(rng.integers(1, 128)), int(rng.integers(0, 2))]
        hdr_ok = {0: 1, 1: 0, 2: 0, 3: 1}.get(cause, int(rng.integers(0, 2)))
        pay_ok = int(rng.integers(0, 2)) if cause == 0 else 0
        if cause == 0:
            delivered = length
        elif cause >= 4 and hdr_ok:
            delivered = 4 * int(rng.integers(0, length // 4 + 1))
            delivered = min(delivered, length - length % 4)
        else:
            delivered = 0
        rssi = [int(rng.integers(-70, 10)) for _ in range(CHAINS)]
        if rng.random() < 0.2:
            rssi[int(rng.integers(1, CHAINS))] = -128
        has_data = cause == 0 or (cause >= 4 and hdr_ok)
        sinr = [int(rng.integers(0, 256)) if has_data and s < nss else 0 for s in range(4)]
        cfo = int(rng.integers(-170000, 170000))
        sco = int(rng.integers(-700, 700))
        payload = rng.integers(0, 256, delivered).astype(np.uint8).tobytes()

        lines.append(f"packet {index} start {start}")
        lines.append("fields " + " ".join(str(v) for v in fields))
        lines.append(f"result {cause} {hdr_ok} {pay_ok} {delivered}")
        lines.append("rssi " + " ".join(str(v) for v in rssi))
        lines.append("sinr " + " ".join(str(v) for v in sinr))
        lines.append(f"cfo {cfo}  sco {sco}")
        lines.append(f"payload {delivered}")
        for offset in range(0, delivered, 32):
            lines.append(payload[offset:offset + 32].hex())
        lines.append("end")
        start += int(rng.integers(400, 4000))

    (out / "expect.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
