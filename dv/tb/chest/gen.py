#!/usr/bin/env python3
"""Channel estimator stimulus: integer T1, T2 and stream-training bins with expected
estimates from the reference model and from the integer rules of the design note."""

import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "model"))

from dvr_model import chest, phy  # noqa: E402

PILOT_K = [-21, -7, 7, 21]
ORDER_K = PILOT_K + [k for k in range(-26, 27) if k != 0 and k not in PILOT_K]
ORDER_BINS = np.array([k % 64 for k in ORDER_K])
RECIP = {1: (40330, 27), 2: (40330, 28), 3: (53773, 29), 4: (40330, 29)}
NORM_BITS = 31
# residual CFO after the coarse estimate, which turns T2 against T1
CFO_MAX = 12e3
FRACTION = [round(32 * np.log2(1 + (i + 0.5) / 64)) for i in range(64)]
MARGIN_DB = 0.3
COS = [round(16384 * np.cos(2 * np.pi * m / 16)) for m in range(16)]
SIN = [round(16384 * np.sin(2 * np.pi * m / 16)) for m in range(16)]
SHIFT_QUARTER = [s // 4 for s in phy.STREAM_SHIFTS]
KERNELS = {1: [1, 2, 1], 2: [1, 2, 2, 2, 1]}
WEIGHT_RECIP = {3: 21845, 4: 16384, 5: 13107, 7: 9362, 8: 8192}
SMOOTH_TOLERANCE = 2.0
NOISE_EXP_MAX = 12
NOISE_MAX = 0xFFFF * 2.0**NOISE_EXP_MAX


def options(args):
    opts = {}
    for arg in args:
        key, _, value = arg.partition("=")
        opts[key] = value
    return opts


def sat16(x):
    return np.clip(x, -32768, 32767)


def noise_rule(total, chains, step):
    """Noise variance code, exponent in bits 22:16 and mantissa in bits 15:0."""
    lead = max(total.bit_length() - 1, 0)
    mant = total >> (lead - 15) if lead >= 15 else total << (15 - lead)
    recip, shift = RECIP[chains]
    exponent = lead + 5 - shift - 2 * step
    if exponent > NOISE_EXP_MAX:
        return (NOISE_EXP_MAX << 16) | 0xFFFF
    return ((exponent & 0x7F) << 16) | ((mant * recip + (1 << 15)) >> 16)


def noise_value(code):
    exponent = (code >> 16) & 0x7F
    return (code & 0xFFFF) * 2.0 ** (exponent - 128 if exponent & 0x40 else exponent)


def align_rule(diff_total, add_total, cross_total):
    """Aligned sums S + D -/+ |P + jQ|, P = S - D and Q = 4 x cross, from parts scaled to 2^31."""
    real, imag = abs(add_total - diff_total), abs(4 * cross_total)
    shift = max(max(real, imag).bit_length() - NORM_BITS, 0)
    half = (1 << shift) >> 1
    real, imag = (real + half) >> shift, (imag + half) >> shift
    radicand = real * real + imag * imag
    root = math.isqrt(radicand)
    root += radicand - root * root > root
    magnitude = root << shift
    total = add_total + diff_total
    return max(total - magnitude, 0), total + magnitude


def power_sums(t1, t2):
    """Integer D, S and cross sums over the used bins of every chain."""
    used = phy.USED_BINS
    t1i = np.stack([t1.real, t1.imag]).astype(np.int64)[:, :, used]
    t2i = np.stack([t2.real, t2.imag]).astype(np.int64)[:, :, used]
    diff_total = int(((t1i - t2i) ** 2).sum())
    add_total = int(((t1i + t2i) ** 2).sum())
    cross_total = int((t2i[1] * t1i[0] - t2i[0] * t1i[1]).sum())
    return diff_total, add_total, cross_total


def log2_rule(x):
    lead = max(x.bit_length() - 1, 0)
    mant = ((x << 6) >> lead) & 63
    return lead * 32 + FRACTION[mant]


def db_to_log(db):
    return (db * 680 + 32) >> 6


def estimate_rule(bins, rows, shift):
    """Integer cover removal: sat16((L * sum_n P[s][n] Y_n + half) >> shift) per position."""
    ltf = phy.ltf_bins().real.astype(np.int64)
    out = []
    for row in rows:
        acc = np.zeros(bins.shape[1:], dtype=np.int64)
        for n, sign in enumerate(row):
            acc = acc + sign * bins[n]
        acc = acc * ltf[None, :]
        half = (1 << shift) >> 1
        out.append(sat16((acc + half) >> shift))
    return np.array(out)  # streams, chains, 64


def complex_rule(bins, rows, shift):
    re = estimate_rule(bins.real.astype(np.int64), rows, shift)
    im = estimate_rule(bins.imag.astype(np.int64), rows, shift)
    return re, im


def rotate(re, im, m):
    return (re * COS[m] - im * SIN[m] + 8192) >> 14, (re * SIN[m] + im * COS[m] + 8192) >> 14


def smooth_rule(cover_re, cover_im, nss, kernel):
    """Integer smoothing: ramp out, weighted mean over the used subcarriers, ramp back."""
    out_re, out_im = cover_re.copy(), cover_im.copy()
    weights = KERNELS[kernel]
    half = len(weights) // 2
    used = phy.USED_BINS
    for s in range(nss):
        v_re = np.zeros((cover_re.shape[1], used.size), np.int64)
        v_im = np.zeros_like(v_re)
        for i, (k, b) in enumerate(zip(phy.USED_K, used)):
            v_re[:, i], v_im[:, i] = rotate(cover_re[s, :, b], cover_im[s, :, b], (k * SHIFT_QUARTER[s]) % 16)
        for i, (k, b) in enumerate(zip(phy.USED_K, used)):
            u_re = np.zeros(cover_re.shape[1], np.int64)
            u_im = np.zeros_like(u_re)
            total = 0
            for j, w in enumerate(weights):
                n = i + j - half
                if 0 <= n < used.size:
                    u_re += w * v_re[:, n]
                    u_im += w * v_im[:, n]
                    total += w
            t_re = (u_re * WEIGHT_RECIP[total] + 32768) >> 16
            t_im = (u_im * WEIGHT_RECIP[total] + 32768) >> 16
            r_re, r_im = rotate(t_re, t_im, (-k * SHIFT_QUARTER[s]) % 16)
            out_re[s, :, b] = sat16(r_re)
            out_im[s, :, b] = sat16(r_im)
    return out_re, out_im


def quantize(x):
    return sat16(np.round(x.real)) + 1j * sat16(np.round(x.imag))


def make_packet(rng, chains, mask, nss, beamformed, snr_target, level, turn):
    enabled = [c for c in range(chains) if (mask >> c) & 1]
    ltf = phy.ltf_bins()
    h_true = (rng.standard_normal((chains, nss, 64)) + 1j * rng.standard_normal((chains, nss, 64))) / np.sqrt(2)
    sigma = level / np.sqrt(10 ** (snr_target / 10))

    def noise(shape, scale):
        return scale * sigma * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)

    legacy_h = level * h_true.sum(axis=1) / np.sqrt(nss)
    t1 = quantize(legacy_h * ltf + noise((chains, 64), 1))
    t2 = quantize(turn * legacy_h * ltf + noise((chains, 64), 1))
    n_ltf = phy.n_ltf(nss)
    train = []
    for n in range(n_ltf):
        y = np.zeros((chains, 64), complex)
        for s in range(nss):
            y += phy.P_MATRIX[s][n] * level / 2 * h_true[:, s, :] * ltf
        train.append(quantize(y + noise((chains, 64), 0.5)))
    train = np.array(train)
    for array in (t1, t2, train):
        array[..., [c for c in range(chains) if c not in enabled], :] = 0
    return t1, t2, train, enabled


def land_sum(t1, t2, chain, target, slack):
    """Set six parts of one chain so that the T1 + T2 power sum lands in [target, target + slack).

    T1 and T2 move together on those parts, so the difference sum stays as it was.
    Returns False when the parts cannot reach the target.
    """
    used = phy.USED_BINS
    parts = [(b, attr) for b in used[:3] for attr in ("real", "imag")]

    def value(array, b, attr):
        return int(getattr(array[chain, b], attr))

    total = int((np.abs(t1[:, used] + t2[:, used]) ** 2).round().sum())
    rest = total - sum((value(t1, b, a) + value(t2, b, a)) ** 2 for b, a in parts)
    remain = target + slack - 1 - rest
    sums = []
    for b, a in parts:
        diff = value(t1, b, a) - value(t2, b, a)
        root = math.isqrt(max(remain, 0))
        if (root - diff) % 2:
            root -= 1
        root = max(root, abs(diff) % 2)
        sums.append(root)
        remain -= root * root
    if not 0 <= remain < slack:
        return False
    for (b, a), total_part in zip(parts, sums):
        diff = value(t1, b, a) - value(t2, b, a)
        first, second = (total_part + diff) // 2, (total_part - diff) // 2
        if a == "real":
            t1[chain, b] = first + 1j * t1[chain, b].imag
            t2[chain, b] = second + 1j * t2[chain, b].imag
        else:
            t1[chain, b] = t1[chain, b].real + 1j * first
            t2[chain, b] = t2[chain, b].real + 1j * second
    return True


def land_on_boundary(t1, t2, chain, slack=40):
    """Move the aligned T1 + T2 sum to at most 2 x slack above a step of its log2 rule.

    The aligned sum grows by about twice the plain T1 + T2 sum, so we aim the plain sum
    and correct from the result. T1 and T2 are made equal on the parts we move. A sum that is short by even one LSB per bin then reads
    one mantissa step lower.
    """
    def aligned(a, b):
        return align_rule(*power_sums(a, b))[1]

    # T1 = T2 on the six parts, so that moving them leaves the cross sum alone
    for b in phy.USED_BINS[:3]:
        middle = np.floor((t1[chain, b].real + t2[chain, b].real) / 2)
        middle = middle + 1j * np.floor((t1[chain, b].imag + t2[chain, b].imag) / 2)
        t1[chain, b] = t2[chain, b] = middle
    plain = power_sums(t1, t2)[1]
    current = aligned(t1, t2)
    step = 1 << max(current.bit_length() - 7, 0)
    target = -(-current // step) * step
    for _ in range(256):
        if log2_rule(target) == log2_rule(target - 1):
            target += step
            continue
        aim = plain + (target + slack - current) // 2
        for _ in range(12):
            first, second = t1.copy(), t2.copy()
            if not land_sum(first, second, chain, aim, slack):
                break
            got = aligned(first, second)
            if target <= got < target + 2 * slack:
                t1[...], t2[...] = first, second
                return
            aim += (target + slack - got) // 2
        target += step
    raise RuntimeError("no mantissa step reachable")


def main():
    outdir = Path(sys.argv[1])
    opts = options(sys.argv[2:])
    chains = int(opts.get("chains", "4"))
    streams = int(opts.get("streams", str(chains)))
    mask = int(opts.get("mask", str((1 << chains) - 1)), 0)
    case = opts.get("case", "random")
    rng = np.random.default_rng(int(opts.get("seed", "3")) + 31 * chains + mask)

    packets = []
    index = 0
    while len(packets) < (24 if case == "random" else 16):
        nss = 1 + index % streams
        smooth_snr = 20 if index % 3 else int(rng.integers(8, 30))
        if case == "smooth":
            # SNRs either side of both thresholds
            side = [-2.0, -0.6, 0.6, 2.0][index % 4]
            snr_target = (smooth_snr if index % 8 < 4 else smooth_snr - 10) + side
        elif case == "lowsnr":
            snr_target = float(rng.uniform(3, 7))
        else:
            snr_target = float(rng.uniform(0, 40))
        beamformed = int(case == "random" and index % 5 == 4)
        level = float(rng.uniform(4000, 5000) if case == "lowsnr" else rng.uniform(1500, 5000))
        e1 = int(rng.integers(0, 4))
        e2 = e1 + int(rng.integers(0, 2))
        turn = np.exp(2j * np.pi * float(rng.uniform(-CFO_MAX, CFO_MAX)) * phy.FFT_SIZE / 20e6)
        index += 1
        t1, t2, train, enabled = make_packet(rng, chains, mask, nss, beamformed, snr_target, level, turn)
        if index % 3 == 1:
            land_on_boundary(t1, t2, enabled[0])

        # reference model on the identical integer bins
        model = chest.legacy_estimate(t1[enabled], t2[enabled])
        used = phy.USED_BINS
        if min(abs(model.snr_db - smooth_snr), abs(model.snr_db - (smooth_snr - 10))) < MARGIN_DB:
            continue
        kernel_model = 0 if model.snr_db >= smooth_snr else 1 if model.snr_db >= smooth_snr - 10 else 2
        if smooth_snr == 20:
            chosen = chest.smoothing_kernel(model.snr_db)
            assert kernel_model == (0 if chosen is None else len(chosen) // 2), "kernel rule"
        cover_model = chest.remove_cover(train, nss)

        # integer rules
        diff_total, add_total = align_rule(*power_sums(t1, t2))
        nc = len(enabled)
        noise_legacy = noise_rule(diff_total, nc, 0)
        noise_mimo = noise_rule(diff_total, nc, e2 - e1)
        # low-SNR packets must reach the exponents above 4
        if case == "lowsnr" and noise_value(noise_legacy) < 2**20:
            continue
        snr_log = log2_rule(add_total) - log2_rule(diff_total) - 32
        snr_q4 = (snr_log * 385 + 128) >> 8
        kernel = 0 if snr_log >= db_to_log(smooth_snr) else 1 if snr_log >= db_to_log(smooth_snr - 10) else 2
        assert kernel == kernel_model, f"log rule picks {kernel}, model {kernel_model} at {model.snr_db:.2f} dB"
        assert abs(snr_q4 / 16 - model.snr_db) < 0.3, "SNR rule"
        for code, ref, rule in ((noise_legacy, model.noise_var, "noise rule"),
                                (noise_mimo, model.noise_var / 4 ** (e2 - e1), "noise step rule")):
            half = noise_value((code & ~0xFFFF) | 1) / 2
            assert abs(noise_value(code) - min(ref, NOISE_MAX)) <= half + ref * 2 ** -14, rule

        legacy_re, legacy_im = complex_rule(np.array([t1, t2]), [[1, 1]], 1)
        rows = [phy.P_MATRIX[s][: phy.n_ltf(nss)] for s in range(nss)]
        shift = {1: 0, 2: 1, 4: 2}[phy.n_ltf(nss)]
        cover_re, cover_im = complex_rule(train, rows, shift)

        # integer rules against the model where nothing saturates
        for c in enabled:
            err = np.abs(legacy_re[0, c, used] + 1j * legacy_im[0, c, used] - model.H[enabled.index(c), used])
            assert err.max() <= 0.5 * np.sqrt(2) + 1e-9, "legacy rule"
        for s in range(nss):
            ref = cover_model[used][:, :, s].T
            got = cover_re[s][:, used] + 1j * cover_im[s][:, used]
            assert np.abs(got - ref).max() <= 0.5 * np.sqrt(2) + 1e-9, "cover rule"

        # smoothing, compared with the model's own routine for the same kernel
        smooth_error = 0.0
        if kernel != 0 and not beamformed:
            raw = np.zeros((64, chains, nss), complex)
            for st in range(nss):
                raw[:, :, st] = (cover_re[st] + 1j * cover_im[st]).T
            snr_for_kernel = {1: 15.0, 2: 0.0}[kernel]
            assert len(chest.smoothing_kernel(snr_for_kernel)) == len(KERNELS[kernel])
            ref = chest.smooth(raw, snr_for_kernel, phy.STREAM_SHIFTS[:nss])
            cover_re, cover_im = smooth_rule(cover_re, cover_im, nss, kernel)
            for st in range(nss):
                got = cover_re[st][:, used] + 1j * cover_im[st][:, used]
                want = ref[used][:, :, st].T
                smooth_error = max(smooth_error, np.abs(got.real - want.real).max(),
                                   np.abs(got.imag - want.imag).max())
            assert smooth_error <= SMOOTH_TOLERANCE, f"smoothing rule off the model by {smooth_error}"

        packets.append(dict(tag=index % 4, nss=nss, bf=beamformed, e1=e1, e2=e2, smooth=smooth_snr,
                            t1=t1, t2=t2, train=train, noise_legacy=noise_legacy,
                            noise_mimo=noise_mimo, snr_q4=snr_q4, kernel=kernel,
                            legacy=(legacy_re, legacy_im), cover=(cover_re, cover_im),
                            snr_model=model.snr_db, smooth_error=smooth_error))

    with open(outdir / "stim.txt", "w") as out:
        out.write(f"{len(packets)} {mask}\n")
        for p in packets:
            out.write(f"{p['tag']} {p['nss']} {p['bf']} {p['e1']} {p['e2']} {p['smooth']} "
                      f"{p['noise_legacy']} {p['noise_mimo']} {p['snr_q4']} {p['kernel']}\n")
            symbols = [p["t1"], p["t2"]] + list(p["train"])
            for sym in symbols:
                for c in range(chains):
                    out.write(" ".join(f"{int(v.real)} {int(v.imag)}" for v in sym[c]) + "\n")
            legacy_re, legacy_im = p["legacy"]
            cover_re, cover_im = p["cover"]
            for b in ORDER_BINS:
                out.write(" ".join(f"{legacy_re[0, c, b]} {legacy_im[0, c, b]}" for c in range(chains)) + "\n")
            for b in ORDER_BINS:
                words = []
                for s in range(streams):
                    for c in range(chains):
                        if s < p["nss"]:
                            words.append(f"{cover_re[s, c, b]} {cover_im[s, c, b]}")
                        else:
                            words.append("0 0")
                out.write(" ".join(words) + "\n")
    with open(outdir / "snr.txt", "w") as out:
        for p in packets:
            out.write(f"{p['snr_model']:.3f} {p['smooth']} {p['kernel']} {p['bf']} {p['smooth_error']:.3f}\n")


if __name__ == "__main__":
    main()
