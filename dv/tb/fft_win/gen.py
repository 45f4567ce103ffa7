#!/usr/bin/env python3
"""Sample stream, packet events and expected bursts for the window buffer testbench."""

import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

FFT = 64
GI_LONG = 16
GI_SHORT = 8
HDR_SYMS = 2
N_LTF = {1: 1, 2: 2, 3: 4, 4: 4}
KIND = {"T1": 0, "T2": 1, "HDR": 2, "TRAIN": 3, "DATA": 4}
LEVEL_SPAN = 32
LEVEL_STEPS = [13 << 21, 13 << 23, 13 << 25]
FILLER = 300
TAIL = 400


@dataclass
class Packet:
    tag: int
    nss: int
    num_sym: int
    short_gi: bool = False
    param_delay: int = 620     # cycles after the last header sample, -1 for never
    boundary_delay: int = 40   # samples after the end of T1
    slips: list = field(default_factory=list)   # (request count offset from b, insert)
    fd_off: int = -1           # count offset from b where the FD slot flag drops
    flush: int = -1            # count offset from b of the flush
    level: list = None         # T1 energies per chain, None for index-coded samples
    b: int = 0                 # boundary, absolute count


def windows(p):
    """Windows of a packet in sample counts from b: (kind, index, start)."""
    out = [("T1", 0, 0), ("T2", 0, FFT)]
    header = 2 * FFT
    for n in range(HDR_SYMS):
        out.append(("HDR", n, header + n * (FFT + GI_LONG) + GI_LONG))
    training = header + HDR_SYMS * (FFT + GI_LONG)
    ltf = N_LTF[p.nss]
    for n in range(ltf):
        out.append(("TRAIN", n, training + n * (FFT + GI_LONG) + GI_LONG))
    gi = GI_SHORT if p.short_gi else GI_LONG
    data = training + ltf * (FFT + GI_LONG)
    for i in range(p.num_sym):
        out.append(("DATA", i, data + i * (FFT + gi) + gi))
    return out


def packet_length(p):
    kind, index, start = windows(p)[-1]
    return start + FFT


def coded(air, chain):
    """Sample value carrying its own air index and chain."""
    def signed12(v):
        v &= 0xFFF
        return v - 4096 if v >= 2048 else v
    return signed12(air), signed12((chain << 10) | (air >> 12))


def sum_of_squares(target, limit=2047):
    for a in range(min(limit, int(np.sqrt(target))), -1, -1):
        rest = target - a * a
        b = int(round(np.sqrt(rest)))
        if b <= limit and b * b == rest:
            return a, b
    return None


def exact_energy(total, rng):
    """LEVEL_SPAN samples whose re^2 + im^2 sum to exactly total."""
    per = total // LEVEL_SPAN
    samples = []
    for n in range(LEVEL_SPAN - 2):
        pair = sum_of_squares(per)
        while pair is None:
            per -= 1
            pair = sum_of_squares(per)
        samples.append(pair)
    rest = total - sum(a * a + b * b for a, b in samples)
    first = rest // 2
    while True:
        one = sum_of_squares(first)
        two = sum_of_squares(rest - first)
        if one and two:
            samples += [one, two]
            break
        first -= 1
    signs = rng.choice([-1, 1], size=(LEVEL_SPAN, 2))
    order = rng.permutation(LEVEL_SPAN)
    return [(int(signs[n][0] * samples[order[n]][0]), int(signs[n][1] * samples[order[n]][1]))
            for n in range(LEVEL_SPAN)]


def legacy_exponent(energies):
    level = max(energies)
    return sum(1 for step in LEVEL_STEPS if level > step)


def build(case, chains, narrow):
    cadence = 6 if narrow else 3
    late = 620
    packets = []
    if case == "streams":
        streams = [1, 2, 4] if chains == 4 else [1, 2]
        tag = 0
        for nss in streams:
            for short in (False, True):
                packets.append(Packet(tag % 4, nss, 3 + nss, short, late))
                tag += 1
    elif case == "header":
        packets = [Packet(0, 1, 4, True, 30), Packet(1, 1, 4, True, late),
                   Packet(2, 2, 3, False, 30), Packet(3, 1, 5, True, late + 60)]
    elif case == "slip":
        p0 = Packet(0, 1, 8, True, late)
        starts = {(k, i): s for k, i, s in windows(p0)}
        p0.slips = [(starts[("DATA", 1)] + 20, False), (starts[("DATA", 4)] + 20, True)]
        p1 = Packet(1, 2, 6, False, late)
        starts = {(k, i): s for k, i, s in windows(p1)}
        p1.slips = [(starts[("DATA", 0)] + 30, True), (starts[("DATA", 2)] + 10, True),
                    (starts[("DATA", 4)] + 10, False)]
        packets = [p0, p1]
    elif case == "level":
        steps = LEVEL_STEPS
        targets = [steps[0] // 3, steps[0], steps[0] + 1, steps[1] // 2 * 3 // 2, steps[1],
                   steps[1] + 1, steps[1] * 2]
        for n, top in enumerate(targets):
            energies = [top // (2 + c) for c in range(chains)]
            energies[n % chains] = top
            packets.append(Packet(n % 4, 1, 2, n % 2 == 1, late, level=energies))
    elif case == "overrun":
        p0 = Packet(0, 2, 5, False, late)
        starts = {(k, i): s for k, i, s in windows(p0)}
        p0.fd_off = starts[("DATA", 2)] + 32
        p1 = Packet(1, 1, 3, True, -1)
        p2 = Packet(2, 1, 3, False, late)
        packets = [p0, p1, p2]
    elif case == "flush":
        p0 = Packet(0, 2, 6, True, late)
        starts = {(k, i): s for k, i, s in windows(p0)}
        p0.flush = starts[("DATA", 2)] + 32
        p1 = Packet(1, 1, 3, False, late)
        starts = {(k, i): s for k, i, s in windows(p1)}
        p1.flush = starts[("HDR", 1)] + 30
        p2 = Packet(2, 2, 4, False, late)
        packets = [p0, p1, p2]
    elif case == "late_boundary":
        # Boundary ages 194 to 196, the most a late detection can give
        packets = [Packet(n, nss, 3, False, late, boundary_delay=delay) for n, (nss, delay) in
                   enumerate([(1, 131), (2, 132), (1, 133)])]
    elif case == "backpressure":
        streams = [1, 4] if chains == 4 else [1, 2]
        packets = [Packet(n, nss, 4, short, late) for n, (nss, short) in
                   enumerate((s, g) for s in streams for g in (False, True))]
    else:
        raise SystemExit(f"unknown case {case}")

    # Lay the packets out with filler in between
    count = FILLER
    for p in packets:
        p.b = count + 192
        count = p.b + packet_length(p) + FILLER
    total_counts = count + TAIL
    return packets, total_counts, cadence


def expected(packets, chains, total_counts, rng):
    """Stream values by air index and the bursts each pipeline must deliver."""
    # Slip landing: the first sample of the guard after the window holding the request
    slip_points = []
    for p in packets:
        wins = windows(p)
        for request, insert in p.slips:
            for n, (kind, index, start) in enumerate(wins):
                if start <= request < start + FFT:
                    slip_points.append((p.b + start + FFT, insert))
                    break
            else:
                raise SystemExit("slip request outside a window")
    slip_points.sort()

    def air_of(count):
        air = count
        for point, insert in slip_points:
            if insert and count >= point + 1:
                air -= 1
            elif not insert and count >= point:
                air += 1
        return air

    air_total = air_of(total_counts) + 4
    stream = [[coded(a, c) for a in range(air_total)] for c in range(chains)]

    pipes = chains // 2
    bursts = [[] for _ in range(pipes)]
    overruns = []
    for p in packets:
        t1_air = air_of(p.b)
        if p.level is not None:
            for c in range(chains):
                values = exact_energy(p.level[c], rng)
                for n in range(LEVEL_SPAN):
                    stream[c][t1_air + n] = values[n]
        energies = [sum(stream[c][t1_air + n][0] ** 2 + stream[c][t1_air + n][1] ** 2
                        for n in range(LEVEL_SPAN)) for c in range(chains)]
        legacy = legacy_exponent(energies)
        ltf = N_LTF[p.nss]
        for kind, index, start in windows(p):
            s = p.b + start
            end = s + FFT - 1
            if p.flush >= 0 and end >= p.b + p.flush:
                break
            if p.fd_off >= 0 and end >= p.b + p.fd_off:
                overruns.append((p.tag, 1))
                break
            if p.param_delay < 0 and kind in ("TRAIN", "DATA") and not (kind == "TRAIN"
                                                                       and index == 0):
                overruns.append((p.tag, 2))
                break
            slips = sum((-1 if insert else 1) for point, insert in slip_points
                        if point <= s and p.b <= point)
            exponent = legacy + (1 if kind in ("TRAIN", "DATA") else 0)
            for pipe in range(pipes):
                for side in range(2):
                    chain = 2 * pipe + side
                    values = [stream[chain][air_of(s + n)] for n in range(FFT)]
                    bursts[pipe].append((p.tag, KIND[kind], index, chain, slips, exponent,
                                         end, values))
        assert ltf >= 1
    return stream, bursts, overruns


def main():
    outdir = Path(sys.argv[1])
    args = dict(a.split("=", 1) if "=" in a else (a, "1") for a in sys.argv[2:])
    case = args.get("case", "streams")
    chains = int(args.get("chains", "4"))
    narrow = "narrow" in args
    rng = np.random.default_rng(11)

    packets, total_counts, cadence = build(case, chains, narrow)
    stream, bursts, overruns = expected(packets, chains, total_counts, rng)

    outdir.mkdir(parents=True, exist_ok=True)
    with open(outdir / "stream.txt", "w") as f:
        f.write(f"{len(stream[0])} {chains}\n")
        for a in range(len(stream[0])):
            f.write(" ".join(f"{stream[c][a][0]} {stream[c][a][1]}" for c in range(chains)) + "\n")

    with open(outdir / "events.txt", "w") as f:
        f.write(f"{len(packets)} {total_counts} {cadence}\n")
        for p in packets:
            slips = p.slips + [(-1, 0)] * (3 - len(p.slips))
            hdr_end = p.b + 2 * FFT + HDR_SYMS * (FFT + GI_LONG) - 1
            fields = [p.tag, p.b, p.b + FFT + p.boundary_delay, hdr_end, p.param_delay,
                      N_LTF[p.nss], p.num_sym, int(p.short_gi), p.nss - 1,
                      p.b + p.fd_off if p.fd_off >= 0 else -1,
                      p.b + p.flush if p.flush >= 0 else -1]
            for request, insert in slips:
                fields += [p.b + request if request >= 0 else -1, int(insert)]
            f.write(" ".join(str(v) for v in fields) + "\n")

    with open(outdir / "expect.txt", "w") as f:
        f.write(f"{len(overruns)}\n")
        for tag, reason in overruns:
            f.write(f"{tag} {reason}\n")
        for pipe, items in enumerate(bursts):
            f.write(f"{len(items)}\n")
            for tag, kind, index, chain, slips, exponent, end, values in items:
                head = f"{tag} {kind} {index} {chain} {slips} {exponent} {end}"
                f.write(head + " " + " ".join(f"{re} {im}" for re, im in values) + "\n")

    total = sum(len(items) for items in bursts)
    print(f"{case}: {len(packets)} packets, {total} bursts, {len(overruns)} overruns, "
          f"{total_counts} sample sets, cadence {cadence}")


if __name__ == "__main__":
    main()
