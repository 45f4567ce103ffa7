#!/usr/bin/env python3
"""gate.txt of one top_e2e case folder, the form tb_gate_e2e.sv reads."""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "model"))
from dvr_model import phy  # noqa: E402

MAX_CHAINS = 4
MAX_STREAMS = 4
CAUSE_NONE = 0
# Optional lines of expect.txt the gate bench has no rule for
UNSUPPORTED = ("truncated", "reach", "flush")


class CaseError(Exception):
    pass


def plan_row(plan, folder):
    """Noise sigma and narrow-mode phase of a case folder in plan.txt."""
    for line in plan.read_text().splitlines():
        words = line.split()
        if words and words[0] == folder:
            if len(words) < 6:
                raise CaseError(f"{plan}: the row of {folder} has no noise sigma and phase")
            return float(words[4]), int(words[5])
    raise CaseError(f"{plan} does not list {folder}")


def read_expect(path):
    """The one packet of expect.txt as a dict of its lines."""
    lines = [line.strip() for line in path.read_text().splitlines() if line.strip()]
    if lines[0] != "packets 1":
        raise CaseError(f"{path}: the gate bench takes exactly one packet, found '{lines[0]}'")
    packet = {}
    index = 1
    while lines[index] != "end":
        key, _, value = lines[index].partition(" ")
        if key == "payload":
            size = int(value)
            rows = -(-2 * size // 64)
            packet["payload"] = bytes.fromhex("".join(lines[index + 1:index + 1 + rows]))
            if len(packet["payload"]) != size:
                raise CaseError(f"{path}: payload of {len(packet['payload'])} bytes, announced {size}")
            index += 1 + rows
            continue
        packet[key] = value.split()
        index += 1
    rest = lines[index + 1:]
    if rest and rest != ["lost 0"]:
        raise CaseError(f"{path}: lines after the packet: {rest}")
    return packet


def convert(case, out):
    packet = read_expect(case / "expect.txt")
    sigma, phase = plan_row(case.parent / "plan.txt", case.name)
    first = (case / "wave.txt").read_text().split("\n", 1)[0].split()
    if first[0] != "chains" or first[2] != "samples":
        raise CaseError(f"{case / 'wave.txt'}: bad first line")
    chains, sets = int(first[1]), int(first[3])

    # Only a packet that decodes to its end, in normal mode
    length, mcs, nss, sgi, bf, seed, narrow = (int(word) for word in packet["fields"])
    cause, hdr_crc_ok, pay_crc_ok, delivered = (int(word) for word in packet["result"])
    if cause != CAUSE_NONE or hdr_crc_ok != 1:
        raise CaseError(f"{case}: cause {cause}, the gate bench takes a packet that decodes to its end")
    if narrow or phase:
        raise CaseError(f"{case}: narrow mode, which the gate bench does not play")
    for key in UNSUPPORTED:
        if key in packet:
            raise CaseError(f"{case}: expect.txt has a '{key}' line")
    for key in ("header", "gain", "slips"):
        if key not in packet:
            raise CaseError(f"{case}: expect.txt has no '{key}' line")
    if delivered != length or len(packet["payload"]) != length:
        raise CaseError(f"{case}: {delivered} bytes delivered of {length}")

    # N_SYM as the scoreboard counts it, against the model's own count
    symbols = phy.n_sym(length, mcs, nss)
    if "symbols" in packet and int(packet["symbols"][0]) != symbols:
        raise CaseError(f"{case}: the model took {packet['symbols'][0]} data symbols, N_SYM is {symbols}")

    start = int(packet["packet"][2])
    writes = []
    config = case / "config.txt"
    if config.exists():
        for line in config.read_text().splitlines():
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if words[0] != "write" or len(words) != 3:
                raise CaseError(f"{config}: '{line}' is not 'write <address> <data>'")
            writes.append((int(words[1], 16), int(words[2], 16)))

    rows = [
        f"chains {chains}",
        f"sets {sets}",
        f"sigma {sigma:.9g}",
        f"start {start}",
        f"writes {len(writes)}",
        *(f"{address:03x} {data:08x}" for address, data in writes),
        f"cause {cause}",
        f"hdr_crc_ok {hdr_crc_ok}",
        f"pay_crc_ok {pay_crc_ok}",
        f"length {length}",
        f"mcs {mcs}",
        f"nss {nss}",
        f"sgi {sgi}",
        f"bf {bf}",
        f"seed {seed}",
        f"header {int(packet['header'][0], 16):08x}",
        f"data_syms {symbols}",
        "rssi " + " ".join(packet["rssi"][:MAX_CHAINS]),
        "sinr " + " ".join(packet["sinr"][:MAX_STREAMS]),
        f"cfo {int(packet['cfo'][0])}",
        f"sco {int(packet['cfo'][2])}",
        f"slips {int(packet['slips'][0])}",
        f"gain {int(packet['gain'][0])}",
        f"payload {length}",
        *(f"{byte:02x}" for byte in packet["payload"]),
    ]
    out.write_text("\n".join(rows) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", type=Path, help="case folder that dv/tb/top_e2e/gen.py wrote")
    args = parser.parse_args()
    try:
        convert(args.case, args.case / "gate.txt")
    except (CaseError, OSError, ValueError, KeyError, IndexError) as error:
        print(f"gate_case: {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
