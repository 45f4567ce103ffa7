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
READ_CYCLES = 128          # one window on one pipeline, both chains
START_MARGIN = 12          # cycles an estimated read start keeps from a flush or restart


@dataclass
class Packet:
    tag: int
    nss: int
    num_sym: int
    short_gi: bool = False
    param_delay: int = 540     # cycles after the last header sample, -1 for never
    boundary_delay: int = 40   # samples after the end of T1
    slips: list = field(default_factory=list)   # (request count offset from b, insert)
    fd_off: int = -1           # count offset from b where the FD slot flag drops
    flush: int = -1            # count offset from b of the flush
    flush_write: int = -1      # count offset from b of the set written before the flush
    flush_delay: int = 1       # cycles from that write to the flush
    level: list = None         # T1 energies per chain, None for index-coded samples
    b: int = 0                 # boundary, absolute count
    lead: int = FILLER         # filler in front of the packet
    align: int = -1            # b mod 256, -1 for any
    restart: int = -1          # count offset from b of a sample count restart
    restart_cycles: int = 2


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


def header_end(p):
    return p.b + 2 * FFT + HDR_SYMS * (FFT + GI_LONG) - 1


def param_delay_to(p, offset, cadence):
    """Header result delay that brings the result when the set at b + offset arrives."""
    return (p.b + offset - header_end(p) - 1) * cadence


def build(case, chains, narrow):
    cadence = 6 if narrow else 3
    late = 490 if narrow else 540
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
    elif case == "restart_due":
        # D3 completes with the set that arrives as the count restarts, at an
        # index above 32,768 where the old count reads as a complete window
        p0 = Packet(0, 2, 6, False, late, lead=40000)
        starts = {(k, i): s for k, i, s in windows(p0)}
        p0.restart = starts[("DATA", 3)] + FFT
        if not narrow:
            p0.restart_cycles = 40
        packets = [p0, Packet(1, 1, 3, True, late)]
    elif case == "restart_queue":
        # A late header result queues D0 and D1 together. The first restart
        # comes while D0 is read and D1 waits, and closes the packet. The
        # second packet has only D0 and D1, so it has left the air when its
        # restart comes, and both windows must still be read intact. Its D1
        # lies at buffer addresses 0 to 63, which a write side restarted at 0
        # would reach before D1 is read.
        p0 = Packet(0, 1, 4, True)
        p1 = Packet(1, 1, 2, True, align=64)
        p2 = Packet(2, 2, 3, False, late)
        packets = [p0, p1, p2]
    elif case == "slip_flush":
        # The flush comes in the cycle the drop request reaches its guard. In
        # narrow mode it comes two cycles after the request is raised, which
        # then still holds until its acknowledge.
        p0 = Packet(0, 1, 6, False, late)
        starts = {(k, i): s for k, i, s in windows(p0)}
        p0.slips = [(starts[("DATA", 2)] + 20, False)]
        p0.flush_write = starts[("DATA", 2)] + FFT - 1
        p0.flush_delay = 3 if narrow else 1
        p1 = Packet(1, 2, 3, True, late)
        packets = [p0, p1]
    else:
        raise SystemExit(f"unknown case {case}")

    # Lay the packets out with filler in between
    count = 0
    for p in packets:
        p.b = count + p.lead + 192
        if p.align >= 0:
            p.b += (p.align - p.b) % 256
        count = p.b + packet_length(p)
    total_counts = count + FILLER + TAIL

    if case == "restart_queue":
        # Header results when the sets at b + 540 arrive, restarts 8 sets later
        for p in packets[:2]:
            p.param_delay = param_delay_to(p, 540, cadence)
            p.restart = 548
    return packets, total_counts, cadence


def reader_starts(p, cadence):
    """Cycles at which each window is queued and its first read issued, with set c arriving
    at cycle c x cadence + 1, and whether they follow exactly from that arrival."""
    starts = []
    header_cycle = (header_end(p) + 1) * cadence
    previous = None
    for kind, index, start in windows(p):
        ready = (p.b + start + FFT - 1) * cadence + 1
        exact = True
        if kind == "DATA" or (kind == "TRAIN" and index > 0):
            if header_cycle + p.param_delay + 2 > ready:
                ready = header_cycle + p.param_delay + 2
                exact = False
        begin = ready + 1
        if previous is not None and previous + READ_CYCLES > begin:
            begin = previous + READ_CYCLES
            exact = False
        starts.append((ready, begin, exact))
        previous = begin
    return starts


def restart_closes(p):
    """A restart closes the packet while its last window is still to come."""
    return p.restart >= 0 and p.restart <= packet_length(p)


def kill_cycle(p, cadence):
    """Cycle from which the packet's windows are neither queued nor started, or None.

    A reader that has started a window's first burst still skips its second one.
    """
    if restart_closes(p):
        return (p.b + p.restart - 1) * cadence + 1
    if p.flush_write >= 0:
        return (p.b + p.flush_write) * cadence + 1 + p.flush_delay
    return None


def expected(packets, chains, total_counts, cadence, rng):
    """Stream values by air index and the bursts each pipeline must deliver."""
    # Slip landing: the first sample of the guard after the window holding the
    # request. The request is raised when that sample is next, and the front end
    # takes it with that set. A flush drops a request that is not raised yet,
    # and a restart one that is not yet taken.
    slip_points = []
    for p in packets:
        wins = windows(p)
        kill = kill_cycle(p, cadence)
        for request, insert in p.slips:
            for n, (kind, index, start) in enumerate(wins):
                if start <= request < start + FFT:
                    guard = start + FFT
                    raised = (p.b + guard - 1) * cadence + 2
                    taken = raised + cadence - 2
                    if kill is not None and (taken if restart_closes(p) else raised) >= kill:
                        break
                    slip_points.append((p.b + guard, insert))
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
        kill = kill_cycle(p, cadence)
        starts = reader_starts(p, cadence)
        for n, (kind, index, start) in enumerate(windows(p)):
            s = p.b + start
            end = s + FFT - 1
            if p.flush >= 0 and end >= p.b + p.flush:
                break
            sides = 2
            if kill is not None:
                queued, begin, exact = starts[n]
                if queued >= kill:
                    break
                sides = sum(1 for side in range(2) if begin + FFT * side < kill)
                for side in range(2):
                    if not exact and abs(begin + FFT * side - kill) < START_MARGIN:
                        raise SystemExit(f"window {kind}{index} starts too close to its kill")
                if sides == 0:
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
                for side in range(sides):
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
    stream, bursts, overruns = expected(packets, chains, total_counts, cadence, rng)

    outdir.mkdir(parents=True, exist_ok=True)
    with open(outdir / "stream.txt", "w") as f:
        f.write(f"{len(stream[0])} {chains}\n")
        for a in range(len(stream[0])):
            f.write(" ".join(f"{stream[c][a][0]} {stream[c][a][1]}" for c in range(chains)) + "\n")

    with open(outdir / "events.txt", "w") as f:
        f.write(f"{len(packets)} {total_counts} {cadence}\n")
        for p in packets:
            slips = p.slips + [(-1, 0)] * (3 - len(p.slips))
            fields = [p.tag, p.b, p.b + FFT + p.boundary_delay, header_end(p), p.param_delay,
                      N_LTF[p.nss], p.num_sym, int(p.short_gi), p.nss - 1,
                      p.b + p.fd_off if p.fd_off >= 0 else -1,
                      p.b + p.flush if p.flush >= 0 else -1,
                      p.b + p.flush_write if p.flush_write >= 0 else -1, p.flush_delay,
                      p.b + p.restart if p.restart >= 0 else -1, p.restart_cycles,
                      int(restart_closes(p))]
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
