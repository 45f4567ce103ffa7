#!/usr/bin/env python3
"""Stimulus and expected rows and soft symbols for the prep and detector bench."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

from dvr_model import mimo, phy  # noqa: E402

NUM_SC = 48
NOISE_EXP_MAX = 12
CH_MAX = 2**15 - 1
SYMBOLS = 2
HDR_SYMBOLS = 2
KIND_HDR = 2
KIND_DATA = 4
MCS_OF_NBPSC = {1: 0, 2: 2, 4: 4, 6: 6}
BAND = range(12, 22)
CANCEL_MAX = 32
MODS = {1: "BPSK", 2: "QPSK", 4: "16-QAM", 6: "64-QAM"}
PHASE_SIZE = 2**16
PHASOR_ONE = 2**15


def args():
    opts = {"chains": 4, "streams": 4, "seed": 1, "packets": 8, "mode": "mixed", "snr": "18:30",
            "header": 0, "flush": 0, "plan": "", "chain": 0, "gaps": 0, "cut": 0, "cut_gap": "0:0"}
    for word in sys.argv[2:]:
        if "=" in word:
            key, value = word.split("=", 1)
            opts[key] = value
    for key in ("chains", "streams", "seed", "packets", "header", "flush", "chain", "gaps", "cut"):
        opts[key] = int(opts[key])
    return opts


def plan_of(o):
    """Streams, mode and legacy pass of every packet, from +plan or the default rotation.

    A plan word is an optional h (legacy pass first), the stream count and b or f
    (basic or beamformed), for example h4b:1f:2b.
    """
    if o["plan"]:
        plan = []
        for word in o["plan"].split(":"):
            header = word.startswith("h")
            plan.append((int(word[header:-1]), word[-1] == "f", header))
        return plan
    plan = []
    for pkt in range(o["packets"]):
        if o["mode"] == "mixed":
            beamformed = (pkt // o["streams"]) % 2 == 1
        else:
            beamformed = o["mode"] == "beamformed"
        plan.append((1 + pkt % o["streams"], beamformed, o["header"] != 0))
    if o["gaps"]:
        # every packet is sent twice, without and with gaps
        plan = [entry for entry in plan[:(len(plan) + 1) // 2] for _ in range(2)]
    return plan


def quantize(values, limit=CH_MAX):
    return np.clip(np.round(values.real), -limit - 1, limit) + 1j * np.clip(
        np.round(values.imag), -limit - 1, limit)


def channel(rng, kind, n_rx, n_ss, beamformed):
    level = 3000 / np.sqrt(n_ss)
    H = np.zeros((NUM_SC, n_rx, n_ss), dtype=complex)
    for k in range(NUM_SC):
        while True:
            h = (rng.standard_normal((n_rx, n_ss)) + 1j * rng.standard_normal((n_rx, n_ss))) / np.sqrt(2)
            if beamformed:
                u, s, vh = np.linalg.svd(h, full_matrices=False)
                h = u * s + 0.05 * (rng.standard_normal(h.shape) + 1j * rng.standard_normal(h.shape))
            if kind != "well" or np.linalg.cond(h) < 4:
                break
        if kind == "singular" and k in BAND:
            if n_ss >= 2:
                h[:, 1] = h[:, 0] * (0.8 + 0.3j) + 1e-3 * h[:, 1]
            else:
                h = h * 0.01
        H[k] = h * level
    return quantize(H)


def noise_code(var, low):
    """Noise variance code and the variance it stands for, exponent in bits 22:16.

    low takes the exponent one higher, so the mantissa lies under 2^15 as the chest's often do.
    """
    exponent = int(np.floor(np.log2(var))) - 15 + int(low)
    mant = int(round(var / 2.0**exponent))
    if mant >> 16:
        mant, exponent = mant >> 1, exponent + 1
    if exponent > NOISE_EXP_MAX:
        mant, exponent = 0xFFFF, NOISE_EXP_MAX
    return ((exponent & 0x7F) << 16) | mant, mant * 2.0**exponent


def noise_value(code):
    exponent = (code >> 16) & 0x7F
    return (code & 0xFFFF) * 2.0 ** (exponent - 128 if exponent & 0x40 else exponent)


def prep(H, var, beamformed):
    return mimo.prep_beamformed(H, var) if beamformed else mimo.prep_basic(H, var)


def ambiguous_order(H, var, beamformed, rng, coef):
    flags = np.zeros(NUM_SC, dtype=bool)
    for _ in range(6):
        jitter = 1 + 2e-3 * (rng.standard_normal(H.shape) + 1j * rng.standard_normal(H.shape))
        other = prep(H * jitter, var, beamformed)
        flags |= np.any(other.order != coef.order, axis=1)
    return flags


def received(rng, H, var, nbpsc, data_freq):
    """One symbol of random points through the channel, turned by a random phase and ramp."""
    n_rx, n_ss = H.shape[1], H.shape[2]
    scale = mimo.SCALE[nbpsc]
    top = 1 if nbpsc <= 2 else (3 if nbpsc == 4 else 7)
    levels = np.arange(-top, top + 1, 2)
    x = rng.choice(levels, (NUM_SC, n_ss)) + 1j * rng.choice(levels, (NUM_SC, n_ss))
    if nbpsc == 1:
        x = x.real.astype(complex)
    x = x * scale
    noise = np.sqrt(var / 2) * (rng.standard_normal((NUM_SC, n_rx)) + 1j * rng.standard_normal((NUM_SC, n_rx)))
    y = np.einsum("krs,ks->kr", H, x) + noise
    phase = int(rng.integers(0, 65536))
    ramp = int(rng.integers(-300, 301))
    angle = (phase + ramp * data_freq) % 65536
    rot = np.exp(2j * np.pi * angle / 65536)
    return quantize(y * rot[:, None]), rot, phase, ramp


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    o = args()
    rng = np.random.default_rng(o["seed"])
    n_rx, max_ss = o["chains"], o["streams"]
    snr_low, snr_high = (float(v) for v in o["snr"].split(":"))
    data_freq = np.where(phy.DATA_BINS >= 32, phy.DATA_BINS - 64, phy.DATA_BINS)

    plan = plan_of(o)
    # the detector tells the passes of a group apart by their tags
    assert o["chain"] <= 4, "a group of passes has at most four packets"
    cut_low, cut_high = (int(v) for v in o["cut_gap"].split(":"))
    packets, chmat, rows, ysym, soft = [], [], [], [], []
    clipped = 0
    drawn = []
    for pkt, (n_ss, beamformed, header) in enumerate(plan):
        assert n_ss <= max_ss, f"packet {pkt} has {n_ss} streams"
        twin = pkt - 1 if o["gaps"] and pkt % 2 == 1 else -1
        base = twin if twin >= 0 else pkt
        kind = ["well", "random", "singular"][base % 3] if not beamformed else ["well", "random"][base % 2]
        nbpsc = [1, 2, 4, 6][pkt % 4]
        if twin >= 0:
            # the same channels as the packet before, sent with gaps
            H, H_legacy, nv = drawn[twin]
        else:
            H = channel(rng, kind, n_rx, n_ss, beamformed)
            snr_db = rng.uniform(snr_low, snr_high)
            signal = np.mean(np.sum(np.abs(H) ** 2, axis=2))
            nv, var = noise_code(signal / 10 ** (snr_db / 10), pkt % 2)
            if snr_high < 10:
                # a low-SNR case is only useful with the noise exponents above 4
                assert var >= 2**20, f"noise variance {var} is under 2^20"
            H_legacy = channel(rng, "random", n_rx, 1, False) if header else None
        drawn.append((H, H_legacy, nv))
        var = noise_value(nv)

        # passes: the legacy one-stream estimate for the header, then the MIMO rows
        passes = []
        if header:
            passes.append((1, H_legacy, False, "random"))
        passes.append((0, H, beamformed, kind))

        # flush during the reads of the last data symbol, after this many reads
        flush_after = int(rng.integers(4, 44)) if o["flush"] and pkt % o["flush"] == o["flush"] - 1 else -1

        # a cut pass stops after cut_sc without last and its tag is flushed, and
        # the next packet's first pass follows after next_gap cycles
        cut_sc, cut_legacy, next_gap = -1, 0, -1
        if o["cut"] and pkt % o["cut"] == o["cut"] - 1 and pkt < len(plan) - 1:
            cut_legacy = int(header and rng.integers(0, 2) == 1)
            cut_sc = int(rng.integers(0, NUM_SC - 1))
            next_gap = int(rng.integers(cut_low, cut_high + 1))
        if o["chain"] and pkt % o["chain"] != o["chain"] - 1 and pkt < len(plan) - 1:
            next_gap = 0

        # symbols go through the detector only where their rows are still in the store
        if cut_sc >= 0:
            hdr_syms, data_syms = (0 if cut_legacy else HDR_SYMBOLS) if header else 0, 0
        elif next_gap >= 0 or (header and o["chain"]):
            hdr_syms, data_syms = 0, (0 if next_gap >= 0 else SYMBOLS)
        else:
            hdr_syms, data_syms = (HDR_SYMBOLS if header else 0), SYMBOLS
        packets.append(" ".join(map(str, [pkt, n_ss - 1, MCS_OF_NBPSC[nbpsc], int(header), data_syms,
                                          flush_after, hdr_syms, next_gap, cut_sc, cut_legacy, twin])))

        sym = 0
        for legacy, Hp, bf, pkind in passes:
            decoded = hdr_syms if legacy else data_syms
            nss = Hp.shape[2]
            coef = prep(Hp, var, bf)
            amb = ambiguous_order(Hp, var, bf, rng, coef)
            cond = np.array([np.linalg.cond(Hp[k]) for k in range(NUM_SC)])
            well = (cond < 4) & ~amb
            band = [pkind == "singular" and k in BAND for k in range(NUM_SC)]
            for k in range(NUM_SC):
                words = [pkt, legacy, k, int(k == NUM_SC - 1), nss - 1, int(bf), nv]
                for s in range(max_ss):
                    for c in range(n_rx):
                        h = Hp[k, c, s] if s < nss else 0
                        words += [int(h.real), int(h.imag)]
                chmat.append(" ".join(map(str, words)))
                for step in range(nss):
                    words = [pkt, legacy, k, step, int(coef.order[k, step]), int(amb[k]), int(well[k]),
                             int(band[k]), f"{coef.sinr[k, step]:.9e}"]
                    for c in range(n_rx):
                        f = coef.filter[k, step, c]
                        words += [f"{f.real:.9e}", f"{f.imag:.9e}"]
                    for s in range(max_ss):
                        cc = coef.cancel[k, step, s] if s < nss else 0
                        words += [f"{cc.real:.9e}", f"{cc.imag:.9e}"]
                    rows.append(" ".join(map(str, words)))

            # header symbols are BPSK on the legacy rows, data symbols use the packet's modulation
            sym_nbpsc = 1 if legacy else nbpsc
            sym_kind = KIND_HDR if legacy else KIND_DATA
            for index in range(decoded):
                yq, rot, phase, ramp = received(rng, Hp, var, sym_nbpsc, data_freq)
                z, sinr = mimo.detect(yq * np.conj(rot)[:, None], coef, MODS[sym_nbpsc])
                # a decision close to a boundary may go either way and changes every later stream
                v = z / mimo.SCALE[sym_nbpsc]
                dist = np.abs(v.real - np.round(v.real / 2) * 2)
                if sym_nbpsc > 1:
                    dist = np.minimum(dist, np.abs(v.imag - np.round(v.imag / 2) * 2))
                for k in range(NUM_SC):
                    words = [pkt, sym, sym_kind, index, k, nss - 1, sym_nbpsc, phase, ramp & 0xFFFF]
                    for c in range(n_rx):
                        words += [int(yq[k, c].real), int(yq[k, c].imag)]
                    ysym.append(" ".join(map(str, words)))
                    risky = False
                    for step in range(nss):
                        s = int(coef.order[k, step])
                        soft.append(" ".join(map(str, [
                            pkt, sym, legacy, k, step, s, int(risky or amb[k]), int(well[k]),
                            int(band[k]), f"{z[k, s].real:.9e}", f"{z[k, s].imag:.9e}",
                            f"{sinr[k, s]:.9e}"])))
                        risky = risky or dist[k, s] < 0.1
                    # cancellation terms beyond the row format saturate in the store
                    if np.any(np.abs(coef.cancel[k].real) >= CANCEL_MAX) or np.any(
                            np.abs(coef.cancel[k].imag) >= CANCEL_MAX):
                        clipped += 1
                        for i in range(len(soft) - nss, len(soft)):
                            fields = soft[i].split()
                            fields[6] = "1"
                            soft[i] = " ".join(fields)
                sym += 1
    (out / "packets.txt").write_text("\n".join(packets) + "\n")
    (out / "chmat.txt").write_text("\n".join(chmat) + "\n")
    (out / "rows.txt").write_text("\n".join(rows) + "\n")
    (out / "ysym.txt").write_text("\n".join(ysym) + "\n")
    (out / "soft.txt").write_text("\n".join(soft) + "\n")

    # exact unit phasor of every angle, and its rounding for the table angles
    turn = 2 * np.pi * np.arange(PHASE_SIZE) / PHASE_SIZE
    cosine, sine = PHASOR_ONE * np.cos(turn), PHASOR_ONE * np.sin(turn)
    (out / "phasor.txt").write_text("".join(
        f"{c:.4f} {s:.4f} {round(c)} {round(s)}\n" for c, s in zip(cosine, sine)))
    print(f"{len(plan)} packets, {len(rows)} rows, {len(soft)} soft symbols, "
          f"{clipped} subcarrier symbols with a cancellation term out of range")


if __name__ == "__main__":
    main()
