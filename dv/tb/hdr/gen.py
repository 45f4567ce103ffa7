#!/usr/bin/env python3
"""Header unit stimulus and expected results from the reference model."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))
from dvr_model import phy  # noqa: E402

NO_FLUSH = -1


def options(args):
    values = dict(a.split("=", 1) for a in args if "=" in a)
    return int(values.get("streams", phy.MAX_STREAMS))


def valid_fields(rng):
    return {
        "length": int(rng.integers(5, 4096)),
        "mcs": int(rng.integers(0, 8)),
        "nss": int(rng.integers(1, 5)),
        "sgi": int(rng.integers(0, 2)),
        "bf": int(rng.integers(0, 2)),
        "seed": int(rng.integers(1, 128)),
        "reserved": int(rng.integers(0, 16)),
    }


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    streams = options(sys.argv[2:])
    rng = np.random.default_rng(11)
    cases = []

    def add(bits, chain_mask=0xF, flush_at=NO_FLUSH, flush_own=True):
        cases.append((np.asarray(bits, np.uint8), chain_mask, flush_at, flush_own))

    def fit(fields):
        fields = dict(fields)
        fields["nss"] = min(fields["nss"], streams)
        return fields

    # Valid headers over every field
    for mcs in range(8):
        for nss in range(1, streams + 1):
            for sgi in (0, 1):
                for bf in (0, 1):
                    fields = valid_fields(rng)
                    fields.update(mcs=mcs, nss=nss, sgi=sgi, bf=bf)
                    add(phy.header_bits(fields))
    for seed in range(1, 128):
        fields = fit(valid_fields(rng))
        fields["seed"] = seed
        add(phy.header_bits(fields))
    for length in (5, 6, 7, 8, 255, 256, 1000, 2047, 2048, 4094, 4095):
        fields = fit(valid_fields(rng))
        fields["length"] = length
        add(phy.header_bits(fields))

    # One flipped bit in every position, tail included
    for position in range(phy.HDR_BITS):
        bits = phy.header_bits(fit(valid_fields(rng)))
        bits[position] ^= 1
        add(bits)

    # Each unsupported code point alone
    for mcs in range(8, 16):
        fields = fit(valid_fields(rng))
        fields["mcs"] = mcs
        add(phy.header_bits(fields))
    for held in ("ldpc", "stbc", "bw40"):
        fields = fit(valid_fields(rng))
        fields[held] = 1
        add(phy.header_bits(fields))
    for nss in range(streams + 1, 5):
        fields = valid_fields(rng)
        fields["nss"] = nss
        add(phy.header_bits(fields))
    for mask in range(16):
        fields = fit(valid_fields(rng))
        add(phy.header_bits(fields), chain_mask=mask)
    for length in range(0, 5):
        fields = fit(valid_fields(rng))
        fields["length"] = length
        add(phy.header_bits(fields))
    fields = fit(valid_fields(rng))
    fields["seed"] = 0
    add(phy.header_bits(fields))

    # Symbol count sweep: every length where the count steps, its neighbours and the extremes
    for mcs in range(8):
        for nss in range(1, streams + 1):
            unit = nss * phy.MCS_TABLE[mcs].ndbps
            lengths = {5, 6, 4094, 4095}
            for n in range(1, phy.n_sym(4095, mcs, nss) + 1, 7):
                edge = (n * unit - 6 * nss) // 8
                lengths |= {edge - 1, edge, edge + 1}
            lengths |= set(int(v) for v in rng.integers(5, 4096, 10))
            for length in sorted(v for v in lengths if 5 <= v <= 4095):
                fields = valid_fields(rng)
                fields.update(length=length, mcs=mcs, nss=nss)
                add(phy.header_bits(fields))

    # Flushes: own tag mid-header drops it, another tag does not
    for flush_at in (0, 1, 20, 33, 47):
        add(phy.header_bits(fit(valid_fields(rng))), flush_at=flush_at, flush_own=True)
        add(phy.header_bits(fit(valid_fields(rng))))
    for flush_at in (0, 10, 47):
        add(phy.header_bits(fit(valid_fields(rng))), flush_at=flush_at, flush_own=False)

    order = list(range(len(cases)))
    with open(outdir / "hdr.txt", "w") as out:
        for count, index in enumerate(order):
            bits, mask, flush_at, flush_own = cases[index]
            fields, crc_ok = phy.parse_header(bits)
            chains = bin(mask).count("1")
            supported = phy.header_supported(fields, n_streams=streams, n_chains=chains)
            nsym = phy.n_sym(fields["length"], fields["mcs"], fields["nss"]) if fields["mcs"] < 8 else -1
            word = phy.bits_to_int(bits[:30])
            tag = count % 4
            flush_tag = tag if flush_own else (tag + 1) % 4
            expect = int(flush_at == NO_FLUSH or not flush_own)
            out.write(f"{phy.bits_to_int(bits):012x} {mask} {tag} {flush_at} {flush_tag} {expect} "
                      f"{word:08x} {int(crc_ok)} {int(supported)} {nsym} {phy.n_ltf(fields['nss'])}\n")
    print(f"{len(cases)} headers")


if __name__ == "__main__":
    main()
